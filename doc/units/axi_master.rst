==============
AXI MSI master
==============

The AXI MSI master sends the external messages, those whose MSI address lies outside the block's
IMSIC aperture, as AXI4 writes on the block's 64-bit manager port. Each message becomes one
single-beat 32-bit write of the MSI data to the MSI address. Up to ``AxiMstOutstanding`` writes
are outstanding, each with its own AXI ID. The B response completes the message. The bus rules
are those of "AMBA AXI and ACE Protocol Specification": chapter "Single Interface
Requirements" (handshake process, dependencies between the channel handshake signals, read and
write response structure) and chapter "Transaction Identifiers" (write ordering by ID). The
message format and the completion mask are in the architecture specification, section "Notifier
to router, router to external master".

.. contents::
   :local:

Overview
========

==================  ============================================================================
module              function
==================  ============================================================================
``esk_axi_master``  ID slots (lowest free ID, the tag of each slot), the AW and W FIFOs, the AXI
                    request, B handling, completion and error registers, idle
==================  ============================================================================

File list: ``rtl/axi_master/axi_master.f``. It needs ``rtl/pkg`` and the common cells
``esk_fifo`` and ``esk_first_set``.

Parameters
==========

================  ========================  ======================================================
parameter         default                   meaning
================  ========================  ======================================================
``Cfg``           ``EskCfgTensorArray``     configuration; checked with ``esk_pkg::cfg_error``
``axi_req_t``     ``esk_pkg::axi_req_t``    AXI4 manager-to-subordinate struct, 64-bit data
``axi_rsp_t``     ``esk_pkg::axi_rsp_t``    AXI4 subordinate-to-manager struct
``msg_t``         ``logic``                 ``esk_msg_t`` of ``ESK_TYPEDEF_ALL(Cfg)``
================  ========================  ======================================================

Elaboration checks: the configuration is legal, AxiMstOutstanding fits the 8-bit ID space,
``msg_t`` has the configured tag width, a 64-bit address and 32-bit data, and ``axi_req_t`` has
64-bit data and 8-bit IDs.

Configuration fields used: ``AxiMstOutstanding`` (8 at tensor-array, 2 at bring-up) and
``MsiInFlight`` (the width of ``done_o``); derived ``msi_tag_w``. The AW and W FIFOs are two
entries deep (a constant of the unit).

Ports
=====

================  =====  =======================================================================
port              dir    meaning
================  =====  =======================================================================
``clk_i``         in     fabric clock
``rst_ni``        in     fabric reset, active low, asynchronous assertion
``msg_i``         in     external message from the router: ``addr``, ``data`` and ``tag`` are used
``msg_valid_i``   in     message valid; held with a stable payload until ready
``msg_ready_o``   out    from registers: a free ID and room in both FIFOs
``done_o``        out    ``[MsiInFlight-1:0]``: bit t high for one cycle when the write of the
                         message tagged t has received its B response (any response)
``axi_req_o``     out    AXI4 manager outputs: AW, W, B ready, AR (unused), R ready
``axi_rsp_i``     in     AXI4 subordinate outputs: AW and W ready, B; AR ready and R unused
``error_o``       out    high for one cycle, together with the done bit, when the response was
                         SLVERR or DECERR
``idle_o``        out    no message accepted whose done has not yet been sent
================  =====  =======================================================================

Write format
============

===========  ===========================================================================
field        value
===========  ===========================================================================
AWID         the slot number 0..AxiMstOutstanding-1, zero-extended to 8 bits
AWADDR       the MSI address (``msg_i.addr``), unchanged
AWLEN        0 (one beat)
AWSIZE       2 (4 bytes)
AWBURST      INCR
AWLOCK       0 (normal access)
AWCACHE      0000 (device non-bufferable: the B response comes from the endpoint)
AWPROT       000 (unprivileged, secure, data)
AWQOS        0
WDATA        the 32-bit MSI data in both halves of the 64-bit lane
WSTRB        0x0F when address bit 2 is 0, 0xF0 when it is 1
WLAST        1
BREADY       always 1
ARVALID      always 0 (all AR fields 0)
RREADY       always 1
===========  ===========================================================================

An MSI address is page aligned (``esk_pkg::msi_address``), so bit 2 is 0 for every message the
notifier forms. The strobe rule also covers a 4-byte-aligned address in the upper half of the
lane. ``a_msg_aligned`` asserts that bits 1:0 are zero.

Block diagram
=============

::

            +--------------------+  lowest free ID
   busy_q ->| esk_first_set      |-------------+
            +--------------------+             |
                                               v
   msg_i ---+--> {ID, addr} --> AW FIFO (2, registered) --> AW channel
            |                                                   (AWVALID, AW from registers)
            +--> {data, bit 2} --> W FIFO (2, registered) --> W channel
            |                                                   (WVALID, W from registers)
            +--> tag --> tag_q[ID]

   B channel (BREADY = 1) --> ID in range and busy? --> free the slot
                                                     --> done register: bit tag_q[ID]
                                                     --> error register: BRESP[1]

Slots and IDs
=============

Slot i is AXI ID i. A slot is busy from the cycle its message is accepted until its B handshake.
The lowest free slot is found by an ``esk_first_set`` tree over the free slots, which are
registers. The accepted message's tag is written into that slot's tag register. Writes that are
outstanding at the same time therefore always have distinct IDs, and responses may return in
any order. A slot freed by a B in cycle t can take a message in t + 1.

``msg_ready_o`` is "a free slot, and room in the AW FIFO, and room in the W FIFO", all
registers. It does not depend on ``msg_valid_i`` or on any AXI input in the same cycle. One
message per cycle is accepted while slots are free.

AW and W
========

Each accepted message pushes one entry into each FIFO in the same cycle. The FIFOs have
registered outputs, so AWVALID, WVALID and their payloads come from registers and hold until
their ready, as the handshake rules require. They drain independently. A W beat may leave before
its AW or after it. A subordinate that waits for AW before it takes W, or the other way round,
sees no dependency on the other channel from the manager. W beats leave in acceptance order,
which is also AW order, as AXI4 requires (W carries no ID).

With both FIFOs full, the master stops accepting messages until the subordinate takes an AW and
a W. Messages never wait on B beyond their slot: up to ``AxiMstOutstanding`` writes can have
both AW and W sent and their B outstanding.

B, completion and errors
========================

BREADY is always high. A B whose ID names a busy slot completes that slot's message. The slot is
freed, and ``done_o`` has the bit of the slot's tag high in the next cycle, for one cycle.
``done_o`` has at most one bit high per cycle.

* OKAY and EXOKAY: the message is delivered. EXOKAY is not a legal response to a normal write.
  If a subordinate sends it anyway, it is taken as OKAY.
* SLVERR and DECERR: the write failed. Chosen interpretation: the message completes all the
  same, and the master raises ``error_o`` for one cycle, in the cycle of its done bit. The
  message is dropped. It is not retried, and no other state records it. The notifier frees its
  tag as for a delivered message, and the APLIC has already cleared the source's pending bit at
  the commit point (architecture specification, section "APLIC-to-file message path"). So an
  MSI to an external target that answers with an error is lost. ``error_o`` lets the integrator
  count such losses or raise an interrupt for them. The top level leaves ``error_o`` open at
  present.
* A B whose ID is not busy, or is out of range, breaks the subordinate's protocol. It is
  ignored: no slot is freed and no done bit rises. ``a_b_expected`` asserts that it does not
  happen.

Latency
=======

======================================================  =====================================
event                                                   cycle
======================================================  =====================================
AWVALID and WVALID, message accepted in t, FIFOs empty  t + 1
``done_o`` (and ``error_o``), B handshake in t          t + 1
slot free for a new message, B handshake in t           t + 1
======================================================  =====================================

Timing
======

The outputs to the bus are register outputs. The only logic on them is the constant fields, the
replicated data and a 2:1 strobe multiplexer. ``msg_ready_o`` is an AND of three register-derived
terms; the free flag is an OR over AxiMstOutstanding bits. On the B path, the ID range compare
and the slot's busy bit and tag (an AxiMstOutstanding:1 multiplexer) feed a tag decode into the
done register. Each of these is about one comparator or multiplexer tree level. These depth
figures come from the structure. The unit has not been synthesized or timed yet.

Assertions
==========

At the end of the module, under ``ifndef SYNTHESIS``, with ``disable iff (!rst_ni)``:

* router handshake: ``a_msg_stable``, ``a_msg_external``, ``a_msg_aligned``;
  ``a_tag_not_in_flight`` (a tag is not presented while a busy slot holds it);
* AXI handshakes: ``a_aw_stable``, ``a_w_stable`` (valid and payload hold until ready), in the
  common AXI4 handshake checker ``i_axi_chk`` (``esk_axi_handshake_chk`` with AW and W only);
* write format: ``a_aw_single_beat`` (AWLEN 0, AWSIZE 4 bytes, INCR), ``a_w_last``,
  ``a_w_strb_half``;
* IDs: ``a_aw_slot_busy`` (an AW names a busy slot whose AW has not been sent), ``a_w_slot_busy``
  (the W beat's slot, found through a checker queue of slots in acceptance order, is busy and its
  W has not been sent), ``a_w_order_room``, ``a_w_order_count``, ``a_accept_free``;
* subordinate rule: ``a_b_expected`` (a B only for a busy ID whose AW and W have both been sent);
* unused read channel: ``a_no_read``;
* completion: ``a_done_onehot0``, ``a_error_with_done``, ``a_queue_counts``;
* known values: ``a_known_after_reset``, ``a_known_aw``, ``a_known_w``.

The FIFOs carry their own assertions (see the common cells' unit page).

Verification status
===================

The unit has no testbench in ``dv/`` yet, and no test in ``dv/tests.list`` runs it. The
requirements ask for an AXI master agent in the class-based environment, and that agent does not
exist yet. The latency figures above follow from the structure and are not measured by any make
target. Verilator ``-Wall`` and slang, run over the whole design with the flags of
``make lint`` in both shipped configurations, report nothing in this unit's file.
