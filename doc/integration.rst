===========================
Esker-AIA integration guide
===========================

This page is for the SoC integrator: what to connect, how to configure, what the block expects
of its clocks, resets, constraints and software, and what it costs. The behaviour behind each
port is in the architecture specification and the register specification; the programming model
is that of "The RISC-V Advanced Interrupt Architecture", Version 1.0 (ratified).

.. contents::
   :local:

Files
=====

* ``rtl/esk_aia.f``: the whole design in compile order (paths relative to the repository root).
  It includes ``rtl/pkg/pkg.f`` (with ``+incdir+rtl/pkg`` for ``esk_typedef.svh`` and
  ``esk_cfg_default.svh``), the common cells and every unit.
* Top module: ``esk_aia_top``. Every other module is internal.
* ``syn/esk_aia.sdc``: the block's timing constraints (section "Timing constraints"), written for
  any configuration; ``syn/config.mk``, ``syn/synth.sh`` and ``syn/sta.tcl``: the reference
  synthesis and timing flow on ASAP7 (``make synth``).
* Technology: RAMs, clock gates and synchronizers are instantiated only through the wrappers in
  ``rtl/common`` (``esk_ram_sp``, ``esk_clk_gate``, ``esk_sync``, ``esk_rst_sync``). A port to
  another library replaces the bodies of these wrappers and nothing else.

Configuration
=============

``esk_aia_top`` has one configuration parameter ``Cfg`` of type ``esk_pkg::esk_cfg_t``. Without
an override the parameter takes ``ESK_DEFAULT_CFG`` (tensor-array unless the define names
another constant, for example ``+define+ESK_DEFAULT_CFG=esk_pkg::EskCfgBringUp``). The AXI and
CSR port structs are type parameters with the ``esk_pkg`` types as defaults; their layout is
fixed (64-bit address and data, 8-bit IDs), and the units read the ``esk_pkg`` channel structs.

Fields
------

======================  ==============================================  ============  ==========
field                   meaning                                         tensor-array  bring-up
======================  ==============================================  ============  ==========
``NumHarts``            harts served                                    32            2
``NumClusters``         hart clusters (one hart clock, one wake pair)   4             1
``HartsPerCluster``     hart h is in cluster h / HartsPerCluster        8             2
``NumGuests``           guest interrupt files per hart                  4             1
``NumIds``              identities per file                             511           63
``NumSources``          wired sources 1..NumSources                     512           32
``NumDomains``          APLIC domains, 0 the root                       4             2
``DomainHarts``         hart set of each domain                         see below     both, both
``DomainIsMachine``     level of each domain                            root only     root only
``DomainParent``        parent of each child domain                     all root      root
``NumIdcHarts``         harts 0..NumIdcHarts-1 have IDCs                4             1
``HartXlen``            XLEN of the harts' CSR accesses                 64            32
``NumBanks``            interrupt-file SRAM banks                       8             2
``BankQueueDepth``      per-bank, per-port set queue                    2             2
``WriteBufDepth``       aperture writes outstanding                     16            2
``DirectDepth``         direct channel entries (credits)                4             2
``MsiInFlight``         notifier messages in flight                     8             2
``AxiMstOutstanding``   MSI master writes outstanding (one ID each)     8             2
``ImsicMBase``          machine IMSIC region base                       0x2000_0000   0x2000_0000
``ImsicSBase``          supervisor IMSIC region base                    0x2400_0000   0x2400_0000
``HartIdxBits``         LHXW: hart-within-group bits                    3             1
``GroupBits``           HHXW: group bits                                2             0
``GroupShift``          HHXS: group field at address bit HHXS + 24      0             0
``AplicBase``           APLIC domain 0 base                             0x0C00_0000   0x0C00_0000
``IprioBits``           implemented IPRIO and ithreshold bits           4             3
``MsiAwProt``           reset AWPROT of MSI writes                      0b010         0b010
``MsiAwCache``          reset AWCACHE of MSI writes                     0b0000        0b0000
``MsiAwQos``            reset AWQOS of MSI writes                       0             0
======================  ==============================================  ============  ==========

Tensor-array hart sets: root all 32 harts, S1 harts 0-15 (the management partition), S2 harts
16-23 and S3 harts 24-31 (tenant partitions). The MSI attribute defaults are a non-secure,
unprivileged data access (AWPROT 0b010) to device, non-bufferable memory (AWCACHE 0b0000) at QoS
0; software changes them in the control and status page (``msiaxattr``) before it sends MSIs to
targets outside the block.

Legality rules
--------------

``esk_pkg::cfg_error`` states them and every unit checks them at elaboration (``$fatal`` with the
first rule broken):

* 1 <= NumHarts <= 32, NumHarts = NumClusters * HartsPerCluster, NumClusters <= 32.
* 1 <= NumGuests <= 63; NumIds + 1 a multiple of 64, NumIds <= 2047; 1 <= NumSources <= 1023.
* 1 <= NumDomains <= 4; domain 0 is machine level; every domain has at least one hart and names
  only existing harts; a child's parent has a lower index and holds all of the child's harts; a
  machine-level domain is never the child of a supervisor-level one.
* NumIdcHarts <= NumHarts; HartXlen 32 or 64; 1 <= IprioBits <= 8.
* NumBanks a power of two, at least 2, and not more than the rows of all files; BankQueueDepth,
  WriteBufDepth, DirectDepth, MsiInFlight and AxiMstOutstanding at least 1.
* 2^(HartIdxBits + GroupBits) >= NumHarts; HartIdxBits <= 15, GroupBits <= 7, GroupShift <= 31
  (the msiaddrcfgh field widths); with a group field, GroupShift + 24 is above the supervisor
  region's hart field (HartIdxBits + guest_sel_w + 12).
* ImsicMBase and ImsicSBase aligned to their region spans, and the two regions disjoint;
  AplicBase aligned to 32 KiB.

Memory map
==========

All addresses are on the two AXI subordinate ports; the IMSIC aperture and the APLIC regions may
be mapped through one interconnect, but they are two ports. An address of a port that maps to
nothing answers DECERR.

IMSIC aperture (port ``imsic_axi``)
-----------------------------------

One 4 KiB page per interrupt file; offset 0x000 of a page is seteipnum_le, 0x004 seteipnum_be,
every other offset reads zero and ignores writes (register specification, section "IMSIC
aperture").

==============  ===========================  ======================================================
configuration   region                       pages (hart h = {group g, hart-in-group j})
==============  ===========================  ======================================================
tensor-array    M 0x2000_0000 - 0x23FF_FFFF  machine file of hart h: 0x2000_0000 + g * 0x0100_0000
                                             + j * 0x1000, g = h[4:3], j = h[2:0]; hart 0 at
                                             0x2000_0000, hart 8 at 0x2100_0000, hart 31 at
                                             0x2300_7000. Holes: 0x8000 - 0xFF_FFFF of each group.
tensor-array    S 0x2400_0000 - 0x27FF_FFFF  0x2400_0000 + g * 0x0100_0000 + j * 0x8000 + k *
                                             0x1000: k = 0 the supervisor file, k = 1..4 guest
                                             file k; hart 31 guest 4 at 0x2703_C000. Holes: k =
                                             5..7 and 0x4_0000 - 0xFF_FFFF of each group.
bring-up        M 0x2000_0000 - 0x2000_1FFF  hart 0 at 0x2000_0000, hart 1 at 0x2000_1000
bring-up        S 0x2400_0000 - 0x2400_3FFF  hart 0 S 0x2400_0000, guest 1 0x2400_1000; hart 1 S
                                             0x2400_2000, guest 1 0x2400_3000
==============  ===========================  ======================================================

The root domain's msiaddrcfg values that address these files: tensor-array mmsiaddrcfg
0x0002_0000, mmsiaddrcfgh 0x0002_3000, smsiaddrcfg 0x0002_4000, smsiaddrcfgh 0x0030_0000;
bring-up 0x0002_0000, 0x0000_1000, 0x0002_4000, 0x0010_0000.

APLIC regions, IDC structures and the control and status page (port ``aplic_axi``)
----------------------------------------------------------------------------------

Domain d at ``AplicBase + d * 0x8000`` (32 KiB, register map in the register specification,
section "APLIC domain registers"). In a domain with IDC harts, the IDC of hart index h is the
32-byte structure at domain base + 0x4000 + 32 * h. The control and status page is the 4 KiB page
at ``AplicBase + 0x2_0000`` (register specification, section "Control and status page").

==============  =========================  ================================================
configuration   range                      contents
==============  =========================  ================================================
tensor-array    0x0C00_0000 - 0x0C00_7FFF  root domain (machine level, harts 0-31); IDCs of
                                           harts 0-3 at 0x0C00_4000, 0x0C00_4020,
                                           0x0C00_4040, 0x0C00_4060
tensor-array    0x0C00_8000 - 0x0C00_FFFF  S1 (harts 0-15); IDCs of harts 0-3 at 0x0C00_C000
                                           + 32 * h
tensor-array    0x0C01_0000 - 0x0C01_7FFF  S2 (harts 16-23); no IDC (MSI mode only)
tensor-array    0x0C01_8000 - 0x0C01_FFFF  S3 (harts 24-31); no IDC (MSI mode only)
tensor-array    0x0C02_0000 - 0x0C02_0FFF  control and status page
bring-up        0x0C00_0000 - 0x0C00_7FFF  root domain (harts 0-1); IDC of hart 0 at
                                           0x0C00_4000
bring-up        0x0C00_8000 - 0x0C00_FFFF  S1 (harts 0-1); IDC of hart 0 at 0x0C00_C000
bring-up        0x0C01_0000 - 0x0C01_FFFF  hole (DECERR)
bring-up        0x0C02_0000 - 0x0C02_0FFF  control and status page
both            anything else              hole (DECERR)
==============  =========================  ================================================

Ports
=====

=========================================  ============  ==========================================
port group                                 clock         notes
=========================================  ============  ==========================================
``clk_fabric_i``, ``rst_fabric_ni``        --            fabric clock (500 MHz reference) and its
                                                         reset
``clk_hart_i[c]``, ``rst_hart_ni[c]``      --            one hart clock and reset per cluster
``clk_aon_i``, ``rst_aon_ni``              --            always-on clock (100 MHz reference) and
                                                         reset
``test_en_i``                              static        scan test: holds the internal clock gates
                                                         open
``imsic_axi_req_i/rsp_o``                  fabric        AXI4 subordinate, IMSIC aperture
``aplic_axi_req_i/rsp_o``                  fabric        AXI4 subordinate, APLIC domain regions and
                                                         the control and status page
``msi_axi_req_o/rsp_i``                    fabric        AXI4 manager, MSIs to targets outside the
                                                         block
``irq_i[k]``                               async         wired source k + 1
``hart_csr_*[h]``                          hart          CSR request/response of hart h (its
                                                         cluster clock)
``hart_meip_o``, ``hart_seip_o``           hart          synchronized in the hart's cluster clock
``hart_geip_o[h]``, ``hart_sgeip_o``       hart          hgeip bits 1..NumGuests, and SGEIP
``qreqn_i``, ``qacceptn_o``, ``qdeny_o``,  async in,     AMBA Low Power Interface Q-channel of the
``qactive_o``                              always-on     block
                                           out
``wake_req_o[c]``, ``wake_ack_i[c]``       always-on     wake request/acknowledge per cluster
                                           out, async
                                           in
=========================================  ============  ==========================================

The AXI ports are 64-bit data, 64-bit address, 8-bit ID, AXI4 without exclusive-access support
(an exclusive access is a normal one and answers OKAY). The IMSIC aperture accepts one write per
fabric cycle. With BREADY held low it accepts up to WriteBufDepth + 5 writes without a B
handshake (21 at tensor-array, 7 at bring-up): WriteBufDepth in the unit's write buffer and five
more in the registers of the unit and of the port's register slice, answered writes whose B has
not been taken among them. The MSI manager port issues single-beat INCR
writes with up to AxiMstOutstanding IDs outstanding and never reads (``ar_valid`` 0,
``r_ready`` 1).

Every AXI port has an AXI4 register slice at the block's boundary (``esk_axi_slice``, common-cell
page): every AXI output of the block comes from a flop, every AXI input goes into flops through
one multiplexer and a load enable, and no path runs from a port input to a port output. The
slice adds one fabric cycle in each direction and keeps one transfer per cycle per channel.

Clocks and resets
=================

============  =========================  ===========================================================
clock         reference frequency        runs
============  =========================  ===========================================================
fabric        500 MHz (2.0 ns)           every unit's datapath and the AXI ports
hart, per     450 MHz (2.22 ns)          the hart half of the cluster's CSR crossings and the
cluster                                  synchronizers of its harts' interrupt lines
always-on     100 MHz (10 ns)            the always-on slice: input activity, Q-channel, wake pairs
============  =========================  ===========================================================

The three clocks are asynchronous to one another, and the hart clocks of different clusters to
each other. Any ratio of a hart clock to the fabric clock works (the CSR crossing's unit
testbench runs 2.0 / 2.22, 2.22 / 2.0, 2.0 / 7.0 and 7.0 / 2.0 ns). One rule: the fabric clock
must run more than twice as fast as the always-on clock. The gateway's hand-over across a
fabric clock stop needs it (architecture specification, section "Wired inputs and the gating
transition"), and so does the power status that the control and status page shows (pwrstatus):
its 8 bits cross from the always-on clock through separate synchronizers into a register that
takes a value only when it was the same in two consecutive fabric cycles, which never takes a
mixed value when the always-on value changes at most every two fabric cycles, and takes every
value that stays at least three fabric cycles (power controller unit page, section
"Crossings"). The power controller's response bound assumes a fabric clock at least as fast as
the always-on clock.

Each reset input is asserted asynchronously and may be released at any time; the block releases
it internally through an ``esk_rst_sync`` in its own domain. A cluster's hart reset also resets
the hart half of that cluster's CSR crossings. It may be asserted at any moment: accesses in
flight complete with their answers dropped, or are abandoned, and claims whose answer was not
taken are rolled back (hart CSR channel unit page). Assert the fabric reset together with every
cluster reset (the
crossing's halves are reset together: the per-cluster reset request is the AND of
``rst_fabric_ni`` and ``rst_hart_ni[c]``, released in each clock; the common-cell page gives the
rule). The fabric reset may also be asserted alone (without ``rst_aon_ni``) at any moment, in any
Q-channel state, with the fabric clock running or stopped: the power controller abandons a
quiesce handshake in progress and completes it on the Q-channel (a request in Q_REQUEST is
denied, Q_EXIT and Q_CONTINUE return to Q_RUN; power controller unit page, section "Fabric
reset during a handshake"), raises ``qactive_o`` until the fabric half has left the reset (the
fabric clock must run for the reset to end), and denies every request made until then. The
fabric reset clears every interrupt state of the block (source modes, pending bits, interrupt
files); events that the always-on slice recorded before it are discarded with that state.
After the fabric reset the file bank and the APLIC target array clear their RAMs (the
file bank one row per bank per cycle, 256 cycles at tensor-array); the AXI ports hold their
requests until then (ready low at the unit; the port's slice takes two transfers per channel
and then holds ready low).

Clock-domain crossings
======================

Every crossing goes through a common cell; nothing else crosses. Each needs the constraint
given with it, for the reason given. The block's SDC writes them for its own paths; an SoC
that flattens the block into its own timing run keeps them.

Hart CSR request, hart to fabric (per hart, ``esk_cdc_req_rsp``)
   The request toggle into the fabric synchronizer's first flop, and the held request payload
   into the fabric flops that load it: a datapath-only maximum delay of one fabric period. The
   payload is held from before the toggle flips until the response returns and is used only
   after the toggle has passed the two-flop synchronizer, so one period bounds its skew against
   the toggle.

Hart CSR response, fabric to hart (per hart, ``esk_cdc_req_rsp``)
   The response toggle into the hart synchronizer's first flop, and the held response payload
   (``hart_csr_rsp_o``) to every hart-clock flop that captures it, inside and outside the block:
   a datapath-only maximum delay of one hart period (section "Hart CSR port").

Interrupt lines, fabric to hart (``esk_sync``)
   meip, seip, the guest lines and sgeip, registered in the fabric clock, into the first flop of
   a two-flop synchronizer in the cluster's clock: a maximum delay of one hart period (a false
   path would do; the bound keeps the line latency of the architecture specification).

Hart idle, hart to fabric (``esk_sync``)
   Into the first flop: a maximum delay of one fabric period, for the same reason.

Wired inputs ``irq_i`` (``esk_sync``)
   Asynchronous inputs, each into two synchronizers (fabric and always-on): no external delay;
   the path into each first flop is bounded by one period of the receiving clock.

Gateway, fabric to always-on and back (``esk_sync``)
   The fabric's samples and active flags (static while the fabric clock is stopped) into the
   always-on clock, and the frozen two-or-more transition flags and samples (static while the
   fabric reads them) into the fabric clock: one receiving period each.

``qreqn_i`` and ``wake_ack_i`` (``esk_sync``)
   Asynchronous inputs into always-on synchronizers of the power controller.

Power controller, fabric to always-on and back (``esk_sync``)
   The fabric half's levels of the quiesce handshake (the reset flag, the deny causes), per cluster
   the clctrl write requests, the CSR channel's quiesce acknowledge and the registered line OR into
   the always-on clock; the always-on half's Q-channel state, its fabric quiesce request and per
   cluster SLEEP, ASLEEP, WAKE, the write acknowledge and the cluster quiesce request into the
   fabric clock: one receiving period each. Each comes from a flop of the sending clock with no
   logic before the synchronizer, the quiesce acknowledge included (a flop of its own in
   ``esk_csr_quiesce``, not a decode of its state bits, which could pulse while the state changes
   and show ASLEEP before the crossings are in reset).

AXI valids and request activity, into the always-on clock (``esk_sync``)
   The ``ar_valid`` and ``aw_valid`` of the two subordinate ports, straight from the block's
   ports, and per hart the CSR channel's request-active flop, for activity while the fabric
   clock is stopped: one always-on period. The SoC drives the two ports' valids glitch-free
   (from a flop, as AXI interconnects usually do): a glitch is seen as activity, which raises
   QACTIVE or denies a quiesce with cause AXI.

Reset inputs (``esk_rst_sync``)
   Asynchronous assertion: a false path from the raw input, which reaches only asynchronous reset
   pins of the synchronizer flops; the synchronized resets are timed as recovery and removal
   after reset buffering, in the layout flow.

A hold check between unrelated clocks has no meaning; the SDC makes every inter-clock hold check
a false path.

Reset-domain crossings
======================

The design-review check of every reset domain of the block: which flops each reset clears, every
signal that leaves the domain into logic of another, and how it is made safe. A signal is safe
when it reaches the other domain only through a synchronizer (``esk_sync``, ``esk_rst_sync``,
``esk_rst_req_sync``, the toggles of ``esk_cdc_req_rsp``), or when it changes only at edges of the
receiving clock (a flop of that clock, or a reset that the common cells assert and release on
those edges), or when the receiving logic is in reset at the same moment. Clock-gate enables are
listed with the domain of their flops. The CSR channel's rows are the hart CSR channel unit page,
section "Clocks, resets, quiesce and rollback"; the power controller's follow the contracts of the
architecture specification, section "Power and quiesce interfaces" (its unit page gives the
implementation).

Reset domains
-------------

=====================  ===========================================  ================================
domain                 reset                                        clears
=====================  ===========================================  ================================
fabric                 ``rst_fabric_ni``, ``esk_rst_sync`` in the   every fabric unit, the CSR
                       fabric clock: asserted at once, released on  engines, the power controller's
                       a fabric edge                                fabric half, the gateway's
                                                                    fabric slice, the AXI register
                                                                    slices, the fabric-side
                                                                    synchronizers
always-on              ``rst_aon_ni``, ``esk_rst_sync`` in the      the power controller's
                       always-on clock                              always-on half (Q-channel, wake
                                                                    pairs, cluster sleep state), the
                                                                    gateway's always-on slice, the
                                                                    always-on synchronizers
cluster c (hart)       ``rst_hart_ni[c]``, ``esk_rst_sync`` in the  the line synchronizers, the
                       cluster's hart clock                         stop synchronizer and the
                                                                    request-active flops of the
                                                                    cluster's harts
cluster c crossings,   ``rst_hart_ni[c]`` or ``rst_fabric_ni`` at   the hart halves of the cluster's
hart halves            once (``esk_rst_sync`` in the hart clock),   CSR crossings, the port enable,
                       the quiesce reset at its fabric edge;        the hart-idle flops and the
                       released only after the fabric halves        answer-taken toggles
cluster c crossings,   the fabric reset at once; the cluster's      the fabric halves of the
fabric halves          reset request through ``esk_rst_req_sync``   cluster's CSR crossings, their
                       and the quiesce reset through an             synchronizers, the sent toggles,
                       ``esk_rst_sync`` of its flop: asserted and   the crossing-up flag
                       released on fabric edges
quiesce c              the CSR channel's quiesce reset flop         both halves of cluster c's
                       (fabric), set after the cluster's ports      crossings (rows above)
                       have closed or the stop time-out
=====================  ===========================================  ================================

Signals that leave a reset domain
---------------------------------

Cluster reset ``rst_hart_ni[c]``
   * Into the fabric halves of the cluster's crossings: only through ``esk_rst_req_sync``, so the
     fabric halves' reset and every output of the fabric halves change at fabric edges. The CSR
     engines, ``cluster_idle`` and ``cluster_clk_req`` read the crossings only through these
     outputs (assertions ``a_inputs_on_edge`` of the engine and ``a_fabric_outputs_on_edge`` of
     the channel). The fabric clock must run for the fabric halves to enter the reset; until they
     have, the hart halves stay in reset.
   * What the hart halves' reset changes (request toggle, answer-taken toggle, hart-idle level,
     port enable) into the fabric: through two-flop ``esk_sync`` chains (the request toggle inside
     the crossing), from the same instant as the fabric halves' reset request, so it is seen at
     most one fabric cycle before that reset: a request that the reset fakes is abandoned in the
     engine's decode cycle, a take that it fakes fails the two-cycle confirmation.
   * Request-active flops (cleared at once) into the power controller: through its ``esk_sync``
     in the always-on clock.
   * Hart CSR port outputs and interrupt lines to the core: the core's own reset.

Fabric reset ``rst_fabric_ni``
   * Hart halves of every cluster's crossings: asserted at once with the fabric halves (the
     crossing's reset rule: both halves together), released only after the fabric halves. The
     hart CSR port outputs ``hart_csr_req_ready_o`` and ``hart_csr_rsp_valid_o`` then fall
     between two hart edges, a change that reaches the core unsynchronized. Port rule: assert the
     fabric reset together with the reset of every cluster, or only while no hart of the cluster
     has a CSR request valid or an access outstanding.
   * Interrupt lines: the fabric flops that drive them clear, and the change passes the lines'
     ``esk_sync`` in the hart clock (the line synchronizers are reset by the cluster's reset
     only). The quiesce stop level likewise (``esk_sync``, reset by the cluster's reset).
   * Response toggles of the crossings: the hart halves are held in reset until the fabric halves
     have been reset and released, so no hart half takes a cleared toggle for an answer.
   * Power controller, fabric to always-on: the fabric's handshake levels (``fresh``, busy,
     resumed, the deny and accept levels), the clctrl write requests, the cluster quiesce
     acknowledges and the interrupt lines of the wake rule, each through ``esk_sync`` in the
     always-on clock; ``fresh``, set by the fabric reset, tells the always-on half to abandon an
     engaged handshake (power controller unit page, section "Fabric reset during a handshake").
     The cluster sleep and wake state is held in the always-on domain, so the fabric reset does
     not reach it; the control and status page reaches it only through crossings (architecture
     specification, section "Power and quiesce interfaces"). A fabric reset clears the CSR
     channel's side of a cluster quiesce (its acknowledge falls); the always-on side takes no
     transition on the acknowledge while the fabric recovers and quiesces the cluster again
     (power controller unit page).
   * Gateway, fabric to always-on: the fabric slice's samples and active flags through
     ``esk_sync`` in the always-on clock (gateway unit page).
   * AXI port outputs: flops of the register slices, cleared at once. The AXI ports share the
     fabric reset with the SoC's side of each port (ARESETn is asserted asynchronously, "AMBA AXI
     and ACE Protocol Specification", section "Reset"): assert the SoC's reset of the three AXI
     interfaces with ``rst_fabric_ni``.
   * Clock-gate enables: the file bank's, the notifier's and each cluster's clock request, the
     pwrctrl light-idle flop and ``test_en_i`` are fabric-domain terms; each cluster's request is
     a flop of the ungated fabric clock (``cluster_clk_req``).

Always-on reset ``rst_aon_ni``
   * Into the fabric: the power controller's always-on levels (the Q-channel quiesce request,
     the ``fresh`` acknowledge, the power status, the wake requests, and per cluster SLEEP,
     ASLEEP, the clctrl write acknowledge and the cluster quiesce request, whose synchronizer's
     last flop is the CSR channel's ``cluster_quiesce_req``) and the gateway's always-on
     two-or-more flags and samples, each through ``esk_sync`` in the fabric clock.
   * Q-channel and wake outputs: always-on flops; the clock controller holds ``qreqn_i`` high
     through the always-on reset (section "Q-channel, cluster sleep, wake and power-down").
   * The bring-up order releases it with the fabric reset (section "Software bring-up order");
     the power controller's unit page does not describe an always-on reset without the fabric
     reset, and this check does not cover one.

Quiesce reset (cluster c)
   * Into the fabric halves: from a fabric flop through an ``esk_rst_sync`` in the fabric clock,
     so it asserts and releases on fabric edges, with the engines reading the crossings as above.
   * Into the hart halves: asserted at the fabric edge that sets it, asynchronous to the hart
     clock. It is set only after the quiesce stop has closed the cluster's ports (the port
     outputs are then low and stay low), or after the stop time-out, which the quiesce takes only
     when the ports did not close: with the hart clock stopped no hart edge sees the change; with
     it running, a core that has not taken an offered answer within ``StopTimeout`` (128) fabric
     cycles sees that answer withdrawn. Port rule: while a cluster quiesce is in progress (from
     clctrl.SLEEP = 1 until ASLEEP = 1), the core takes every answer offered at its port within
     128 fabric cycles, or stops its hart clock. The lines and the request-active flops are not
     reset by the quiesce.
   * What it changes in the hart halves (toggles, hart-idle level, port enable) into the fabric:
     through ``esk_sync``, with the fabric halves reset at the same edge.

Raw inputs
   ``irq_i``, ``qreqn_i``, ``wake_ack_i`` and the AXI AW and AR valids (QACTIVE) enter only
   through ``esk_sync`` chains of the receiving domain; the CSR request valids reach the power
   controller only as the request-active flops (hart clock), through ``esk_sync``.

Timing constraints
==================

``syn/esk_aia.sdc`` constrains ``esk_aia_top`` of any configuration (it reads the number of
clusters and harts from the ports), and each of its units laid out alone (section "Layout").
Times are in picoseconds.

* Clocks: ``clk_fabric`` 2000 ps on ``clk_fabric_i``, ``clk_hart_<c>`` 2222 ps on each bit of
  ``clk_hart_i``, ``clk_aon`` 10000 ps on ``clk_aon_i``; all in one asynchronous clock group set
  with ``-allow_paths``, so that the crossing paths stay timed and the maximum delays apply.
* Crossings: between every pair of clocks a ``set_max_delay -ignore_clock_latency`` of one
  period of the receiving clock, and a hold false path (section "Clock-domain crossings").
* Port delays: every port except the clocks carries an input or output delay of half the
  period of its domain, against its own clock: the AXI ports and ``test_en_i`` against
  ``clk_fabric``; each hart port against its cluster's clock; the Q-channel outputs and the wake
  requests against ``clk_aon``. Reason: every synchronous port of the block is registered at the
  boundary (the AXI register slices; the CSR crossings' request and response registers and the
  line synchronizers at the hart ports), so the block needs little of the cycle at its pins, and
  the SoC gets the other half for its launching or capturing flop, the last multiplexer level of
  its interconnect and a buffered route of up to about a millimetre. An SoC that needs more adds
  a register slice of its own. These are the maximum delays (setup).
* Reference flop and minimum port delays (hold), which model a real neighbour: a flop whose clock
  the top level's clock tree balances with this side's flops. Each clock's port delays are
  measured from the clock's arrival at a reference flop of the design (the clock pin of the
  first, by full name, of the edge-triggered flops of that clock; the ideal edge where the
  design has none of that clock, and before clock-tree synthesis, when every arrival is the
  ideal edge). OpenSTA keeps one reference pin per port and clock, so the half-period budgets
  are measured from it as well: that is where a balanced neighbour launches and captures. The
  minimum delays on that reference: input ``-min`` -25 ps (the neighbour's launching flop may
  see its clock 25 ps before the reference, with no clock-to-output delay or route: the skew
  of the side's own tree against the reference and its hold times are covered inside it, by
  the layout flow's hold repair) and output ``-min`` -25 ps (the neighbour's capturing flop may
  see its clock, its hold time included, up to 25 ps after the reference). Asynchronous inputs
  keep delay 0 against the ideal edge and their hold false path.
* Port environment: every input except the clocks is driven by the platform's
  ``BUFx2_ASAP7_75t_R``; every output carries 3.898 fF, the platform's own synthesis figure for
  a driven load (``ABC_LOAD_IN_FF`` of the ASAP7 platform configuration).
* Asynchronous inputs: ``irq_i``, ``qreqn_i`` and ``wake_ack_i`` have input delay 0 against
  ``clk_aon`` (they have no clock; the arrival time within the receiving period is part of the
  synchronizer latency); their paths into the fabric synchronizers are crossing paths and get
  the maximum delay above. Their hold checks are false paths: an asynchronous input may change
  at any time, so a hold check on it has no meaning.
* ``test_en_i`` is set to 0 by case analysis (functional mode: the clock gates follow their
  functional enables); the reset inputs are false paths (asynchronous assertion, release through
  the synchronizers).
* No multicycle path and no other exception.

=======
What the integrator's own SDC must add: the other half of each port budget on the SoC side; the
hold side of each port, against the clock at the block's flops (the reference flops above):
the SoC's paths into the block's inputs may change from 25 ps before that clock on, and the
SoC's flops that capture the block's outputs must see their clock, hold time included, no
later than 25 ps after it, which bounds the skew of the SoC's clock tree against the block's
flops; the hart-port response constraint of section "Hart CSR port"; and, in layout,
clock-tree latency and uncertainty (the block's SDC sets none before clock-tree synthesis).

``make synth`` checks the result: no negative setup slack at the slow corner, no path from an
input port to an output port of the block (the timing report counts them; section "Synthesized
area and timing"), and none from an input to an output of any unit: each unit's module is cut
from the block's netlist and timed alone with the same SDC, half the period at each of its ports,
as ``make pnr`` lays it out (``syn/unit_io.tcl``); a unit drives its outputs from flops or takes
its inputs into flops before logic that reaches an output.

Hart CSR port
=============

Each hart has a request channel (``hart_csr_req_i[h]``, ``hart_csr_req_valid_i[h]``,
``hart_csr_req_ready_o[h]``) and a response channel (``hart_csr_rsp_o[h]``,
``hart_csr_rsp_valid_o[h]``, ``hart_csr_rsp_ready_i[h]``) in its cluster's clock. The encoding
is ``esk_pkg::csr_req_t`` and ``csr_rsp_t`` (register specification, section "Hart CSR port").
Rules:

* Valid/ready with the AXI handshake rule: the core holds ``req_valid`` and the request stable
  until ``req_ready``; the block holds ``rsp_valid`` and the response stable until ``rsp_ready``.
* One access outstanding per hart: ``req_ready`` is low from the request handshake until the
  response handshake (and while the cluster's crossings are in reset).
* The core forwards mireg/sireg/vsireg, mtopei/stopei/vstopei, hgeip and hgeie accesses, with
  the current miselect, siselect or vsiselect value, privilege level and hstatus.VGEIN, and
  stalls the instruction until the response; an ``error`` response is turned into the exception
  the privileged specification names.

A claim (a csrrw of mtopei), fabric 2.0 ns, hart 2.22 ns, subsystem idle::

   hart cycle     H0    H1    H2    H3    H4    H5    H6    H7
   clk_hart_i    _/~\__/~\__/~\__/~\__/~\__/~\__/~\__/~\__
   req_valid_i   _/~~~~~\_________________________________
   req_ready_o   ~~~~~~~\____________________________/~~~~   (low while outstanding)
   req_i         =< A   >=================================
   rsp_valid_o   ______________________________/~~~~~\____
   rsp_ready_i   ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~  (the core always takes it here)
   rsp_o         ====================< R, stable ......  >=
                                     ^ launched in the fabric clock about 2 hart cycles before
                                       rsp_valid_o rises

   fabric side (2.0 ns): request toggle synchronized in 2 to 3 F, engine accept, decode,
   execute (3 F), response register and toggle; response toggle synchronized in 2 to 3 H.

The response reaches the port 6 to 8 hart cycles after H0 (target 8; the performance test's
``PERF claim_response`` line measures it). The next top identity is valid within 12 fabric
cycles of the answer.

Response timing constraint. ``hart_csr_rsp_o[h]`` is not launched in the hart clock: it is the
crossing's response payload register in the fabric clock, held stable by the handshake from
before ``rsp_valid_o`` rises until the response is taken. ``rsp_valid_o`` rises two hart edges
(``SyncStages``) after the response toggle is first sampled, so the payload has at least one
hart period to settle at the core's capture flops. Constraint, for the whole path from the
block's fabric-clock response register to every hart-clock flop of the core that captures
``hart_csr_rsp_o``: a datapath-only maximum delay of one hart period (2222 ps at 450 MHz), for
example ``set_max_delay -datapath_only 2222`` in a flat SoC run from the ``async_rsp_data_o``
registers of ``i_csr_channel.gen_cluster[c].gen_hart[j].i_xing.i_dst`` (hart h = c *
HartsPerCluster + j) to those flops.
The block's SDC takes the first half: an output delay of half the hart period on
``hart_csr_rsp_o`` under the one-hart-period maximum delay from ``clk_fabric``, so the block's
share is at most 1111 ps; the SoC's route from the pin to its capture flop then gets at most the
other 1111 ps. The other hart outputs (``req_ready_o``, ``rsp_valid_o``, the lines) are launched
from hart-clock flops and are ordinary synchronous outputs; the request inputs are captured by
hart-clock flops.

Q-channel, cluster sleep, wake and power-down
=============================================


The block is a Q-channel device ("AMBA Low Power Interface Specification", chapter "Q-Channel")
toward the SoC's clock controller for the fabric clock, and has one four-phase wake pair per
cluster toward the cluster's power controller. The states and rules are in the architecture
specification, section "Power states", and the power controller's unit page.

Clocks and the Q-channel:

* ``clk_aon_i`` runs whenever the block is powered; the always-on slice never stops.
* Hold ``qreqn_i`` high while ``rst_aon_ni`` is asserted and for two always-on cycles after its
  release; the block leaves reset in Q_RUN.
* Deep idle entry: lower ``qreqn_i`` only in Q_RUN with the fabric clock running (``qactive_o``
  low is the hint that the block is idle). Wait for ``qacceptn_o`` low (Q_STOPPED) or
  ``qdeny_o`` high (Q_DENIED). Only after ``qacceptn_o`` is low may the fabric clock be stopped;
  keep it running in every other state.
* Deep idle exit: on ``qactive_o`` high (or whenever the SoC wants), restart the fabric clock,
  then raise ``qreqn_i``; wait for ``qacceptn_o`` high before lowering ``qreqn_i`` again. After
  a deny, raise ``qreqn_i`` and wait for ``qdeny_o`` low. Never raise ``qreqn_i`` before one of
  the two answers.
* ``qactive_o`` is a flop output in the always-on clock; a wired edge in deep idle raises it
  within 3 always-on cycles.
* Light idle needs nothing from the integrator: the internal clock gates open by themselves;
  ``test_en_i`` holds them open during scan.

Cluster power-down (software on any hart, or the cluster's power controller through the APLIC
slave's control and status page):

#. Stop the cluster's harts from issuing CSR accesses (the block cannot stop a hart).
#. Write clctrl[c].SLEEP = 1; poll clstatus[c] until ASLEEP = 1. The block has then drained the
   cluster's CSR crossings, closed the cluster's CSR ports in the hart clock between answers (an
   answer on a port waits until the hart takes it, at most 128 fabric cycles: section
   "Reset-domain crossings"), rolled back every claim whose answer a hart did not take
   (its identity is pending again; a claim whose answer was taken is never rolled back) and
   holds both halves in reset. Keep the cluster's hart clock running until ASLEEP = 1: the ports
   close in that clock. With the hart clock stopped, ASLEEP still comes, 128 fabric cycles
   later, and the result is the same as long as the clock stays stopped until then; a hart clock
   that restarts in that window may take an answer that is then rolled back and delivered a
   second time.
#. Gate the cluster's hart clock and power the cluster down. Clamp the cluster's CSR request
   valids and response readies to 0 while it is off (isolation); while ASLEEP the block ignores
   the request valids (no QACTIVE, no deny).
#. While ASLEEP, an interrupt deliverable to a hart of the cluster raises ``wake_req_o[c]``. The cluster's power controller raises ``wake_ack_i[c]``
   when it has taken the request (at once when the cluster is powered), keeps it high until
   ``wake_req_o[c]`` is low, then lowers it. After each handshake a new request follows while
   an interrupt is still deliverable and SLEEP has not been cleared, so a cluster that went down
   again after a wake is woken again. SLEEP, ASLEEP and the wake state are in the always-on
   domain: a fabric reset keeps them.

Cluster power-up:

#. Power the cluster, run its hart clock, release ``rst_hart_ni[c]`` if it was asserted.
#. Write clctrl[c].SLEEP = 0; poll clstatus[c] until ASLEEP = 0; the CSR ports of the cluster
   then take accesses again. ASLEEP falls only once the cluster's hart clock runs: a cluster
   whose SLEEP is cleared while it is still down stays ASLEEP, and its next deliverable
   interrupt raises its wake request.

Device tree
===========

A node set for tensor-array in MSI mode, following the Linux ``riscv,imsics`` and
``riscv,aplic`` bindings. ``cpuN_intc`` are the harts' local interrupt controllers, listed in
hart-index order (the order of ``interrupts-extended`` is the IMSIC hart index); ``vendor,soc``
stands for the SoC's own compatible prefix, which the bindings require before the generic one.
The delegation ranges are an example policy of the management hypervisor (each child its own
sources), not a property of the block.

::

   imsic_m: interrupt-controller@20000000 {
       compatible = "vendor,soc-imsics", "riscv,imsics";
       interrupts-extended =
           <&cpu0_intc 11>, <&cpu1_intc 11>, <&cpu2_intc 11>, <&cpu3_intc 11>,
           <&cpu4_intc 11>, <&cpu5_intc 11>, <&cpu6_intc 11>, <&cpu7_intc 11>,
           <&cpu8_intc 11>, <&cpu9_intc 11>, <&cpu10_intc 11>, <&cpu11_intc 11>,
           <&cpu12_intc 11>, <&cpu13_intc 11>, <&cpu14_intc 11>, <&cpu15_intc 11>,
           <&cpu16_intc 11>, <&cpu17_intc 11>, <&cpu18_intc 11>, <&cpu19_intc 11>,
           <&cpu20_intc 11>, <&cpu21_intc 11>, <&cpu22_intc 11>, <&cpu23_intc 11>,
           <&cpu24_intc 11>, <&cpu25_intc 11>, <&cpu26_intc 11>, <&cpu27_intc 11>,
           <&cpu28_intc 11>, <&cpu29_intc 11>, <&cpu30_intc 11>, <&cpu31_intc 11>;
       reg = <0x0 0x20000000 0x0 0x8000>, <0x0 0x21000000 0x0 0x8000>,
             <0x0 0x22000000 0x0 0x8000>, <0x0 0x23000000 0x0 0x8000>;
       interrupt-controller;
       #interrupt-cells = <0>;
       msi-controller;
       #msi-cells = <0>;
       riscv,num-ids = <511>;
       riscv,hart-index-bits = <3>;
       riscv,group-index-bits = <2>;
       riscv,group-index-shift = <24>;
   };

   imsic_s: interrupt-controller@24000000 {
       compatible = "vendor,soc-imsics", "riscv,imsics";
       interrupts-extended =
           <&cpu0_intc 9>, <&cpu1_intc 9>, <&cpu2_intc 9>, <&cpu3_intc 9>,
           <&cpu4_intc 9>, <&cpu5_intc 9>, <&cpu6_intc 9>, <&cpu7_intc 9>,
           <&cpu8_intc 9>, <&cpu9_intc 9>, <&cpu10_intc 9>, <&cpu11_intc 9>,
           <&cpu12_intc 9>, <&cpu13_intc 9>, <&cpu14_intc 9>, <&cpu15_intc 9>,
           <&cpu16_intc 9>, <&cpu17_intc 9>, <&cpu18_intc 9>, <&cpu19_intc 9>,
           <&cpu20_intc 9>, <&cpu21_intc 9>, <&cpu22_intc 9>, <&cpu23_intc 9>,
           <&cpu24_intc 9>, <&cpu25_intc 9>, <&cpu26_intc 9>, <&cpu27_intc 9>,
           <&cpu28_intc 9>, <&cpu29_intc 9>, <&cpu30_intc 9>, <&cpu31_intc 9>;
       reg = <0x0 0x24000000 0x0 0x40000>, <0x0 0x25000000 0x0 0x40000>,
             <0x0 0x26000000 0x0 0x40000>, <0x0 0x27000000 0x0 0x40000>;
       interrupt-controller;
       #interrupt-cells = <0>;
       msi-controller;
       #msi-cells = <0>;
       riscv,num-ids = <511>;
       riscv,num-guest-ids = <511>;
       riscv,guest-index-bits = <3>;
       riscv,hart-index-bits = <3>;
       riscv,group-index-bits = <2>;
       riscv,group-index-shift = <24>;
   };

   aplic_m: interrupt-controller@c000000 {
       compatible = "vendor,soc-aplic", "riscv,aplic";
       reg = <0x0 0x0c000000 0x0 0x8000>;
       interrupt-controller;
       #interrupt-cells = <2>;
       msi-parent = <&imsic_m>;
       riscv,num-sources = <512>;
       riscv,children = <&aplic_s1>, <&aplic_s2>, <&aplic_s3>;
       riscv,delegation = <&aplic_s1 1 256>, <&aplic_s2 257 384>, <&aplic_s3 385 512>;
   };

   aplic_s1: interrupt-controller@c008000 {
       compatible = "vendor,soc-aplic", "riscv,aplic";
       reg = <0x0 0x0c008000 0x0 0x8000>;
       interrupt-controller;
       #interrupt-cells = <2>;
       msi-parent = <&imsic_s>;
       riscv,num-sources = <512>;
   };

   aplic_s2: interrupt-controller@c010000 {
       compatible = "vendor,soc-aplic", "riscv,aplic";
       reg = <0x0 0x0c010000 0x0 0x8000>;
       interrupt-controller;
       #interrupt-cells = <2>;
       msi-parent = <&imsic_s>;
       riscv,num-sources = <512>;
   };

   aplic_s3: interrupt-controller@c018000 {
       compatible = "vendor,soc-aplic", "riscv,aplic";
       reg = <0x0 0x0c018000 0x0 0x8000>;
       interrupt-controller;
       #interrupt-cells = <2>;
       msi-parent = <&imsic_s>;
       riscv,num-sources = <512>;
   };

Notes:

* A device wired to source k names ``interrupts-extended = <&aplic_sN k IRQ_TYPE>`` of the
  domain that owns it; an S2 or S3 operating system sees only its own APLIC node and the
  supervisor IMSIC, and the hypervisor gives each partition only its harts.
* Direct mode (the IDCs of harts 0-3 in the root and S1): such a domain's node has
  ``interrupts-extended = <&cpu0_intc 11>, ... <&cpu3_intc 11>`` (9 for S1) instead of
  ``msi-parent``. S2 and S3 have no IDC hart and run in MSI mode only. The IDC lines reach a
  hart only through its interrupt file: the hart's meip follows the root's IDCs while its
  machine file's eidelivery is 0x40000000, and its seip follows S1's IDCs while its supervisor
  file's eidelivery is 0x40000000 (register specification, sections "Indirect registers" and
  "Interrupt outputs"). eidelivery resets to 0 in every file, so a direct-mode domain whose
  harts' files were not handed over never interrupts them; nothing in the device tree or in
  the APLIC's registers does it. See section "Direct-mode hand-off" below.
* The control and status page (0x0C02_0000, 4 KiB) is implementation-defined: no generic binding
  describes it; a vendor node with ``reg = <0x0 0x0c020000 0x0 0x1000>`` gives it to the
  platform firmware.
* The MSI manager port and the block's own APLIC share the IMSIC address layout, so a device
  that writes MSIs over the SoC fabric uses ``msi-parent = <&imsic_s>`` as well.

Direct-mode hand-off
====================

A domain in direct mode (DM = 0) signals its harts through its IDCs, and each IDC hart's line
passes through the hart's interrupt file: eidelivery (indirect select 0x70) of the machine file
selects between the file (1) and the root's direct-mode IDCs (0x40000000) for meip, that of the
supervisor file between the file and S1's IDCs for seip. The value 0x40000000 exists only in the
M and S files of harts 0..NumIdcHarts-1; elsewhere a write of it stores 0. Its reset value is 0
(interrupt delivery off): the ratified "The RISC-V Advanced Interrupt Architecture", chapter
"Incoming MSI Controller (IMSIC)", makes 0x40000000 an optional value of eidelivery and, as this
project reads it, gives no rule that an interrupt file start in it, so this block keeps the
reset value of every other file (register specification, section "Interpretations", the item on
eidelivery after reset). The hand-off is therefore a software step, once per IDC hart after each
reset of the block (the files keep their state while a hart sleeps or is powered off), and a
CSR access of that hart:

* The value is ``ESK_EIDELIVERY_APLIC`` in ``sw/include/esk_aia_regs.h``; the driver's
  ``esk_imsic_direct_handoff(d, dom, hart)`` writes it into the M file (machine-level domain) or
  S file (supervisor-level domain) of the hart and reads it back, and ``esk_aplic_direct_init``
  does the hand-off of every hart in its IDC mask before it sets IE (the top-level test
  ``direct_driver`` runs that sequence on the RTL).
* When Linux's APLIC driver runs a domain in direct mode (the ``riscv,aplic`` node with
  ``interrupts-extended`` to the harts, no ``msi-parent``), Linux programs domaincfg, the
  sources and the IDCs itself, but it does not write eidelivery: no direct-mode APLIC driver
  knows of this routing through the interrupt file. The M-mode firmware does it, in its per-hart
  interrupt-controller initialization on every IDC hart (for OpenSBI, the platform's irqchip
  initialization that runs on each hart as it boots, before the hart enters the supervisor):
  through siselect = 0x70 and sireg = 0x40000000 for S1 (M-mode may access the supervisor
  file's registers), through miselect and mireg for a root domain that M-mode runs in direct
  mode. A hart that boots later (hotplug) gets the hand-off in the same step on its own boot.
  This is a reading of the bindings and of how the firmware is structured; no firmware or
  operating system has been run on the block.
* A supervisor file handed over is no longer an MSI target of that hart's seip: an operating
  system that runs S1 in direct mode uses no supervisor IMSIC on the IDC harts, and a
  device-tree ``riscv,imsics`` node for the supervisor files must not list them.

Software bring-up order
=======================

``sw/`` holds a C register header (``sw/include/esk_aia_regs.h``) and a small bare-metal driver
(``sw/esk_aia_drv.h``, ``sw/esk_aia_drv.c``) with caller-supplied MMIO and CSR accessors;
``sw/README.md`` gives its bring-up order in MSI mode, which the top-level test ``driver`` runs
on the RTL; the test ``direct_driver`` runs its direct-mode functions (with the hand-off of
section "Direct-mode hand-off"), its hwcfg read and its cluster sleep and wake.

#. Clocks and resets: start the fabric, always-on and hart clocks; release ``rst_aon_ni``,
   ``rst_fabric_ni`` and each ``rst_hart_ni[c]``. The file bank and the APLIC target array clear
   their RAMs after the fabric reset; AXI accesses during that time wait (ready low).
#. Discover: read ``blkid`` and ``hwcfg0`` to ``hwcfg2`` in the control and status page (number
   of harts, guests, domains, IDC harts, clusters, identities, sources, IPRIO bits, XLEN).
#. Machine files, on each hart in M-mode: through miselect/mireg set eithreshold (0x72) and the
   eie bits of the identities in use (0xC0 + k), then eidelivery (0x70) = 1; read mtopei to
   check that nothing is pending.
#. Root domain: write mmsiaddrcfg, mmsiaddrcfgh, smsiaddrcfg and smsiaddrcfgh with the values of
   section "Memory map" (they make the APLIC address the block's own files); set L in
   mmsiaddrcfgh to lock them if the supervisors must not see a change. Write domaincfg with
   DM = 1 (MSI mode), IE still 0.
#. Delegation: for each source a child domain owns, write the root's sourcecfg[k] with D = 1 and
   the child index (children in increasing domain index: S1 = 0, S2 = 1, S3 = 2). For sources the
   root keeps, write sourcecfg (SM), target (hart index, EIID) and setienum, then domaincfg.IE = 1.
#. MSI attributes: if any target is outside the block (the MSI manager port), write ``msiaxattr``
   (AWPROT, AWCACHE, AWQOS) and ``msitimeout`` before the first such MSI.
#. Supervisor files, in each operating system: siselect/sireg as in step 3 for the S file; the
   hypervisor sets up guest files through vsiselect/vsireg with hstatus.VGEIN, and hgeie.
#. Child domains, in each operating system: sourcecfg (SM), target (hart index, guest index,
   EIID), setienum, then domaincfg with DM = 1 and IE = 1.
#. Interrupt handling: on meip or seip, claim with a csrrw of mtopei or stopei (the returned
   identity is in bits 26:16; 0 means none), handle, and repeat until the claim returns 0. For
   a level source in MSI mode, re-pend it with setipnum after servicing the device if its line
   is still high (register specification, "Interpretations").
#. Before a cluster powers down: the sequence of section "Q-channel, cluster sleep, wake and
   power-down".

Synthesized area and timing
===========================

``make synth`` (OpenROAD flow scripts synthesis on ASAP7, then OpenSTA at the slow corner before
placement: ideal clocks, no wire delay, the port delays and crossings of ``syn/esk_aia.sdc``).
The units stay separate modules in the netlist, so every cell is counted in its unit; areas in
square micrometres, the SRAM macros included.

Totals (``make synth CONFIG=tensor`` and ``make synth CONFIG=bringup`` of the design at commit
a9deda8; cell, flop and macro counts of the netlist, flops without the macros):

=============  ==========  =======  ======  =========================  ============================
configuration  area (um2)  cells    flops   SRAM macros                worst setup slack, fabric /
                                                                       hart / always-on (ps)
=============  ==========  =======  ======  =========================  ============================
tensor-array   64,297.2    416,337  58,461  26: 24 x 128x64 (file      +161.6 / +756.1 / +4811.5
                                            bank), 2 x 256x32 (APLIC
                                            target array)
bring-up       8,592.8     60,002   11,207  none                       +687.2 / +801.6 / +4826.5
=============  ==========  =======  ======  =========================  ============================

Both configurations: no failing endpoint at any clock, and no path from an input port to an
output port of the block. Each configuration fails the unit check of ``make synth`` on three
paths from a unit input to a unit output (the README's known issues): the CSR channel's
``claim_ready_i`` to ``claim_req_o`` and ``claim_req_valid_o`` (-885.0 and -518.1 ps at
tensor-array, -286.2 and -148.0 ps at bring-up) and the IDC's register ready (``req_i`` to
``req_ready_o``, -313.1 ps at tensor-array; ``src_cfg_wr_valid_i`` to ``req_ready_o``,
-214.1 ps at bring-up). The worst fabric path of the block at tensor-array ends at the file
bank's claim holding register (+161.6 ps); at bring-up it is an AXI register slice's W input
(+687.2 ps). A light-idle clock gate's enable is checked against the platform's integrated
clock-gate cell (``ICGx2_ASAP7_75t_R``, which ``esk_clk_gate`` is with the flow's define
``ESK_ASAP7_MACROS``); the file bank's and the notifier's requests are built from registered
terms (unit pages, section "Clock request"), the clusters' are the CSR channel's requests.

Per unit (top-level instance):

========================  ========  =======  =======  ========  =======  =======  =======
instance                  T area    T cells  T flops  T macros  B area   B cells  B flops
========================  ========  =======  =======  ========  =======  =======  =======
``i_imsic_axi_slice``     489.3     3,404    729      0         489.9    3,403    729
``i_aplic_axi_slice``     489.3     3,404    729      0         489.9    3,403    729
``i_msi_axi_slice``       265.0     1,870    379      0         265.0    1,870    379
``i_msi_ingress``         1,313.5   8,997    1,652    0         503.1    3,488    609
``i_file_bank``           13,039.9  36,999   4,490    24        1,868.5  13,513   2,147
``i_top_identity``        9,974.4   82,427   8,303    0         134.6    958      180
``i_csr_channel``         8,684.8   62,827   8,962    0         411.2    2,685    585
``i_gateway``             5,640.2   32,174   9,750    0         370.0    2,175    630
``i_aplic``               10,641.8  74,826   11,739   2         1,831.4  12,810   2,398
``i_idc``                 5,258.8   46,842   2,739    0         468.3    3,534    485
``i_msi_notifier``        6,378.7   47,521   6,098    0         933.0    6,510    1,203
``i_delivery_router``     186.4     1,200    278      0         162.3    1,035    235
``i_axi_master``          1,579.4   11,665   2,068    0         392.3    2,867    520
``i_power``               166.8     926      306      0         84.7     498      147
``i_csp``                 185.4     1,226    235      0         185.9    1,232    227
top level, synchronizers  3.5       29       4        0         2.7      21       4
========================  ========  =======  =======  ========  =======  =======  =======

T: tensor-array, B: bring-up; areas in square micrometres. The instances are the three AXI
port register slices, then the units in build order (architecture specification, section
"Units"); the last row holds the top level's own cells and its two reset synchronizers.

How to read the figures: they are before placement (no wire delay, ideal clocks), and every unit
is optimized on its own, so an input that the top level ties off is not propagated into the unit
(a unit's input that is constant at the top is not simplified inside the unit). The file bank's
area is dominated by its 24 SRAM macros; the top-identity engine and the CSR channel scale with
the 192 files and 32 harts of tensor-array.

Layout
======

``make pnr`` (not in CI; hours) runs the OpenROAD flow scripts' floorplan, placement, clock-tree
synthesis, global and detailed routing and final report on ASAP7 for the bring-up
configuration, with ``syn/config.mk`` and ``syn/esk_aia.sdc``. The whole bring-up block (60,002
cells after synthesis) is past the 40,000 cells whose detailed route fits a 24 GB machine, so it
is laid out unit by unit: ``syn/pnr.sh`` runs the flow's synthesis of the whole block (the one of
``make synth CONFIG=bringup``), cuts each unit's module out of that netlist and lays it out
alone, one unit at a time. The units stay separate modules in the block's netlist and each is
optimized on its own there, so a unit's cells are those of the whole block and no wrapper is
needed. The units are the instances of the top level; the three AXI register slices are one
unit, laid out once (``i_imsic_axi_slice``; the APLIC port's slice is the same module with the
same parameters, the MSI master's has no read channels). The top level's own cells (two reset
synchronizers and four gates) are not laid out.

Settings (``syn/config.mk``, ``syn/pnr.sh``): 35% core utilization, placement density 0.50, four
threads (``PNR_CORES``), hold repair to a 10 ps margin (``HOLD_SLACK_MARGIN``: the detailed
route's extracted parasitics, which no later step repairs, cost repaired port paths up to about
2 ps), every other setting the flow's default for ASAP7. Timing at the slow
corner (WC: SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C), each with the SRAM
macros' Liberty files added; setup and hold are read at both. The platform's fakeram macro
models have one typical operating point only (0.70 V, 25 C) and delay tables that do not depend
on slew or load, so a macro's timing is the same at both corners; the bring-up configuration has
no macro.

Unit constraints. A unit takes the block's SDC with its own clock ports: ``clk_i`` (or
``clk_fabric_i``) is ``clk_fabric``, ``clk_aon_i`` is ``clk_aon``, each bit of ``clk_hart_i`` is
its cluster's hart clock, and the CSR channel's gated cluster clocks ``clk_cluster_i`` are clocks
of the fabric period in the fabric clock's group (they come from the fabric clock through the
power controller's gates). Every port carries the block's budget, half the period of its domain:

* always-on ports: at the gateway its always-on slice's ports (``aon_*``, ``rst_aon_ni``); at
  the power controller the Q-channel outputs, the wake requests, its ports to the gateway's
  always-on slice and ``rst_aon_ni``;
* asynchronous inputs (delay 0 against ``clk_aon``, hold false path): ``irq_i`` at the gateway;
  ``qreqn_i``, ``wake_ack_i`` and the harts' raw request valids at the power controller;
* hart ports: the CSR channel's hart ports against their cluster's clock, as at the top level;
* raw reset inputs (false paths): the CSR channel's ``rst_fabric_ni`` and ``rst_hart_ni``;
* no delay: the power controller's gated clock outputs, which are clocks;
* every other port against ``clk_fabric``, the synchronized reset inputs (``rst_ni`` and the
  power controller's and the gateway's reset inputs) included: they come from a reset
  synchronizer flop of the top level and are timed as recovery and removal.

The half-period budget at a unit's ports stands for the neighbouring unit's flop and logic and
the route between the two; the layout does not see that route. Hold is checked and repaired at
every unit port against the minimum delays (section "Timing constraints"): each unit pads its
input paths for its own tree's skew against its reference flop and holds its outputs until
25 ps after that flop's clock. Together the two sides of a unit boundary then meet hold as
long as the top level's clock tree puts their reference flops' clocks within 50 ps of each
other at either corner: the integrator's clock tree must balance the units to that skew.
A path from a unit's input to its output through logic only (a ready that depends
on the request, a clock request built from an input) gets no share of the cycle under this
split, however short it is; in the whole block such a path runs between two other units' flops
within one cycle, and ``make synth`` times it there.

``syn/pnr_report.tcl`` runs after the flow's final report (with the extracted parasitics) and
writes the number of nets to route and of routed nets, per corner and clock the worst setup
and hold slack, recovery and removal included, and per corner the worst hold slack of the paths
from the input ports and of those to the output ports. ``syn/pnr_check.sh`` reads it with the
detailed router's last violation count and the run's time log, prints per unit routed nets, DRC
violations, worst setup and hold slack per clock and the worst port hold slack at WC and BC, run
time and peak memory, and
fails on a missing report, section or figure, an unrouted net, a DRC violation or a negative
slack.

Gate level. ``make gate`` (not in CI; a few minutes) simulates the bring-up configuration's
synthesized netlist (``1_2_yosys.v`` of the flow's synthesis) with the platform's ASAP7 cell
models in Icarus, under the directed, self-checking bench ``dv/gate/tb_gate_top.sv`` (its
expected values are typed from the register specification; the class-based environment probes
internal signals of the RTL, which the netlist does not have):

* ``xreset``: every flop, latch and input starts as X; the resets assert while the port payloads
  and valids are still X; the inputs go idle before release (the payloads stay X); 400 fabric
  cycles of idle follow;
* ``smoke``: MSIs to hart 0's machine file (little-endian), hart 1's supervisor file
  (big-endian) and hart 0's guest file 1, each with its line, topei and claim at the hart port,
  hgeie, hgeip and sgeip; a wired edge of source 1 through the root domain in MSI delivery mode,
  set up over the APLIC port, to hart 0's machine file and its claim; a Q-channel quiesce,
  accepted and left; an MSI after it.

Both fail on any X at a control output (the AXI valids and readies, the hart ports' readies,
valids and lines, QACCEPTn, QDENY, QACTIVE, the wake requests), checked at every falling edge of
the fabric and the hart clock from the release of the resets on.

Known limits
============

* The whole block is timed only before placement (``make synth``: no wire delay, ideal clocks,
  no recovery or removal checks); the SRAM macro libraries of the platform exist only at the
  typical corner. ``make pnr`` lays out the bring-up configuration unit by unit (section
  "Layout"): it does not see the routes between units, it checks hold at their boundaries
  only against the stated 25 ps skew either way of each unit's reference flop (the top level's
  clock tree is not built), and a unit's paths from an input through logic only to an output
  get no share of the cycle under its half-period port budget.
* The clock-gate enables are checked against the gates' latches before placement only; the
  file bank's and the notifier's are built from registered terms, the clusters' are the CSR
  channel's combinational requests (section "Synthesized area and timing").
* A claim answer that the hart took within about four fabric cycles before an asynchronous reset
  of its cluster (``rst_hart_ni``) is rolled back: the identity is delivered again (never lost).
  The quiesce of a sleeping cluster closes its hart ports first and has no such window.
* Interrupt state is not protected by ECC (planned for the next release, with SECDED on the
  file and domain RAMs).
* The README's known-issues list has every failing test, missed target and feature not yet
  built, each with its reason.
