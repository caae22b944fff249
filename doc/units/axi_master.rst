==============
AXI MSI master
==============

The AXI MSI master sends the external messages, those whose MSI address lies outside the block's
IMSIC aperture, as AXI4 writes on the block's 64-bit manager port. Each message becomes one
single-beat 32-bit write of the MSI data to the MSI address. Up to ``AxiMstOutstanding`` writes
are live, each in its own write slot: the external entry that the MSI notifier allocated and
put in the message's tag. Each slot owns two AXI IDs of a pool of ``2 * AxiMstOutstanding``. The
B response completes the message and is reported, with its response, to the notifier, which
records errors; a write whose B does not come within the programmed timeout is retired: reported
once, its slot freed for the next message, its AXI ID kept out of use until its late B, which is
consumed without a report. The bus rules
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
``esk_axi_master``  write slots (named by the message tag) and their AXI IDs, the AW and W FIFOs,
                    the AXI request with the captured write attributes, B handling, completion
                    register, timeout counters and retirement, blocked slots, idle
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

Elaboration checks: the configuration is legal (``esk_pkg::cfg_error`` requires
``axi_mst_slot_w + 1`` ID bits, so the pool fits the 8-bit ID space),
``msg_t`` has the configured tag width, a 64-bit address and 32-bit data, and ``axi_req_t`` has
64-bit data and 8-bit IDs.

Configuration fields used: ``AxiMstOutstanding`` (8 at tensor-array, 2 at bring-up); derived
``msi_tag_w``, ``axi_mst_slot_w`` (3, 1) and ``axi_mst_id_pool`` (16, 4 IDs). The AW and W FIFOs
have ``axi_mst_id_pool`` entries each, one per AXI ID, so a message of a free, unblocked slot
always finds room, also while retired writes still wait there for AWREADY or WREADY.

Ports
=====

=================  =====  =======================================================================
port               dir    meaning
=================  =====  =======================================================================
``clk_i``          in     fabric clock
``rst_ni``         in     fabric reset, active low, asynchronous assertion
``msg_i``          in     external message from the router: ``addr``, ``data`` and ``tag`` are used
``msg_valid_i``    in     message valid; held with a stable payload until ready
``msg_ready_o``    out    from registers: room in both FIFOs (always there for a message whose
                          slot is free; asserted)
``msi_axattr_i``   in     ``esk_pkg::msi_axattr_t {prot, cache, qos}`` from the control and
                          status page (msiaxattr); captured per message at acceptance
``msi_timeout_i``  in     24 bits from the page (msitimeout): fabric cycles from acceptance
                          before an outstanding write is reported as timed out; 0 = off; taken
                          per message at acceptance
``cpl_valid_o``,   out    one cycle after a B handshake of a busy slot: the slot (the message
``cpl_tag_o``,            tag) and BRESP; registered
``cpl_resp_o`` 
``to_valid_o``,    out    once per live write whose counter ran out before its B, in a cycle
``to_tag_o``              without ``cpl_valid_o``: the write is retired and its slot is free;
                          registered
``blocked_o``      out    ``[AxiMstOutstanding-1:0]``, from registers: both AXI IDs of the slot
                          are outstanding (retired writes); the notifier does not use the entry
``axi_req_o``      out    AXI4 manager outputs: AW, W, B ready, AR (unused), R ready
``axi_rsp_i``      in     AXI4 subordinate outputs: AW and W ready, B; AR ready and R unused
``idle_o``         out    no write outstanding on the manager port (no AXI ID outstanding, live
                          or retired), nothing in the AW and W FIFOs and no report pending; from
                          registers (section "Idle and quiesce")
=================  =====  =======================================================================

Write format
============

===========  ===========================================================================
field        value
===========  ===========================================================================
AWID         ``{alt, slot}`` zero-extended to 8 bits: the slot number 0..AxiMstOutstanding-1
             in the low ``axi_mst_slot_w`` bits and the slot's ID choice ``alt`` (0 or 1)
             above them
AWADDR       the MSI address (``msg_i.addr``), unchanged
AWLEN        0 (one beat)
AWSIZE       2 (4 bytes)
AWBURST      INCR
AWLOCK       0 (normal access)
AWCACHE      msiaxattr AWCACHE at acceptance; reset MsiAwCache 0000 (device non-bufferable:
             the B response comes from the endpoint)
AWPROT       msiaxattr AWPROT at acceptance; reset MsiAwProt 010 (unprivileged, non-secure,
             data)
AWQOS        msiaxattr AWQOS at acceptance; reset MsiAwQos 0
WDATA        the 32-bit MSI data in both halves of the 64-bit lane
WSTRB        0x0F when address bit 2 is 0, 0xF0 when it is 1
WLAST        1
BREADY       always 1
ARVALID      always 0 (all AR fields 0)
RREADY       always 1
===========  ===========================================================================

An MSI address is page aligned (the AIA formula: the PPN shifted by 12), so bit 2 is 0 for
every message the notifier forms. The strobe rule also covers a 4-byte-aligned address in the
upper half of the lane. ``a_msg_aligned`` asserts that bits 1:0 are zero.

Block diagram
=============

::

   msg_i ---+--> {ID = {alt, tag}, addr, msi_axattr} --> AW FIFO (2N, registered) --> AW
            |                                                   (AWVALID, AW from registers)
            +--> {data, bit 2} --> W FIFO (2N, registered) --> W channel
            |                                                   (WVALID, W from registers)
            +--> slot tag: busy, alt, timeout counter <= msi_timeout; ID {alt, tag} out

   B channel (BREADY = 1) --> ID outstanding? --> free the ID
                                               --> the slot's live ID? free the slot,
                                                   completion register: slot, BRESP
   timeout counters --> expired, not yet reported --> lowest first, in a cycle without a B
                                                     --> retire: free the slot, keep the ID,
                                                         timeout register: slot
   ID outstanding per slot --> both out --> blocked_o

Slots and IDs
=============

Slot e is external entry e of the notifier, which allocates it (the message tag) and reuses it
only after the completion or the retirement of slot e has reached it, and never while
``blocked_o[e]`` is set. Slot e owns the AXI IDs ``{0, e}`` and ``{1, e}``. A message of slot e
takes ``{0, e}`` unless that ID is still outstanding (held by a retired write), else ``{1, e}``;
the ID is outstanding from the acceptance to its B, whether its write is live or retired. So no
ID is ever reused while a write with it is outstanding, outstanding writes always have distinct
IDs, and responses may return in any order. A slot is busy (holds a live write) from the cycle
its message is accepted until its B handshake or its retirement; a slot freed in cycle t can
take a message in t + 1. ``blocked_o[e]`` is the AND of the two IDs' outstanding flags; it
rises only while the slot is busy (when its second ID goes out) and falls when a late B frees
one of them.

Pool exhaustion: a slot is blocked when two of its writes were retired and neither late B has
come. When every slot is blocked, ``2 * AxiMstOutstanding`` writes (16 at tensor-array, 4 at
bring-up) are outstanding on the bus without a B, and the master starts no new write: the
notifier sees no free entry, defers its external source messages and keeps an external genmsi
in its domain's register; internal delivery goes on. Each of those writes was reported as
retired (the notifier's timeout record), so the state is recorded, and it ends with the first
late B. This is the stated bound of the master: at most two writes per slot without a B.

``msg_ready_o`` is "room in the AW FIFO and room in the W FIFO", registers. Each FIFO entry
belongs to an outstanding ID and the FIFOs have one entry per ID of the pool, so a message of a
free, unblocked slot always finds room; ``a_always_ready`` asserts it, and the router relies on
it. One message per cycle is accepted.

AW and W
========

Each accepted message pushes one entry into each FIFO in the same cycle. The FIFOs have
registered outputs, so AWVALID, WVALID and their payloads come from registers and hold until
their ready, as the handshake rules require. The write attributes are captured in the AW entry,
so a change of msiaxattr never changes an AW that waits for ready. The FIFOs drain
independently. A W beat may leave before its AW or after it. W beats leave in acceptance order,
which is also AW order, as AXI4 requires (W carries no ID).

B, completion, errors and timeouts
==================================

BREADY is always high. A B whose ID names a busy slot completes that slot's message: the slot
is freed, and ``cpl_valid_o`` with the slot and BRESP is high in the next cycle, for one cycle
(at most one per cycle).

* OKAY and EXOKAY: delivered. EXOKAY is not a legal response to a normal write; it is reported
  as given and the notifier treats it as OKAY.
* SLVERR and DECERR: reported with the response; the notifier records the error, re-pends the
  source and holds it (MSI notifier unit page). Nothing is retried here.
* Timeout: at acceptance the slot's counter is loaded with ``msi_timeout_i`` and armed when it
  is not 0; it counts down every cycle, and when it runs out before the B the slot's
  retirement is pending. Pending retirements are decided one per cycle, lowest slot first, in
  cycles without a completion, so the notifier never gets both in one cycle; a B of the live
  write cancels a retirement not yet decided. A retirement frees the slot (its ID stays
  outstanding) and raises ``to_valid_o`` in the next cycle; no completion ever follows for that
  write: its late B, with any response, frees its ID only and is not reported. A B that
  arrives after the slot sent again with its other ID is therefore never taken for the new
  write.
* A B whose ID is not outstanding, or is not an ID of the pool, breaks the subordinate's
  protocol. It is ignored: nothing is freed and nothing is reported. ``a_b_expected`` asserts that it does not
  happen.

Idle and quiesce
================

``idle_o`` is the master's part of the block's quiesce condition (power controller unit page):
the Q-channel accepts only while it is high. It is high only when no write is outstanding on
the manager port, that is no AXI ID is outstanding: an ID is outstanding from the acceptance of
its message to its B, whether its write is live or was retired by the B time-out. So a retired
write whose late B has not come keeps the master busy, and the fabric clock is never stopped
with a write outstanding on the bus. A B that never comes does not hold the Q-channel request
unanswered: the power controller denies the request (cause Busy) when the units have not
become idle within its quiesce timeout (``QuiesceTimeout`` fabric cycles), and every later
request is denied the same way until the late B arrives. The retirement itself is reported in
the time-out record of the control and status page. ``a_idle_none_on_bus`` asserts that the
checker's count of AW less B handshakes is zero for every ID while ``idle_o`` is high.

Latency
=======

======================================================  =====================================
event                                                   cycle
======================================================  =====================================
AWVALID and WVALID, message accepted in t, FIFOs empty  t + 1
``cpl_valid_o``, B handshake in t                       t + 1
``to_valid_o``, retirement decided in t                 t + 1 (the counter ran out in t - 1 or
                                                        earlier; later while completions win)
slot free for a new message, retirement decided in t    t + 1
slot free for a new message, B handshake in t           t + 1
======================================================  =====================================

Timing
======

The outputs to the bus are register outputs. The only logic on them is the constant fields, the
replicated data and a 2:1 strobe multiplexer. ``msg_ready_o`` is an AND of two FIFO flags. On
the B path, the ID range compare, the ID's outstanding bit and the slot's busy bit and ID
choice (a 1-bit compare) feed the completion register; ``blocked_o`` is an AND of two flops. Each
timeout counter is a 24-bit decrement and a compare with 1 into its own register; the report is
a first-set tree over AxiMstOutstanding pending bits. Each of these is about one adder,
comparator or multiplexer tree level. These depth
figures come from the structure. The unit has not been synthesized or timed yet.

Assertions
==========

At the end of the module, under ``ifndef SYNTHESIS``, with ``disable iff (!rst_ni)``:

* router handshake: ``a_msg_stable``, ``a_msg_external``, ``a_msg_aligned``;
  ``a_accept_free`` (a message names a free slot that is not blocked), ``a_always_ready``;
* AXI handshakes: ``a_aw_stable``, ``a_w_stable`` (valid and payload hold until ready), in the
  common AXI4 handshake checker ``i_axi_chk`` (``esk_axi_handshake_chk`` with AW and W only);
* write format: ``a_aw_single_beat`` (AWLEN 0, AWSIZE 4 bytes, INCR), ``a_w_last``,
  ``a_w_strb_half``;
* IDs: ``a_id_free_at_accept`` and ``a_id_once_on_bus`` (an AXI ID is never reused while a
  write with it is outstanding: the ID taken is free, and a checker count of AW less B
  handshakes per ID never exceeds one), ``a_on_bus_outstanding``, ``a_live_id_out``,
  ``a_aw_id_out`` (an AW names an outstanding ID whose AW has not been sent), ``a_w_id_out``
  (the W beat's ID, found through a checker queue of IDs in acceptance order, is outstanding
  and its W has not been sent), ``a_w_order_room``, ``a_w_order_count``, ``a_fifo_per_id``;
* retirement: ``a_retired_no_cpl`` (a late B is never reported), ``a_cpl_live`` (a completion
  names a live write never retired since its acceptance), ``a_retire_once``,
  ``a_retire_onehot0``;
* subordinate rule: ``a_b_expected`` (a B only for an outstanding ID whose AW and W have both
  been sent);
* idle: ``a_idle_none_on_bus`` (no write outstanding on the manager port while idle);
* unused read channel: ``a_no_read``;
* completion and timeout: ``a_cpl_to_excl``, ``a_to_busy``, ``a_to_pend_busy``, ``a_to_once``,
  ``a_queue_counts``;
* known values: ``a_known_after_reset``, ``a_known_aw``, ``a_known_w``.

The FIFOs carry their own assertions (see the common cells' unit page).

Verification status
===================

The unit has no testbench of its own in ``dv/``; the top-level tests run it through the block's
MSI manager port, answered by the subordinate responder of ``dv/agents/axi``
(``esk_axi_sub_driver``: random ready, B delay and out-of-order B, forced or random SLVERR and
DECERR, and per target page a late B, or no B until the test releases it, always in order within
an ID). ``msi_error`` answers SLVERR and DECERR, holds one B past the timeout (a retirement and a
late B) and writes msiaxattr; ``repend_stale`` answers SLVERR 800 cycles late; ``genmsi_stall``
holds every slot with a target that never answers; ``ext_timeout`` retires two waves of
AxiMstOutstanding writes to a target that never answers (the second wave blocks every slot:
no write may leave until a late B), a late SLVERR after the slot was reused, and checks at the
port that no AWID is issued while a write of that ID owes its B; ``random`` answers SLVERR and
DECERR at random and stalls B, and ``ext_backpressure`` holds AW, W and B and answers out of
order. The expected records and re-pends come from the reference model. The latency figures above
follow from the structure and are not measured by any make target. Verilator ``-Wall`` and slang, run over the whole design with the flags of
``make lint`` in both shipped configurations, report nothing in this unit's file.
