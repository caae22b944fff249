===============
Delivery router
===============

The delivery router takes the messages that the MSI notifier issues and sends each one down one
of two separate paths. An internal message, one that names an interrupt file of this block, goes
over the credited direct channel into port 1 of the interrupt file bank. An external message, an
MSI address outside the block's aperture, goes to the AXI MSI master. The router also returns
the direct channel's completion mask to the notifier as ``msg_done``; external messages complete
at the AXI master, which reports to the notifier directly. The interface rules are in the
architecture specification, sections "Set ports" and "Notifier to router, router to external
master". The message path as a whole is in section "APLIC-to-file message path". This page
describes how the unit implements them.

.. contents::
   :local:

Overview
========

=======================  ======================================================================
module                   function
=======================  ======================================================================
``esk_delivery_router``  path choice, the direct-channel credit counter and set register, the
                         external FIFO, the completion register, internal in-flight tracking,
                         idle
=======================  ======================================================================

File list: ``rtl/delivery_router/delivery_router.f``. It needs ``rtl/pkg`` and the common cells
``esk_credit_cnt`` and ``esk_fifo``.

Parameters
==========

================  ======================  ========================================================
parameter         default                 meaning
================  ======================  ========================================================
``Cfg``           ``EskCfgTensorArray``   configuration; checked with ``esk_pkg::cfg_error``
``msg_t``         ``logic``               ``esk_msg_t`` of ``ESK_TYPEDEF_ALL(Cfg)``
``set_req_t``     ``logic``               ``esk_set_req_t`` of ``ESK_TYPEDEF_ALL(Cfg)``
================  ======================  ========================================================

The elaboration checks are: the configuration is legal; the set tag space covers the message
tags (``set_tags >= MsiInFlight``); the tag widths of ``msg_t`` and ``set_req_t`` match the
configuration; and hart, file and identity have the same widths in both structs.

Configuration fields used: ``DirectDepth`` (credits), ``MsiInFlight`` (message tags),
``NumIds`` (assertions only); derived ``set_tags``, ``set_tag_w``, ``msi_tag_w``.

==============================  ==============  ==============
value                           tensor-array    bring-up
==============================  ==============  ==============
direct-channel credits          4               2
message tags (MsiInFlight)      8               2
set tags of port 1 (set_tags)   16              2
external FIFO entries           2               2
==============================  ==============  ==============

Ports
=====

===================  =====  =======================================================================
port                 dir    meaning
===================  =====  =======================================================================
``clk_i``            in     fabric clock
``rst_ni``           in     fabric reset, active low, asynchronous assertion
``msg_i``            in     message ``{internal, hart, file, id, addr, data, tag}`` from the
                            notifier's issue stage; ``tag`` is a notifier tag (below MsiInFlight)
                            for an internal message and an external entry (below
                            AxiMstOutstanding) for an external one
``msg_valid_i``      in     message valid; held with a stable payload until ready
``msg_int_ready_o``  out    ready of the internal path: a direct-channel credit held (the credit
                            counter's register)
``msg_ext_ready_o``  out    ready of the external path: room in the external FIFO (a register);
                            the notifier applies the ready of its message's path (see "Path
                            choice")
``msg_done_o``       out    ``[MsiInFlight-1:0]``: bit t high for one cycle when the internal
                            message tagged t has committed in the file bank; registered
``set_req_o``        out    set request ``{hart, file, id, tag}`` to file-bank port 1, registered
``set_valid_o``      out    set request valid, registered; a credited push (no ready)
``set_credit_i``     in     one pulse per credit that the file bank returns (an entry left its
                            direct FIFO)
``set_done_i``       in     ``[set_tags-1:0]``: port 1's completion mask; only bits below
                            MsiInFlight are ever set, since the router sends no higher tag
``ext_msg_o``        out    external message to the AXI master, from the external FIFO
``ext_valid_o``      out    external message valid, from registers, held until ready
``ext_ready_i``      in     the AXI master takes the message (always, for a message of a free
                            entry)
``idle_o``           out    no internal message accepted whose done has not yet left on
                            ``msg_done_o``, and the external FIFO empty
===================  =====  =======================================================================

Block diagram
=============

::

                        msg_i.internal = 1                       set register
   msg_i  ---+---------------------------------------------->  {hart, file, id, tag} --> set_req_o
             |          take (accept_int)                       valid               --> set_valid_o
             |     +--------------------+
             |     | esk_credit_cnt     |<-- give ------------------------------------ set_credit_i
             |     | DirectDepth        |
             |     +--------------------+
             |            | avail
             |            v
             +--> msg_int_ready_o = avail,  msg_ext_ready_o = ext FIFO not full
             |
             |          msg_i.internal = 0
             +-----------------------------> external FIFO (2, registered) --> ext_msg_o,
                                                                               ext_valid_o

   set_done_i[MsiInFlight-1:0] -----> register --> msg_done_o

Path choice
===========

Each message has exactly one path, chosen by ``msg_i.internal``:

* Internal: accepted when the router holds a direct-channel credit, ``msg_int_ready_o = avail``
  of the credit counter.
* External: accepted when the external FIFO has room, ``msg_ext_ready_o = not full``.

Each ready is a register output and depends on no input of the same cycle: the handshake of a
message is ``msg_valid_i`` and the ready of its own path, and the notifier selects that ready
with its own register (its output queue's head), so the multiplexer sits in the notifier, after
registers, and no path runs from ``msg_i`` to an output of the router. An internal message
never waits for room on the external path, and an external message never waits for a credit.

The notifier has one message port and presents its messages in issue order. A message that its
own path cannot take holds the port, by the valid/ready rule. Only an internal message can wait
(for a credit, which the file bank returns without the AXI ports): the notifier issues an
external message only with a free external entry, the AXI master has a slot and FIFO room for
every entry and takes one message per cycle, so the external FIFO never fills
(``a_ext_never_full``) and an external message is taken in its first cycle. An external target
that stalls therefore holds AXI master slots and the notifier's external entries, never the
message port, the direct channel or a notifier tag.

Direct channel
==============

* Credits: ``esk_credit_cnt`` with ``MaxCredits = InitCredits = DirectDepth``, the depth of the
  file bank's direct FIFO (``esk_file_bank_direct``). A credit is spent in the cycle the router
  accepts an internal message. One credit returns with each ``set_credit_i`` pulse, which the
  file bank raises when an entry leaves its direct FIFO for the port-1 queue of its bank. The
  counter's outputs are registered, so a credit returned in cycle t can be used from t + 1.
* Set register: loaded on acceptance with ``{hart, file, id}`` of the message and the message
  tag zero-extended to a set tag (message tag t is set tag t). ``set_valid_o`` is the registered
  acceptance, so the request reaches port 1 in the cycle after the handshake. This is cycle F10
  of the wired-edge budget (architecture specification, section "Latency budgets").
* Overflow: the credit is spent one cycle before the request reaches the file bank, so the
  counter is the file bank's view of the sender's credits minus the request in the set
  register. Held credits, the request in the register and the entries in the direct FIFO always
  add up to DirectDepth, so the FIFO cannot overflow.
* Sustained rate: a credit comes back about three cycles after it is spent when the head's bank
  queue has room (accept in t, FIFO write in t + 1, head and credit in t + 2, usable in t + 3).
  DirectDepth 4 therefore allows one internal message per cycle, and DirectDepth 2 (bring-up)
  two in three cycles (derived from the loop, not measured). Messages sent during the file bank's post-reset sweep wait in the direct
  FIFO; the router then runs out of credits and holds further internal messages.
* The file bank merges port 1 with port 0 in its scheduler. Per bank, the heads of the port-0
  and port-1 queues alternate round-robin when both wait, so neither starves the other. CSR
  operations do not take slots from set traffic, except through the scheduler's starvation
  guard. The interrupt file bank's unit page describes this. The router itself does no merging.

Deadlock freedom: an internal message needs nothing but a credit, and credits return when the
file bank's banks take entries, which depends on neither AXI port. An APLIC whose message
targets the block's own IMSIC therefore never waits on the fabric.

External path
=============

A two-entry ``esk_fifo`` with registered outputs (``FallThrough = 0``). ``ext_valid_o`` and
``ext_msg_o`` come from registers and hold until ``ext_ready_i``. The push side's ready is "not
full", a register, so one external message per cycle passes while the AXI master takes one per
cycle, which it always does for a message of a free entry. The AXI master is described on its
own unit page.

Completion
==========

``msg_done_o`` is ``set_done_i[MsiInFlight-1:0]`` registered: a done bit in cycle t is on
``msg_done_o`` in t + 1. The bits of ``set_done_i`` at MsiInFlight and above belong to tags the
router never sends; they are unused and asserted zero. The notifier frees a tag when it sees its
done bit. The tag cannot come back to the router before t + 2.

In-flight tracking: per notifier tag, ``int_busy`` (internal, accepted, port-1 done not yet
seen). The assertions use it, and so does ``idle_o`` (no busy bit, no done bit pending in the
register, the external FIFO empty). A message in the set register has its busy bit set.

Latency
=======

==================================================  =================================
event                                               cycle (handshake in t)
==================================================  =================================
internal: set request valid at port 1               t + 1
internal: file bank S1 (empty queues)               t + 2
internal: file bank S3, port-1 done bit             t + 4
internal: ``msg_done_o``                            t + 5
external: ``ext_valid_o`` (empty FIFO)              t + 1
external: AW and W valid at the AXI port            t + 2
external: completion at the notifier (``ext_cpl``)    one cycle after the B handshake
==================================================  =================================

Timing
======

Every output is a register; no input reaches an output in the same cycle (the unit boundary
rule of the layout flow). The inputs go into registers through at most one level of logic: the credit counter's increment and
decrement, the tag decode of the busy bits, the OR of the done masks. Nothing in the unit is
wider than a tag decode. These depth figures come from the structure. The unit has not been
synthesized or timed yet.

Assertions
==========

At the end of the module, under ``ifndef SYNTHESIS``, with ``disable iff (!rst_ni)``:

* notifier handshake: ``a_msg_stable``; ``a_int_tag_range``, ``a_ext_tag_range``;
  ``a_msg_tag_free`` (an internal tag is not presented again before its done);
  ``a_internal_id_nonzero`` and ``a_internal_id_range``;
* path selection: ``a_ready_internal`` and ``a_ready_external`` (a presented message is taken
  exactly when its own path's ready is high), ``a_accept_onehot0``;
* credits: ``a_send_needs_credit``; ``a_credit_return_room`` (a credit returns only for a request
  sent, and never to a full counter); ``a_credits_conserved`` (held credits, plus the request in
  the set register, plus the requests sent and not yet credited, equal DirectDepth);
* set port: ``a_set_follows_accept`` (the request is the accepted message one cycle later),
  ``a_set_in_flight``;
* external path: ``a_ext_external``, ``a_ext_stable``, ``a_ext_never_full``, ``a_ext_count``;
* completion: ``a_set_done_in_flight`` (a done bit only for a tag in flight on the internal
  path), ``a_set_done_upper_zero``;
* known values: ``a_known_after_reset``, ``a_known_ready``, ``a_known_set``, ``a_known_ext``.

The credit counter and the FIFO carry their own assertions (see the common cells' unit page).
The assertions of the file bank's scheduler and of its ``esk_rr_arb`` cover the fair merge of
port 0 and port 1. ``a_no_starvation`` there bounds the acknowledges to the other port while a
request waits. The direct FIFO (``esk_file_bank_direct``) checks the same credit protocol from
the receiving side.

Verification status
===================

The unit has no testbench in ``dv/`` yet, and no test in ``dv/tests.list`` runs it, so its
function, its rate and its latency figures above are not measured by any make target. The
figures follow from the structure and the credit loop. Verilator ``-Wall`` and slang, run over
the whole design with the flags of ``make lint`` in both shipped configurations, report nothing
in this unit's file.
