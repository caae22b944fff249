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
applies the pending rules of both delivery modes to the rectified inputs from the wired-source
gateway, tells the MSI notifier which sources are eligible for a message in which domain,
answers the notifier's target reads and clears pending bits where the notifier's offer
commits (and sets them again when it reports an external message as undelivered). For direct
mode it tells the interrupt delivery controllers (IDCs) which sources are eligible in which
domain, with each source's target hart and priority, passes the IDC registers of each domain
region to the IDC unit and clears pending bits on the IDCs' claims. Its AXI slave also serves
the block's control and status page, whose accesses it passes to the page's port.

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
   msi_offer ----------> | pending rules; msi_pend regs |  | esk_aplic_target | cfg,     |
   msi_pend <----------- +------------------------------+  | target RAM, sweep| genmsi   |
                                   target reads <--------->| arbitration      |----------+
                                                           +------------------+  genmsi port

Modules
-------

====================  =========================================================================
module                function
====================  =========================================================================
``esk_aplic``         top: the modules below, the steering of status page accesses to the
                      ``csp`` port, the outputs, the interface assertions
``esk_aplic_axi``     AXI4 slave front end: one transaction at a time, beats split into 32-bit
                      register accesses, region and status page decode, DECERR and SLVERR
``esk_aplic_regs``    register access pipeline: per-source read, ownership and delegation
                      rules, WARL fields, registered operations, the ``idc`` port
``esk_aplic_decode``  the register decode of an access: register, index, range check
                      (combinational, at the accept)
``esk_aplic_srccfg``  the sourcecfg read value and write decision (combinational, in Exec)
``esk_aplic_rdval``   the read value of the registers outside the target RAM, the stored form
                      of a written target and the read form of a stored one (combinational,
                      in Exec and RamData)
``esk_aplic_src``     per-source state in flops, pending rules of both delivery modes,
                      ``msi_pend_o`` and ``idc_pend_o``, the first level of the per-source read
                      multiplexer
``esk_aplic_dom``     domaincfg IE and DM per domain (DM read-only 1 without IDC harts), the
                      root's msiaddrcfg with L, genmsi per domain with Busy, the genmsi port
``esk_aplic_target``  the target array (``esk_ram_sp``), the reset sweep, the arbitration of its
                      single port between the notifier and the register path, and the
                      direct-mode target view in flops (``idc_hart_o``, ``idc_prio_o``)
====================  =========================================================================

Parameters
==========

==================  =========================================================================
parameter           meaning
==================  =========================================================================
``Cfg``             the configuration (``esk_pkg::esk_cfg_t``). Read: ``NumSources``,
                    ``NumDomains``, ``DomainParent``, ``DomainIsMachine``, ``DomainHarts``,
                    ``NumIdcHarts``, ``IprioBits``, ``AplicBase``. Checked at elaboration
                    with ``esk_pkg::cfg_error``.
``axi_req_t``       AXI4 request and response structs of the slave (``esk_pkg::axi_req_t``,
``axi_rsp_t``       ``esk_pkg::axi_rsp_t``)
``tgt_rd_req_t``    ``esk_tgt_rd_req_t`` and ``esk_tgt_rd_rsp_t`` of ``ESK_TYPEDEF_ALL``
``tgt_rd_rsp_t``
``genmsi_req_t``    ``esk_genmsi_req_t`` of ``ESK_TYPEDEF_ALL``
``idc_req_t``       ``esk_idc_req_t`` and ``esk_idc_rsp_t`` of ``ESK_TYPEDEF_ALL`` (checked at
``idc_rsp_t``       elaboration against the configuration)
``csp_req_t``       ``esk_csp_req_t`` and ``esk_csp_rsp_t`` of ``ESK_TYPEDEF_ALL``
``csp_rsp_t``
==================  =========================================================================

Derived (local parameters): ``NumSources``, ``NumDomains``, ``SrcW = esk_pkg::src_w(Cfg)``,
``DomW = esk_pkg::dom_w(Cfg)``, ``IdcW = esk_pkg::idc_hart_w(Cfg)``, ``IprioW = IprioBits``.
``esk_aplic_target`` has ``GuardCycles`` (8), the starvation bound of the register path at the
target RAM.

Direct-mode capability, a constant of the configuration: a domain can run in direct mode when
its hart set holds one of the IDC harts 0..NumIdcHarts-1. Shipped: the root and S1 at
tensor-array (IDC harts 0..3 in each), the root and S1 at bring-up (IDC hart 0).

Sizes: tensor-array 512 sources (513 bit positions, 17 words of 32), 4 domains; bring-up 32
sources (2 words), 2 domains. The target RAM is 512 x 32 bits at tensor-array and 32 x 32 at
bring-up. The direct-mode target view is 7 flops per source at tensor-array (2 hart bits, the
"below NumIdcHarts" flag, 4 IPRIO bits) and 5 at bring-up (1, 1, 3); ``idc_pend`` is NumDomains
flops per source, as ``msi_pend``.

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
``msi_pend_any_o``      out     ``[NumDomains-1:0]``, registered: per domain, any bit of
                                ``msi_pend_o`` set (loaded with the OR of the next values);
                                the notifier's clock request takes it
``msi_offer_valid_i``   in      the notifier's offer (the commit point; registers of the
``msi_offer_src_i``     in      notifier's issue stage): valid and source number, with
                                ``msi_offer_src_onehot_i`` (``[NumSources:0]``) and
                                ``msi_offer_dom_onehot_i`` (``[NumDomains-1:0]``). The offered
                                source commits, and its pending bit clears at the end of the
                                cycle, when it is eligible in the offered domain (its
                                ``msi_pend`` flop), that domain has IE = 1 and DM = 1, and no
                                ``src_cfg_wr_valid_o`` of the source or ``dom_cfg_wr_o`` of the
                                domain comes in that cycle
``msi_sent_valid_i``    in      the notifier's registered notice: the offer of the previous
``msi_sent_src_i``      in      cycle committed; checked against this block's commit only
                                (``a_offer_commit_agrees``)
``msi_repend_valid_i``  in      an external message of source ``msi_repend_src_i`` sent by
``msi_repend_src_i``    in      domain ``msi_repend_dom_i`` was not delivered: set its pending
``msi_repend_dom_i``    in      bit again as a setipnum write of that domain would, only while
                                that domain owns the source and is in MSI delivery mode
``idc_pend_o``          out     per domain (unpacked ``[NumDomains]`` of
                                ``logic [NumSources:0]``), registered: the source is active in
                                the domain, pending, enabled, the domain has DM = 0 and the
                                target's hart index is an IDC hart of the domain (zero for a
                                domain that cannot run in direct mode)
``idc_hart_o``          out     per source (unpacked ``[NumSources:0]``), registered: the low
                                ``IdcW`` bits of the target's hart index
``idc_prio_o``          out     per source, registered: the direct-mode IPRIO (``IprioW`` bits,
                                never 0)
``idc_req_o``           out     IDC register access ``{dom, idc, word, we, wdata}``,
``idc_valid_o``         out     valid/ready; only for the five registers of an IDC hart in the
``idc_ready_i``         in      domain's hart set
``idc_rsp_i``           in      ``{rdata}``, valid exactly one cycle after the accepted request
``idc_rsp_valid_i``     in
``idc_claim_valid_i``   in      a claimi read of an IDC took source ``idc_claim_src_i`` (in the
``idc_claim_src_i``     in      cycle of its response): clears pending by the direct-mode rules
``csp_req_o``           out     control and status page access ``{we, word, wdata}``,
``csp_valid_o``         out     valid/ready, one in flight
``csp_ready_i``         in
``csp_rsp_i``           in      ``{rdata}``, valid one cycle or more after the accepted request
``csp_rsp_valid_i``     in
``pending_o``           out     per source: pending, enable and owner domain (unpacked
``enable_o``            out     ``[NumSources:0]`` of ``logic [DomW-1:0]``), for status
``owner_o``             out     units; the IDCs use ``idc_pend_o``
``init_done_o``         out     the target RAM sweep after reset has finished
``idle_o``              out     no register access is in progress
======================  ======  ==========================================================

Timing contract with the notifier: after a ``src_cfg_wr_valid_o`` pulse or a ``dom_cfg_wr_o``
pulse in cycle t, every ``msi_pend_o`` value and every target read response from cycle t + 1 on
reflects the new configuration; values in or before cycle t may reflect the old one. A sourcecfg
pulse comes in the cycle in which the new owner, SM, pending and enable are written; a target
pulse comes in the cycle after the RAM write (so that no output depends combinationally on
``tgt_rd_valid_i``).

Timing contract with the IDCs: the same pulses. After a ``src_cfg_wr_valid_o`` or
``dom_cfg_wr_o`` pulse in cycle t, ``idc_pend_o``, ``idc_hart_o`` and ``idc_prio_o`` from cycle
t + 1 on reflect the new configuration (the target view flops are written at the RAM write, one
cycle before the pulse). An enable change (setie, clrie, setienum and clrienum) changes
``idc_pend_o`` at the end of the operation's cycle without a pulse, as it changes ``msi_pend_o``.
An ``idc_claim_valid_i`` in cycle t removes an edge or detached source from ``idc_pend_o`` from
t + 1 on; a level source in direct mode stays while its rectified input is high.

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
``idc_pend``        flops, ``NumDomains`` bits per  0
                    source
direct-mode view    flops, ``IdcW`` + 1 +           hart index 0, below NumIdcHarts,
of the target       ``IprioW`` bits per source      IPRIO 1 (the view of a zero target)
                    (``esk_aplic_target``)
target              ``esk_ram_sp``, 32 bits per     cleared by the sweep
                    source (``esk_aplic_target``)
domaincfg IE, DM    flops per domain                IE 0; DM 0 where the domain can run
                                                    in direct mode, else 1 (read-only)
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
target under the field rules of the domain's DM at the time of the write, in direct mode with
bits 7:0 as written and 0 as 1 (register specification, section "target[i]"); a read returns it
in the format of the current DM (the
direct-mode format zeroes bits 17:8 and applies the IPRIO rule to bits 7:0, one mask and an
8-bit zero test in RamData).

Direct-mode view of the target. Beside the RAM, ``esk_aplic_target`` keeps per source the low
``IdcW`` bits of the hart index, a flag "hart index below NumIdcHarts" and the IPRIO under the
direct-mode rule (implemented bits, 0 as 1), written from the write data of every register-path
write of the row (target writes and the clears of delegation changes and changes to Inactive),
whatever the DM of the write. So the IDCs see exactly what a direct-mode read shows, also for a
target written in MSI mode, and need no RAM port. ``esk_aplic_src`` combines the flag and the
hart bits with a constant table "IDC hart h is in the hart set of domain d" for ``idc_pend``.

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
               bring-up) of owner, SM, pending, enable and rectified input; registered (an
               IDC access passes the stage unchanged)
Select         the source within the word (32:1) and, for setip, in_clrip and setie, the word
               filtered by "owned by the access's domain and active"; registered
Exec           the register rules: read value, sourcecfg write decision (ownership, chain,
               child index, SM, delegation change), target WARL fields, the operation for
               ``esk_aplic_src`` or the strobe for ``esk_aplic_dom``; registered
Ram            target RAM access, waits for the grant (reads, target writes, and the target
               clear of a delegation change or of a change to Inactive)
RamData        target read data registered
CfgOp          after the target clear, the sourcecfg operation
Idc            an IDC register access: ``idc_valid_o`` until ``idc_ready_i``
IdcData        the IDC's response (one cycle after acceptance), registered
Rsp            response; the operation and strobe registers are applied in this cycle
=============  ===============================================================================

A register read takes 5 cycles from the accept to the response, a target read 7 (more while the
notifier holds the RAM), a sourcecfg write with a delegation change or a change to Inactive
7, an IDC access 7 (more while the IDC holds ready low during a rescan). Because the operation is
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

sourcecfg rules as implemented (register specification, section "Interpretations"): the write is
ignored unless the source number is 1..NumSources and the access's domain is the owner or on the
chain above it. D is taken from bit 10 only if the domain has children; in a leaf domain a write
with bit 10 set is taken as the value 0 (SM Inactive, so the register is left 0 with the rules of a
change to Inactive). With D = 1, a child index that names no child is ignored; naming the child the
source is already delegated to changes nothing; otherwise the source moves to that child with SM
Inactive, pending, enable and target cleared. With D = 0 in the owner, reserved SM values 2 and 3
become Inactive; an SM change clears pending, and a change to Inactive also clears enable and
target (so that they do not reappear when the source is made active again); other SM changes keep
enable and target. With D = 0 in a domain above the owner, the domain takes the source back with
the SM written and pending, enable and target cleared. Every taken write pulses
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
that cycle (register specification, section "Interpretations", items 3, 5, 6, 16 and 20 and the
items on claims and re-pends). "set" is a setip or by-number set request from the owner domain
or a re-pend (``msi_repend`` naming the source and its current owner domain, while that domain's
DM is 1; a re-pend naming another domain, or a domain in direct mode, changes nothing), "clear"
an in_clrip or clripnum request from the owner domain or
an IDC claim (``idc_claim``), "sent" the commit of the notifier's offer for the source, "rise" and
"level" the gateway's inputs (ignored in the cycle of ``src_mode_chg_o``). "Direct mode" is the
owner domain's current DM = 0.

==================  ==========================================================================
mode                next pending
==================  ==========================================================================
Inactive            0
Detached            set, or pending and not (clear or sent)
Edge1, Edge0        rise, or set, or pending and not (clear or sent)
Level, MSI mode     level and (rise, or set, or pending and not (clear or sent))
Level, direct mode  level (set, clear and claim are ignored)
==================  ==========================================================================

A new edge or set in the cycle of a clear, a claim or a send wins (the event is newer). A sourcecfg operation
that changes the SM or owner clears pending in the same cycle, whatever the other inputs; in the
next cycle the gateway inputs are ignored, and from the cycle after the new mode's rules apply
(for a level source in direct mode the pending bit then follows the input, as item 20 requires).
Enable is set by setie and setienum, cleared by clrie and clrienum (owner domain, active source
only), and cleared by a delegation change or a change to Inactive.

``msi_pend_o[d][i]`` is registered and computed from the next state of owner, SM, pending,
enable and of domain d's IE and DM. Hence a ``rect_rise_i`` pulse in cycle F3 sets pending and
``msi_pend_o`` at the same clock edge: the notifier sees the source in F4, as the latency budget
"Wired edge to IMSIC pending through the direct channel" expects (F3: pending bit set and
eligibility register of the domain). An offer that commits in cycle t clears pending and
``msi_pend_o`` at the end of t, so the source is not eligible in t + 1. Both are one cycle by
construction; the committed tests measure them (see the test plan).

Commit of the notifier's offer. Each source evaluates the commit locally: an AND of the offer's
valid, its one-hot bit and the source's own ``msi_pend`` flop of the offered domain (a
NumDomains-wide AND-OR), with two shared terms computed once: the offered domain's IE and DM,
and no configuration pulse of the offered source (one comparator against ``src_cfg_wr_src_o``)
or of the offered domain. The offer comes from the notifier's registers, so no tree over the
sources lies on the path into the pending registers. The notifier evaluates the same condition
over the same signals and registers it; ``a_offer_commit_agrees`` and ``a_offer_commit_src``
check that its notice in the next cycle names exactly this block's commit. ``msi_pend_any_o``
is loaded with the OR of the next ``msi_pend`` values, so it equals the OR of ``msi_pend_o`` in
every cycle (``a_pend_any``), from a flop.

``idc_pend_o[d][i]`` is registered and computed from the same next state (owner, SM, pending,
enable, d's next DM) and the current direct-mode target view; so a rise in F3 makes the source
eligible for the IDC in F4, and a claim in t removes it at the end of t.

Delivery-mode switch. A domaincfg write that changes DM changes ``dom_dm_o``, ``msi_pend_o`` and
``idc_pend_o`` at the same clock edge and pulses ``dom_cfg_wr_o``: from the next cycle on the
domain's sources are eligible in the new mode only. Nothing else changes at the switch: pending
bits stay (level sources then follow the rules of the new mode: in direct mode the input from
the first cycle), enables, targets and modes stay. The notifier's commit-point rules cancel a
message not yet issued and deliver one already issued; a claim response in the cycle of the
switch is applied as a clear. The register specification's interpretation "Delivery-mode switch"
states what software sees.

AXI slave behaviour
===================

``esk_aplic_axi`` takes one transaction at a time. In Idle it offers ready to one of AW and AR,
the one an offer flop names; every ready of the slave is a decode of flops, so no path runs from
an input port of the block to an output port (architecture specification, unit-boundary
timing). The offer of the next cycle follows this cycle's valids: the channel with a waiting
address; when both wait, the one that did not win last time (reads and writes alternate); when
none waits, the offer stays. An address that first appears while the other channel is offered
is taken one cycle later than it would be by a ready decoded from the valids; an address that
waits while the previous transaction ends is taken in the first Idle cycle. W is taken only
while the write burst waits for its next beat; B and R come from registers.

* Region decode, per beat: the beat address lies in domain d's region when its bits 63:15
  equal ``(AplicBase >> 15) + d`` for some d below NumDomains (one comparator per domain), and
  in the control and status page when its bits 63:12 equal ``(AplicBase + CspOffset) >> 12``.
  Outside all of them a beat answers DECERR and has no effect, whatever the burst type.
* A status page access carries ``acc_csp_o`` = 1, the word offset in ``acc_off_o[9:0]`` and
  domain 0; ``esk_aplic`` sends it to the ``csp`` port instead of the register pipeline and
  returns the port's response (the page's registers are another unit's). The access takes the
  front end's cycles plus the page's response time.
* Inside a region, a WRAP or FIXED burst, the reserved burst encoding 3 or a size above 8 bytes
  answers SLVERR on every beat and has no effect. The beats of such a burst are all decoded at
  the start address (FIXED stays there, WRAP stays inside its wrap boundary, which never leaves a
  region).
* INCR beat n is at the start address aligned to the size plus ``n << AxSIZE``. The add is 12
  bits wide (the page offset; bits 63:12 stay the start address's, since AXI keeps a burst in
  one 4 KiB page), registered into the beat address when the burst moves on. A carry out of
  bit 11 marks the rest of the burst as having left the page: those beats answer SLVERR and have
  no effect.
* A beat covers the register in byte lanes 0..3 when its address bit 2 is 0, and the register in
  lanes 4..7 when bit 2 is 1 or the size is 8 bytes; the lower register is accessed first and its
  effects are complete before the upper one is accessed.
* A write beat writes a covered register only when its four strobes are set; any other strobe
  pattern leaves it unchanged. A read beat returns the covered registers and zero in the other
  lanes.
* Reserved offsets inside a region read zero and ignore writes with OKAY; in the IDC area
  0x4000-0x7FFF that is every word except the five registers of an IDC hart in the domain's
  hart set, which go to the ``idc`` port.
* The B response is the most severe over the beats: DECERR over SLVERR over OKAY. Every R beat
  carries its own response. AxLOCK, AxCACHE, AxPROT and AxQOS are ignored: an exclusive access is
  handled as a normal one and answers OKAY.

A register access to a region never blocks the message flow of another domain: the notifier's
target reads have priority at the RAM, per-source operations take one cycle, and the register
path never holds a resource the notifier needs.

genmsi
======

genmsi reads zero while the domain's DM is 0 (a register of MSI delivery mode). A taken genmsi
write (Busy clear, DM = 1) stores the hart index and EIID, sets Busy and queues a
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
* IDC port (``esk_aplic_regs``): valid held and payload stable until ready; the response exactly
  one cycle after acceptance and at no other time; only the five registers of an IDC hart of the
  access's domain are sent.
* Status page port (``esk_aplic``): valid held and payload stable until ready; no new access
  while one is in flight; a response only for an accepted access, at least one cycle later; at
  most one of the page and the register pipeline answers in a cycle, and at most one of the
  page, the register pipeline and the IDC port is requested (one-hot).
* Front end (``esk_aplic_axi``): a status page access names domain 0 and a word of the page; a
  beat past the start page reaches no register; at most one of AW and AR is ready, only in Idle;
  an address waiting alone on the channel that is not offered is offered in the next cycle.
* Direct mode (``esk_aplic_src``, ``esk_aplic``, ``esk_aplic_dom``, ``esk_aplic_target``): a
  source eligible for an IDC in at most one domain, never also eligible for an MSI, only while
  the domain's DM is 0, and only while pending and enabled; DM never 0 in a domain that cannot
  run in direct mode; no IPRIO 0 in the target view; claims and re-pends name existing sources
  and domains, and no re-pend names a source owned by another domain than the one that sent
  the message (``a_repend_owner``, a rule the notifier's stale flag guarantees).
* Pending rules (``esk_aplic_src``): a level source of a direct-mode domain is pending exactly
  while its rectified input was high in the cycle before; a claim of an edge or detached source
  without a new edge or set clears it; a re-pend of an edge or detached source sets it.
* Notifier commit (``esk_aplic_src``): the offer's selects one-hot; at most one commit per
  cycle; the notifier's registered notice names exactly the commit of the cycle before
  (``a_offer_commit_agrees``, ``a_offer_commit_src``); ``msi_pend_any_o`` equal to the OR of the
  eligibility registers, and a domain with eligible sources has IE and DM set.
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
