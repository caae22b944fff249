==================
APLIC domain block
==================

``rtl/aplic/``, top module ``esk_aplic``, file list ``rtl/aplic/aplic.f``.

.. contents::
   :local:

Overview
========

The APLIC domain block holds the programming model of the APLIC domains of "The RISC-V Advanced
Interrupt Architecture" (chapter "Advanced Platform-Level Interrupt Controller (APLIC)"): the root
machine-level domain and the child domains of the configuration's domain tree, each with its own
register region. It owns the per-source state (owner domain, source mode, pending, enable), the
target array, each domain's domaincfg and genmsi, and the root's msiaddrcfg registers. It
applies the pending rules to the rectified inputs from the wired-source gateway, tells the MSI
notifier which sources are eligible for a message in which domain, answers the notifier's target
reads and clears pending bits when the notifier reports a message as sent.

The register map, reset values, WARL rules, bus rules and the binding interpretations are those
of the register specification (sections "APLIC domain registers" and "Interpretations"); this
page describes how the block implements them.

::

     AXI4 slave        +---------------+  one 32-bit access  +----------------+
   ------------------->| esk_aplic_axi |-------------------->| esk_aplic_regs |
   domain regions      | beats, bursts |<--------------------| decode, rules, |
                       | DECERR/SLVERR |      read data      | read pipeline  |
                       +---------------+                     +----------------+
                                        operation |  ^ word read   |  ^     | write strobe
                                                  v  |             |  |     v
   rect_level, rect_rise  +------------------------------+  RAM  |  |  +---------------+
   --------------------->| esk_aplic_src                |  port |  |  | esk_aplic_dom |
   src_mode, mode_chg    | owner, SM, pending, enable   |       v  |  | domaincfg,    |
   <---------------------| per source, in flops;        |  +------------------+ msiaddr- |
   msi_sent -----------> | pending rules; msi_pend regs |  | esk_aplic_target | cfg,     |
   msi_pend <----------- +------------------------------+  | target RAM, sweep| genmsi   |
                                   target reads <--------->| arbitration      |----------+
                                                           +------------------+  genmsi port

Modules
-------

====================  =========================================================================
module                function
====================  =========================================================================
``esk_aplic``         top: the five modules below, the outputs, the interface assertions
``esk_aplic_axi``     AXI4 slave front end: one transaction at a time, beats split into 32-bit
                      register accesses, region decode, DECERR and SLVERR
``esk_aplic_regs``    register access pipeline: decode, per-source read, ownership and
                      delegation rules, WARL fields, registered operations
``esk_aplic_src``     per-source state in flops, pending rules, ``msi_pend_o``, the first level
                      of the per-source read multiplexer
``esk_aplic_dom``     domaincfg IE and DM per domain, the root's msiaddrcfg with L, genmsi per
                      domain with Busy, the genmsi request port
``esk_aplic_target``  the target array (``esk_ram_sp``), the reset sweep, the arbitration of its
                      single port between the notifier and the register path
====================  =========================================================================

Parameters
==========

==================  =========================================================================
parameter           meaning
==================  =========================================================================
``Cfg``             the configuration (``esk_pkg::esk_cfg_t``). Read: ``NumSources``,
                    ``NumDomains``, ``DomainParent``, ``DomainIsMachine``, ``AplicBase``.
                    Checked at elaboration with ``esk_pkg::cfg_error``.
``axi_req_t``       AXI4 request and response structs of the slave (``esk_pkg::axi_req_t``,
``axi_rsp_t``       ``esk_pkg::axi_rsp_t``)
``tgt_rd_req_t``    ``esk_tgt_rd_req_t`` and ``esk_tgt_rd_rsp_t`` of ``ESK_TYPEDEF_ALL``
``tgt_rd_rsp_t``
``genmsi_req_t``    ``esk_genmsi_req_t`` of ``ESK_TYPEDEF_ALL``
==================  =========================================================================

Derived (local parameters): ``NumSources``, ``NumDomains``, ``SrcW = esk_pkg::src_w(Cfg)``,
``DomW = esk_pkg::dom_w(Cfg)``. ``esk_aplic_target`` has ``GuardCycles`` (8), the starvation
bound of the register path at the target RAM.

Sizes: tensor-array 512 sources (513 bit positions, 17 words of 32), 4 domains; bring-up 32
sources (2 words), 2 domains. The target RAM is 512 x 32 bits at tensor-array and 32 x 32 at
bring-up.

Ports
=====

All ports are in the fabric clock. Bit vectors indexed by source run ``[NumSources:0]``; bit 0
(no source 0) is always zero.

======================  ======  ==========================================================
port                    dir     meaning
======================  ======  ==========================================================
``clk_i``, ``rst_ni``   in      fabric clock; asynchronous active-low reset (released
                                synchronously by the top level)
``axi_req_i``           in      AXI4 slave of the domain regions, 64-bit
``axi_rsp_o``           out
``rect_level_i``        in      per source: the gateway's rectified input (from its flops)
``rect_rise_i``         in      per source: one-cycle pulse per rising rectified edge caused
                                by the input
``src_mode_o``          out     per source (unpacked ``[NumSources:0]`` of
                                ``esk_pkg::esk_sm_e``): the owner's SM; the gateway rectifies
                                with it
``src_mode_chg_o``      out     per source: high in the first cycle in which ``src_mode_o``
                                shows a new SM or the source has a new owner
``msi_pend_o``          out     per domain (unpacked ``[NumDomains]`` of
                                ``logic [NumSources:0]``), registered: the source is active in
                                the domain, pending, enabled, and the domain has IE = 1, DM = 1
``tgt_rd_req_i``        in      notifier target read: ``{src}``, valid/ready
``tgt_rd_valid_i``      in
``tgt_rd_ready_o``      out
``tgt_rd_rsp_o``        out     ``{src, target}`` in the cycle after the read was accepted,
``tgt_rd_rsp_valid_o``  out     in order; the notifier always accepts
``msi_addr_cfg_o``      out     the root's msiaddrcfg fields (``esk_pkg::msi_addr_cfg_t``)
``dom_ie_o``            out     ``[NumDomains-1:0]``: domaincfg.IE of each domain
``dom_dm_o``            out     ``[NumDomains-1:0]``: domaincfg.DM of each domain
``src_cfg_wr_valid_o``  out     one pulse per taken sourcecfg write and per target RAM write
``src_cfg_wr_src_o``    out     of the register path; the source number
``dom_cfg_wr_o``        out     ``[NumDomains-1:0]``: a taken domaincfg write of the domain;
                                all bits for a taken msiaddrcfg write of the root
``genmsi_req_o``        out     ``{dom, hart_index, eiid}``, valid/ready; payload held until
``genmsi_valid_o``      out     ready
``genmsi_ready_i``      in
``genmsi_done_i``       in      ``[NumDomains-1:0]``: the domain's genmsi message and every
                                earlier message of the domain have committed; clears Busy
``msi_sent_valid_i``    in      the notifier issued the message of source ``msi_sent_src_i``
``msi_sent_src_i``      in      (the commit point); clears its pending bit
``pending_o``           out     per source: pending, enable and owner domain (unpacked
``enable_o``            out     ``[NumSources:0]`` of ``logic [DomW-1:0]``), for the
``owner_o``             out     direct-mode delivery controllers
``init_done_o``         out     the target RAM sweep after reset has finished
``idle_o``              out     no register access is in progress
======================  ======  ==========================================================

Timing contract with the notifier: after a ``src_cfg_wr_valid_o`` pulse or a ``dom_cfg_wr_o``
pulse in cycle t, every ``msi_pend_o`` value and every target read response from cycle t + 1 on
reflects the new configuration; values in or before cycle t may reflect the old one. A sourcecfg
pulse comes in the cycle in which the new owner, SM, pending and enable are written; a target
pulse comes in the cycle after the RAM write (so that no output depends combinationally on
``tgt_rd_valid_i``).

Timing contract with the gateway: ``rect_level_i`` and ``rect_rise_i`` in cycle t must be
rectified with ``src_mode_o`` of cycle t - 1 or later. In a cycle in which ``src_mode_chg_o`` of a
source is high, the block ignores both inputs of that source (they were rectified with the old
mode) and the gateway restarts its edge detector from the current input, so the mode change
itself is never seen as an edge. Sources in Inactive or Detached mode carry neither (checked by
an assertion). A rising edge pulse may come with ``rect_level_i`` low: an edge recorded by the
gateway's always-on slice while the fabric clock was stopped is handed over even when the input
has fallen since; Edge modes set pending on the pulse alone.

Per-source state and where it lives
===================================

==================  ==============================  ========================================
state               where                           reset
==================  ==============================  ========================================
owner domain        flops, ``DomW`` bits per        0 (root)
                    source (``esk_aplic_src``)
source mode (SM)    flops, 3 bits per source        Inactive
pending             flops, 1 bit per source         0
enable              flops, 1 bit per source         0
mode-change mark    flops, 1 bit per source         0 (``src_mode_chg_o``)
``msi_pend``        flops, ``NumDomains`` bits per  0
                    source
target              ``esk_ram_sp``, 32 bits per     cleared by the sweep
                    source (``esk_aplic_target``)
domaincfg IE, DM    flops per domain                0, 0 (domaincfg reads 0x8000_0000)
msiaddrcfg, L       flops, root only                0, unlocked
genmsi              flops per domain: hart index,   0, not busy
                    EIID, Busy, queued
==================  ==============================  ========================================

Ownership is held as one owner field per source, the end of the source's delegation chain, so
a source is active in at most one domain by construction. The sourcecfg value that a domain
reads is derived from the owner and SM: the owner reads D = 0 and the SM; a domain on the chain
above the owner (a proper ancestor in the domain tree) reads D = 1 and the index, among its own
children, of the child on the path down to the owner; every other domain reads zero. These
relations (ancestor, next domain on the path, number of children, k-th child, child index) are
constant tables computed at elaboration from ``DomainParent``.

Target array. One 32-bit target per row, no read-modify-write: the RAM has no write mask and a
register write replaces the whole target. The row of source i is i; with a power-of-two
``NumSources`` the top bit is dropped, so that source ``NumSources`` uses row 0 (no source 0 needs
it) and the depth stays a power of two (512 rows at tensor-array). The value stored is the
target as written under the WARL rules of the domain's DM at the time of the write (register
specification, section "target[i]"); reads return it unchanged.

Register access pipeline
========================

``esk_aplic_axi`` hands ``esk_aplic_regs`` one 32-bit access at a time (domain, byte offset bits
14:2, read or write, data) and waits for its response. The APLIC slave has no throughput target;
the pipeline is built for the 2 ns clock instead, with about one comparator or multiplexer tree
level per stage:

=============  ===============================================================================
state          what happens
=============  ===============================================================================
Idle           accept; decode the offset into the register class (comparators on the word
               offset); for sourcecfg and target the source number and its range check; for
               word registers the word index; for the by-number registers the source number
               from the data (byte-swapped for setipnum_be) and its range check (the whole
               32-bit value); registered
Fetch          ``esk_aplic_src`` selects the 32-source word (17:1 at tensor-array, 2:1 at
               bring-up) of owner, SM, pending, enable and rectified input; registered
Select         the source within the word (32:1) and, for setip, in_clrip and setie, the word
               filtered by "owned by the access's domain and active"; registered
Exec           the register rules: read value, sourcecfg write decision (ownership, chain,
               child index, SM, delegation change), target WARL fields, the operation for
               ``esk_aplic_src`` or the strobe for ``esk_aplic_dom``; registered
Ram            target RAM access, waits for the grant (reads, target writes, and the target
               clear of a delegation change or of a change to Inactive)
RamData        target read data registered
CfgOp          after the target clear, the sourcecfg operation
Rsp            response; the operation and strobe registers are applied in this cycle
=============  ===============================================================================

A register read takes 5 cycles from the accept to the response, a target read 7 (more while the
notifier holds the RAM), a sourcecfg write with a delegation change or a change to Inactive
7. Because the operation is
applied in the Rsp cycle, the next access, and the upper register of a 64-bit beat, see its
effect, as the bus rules require.

Per-source operations. A write to setip, in_clrip, setie or clrie, or to one of the by-number
registers, becomes one registered operation: set pending, clear pending, set enable or clear
enable, with the domain of the access, a one-hot 32-source word select and a 32-bit mask. Every
source applies it in one cycle, filtered by its own current owner and SM ("owned by the domain
and active"), so that no read of the per-source state is needed and the result is exact even
when the gateway changes pending in the same cycle. A sourcecfg write is decided in Exec from
the state read in Select (only register operations change owner and SM, and one access is in
flight, so the state cannot change in between) and applied as a "configure" operation: new owner,
new SM, whether pending and enable are cleared, whether the SM or owner changes.

sourcecfg rules as implemented (register specification, section "Interpretations", items 1-3
and 15-17): the write is ignored unless the source number is 1..NumSources and the access's
domain is the owner or on the chain above it. D is taken from bit 10 only if the domain has
children. With D = 1, a child index that names no child is ignored; naming the child the source
is already delegated to changes nothing; otherwise the source moves to that child with SM
Inactive, pending, enable and target cleared. With D = 0 in the owner, reserved SM values 2 and 3
become Inactive; an SM change clears pending, and a change to Inactive also clears enable and
target (so that they do not reappear when the source is made active again); other SM changes
keep enable and target. With D = 0 in a domain above the owner, the domain takes the source back
with the SM written and pending, enable and target cleared. Every taken write pulses
``src_cfg_wr_valid_o``, also when it changes nothing (it lifts the notifier's route-check mask).

Target RAM arbitration
======================

The target RAM is one ``esk_ram_sp`` (one access per cycle). Each cycle the port goes to, in this
order:

1. the reset sweep: after reset one row per cycle is written with zero (512 cycles at
   tensor-array, 32 at bring-up); ``tgt_rd_ready_o`` is low and register accesses wait;
   ``init_done_o`` rises when it has finished;
2. the notifier's read, when ``tgt_rd_valid_i`` is high and ``tgt_rd_ready_o`` is high;
3. the register path's access.

Starvation guard: a register access that has lost ``GuardCycles`` (8) cycles to the notifier
takes the next cycle; in that cycle ``tgt_rd_ready_o`` is low. ``tgt_rd_ready_o`` depends only on
the sweep and the guard, never on ``tgt_rd_valid_i``. A notifier read accepted in cycle t is
answered in t + 1 (the RAM's read data, with the source number registered), in order, so the
notifier's read in its cycle F6 has the target in F7 as the latency budget "Wired edge to IMSIC
pending through the direct channel" of the architecture specification expects.

Pending update rules
====================

Each source's pending bit is computed once per cycle from its current state and the inputs of
that cycle (register specification, section "Interpretations", items 3, 5, 6, 16 and 20). "set"
is a setip or by-number set request from the owner domain, "clear" an in_clrip or clripnum
request from the owner domain, "sent" the notifier's ``msi_sent`` for the source, "rise" and
"level" the gateway's inputs (ignored in the cycle of ``src_mode_chg_o``).

==================  ==========================================================================
mode                next pending
==================  ==========================================================================
Inactive            0
Detached            set, or pending and not (clear or sent)
Edge1, Edge0        rise, or set, or pending and not (clear or sent)
Level, MSI mode     level and (rise, or set, or pending and not (clear or sent))
Level, direct mode  level (set and clear are ignored)
==================  ==========================================================================

A new edge in the cycle of a clear or a send wins (the event is newer). A sourcecfg operation
that changes the SM or owner clears pending in the same cycle, whatever the other inputs; in the
next cycle the gateway inputs are ignored, and from the cycle after the new mode's rules apply
(for a level source in direct mode the pending bit then follows the input, as item 20 requires).
Enable is set by setie and setienum, cleared by clrie and clrienum (owner domain, active source
only), and cleared by a delegation change or a change to Inactive.

``msi_pend_o[d][i]`` is registered and computed from the next state of owner, SM, pending,
enable and of domain d's IE and DM. Hence a ``rect_rise_i`` pulse in cycle F3 sets pending and
``msi_pend_o`` at the same clock edge: the notifier sees the source in F4, as the latency budget
"Wired edge to IMSIC pending through the direct channel" expects (F3: pending bit set and
eligibility register of the domain). A ``msi_sent_valid_i`` in cycle t clears pending and
``msi_pend_o`` at the end of t, so the source is not eligible in t + 1. Both are one cycle by
construction; the committed tests measure them (see the test plan).

The direct-mode claim of an interrupt (the IDCs' claimi) is not built yet; when it is, it
becomes one more clear input of the detached and edge rules above.

AXI slave behaviour
===================

``esk_aplic_axi`` takes one transaction at a time. In Idle it takes AW or AR; when both wait, the
channel that did not win last time wins (reads and writes alternate). W is taken only while the
write burst waits for its next beat; B and R come from registers.

* Region decode, per beat: the beat address lies in domain d's region when its bits 63:15
  equal ``(AplicBase >> 15) + d`` for some d below NumDomains (one comparator per domain).
  Outside every region a beat answers DECERR and has no effect, whatever the burst type.
* Inside a region, a WRAP or FIXED burst, the reserved burst encoding 3 or a size above 8 bytes
  answers SLVERR on every beat and has no effect. The beats of such a burst are all decoded at
  the start address (FIXED stays there, WRAP stays inside its wrap boundary, which never leaves a
  region).
* INCR beat n is at the start address aligned to the size plus ``n << AxSIZE`` (a 64-bit add per
  beat, registered).
* A beat covers the register in byte lanes 0..3 when its address bit 2 is 0, and the register in
  lanes 4..7 when bit 2 is 1 or the size is 8 bytes; the lower register is accessed first and its
  effects are complete before the upper one is accessed.
* A write beat writes a covered register only when its four strobes are set; any other strobe
  pattern leaves it unchanged. A read beat returns the covered registers and zero in the other
  lanes.
* Reserved offsets inside a region (including the IDC area 0x4000-0x7FFF, not built yet) read
  zero and ignore writes with OKAY.
* The B response is the most severe over the beats: DECERR over SLVERR over OKAY. Every R beat
  carries its own response. AxLOCK, AxCACHE, AxPROT and AxQOS are ignored: an exclusive access is
  handled as a normal one and answers OKAY.

A register access to a region never blocks the message flow of another domain: the notifier's
target reads have priority at the RAM, per-source operations take one cycle, and the register
path never holds a resource the notifier needs.

genmsi
======

A taken genmsi write (Busy clear, DM = 1) stores the hart index and EIID, sets Busy and queues a
request for the domain. The request register of the genmsi port is loaded with the lowest queued
domain when it is empty; its payload (domain, hart index, EIID) is held until
``genmsi_ready_i``. Busy clears on ``genmsi_done_i`` of the domain. One request per domain can be
outstanding, since a second write is ignored while Busy is set.

Assertions
==========

Concurrent assertions at the end of each module, under ``default disable iff (!rst_ni)``:

* AXI handshakes (``esk_aplic``, through the common AXI4 handshake checker
  ``esk_axi_handshake_chk``): on AW, W and AR (the manager) and on B and R (this slave), valid
  stays high and the payload stable until ready; B and R payloads known when valid.
* Notifier and genmsi handshakes: ``tgt_rd`` valid held and request stable until ready;
  ``genmsi_valid_o`` held and payload stable until ready; genmsi done only for a request already
  handed over; a queued request only while Busy.
* Target RAM port exclusivity (``esk_aplic_target``): at most one of sweep, notifier read and
  register access per cycle; no notifier or register grant during the sweep; the register
  request held stable until granted; the wait counter bounded by ``GuardCycles`` and a guard
  cycle always grants the register path; legal source numbers on both requests.
* Ownership consistency (``esk_aplic_src``, ``esk_aplic``): every owner below NumDomains; a source
  eligible in at most one domain; inactive sources hold no pending or enable bit; reserved SM
  values never stored; source 0 all zero; at most one register operation per cycle on one word;
  configure operations carry a legal owner and SM.
* Gateway contract: no rectified level or edge for a source in Inactive or Detached mode outside
  a mode-change cycle; a rising edge comes with a high level.
* Register path: the access request held until accepted; operation registers applied only in
  the response cycle; one response per access; msiaddrcfg never changes once locked.
* Known outputs after reset: every control output of every module, and each payload while its
  valid is high.
