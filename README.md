# Esker-AIA

Esker-AIA is a RISC-V Advanced Interrupt Architecture subsystem in SystemVerilog for up to 32
harts: a four-domain APLIC for 512 wired sources, per-hart IMSIC interrupt files (machine,
supervisor and guest files) held in the subsystem so that they keep state while a hart is
clock-gated or powered off, an AXI4 MSI aperture, an AXI4 master for MSIs to external targets,
and a direct internal message channel from the APLIC to the interrupt files.

```
  AXI4 slave: IMSIC aperture     AXI4 slave: APLIC regions          interrupt wires
            |                               |                              |
    +---------------+               +---------------+  pending     +----------------+
    |  MSI ingress  |               | APLIC domains |<-------------| wired-source   |
    +---------------+               +---------------+              | gateway        |
            |                               |                      +----------------+
            |                       +---------------+
            |                       | MSI notifier  |
            |                       +---------------+
            |    direct channel             |
            |<----------------------+-----------------+  AXI4 master: external MSIs
            |                       | delivery router |------------------------------->
            v                       +-----------------+
    +-----------------+    +---------------------+
    | interrupt file  |--->| top-identity engine |---> meip, seip, guest lines per hart
    | bank            |    +---------------------+
    +-----------------+
            ^
    +-----------------+
    | hart CSR        |<---> CSR request/response per hart (hart clock)
    | channel         |
    +-----------------+

  direct-mode delivery controllers (IDCs),      power and quiesce controller:
  beside the APLIC domains, lines to the        Q-channel, clock gates, wake request/acknowledge
  top-identity engine (eidelivery 0x40000000)   per cluster; control and status page
  An AXI4 register slice sits at each of the three AXI ports.
```

## Features

What is built and runs at the top level, each part checked by the tests that `make test` runs:

- IMSIC aperture (`msi_ingress`): AXI4 64-bit subordinate, 8-bit IDs, a 16-entry write buffer
  (WriteBufDepth), seteipnum_le and seteipnum_be, INCR bursts beat by beat, WRAP and FIXED bursts
  answered SLVERR, holes answered DECERR; the B response leaves only after the file update has
  committed, in AXI order per ID; one write accepted per fabric cycle; a set queue per bank
  (BankQueueDepth), so that writes to free banks pass a busy one.
- Interrupt files (`file_bank`): eip and eie of the machine, supervisor and guest files of every
  hart in single-port 64-bit RAM rows behind the RAM wrapper, eight banks at tensor-array (the
  bank the XOR of every field of the row key, hart bits included; the rows of a bank packed so
  that every RAM word is addressed, three 128 x 64 RAMs per bank at tensor-array, an address's
  eip and eie rows always in different RAMs), a three-stage
  read-modify-write pipeline per bank with forwarding and a write-back register that combines
  successive updates of one row (one update per cycle on one row); a claim is one atomic
  read-and-clear operation of the bank, ordered against every set of its row and answered at its
  capture, of the file's top identity of the cycle before the capture; one round-robin CSR row
  port per bank and a claim port whose round robin sees only claims whose bank is ready, so
  no hart's traffic blocks another's claims; rescan reads of one bank do not hold up another's
  (a registered rescan ready with a skid register); starvation guards for CSR operations and
  sets; a
  direct channel port with credits; a post-reset clear of the RAMs; a clock request for light
  idle.
- Top identities (`top_identity`): per-file row summaries and a cached top identity updated on
  every row event, a rescan that reads one marked row, eidelivery (0, 1, and 0x40000000 on the M
  and S files of IDC harts, which hands meip/seip to the APLIC's direct-mode domain) and
  eithreshold; meip, seip and the guest lines (hgeip), which stay asserted across a rescan while
  a deliverable identity remains.
- Hart CSR port (`csr_channel`): per hart an asynchronous request/response crossing, the indirect
  registers behind miselect/siselect/vsiselect (eidelivery, eithreshold, eip, eie at XLEN 32 and
  64), mtopei/stopei/vstopei reads and claims, hgeip and hgeie, the error answer for every
  illegal or unimplemented select; meip, seip, the guest vector and SGEIP through synchronizers
  in the hart's clock; per-cluster quiesce (drain, closing of the hart ports between answers,
  rollback of exactly the claims whose answer the hart did not take, reset of both halves of the
  crossings) for cluster power-down; a cluster reset reaches the fabric halves only as a reset
  asserted and released on fabric clock edges (`esk_rst_req_sync`), the cluster clock request
  and idle are fabric flops, and a per-hart request-active flop tells the power controller of
  requests at open ports only.
- Wired sources (`gateway`): every source through two-flop synchronizers, the AIA source modes
  (inactive, detached, Edge1, Edge0, Level1, Level0) from the gateway's own register of each
  source's mode, rectified inputs and edges, and the always-on slice with a two-or-more
  transition flag per source and the hand-over protocol across a fabric-clock stop, driven by
  the power controller.
- APLIC (`aplic`): a root machine domain and the supervisor child domains of the configuration's
  domain tree, each with its AXI4 region; domaincfg, sourcecfg with delegation, the target array
  in RAM, setip/setipnum/in_clrip/clripnum/setie/setienum/clrie/clrienum, setipnum_le/_be,
  mmsiaddrcfg/h and smsiaddrcfg/h with the lock, genmsi; MSI and direct delivery modes (DM
  writable in the domains that hold an IDC hart), the direct-mode pending and target rules, the
  ratified register rules; the decode of the control and status page.
- Interrupt delivery controllers (`idc`): one IDC per IDC hart (harts 0..3 at tensor-array) in
  each direct-mode domain, with idelivery, iforce, ithreshold, topi and claimi; a cached top per
  IDC and a pipelined word-by-word rescan per IDC, no single-cycle search over the sources; a
  topi or claimi read waits at most NumWords + 4 fabric cycles (13 at tensor-array), with the
  register ready from flops; the line falls 3 cycles after the last eligible source leaves.
- MSI notifier (`msi_notifier`): a per-domain round-robin scan over a 64-bit word summary,
  address formation, a route check that refuses (masks) a bad configuration instead of misrouting
  it (hart or guest indices that do not fit the address formula, aperture addresses that name no
  reachable file or another file than the target's hart and guest), MsiInFlight tags for the
  pipeline and internal messages and separate external entries for external ones, the commit
  point and cancel rules of the architecture specification, the commit through a registered
  offer (each APLIC source clears its own pending bit from the offer and its own flops, so no
  tree over the sources closes the commit loop); one genmsi register per domain;
  error and timeout records; re-pend and hold, in the sending domain only, of a source whose
  external write failed or timed out while its owner and configuration stayed unchanged (a stale
  flag per external entry); deferred sources released one per freed entry, round robin; a clock
  request.
- Delivery router and AXI MSI master (`delivery_router`, `axi_master`): internal messages over the
  credited direct channel into the file bank, external ones as AXI4 writes from 8 write slots
  (AxiMstOutstanding) with two AXI IDs each, AWPROT, AWCACHE and AWQOS from the control and
  status page; a B time-out retires the write and keeps its ID out of use until its late B, so
  external delivery recovers from targets that never answer; the master is idle (for a
  Q-channel accept) only with no write outstanding on the manager port, retired ones included.
- AXI4 register slices (`esk_axi_slice` in `rtl/common`) at the boundary of the three AXI ports:
  every AXI output from a flop, no path from a port input to a port output, one transfer per
  cycle per channel; a hold input and a request-pending flag at the two subordinate ports for
  the power controller.
- Unit boundaries: every unit but two (listed in the known issues) drives its outputs from flops
  or takes its inputs into flops before any logic that reaches an output, so each unit can be
  laid out alone with half of each clock period at its ports (`make synth` checks it).
- Power and quiesce controller (`power`): the Q-channel device state machine in the always-on
  clock, QACTIVE from a flop within 3 always-on cycles of a wired edge in deep idle, a race-free
  quiesce handshake with the fabric (ports held, every unit idle, deny causes recorded) that
  completes across a fabric reset alone at any point, light idle (clock gates of the file bank,
  the notifier and each cluster's engines on their clock requests, enables from fabric flops,
  the ASAP7 integrated clock-gate cell in the layout flow), deep idle (Q_STOPPED), cluster sleep
  with the four-phase wake pair per cluster: the sleep and wake state in the always-on domain
  (kept across a fabric reset), a new wake after each acknowledge while an interrupt is
  deliverable, also through the release phase with the hart clock stopped; a Q-channel accept
  only with every cluster handshake at rest; a sleeping cluster's port activity masked.
- Control and status page (`csp`, at AplicBase + 0x2_0000): identification and configuration,
  power status and light-idle enable, the MSI master's error record and timeout, the MSI write
  attributes, the route-refusal record, cluster sleep control and status.
- Software (`sw/`): a C register header and a bare-metal driver (APLIC init in MSI and direct
  mode with the eidelivery 0x40000000 hand-off, source and file setup, claim loops, genmsi,
  cluster sleep), compiled under -Wall -Wextra -Werror by `make lint` and run on the RTL by the
  tests `driver` and `direct_driver` through DPI-C.

The specification is in `doc/`: `architecture.rst` (units, interfaces, throughput argument,
latency budgets), `registers.rst` (every register and its interpretations), `units/` (one page
per unit), `integration.rst` and `testplan.rst`.

## Configurations

The configuration is one struct parameter of `esk_aia_top`; the package `esk_pkg` ships two.

| CONFIG  | esk_pkg constant    | harts | files per hart   | identities | sources | domains | IDCs |
|---------|---------------------|-------|------------------|------------|---------|---------|------|
| tensor  | `EskCfgTensorArray` | 32    | M, S, 4 guests   | 511        | 512     | 4       | 4    |
| bringup | `EskCfgBringUp`     | 2     | M, S, 1 guest    | 63         | 32      | 2       | 1    |

`esk_aia_top` elaborates with the configuration named by the define `ESK_DEFAULT_CFG`
(tensor-array when it is not defined), for example
`+define+ESK_DEFAULT_CFG=esk_pkg::EskCfgBringUp`; an integrator may instead set the parameter
`Cfg` on the instance.

## Build and test

Tools: Verilator 5.052 or later, slang, Yosys with `read_slang`, Verible, SymbiYosys, eqy, Icarus
Verilog, Python 3, make, a C compiler and a C++ compiler; ccache where it is installed (`make
mutants` compiles through it, and `.ci/run` installs it).

```
make lint   [CONFIG=tensor|bringup|all]   # Verilator -Wall, slang, Verible format, C compile
make elab   [CONFIG=tensor|bringup|all]   # Yosys: no latch, loop, undriven or multiple driver
make test   [CONFIG=tensor|bringup|all] [TESTS=name1,name2] [JOBS=n]
make soak   [CONFIG=...] [SOAK_SEEDS=1-40] [SOAK_TXNS=30000] [SOAK_PLUSARGS=+strict_lines]
make coverage [COV_HOLES=10]              # RTL lines and branches (90%), cover points
make formal                               # SymbiYosys proofs and eqy equivalences in dv/formal/
make mutants [JOBS=n] [MUTANTS=m01,m02]   # the mutant table, each fault on a copy vs its test
make synth  [CONFIG=tensor|bringup|all]   # ASAP7 synthesis and slow-corner timing (not in CI)
make pnr    [PNR_UNITS="i_aplic ..."]     # ASAP7 layout of bring-up, unit by unit (not in CI)
make gate                                 # bring-up netlist in Icarus: all-X reset, smoke (not in CI)
make help
```

`CONFIG` defaults to `all`. The whole design is the file list `rtl/esk_aia.f`; the tests are
listed in `dv/tests.list`, and `make test` prints one line per run, the `PERF` figures the tests
measured (also in `build/test/perf.txt`) and last `N passed, M failed`. The unit testbenches,
and the top-level tests at bring-up, are built with Verilator's line and branch coverage of
`rtl/` (the top level, at both configurations, also with the covergroups of `dv/coverage`; line
coverage makes the tensor-array top-level build too slow for CI), and every run's coverage file
is merged
into the coverage database `build/test/coverage.dat`. `make coverage` reads it: line and branch
coverage of the RTL per unit and in all against 90%, after the exclusions of
`dv/coverage/exclusions.txt` (a reason each), every bin of the test plan's cover points, the
largest uncovered areas per unit and the annotated sources in `build/coverage/annotate`; a
missing database fails (test plan, section "Coverage"). Each distinct testbench is built once per configuration; builds and runs
share one budget of CPU slots (`nproc`, or `JOBS=n`), the tensor-array builds first, each run
as soon as its build is done, and every line gives the run's seconds (`dv/run_tests.py`
header). The test plan is `doc/testplan.rst`. `make mutants` applies each of the 30
deliberate test bugs of the mutant table `dv/mutants/mutants.tsv` (one-line faults on lines
drawn at random from the RTL) to its own copy of the repository under `build/mutants/`, runs
the row's test there, prints one line per row and last `N killed, M survived, K errors`, and
fails on a survivor that is neither proved equivalent nor waived and on any error (test plan,
section "Mutant table"). CI runs `bash .ci/run`, which checks the tools, starts `make test`
and runs `make lint`, `make elab` and `make formal` beside it, one after the other, then
`make mutants` and `make coverage` (on the database of `make test`) once `make test` has ended; each stage's log
(`build/ci/<stage>.log`) is printed whole when the stage ends, and a failure of any stage fails
CI. A missed coverage figure or cover point listed in "Known issues" (`- coverage <item>:`) is
printed as XFAIL by `make coverage` and does not fail it.
`make soak` (not in CI) runs the test `random` over the seeds `SOAK_SEEDS` with `+txns=SOAK_TXNS`
stimulus transactions a run and prints, per configuration and in total, the runs, the checked
transactions (the scoreboard's comparisons with the reference model) and the mismatches.

## Measured results

Cycle counts printed by `make test` (the `PERF` lines of the test `perf`, `dv/perf/tb_aia_perf.sv`,
at tensor-array, worst case over its repetitions and seeds 1 to 3), against the requirements'
targets. Fabric clock 2.0 ns, hart clock 2.22 ns in that test. The direct-delivery rows come
from the top-level test idc_perf (worst of 8 repetitions per seed; the hart clock follows the
seed) and from the IDC unit testbench tb_esk_idc (in fabric cycles at the IDC's ports), and have
as targets the design values of the IDC unit page, since the requirements give no figure for
direct delivery.

| figure | target | measured | make target |
|--------|--------|----------|-------------|
| AW/W utilization, 10,000 single-beat writes from 8 IDs to random files | at least 95% | 99.98% | `make test` (perf) |
| the same with CSR traffic on every hart | at least 95% | 99.90% | `make test` (perf) |
| the same with claims on every hart | at least 95% | 99.92% | `make test` (perf) |
| MSI handshake (at the block's port, through the AXI register slice) to meip/seip at the hart port | 6 F + 3 H | 5 F + 2 H | `make test` (perf) |
| wired edge to IMSIC pending, subsystem idle | 14 F | 12 F | `make test` (perf) |
| claim response | 8 H | 7 H | `make test` (perf) |
| next top identity valid after a claim | 12 F | 8 F | `make test` (perf) |
| the same, aperture one write per cycle to random files and every other hart's CSR traffic | 12 F | 11 F (9, 9, 11 at seeds 1 to 3) | `make test` (perf_loaded) |
| deep idle to QACTIVE on a wired edge | 3 always-on cycles | 3 A (both configurations, seeds 1 to 3) | `make test` (pwr_edge) |
| wired edge to meip at the hart port, direct mode (IDC unit page budget) | 10 F + 3 H | bring-up, seeds 1 to 3: 24,899 ps against 25,370 ps (hart 1.79 ns), 28,112 against 28,190 (2.73 ns), 28,319 against 29,930 (3.31 ns); tensor-array: 25,359 against 25,370, 28,112 against 28,190, 28,709 against 29,930 | `make test` (idc_perf) |
| claimi to the next topi at the IDC's register port, from the claim pulse (IDC unit page, NumWords + 4) | 5 F at bring-up, 13 F at tensor-array | 5 F at bring-up, 13 F at tensor-array, seeds 1 to 3 | `make test` (tb_esk_idc) |
| topi/claimi read wait at the IDC, first cycle to acceptance, every read (IDC unit page, NumWords + 4) | 5 F at bring-up, 13 F at tensor-array | 5 F at bring-up, 13 F at tensor-array, seeds 1 to 3 | `make test` (tb_esk_idc) |
| idc_pend rise to the IDC line output, idle domain (IDC unit page) | 6 F | 6 F at both configurations, seeds 1 to 3 | `make test` (tb_esk_idc) |
| claim pulse of the last source to the IDC line output low (IDC unit page, section "Line": claimi accepted in A, line low in A+5) | 4 F | 4 F at both configurations, seeds 1 to 3 | `make test` (tb_esk_idc) |
| claimi R to the next topi R at the APLIC port (the larger of the slave's read-to-read spacing, idc_claim_next_read, and NumWords + 5) | 10 F at bring-up (spacing 10), 14 F at tensor-array (spacing 10) | 10 F at bring-up, 14 F at tensor-array, seeds 1 to 3 | `make test` (idc_perf) |
| topi or claimi read, AR to R, while a level source of its IDC toggles every 2 to 6 F (the test's watchdog: the slave's round trip and four rescans; the unit page gives no bound) | 29 F at bring-up, 61 F at tensor-array | 21 F at bring-up, 37 F at tensor-array, seeds 1 and 2 | `make test` (idc_read_toggle) |
| MSI handshake to wake request, sleeping cluster | 6 F + 4 A = 52,000 ps (power controller unit page) | 51,980 ps worst (tensor-array seeds 1 to 3: 44,950, 49,712, 51,980; bring-up: 42,950, 49,712, 49,980) | `make test` (pwr_wake) |
| claim response, aperture one write per cycle and every other hart's CSR traffic | 8 H | 7 H (perf_loaded); 8 H at the hart port (isolation, both configurations) | `make test` (perf_loaded, isolation) |
| claim answer to the next topei answer at the port, same load | 8 H + 12 F (21 F) | 15 F at tensor-array (14 and 15 at seeds 1 and 2), 10 F at bring-up (isolation) | `make test` (isolation) |
| AW/W utilization, 10,000 single-beat writes from 8 IDs: one identity of one file kind on every hart in turn; one file, random identities; one identity repeated; one row of every file of a hart | at least 95% | 100.00%, 100.00%, 99.98%, 100.00% (tensor-array, seeds 1 and 2) | `make test` (perf_pat_same_id, perf_pat_one_file, perf_pat_one_id, perf_pat_one_row) |
| the same, random files with INCR bursts of 2 to 16 beats (steady-state W acceptance) | at least 95% | 90.2%, 90.0% (seeds 1, 2): missed, in the known issues | `make test` (perf_pat_bursts) |
| MSI handshake to meip/seip and claim response of a probe hart under each of those five patterns | 6 F + 3 H = 18,660 ps; 8 H | 14,222 to 18,162 ps; 7 H | `make test` (perf_pat_*) |
| all 32 harts claiming in one hart cycle under aperture load: the worst hart's claim response; its next topei answer | 8 H; 8 H + 12 F = 41,760 ps | 34 to 35 H: missed, in the known issues; 28,860 to 33,300 ps | `make test` (perf_claim_all) |
| wired edge to meip at the hart port, idle, with every external entry's B held, with the external AW held | 16 F + 3 H = 38,660 ps (14 F to pending, the line stages, the hart synchronizer) | 31,636 / 31,691 / 31,612 ps worst over seeds 1 to 3 (tensor-array) | `make test` (perf_ext_stall) |

The unit testbenches print the same kinds of figures for their units (for example
`PERF next_top` of `tb_esk_top_identity`). The test `isolation` measures at the hart port under
load (`PERF claim_response_loaded`, `PERF next_top_at_port_loaded`; hart clock 2.22 ns).

Soak on the design as it is (`make soak CONFIG=bringup`: the test `random` with
`+strict_lines` (the scoreboard's stable-line mode and the CSR hart's line rule), seeds 1 to 40,
30,000 stimulus transactions a run, 45 rounds each, CSR accesses and MSIs on the same files,
claims racing sets on the race file, external error responses): 40 runs, 1,805,643 checked
transactions, 0 mismatches (B 571,867, R 468,854, CSR 685,547, external MSI 20,548, line
58,827; 21 to 44 s a run).
The same soak at tensor-array on the design as it is (`make soak CONFIG=tensor SOAK_SEEDS=1-12
SOAK_TXNS=20000 JOBS=4`, 23 rounds a run): 12 runs, 1,233,719 checked transactions, 0 mismatches
(567 to 662 s a run, 4 at a time on a machine shared with other work).
The test `random` with its overlap pairs and open orders (CSR accesses overlapping MSIs and
APLIC messages to the same files, judged at the ports), `make soak CONFIG=bringup
SOAK_SEEDS=1-10 SOAK_TXNS=10000` (run as the runner's soak mode with 3 runs at a time, 15
rounds a run): 10 runs, 176,408 checked transactions, 0 mismatches (21 to 31 s a run; 6,443
overlap pairs, 6,328 CSR responses judged over open orders, 969 APLIC messages to the CSR
hart's files, 17,996 CSR accesses judged by the strict line rule). The two soaks above ran on
the test before these.

Coverage (`make coverage` after `make test` of both configurations, in `bash .ci/run`; test
plan, section "Coverage"; line and branch coverage from the unit testbenches of both
configurations and the top-level tests at bring-up, covergroups from the top-level tests of
both): RTL lines 99.8% (1,011 of 1,013 points) and branches 99.7% (943 of 946) against the
requirements' 90%, after the exclusions of `dv/coverage/exclusions.txt`; all 434 cover bins
hit (the CI run of the design as it is). Line coverage cost about 12% of simulation
CPU time in the bring-up runs.

Synthesis with the OpenROAD flow on ASAP7 (`make synth`: synthesis with each top-level unit kept
as its own module, then static timing at the slow corner before placement: ideal clocks, no wire
delay), fabric 2000 ps, hart 2222 ps, always-on 10000 ps, half-period input and output delays on
every port (`syn/esk_aia.sdc`). Both configurations have no failing endpoint and no path from an
input port to an output port. The per-unit breakdown is in the integration guide, section
"Synthesized area and timing".

| configuration | area | cells | flops | SRAM macros | worst setup slack, fabric / hart / always-on | make target |
|---------------|------|-------|-------|-------------|----------------------------------------------|-------------|
| tensor | 68,035 um2 | 418,147 | 60,343 | 18: 16 x 256x64, 2 x 256x32 | +345.7 / +817.5 / +4861.6 ps | `make synth CONFIG=tensor` |
| bringup | 8,817 um2 | 60,935 | 11,726 | none | +698.4 / +809.7 / +4861.9 ps | `make synth CONFIG=bringup` |

The bring-up row is of the design as it is. The tensor-array row is of a design before the
last changes of the power controller (fabric-reset recovery), the CSR channel (the quiesce's
closing of the hart ports) and the IDC (bounded read wait, registered ready, early line fall,
the wait for a held trigger), which have not been synthesized at tensor-array since; the
integration guide's per-unit figures are of that earlier design at both configurations. The
worst fabric paths end at the latches of the
light-idle clock gates, whose enables are checked against the falling edge (the latch opens
there; a later arrival would borrow time), and none borrows: at tensor-array the notifier's
enable (from the APLIC's `msi_pend` registers through the notifier's request, 11 gate levels)
has +345.7 ps, the cluster gates' +510.0 ps and more, the file bank's +622.8 ps or more (not
among the 20 worst paths); at bring-up, on that earlier design, the notifier's +459.0 ps, the
file bank's +652.2 ps.
The worst register-to-register slack at tensor-array is +611.7 ps (the file bank's claim
holding register, from its reset-sweep flag through the claim port's arbitration).

Since then, on designs between that one and main: `make synth CONFIG=tensor` of the throughput
changes (bank mapping, write combining, per-bank ingress queues, claim and rescan ports; before
the reset-domain, sleep and delivery changes were merged) gave 427,561 cells and no failing
endpoint, worst fabric slack +274.4 ps (33 logic levels from the file bank's sweep flag through
the claim-ready qualification and the 32-hart round robin to a bank's claim register);
`make synth CONFIG=bringup` of the power controller's changes gave no failing endpoint (fabric
+712.0, hart +902.0, always-on +4866.2 ps) with the three light-idle gates on the platform's
integrated clock-gate cell (ICGx2_ASAP7_75t_R; gate-enable checks +1451 to +1640 ps). The
bring-up row of the table is of the design as it is (no input-to-output path); the
tensor-array row is of the earlier design, and the design as it is has not been synthesized at
tensor-array.

Layout (`make pnr`, outside CI; on the design before this release's reset-domain, sleep,
delivery and throughput changes): the bring-up configuration (56,596 cells after synthesis, past
the requirements' 40,000 for a whole-block run) unit by unit on ASAP7 with the stock OpenROAD
flow scripts, each unit cut from the whole block's netlist and constrained by `syn/esk_aia.sdc`
(half-period delays on its ports against their own clocks), 35% utilization, placement density
0.50, 4 threads, timed at the slow (WC) and fast (BC) corners with the macro libraries at both.

| unit | routed nets | DRC | worst setup, WC / BC | worst hold, WC / BC | time, peak memory |
|------|-------------|-----|----------------------|---------------------|-------------------|
| power | 692 of 692 | 0 | fabric +48.8 / +21.5, always-on +4691.1 / +4859.8 ps | fabric +61.0 / +28.1, always-on +61.8 / +28.3 ps | 15 min, 1.5 GB |
| gateway | 3,563 of 3,563 | 0 | fabric -210.8 / -99.1 (64 endpoints), always-on -331.3 / -153.5 ps | +55.1 / +22.9, +58.0 / +26.9 ps | 22 min, 2.5 GB |
| csr_channel | 5,223 of 5,223 | 0 | fabric -168.1 / -77.7 (2 endpoints), cluster +707.2 / +876.8, hart +742.6 / +934.0 ps | all positive (+24.6 ps least) | 21 min, 3.0 GB |
| top_identity | 1,281 of 1,281 | 0 | +709.7 / +867.7 ps | +84.5 / +36.8 ps | 11 min, 1.7 GB |
| delivery_router | 1,332 of 1,332 | 0 | -114.8 / -52.3 ps (1 endpoint) | +80.4 / +36.3 ps | 13 min, 1.8 GB |
| csp | 1,640 of 1,640 | 0 | +430.9 / +755.6 ps | +79.2 / +35.9 ps | 7 min, 3.0 GB |
| axi_master | 1,888 of 1,888 | 0 | +453.9 / +731.8 ps | +88.6 / +39.0 ps | 10 min, 1.9 GB |

Every failing endpoint is on a path from a unit input through logic to a unit output, which
the unit's half-period input and output delays leave no time (those paths pass in the whole
block); register-to-register, input-to-register, register-to-output, recovery and removal and
every hold check pass. The file bank, APLIC, notifier, IDC, IMSIC register slice and MSI ingress
have not been laid out to the end (known issues). Gate level (`make gate`, outside CI): the
`make synth CONFIG=bringup` netlist with the platform's cell models in Icarus leaves an all-X
reset with every control output known at every fabric and hart edge after reset release, and a
directed smoke test (MSIs to a machine, a supervisor and a guest file with their lines, topei
and claims; a wired edge through the root domain in MSI mode and its claim; a Q-channel quiesce;
an MSI after it) passes with expected values typed from the register specification.

## Known issues

One line each for a failing test, a missed target and a feature not yet built. A failing test
is written `- test <name>[.<config>]: <reason>`; `make test` reports it as XFAIL and does not
fail on it.

- IDC line, a one-cycle pulse: in tb_esk_idc.bringup seed 3, domain 1 IDC 0, source 32 is in
  idc_pend in cycles 15618 and 15619, out in 15620 to 15622 and back from 15623; idc_seip[0] is
  high in 15624 only (the rise of 15618 through the normal path) and low in 15625, while the
  eligibility summary of 15623 (the eligibility of 15621) is 0. The IDC unit page, section
  "Line", allows it as written (the source is eligible again, so the line does not rise without
  one, and the early fall is only promised after the last eligible source has gone), but the
  hart sees a high pulse of one cycle in the middle of a low pulse; the testbench judges the
  early fall only when no source was eligible in any of the three cycles before.
- Stimulus at tensor-array is smaller than at bring-up in three top-level tests, to stay within
  the runner's limit: clear_race writes one clear kind per release offset, the kinds in turn
  (every kind at every offset at bring-up, or with +all_kinds); aplic_access runs one round over
  the domains (three); aplic_regs reads the reserved ranges and the sourcecfg and target words
  above NumSources by their first and last 16 words only (every word with +full_regions).
  claim_race, pwr_claim_sleep, pwr_burst_wake and pwr_claim_stop keep the bring-up density at
  tensor-array by dealing their sweeps over 8, 3, 2 and 6 shards that run in parallel
  (`<test>_shard<i>` in `dv/tests.list`); the pwr_claim_stop shards print but do not enforce the
  reach of each oracle branch (the whole sweep enforces it at bring-up).
- test perf_pat_bursts.tensor: random files with INCR bursts of 2 to 16 beats reach 90.0% and
  90.2% steady-state W acceptance (seeds 2 and 1) against the requirements' 95%; the other four
  traffic patterns meet it (first attempt at this pattern).
- test perf_claim_all.tensor: with all 32 harts claiming in the same hart cycle under aperture
  load the worst hart's claim response is 34 to 35 hart cycles against the requirements' 8 (35,
  35, 34 at seeds 1 to 3); the next topei answer after it meets 8 H + 12 F (28,860 to 33,300 ps
  against 41,760). Best figure 34 H. Second attempt (analysis, no change): the one claim port of
  the CSR channel takes one claim per fabric cycle for the whole block and a bank takes one
  claim per two cycles, so 32 claims need at least 32 F (about 29 H) beyond one claim's 7 H; a
  claim port per bank would still leave about 15 H, and 8 H needs a file bank that captures
  several claims of one bank in one cycle and a top-identity engine that takes several claim
  notices a cycle (hart CSR channel unit page, section "Claim sequence and atomicity").
- make pnr (the bring-up configuration, unit by unit, on the design before this release's
  reset-domain, sleep, delivery and throughput changes): setup fails at the unit level on paths
  from a unit input through logic to a unit output, which the half-period input and output
  delays of the unit's own constraints leave no time: gateway -331.3 ps at the slow corner
  (aon_arm_i to aon_activity_next_o; src_mode_i to rect_rise_o and rect_level_o -210.8 ps),
  csr_channel -168.1 ps (claim_ready_i to claim_req_valid_o, cluster_quiesce_req_i to
  cluster_clk_req_o), delivery_router -114.8 ps (msg_i to msg_ready_o); before placement also
  file_bank -181.0, aplic -267.0, idc -204.4 and msi_notifier -391.9 ps. Those paths pass in
  the whole block (`make synth`). The file bank's detailed route was killed out of memory on
  the shared machine, and the file bank, APLIC, notifier, IDC, IMSIC register slice and MSI
  ingress have not been laid out to the end; the design as it is now has not been laid out.
  The platform's SRAM macro libraries exist only at the typical corner.
- make pnr and make gate run outside CI (the requirements' release checks).
- Mutant table (`make mutants`): rows m01 (the APLIC's access ready with its two arms swapped)
  and m13 (the notifier's previous-source-write mark reset to 1) survive their tests and are
  the two waivers the requirements allow, each with its reason in `dv/mutants/mutants.tsv`:
  m01 equivalent by reasoning, not proved (it needs an invariant over the APLIC slave's and
  register block's state machines together); m13 not equivalent: it keeps the notifier's clock
  request high one cycle longer after reset, which no test judges. The draw's random source was
  a repeating byte stream (`yes 7041`), not a random one, and it fell unevenly: 11 of the 30
  lines are in the APLIC (seven in its AXI slave) and none in the delivery router, the AXI
  master or the top level; two earlier draws were discarded before any fault was written. The
  table is kept as drawn. m10 (the rescan issue register loaded without waiting for the bank)
  survives since the rescan issue offers reads only to banks that take them; it is proved
  equivalent under that rule at the bring-up configuration only (`make formal`; at
  tensor-array the proof had not finished after 10 minutes).
- CI (`bash .ci/run` in a fresh clone, 8 cores) took 2,009 s (33 minutes) with all six stages,
  against the requirements' aim of half an hour: `make test` 1,504 s (454 runs; the builds
  4,537 s and the runs 5,616 s of CPU time in all), with `make lint` (91 s), `make elab` (82 s)
  and `make formal` (37 s, 22 proofs) beside it, then `make mutants` 504 s (26 killed, 2 proved
  equivalent, 2 waived) and `make coverage` (1 s). In that run make test failed on perf and
  perf_loaded seed 2 at both configurations (an AXI master assertion on an MSI port answer
  that the perf testbench left undriven once its new scenarios moved to a build of their own);
  the testbench drives it again, perf, perf_loaded and perf_ext_stall passed at bring-up
  (seeds 1 to 3) and perf and perf_loaded at tensor-array after it, and the whole CI has not
  been run again.
- A claim whose answer the hart took within about four fabric cycles before an asynchronous
  reset of its cluster (rst_hart_ni) is rolled back anyway: the identity is pending again and is
  delivered a second time, never lost (a stated limit: the hart is being reset and cannot have
  serviced it; hart CSR channel unit page, section "Owed answers and rollback"). The quiesce of
  a sleeping cluster closes the window by closing the hart ports first, exactly when the hart
  clock runs, or stays stopped, until ASLEEP (unit testbench tb_esk_csr_channel; at the top
  level pwr_claim_sleep, with the hart clock running through the quiesce).
- IDC: a topi or claimi answer may name a level source whose input fell during the read's wait
  (at most 13 fabric cycles at tensor-array; its claim changes no pending bit, IDC unit page,
  "Register access and ready"); while sources stay eligible for an IDC but none passes its
  ithreshold, its line falls only after a rescan and a drain, and stays high while triggers
  never stop; the held-trigger path (a trigger of an IDC while a read of it waits) is targeted at
  the unit's ports only, by tb_esk_idc's held-trigger scenario (856 reads of its 1,152 runs at
  tensor-array and 86 of 160 at bring-up met a held trigger, as printed): no top-level test
  targets it and how often the top-level tests reach it is not measured, and tb_esk_idc's other
  scenarios and random phases reach it rarely (1 read a run in tb_esk_idc at tensor-array,
  seeds 1 to 3; 9 to 23 at bring-up), since the serial register stimulus leaves only wire
  events during a read's wait; the unit has no timing report of its own
  (its ready is from flops and the claim and configuration pulses by construction, not timed).
- Direct delivery, top level: the scoreboard does not judge an IDC-driven meip or seip whose
  expected level changes before it reached the previous one until the previous deadline (the
  late fall the IDC unit page allows may still show), and gives a line in transition its bound
  again after each event that may be a rescan trigger; a wrong glitch inside such a window is
  caught only by the line rule of tb_esk_idc at the unit's ports, not at the hart port. Once no
  source is eligible for the hart's IDCs at that level, the fall is judged by the IDC unit page's
  bound with no extension; on the claimi path that bound counts the APLIC front end's take of
  the AR and its beat decode as one cycle each (an interpretation of the APLIC unit page, which
  names the steps without cycles).
- Direct delivery, not tested: two direct-mode domains sharing one hart line at one privilege
  level (no shipped configuration has two; tb_esk_idc refuses such a configuration). The races
  of a claimi read with a wired edge and with a DM switch are judged by idc_race with port
  windows, not at an exact cycle (the model takes the order the block shows within them).
- Power: the gateway's hand-over across a fabric clock stop and the pwrstatus crossing assume the
  fabric clock runs more than about twice the always-on clock.
- Clears racing messages that the notifier still holds: external ones are judged in clear_race
  only (AW at most ClearToAw after the clear's B); internal ones in every test by the rise of the
  file's line at the hart port after the clear's B (ClearToLine: 12 F + 2 F per message tag and
  per aperture write outstanding + 4 H), but only where that line shows the message (low at the
  clear, no other deliverable identity); other internal records are taken as sent, unjudged, and
  counted (SCOREBOARD clear records line). A late delivery within ClearToLine is not caught;
  target or msiaddrcfg writes in the window are not judged; a record is exact only while nothing
  but APLIC register writes touches its source.
- Race tests (cfg_race, msiaddr_race, level_drop, direct_switch), judged at the ports: between a
  write whose B came no later than the edge's first synchronizer sample and an edge sampled more
  than 14 F (plus 2 F per other edge in direct_switch) before the write's AW either order is
  accepted, so a write applied or a message cancelled late within that window passes; level_drop
  has no port rule for pulses within the budget; the budget is the tensor-array requirement,
  applied at bring-up too.
- genmsi Busy is judged at the ports only: 1 is required only for an external genmsi whose write
  is unanswered at the MSI manager port; 0 only after the APLIC bound of the write and 16 F after
  an external B. The random test does not compare, during traffic, the setip and in_clrip bits
  and the target registers of sources with an event in flight.
- make soak CONFIG=bringup seed 26 fails (one setip mismatch at 684,097 ns, also on the design
  before this release's last changes): two sources with identical external messages (the same
  address under random msiaddrcfg fields and the same EIID) are matched in the model's order, so
  a DECERR re-pends the other source in the model than in the block; the random test does not
  keep a round's EIIDs distinct. Seeds 1 to 40: 2,113,520 checked transactions, 1 mismatch.
- Lines are not judged from the fabric clock's restart to the Q-channel's return to Q_RUN;
  pwr_deny, pwr_edge, pwr_fab_reset and pwr_sleep_reset hold a hart's lines across a wired edge
  that the gateway holds through a Q-channel handshake, a Q_STOPPED with the clock running, or a
  fabric reset, which the untimed model does not follow.
- Cluster sleep with a claim crossing, at the top level: pwr_claim_sleep runs the hart clock
  through the quiesce; pwr_claim_stop stops it through the quiesce with an MSI re-setting the
  claimed identity and reaches both the order where the MSI's B comes before the claim's request
  and the MSI after the answer. The port cannot tell a request dropped in the crossing from one
  executed and rolled back.
- Cluster reset splitting the CSR engine's state: the two-state simulator cannot show the split
  that the asynchronous cluster reset caused before the reset-domain change; pwr_rst_sweep
  (a cluster reset at 16 fabric edges and 8 phases in each access kind) shows it only through a
  deliberate test bug on a copy (test plan), and the reset's asynchronous edge is not given X
  or random values.
- Hart port: a cluster quiesce with the hart clock running and an offered answer not taken
  within 128 fabric cycles withdraws it by the crossing reset (a port rule of the integration
  guide, section "Reset-domain crossings"); a fabric reset alone with a CSR request valid or an
  access outstanding at a hart port lets the port's ready and valid fall between two hart
  clock edges; the reset-domain check does not cover an always-on reset without the fabric
  reset.
- Cluster sleep: a powered cluster still marked asleep with an interrupt pending sees
  back-to-back wake requests and keeps QACTIVE high until SLEEP = 0 (power controller unit
  page); the scoreboard's wake rule runs in its self-test only, and at the top level the power
  tests judge the wake pairs themselves; after a fabric reset no interrupt can be deliverable
  to a sleeping cluster (eidelivery and the enables are reset and only its own harts set them),
  so pwr_sleep_reset judges the first wake after power-up and re-initialisation.
- AXI MSI master: a retired write whose B never comes keeps the block out of deep idle (every
  Q-channel request is denied with cause Busy after the quiesce timeout, until the late B); no
  test requests a quiesce with a retired write outstanding.
- File bank: a stream of writes to distinct rows of one bank runs at one per two cycles (each
  row a read and a write on the one single-port RAM port, no write mask); successive updates of
  one row run at one per cycle (file bank unit page).
- AXI MSI master: a fabric reset alone with MSI writes outstanding forgets their IDs, so a B
  that comes after the reset for an ID used again since completes the new write; with
  2 x AxiMstOutstanding retired writes whose B never comes no external MSI is sent until a late
  B arrives, and no status bit names that state (only the time-out records show it).
- Delivery error paths: the untimed model orders a configuration write by its W beat and an
  external write's end by its B or time-out; repend_stale and ext_timeout keep the two hundreds
  of cycles apart, and random, which answers SLVERR and DECERR while it reconfigures sources,
  could meet a write a few cycles from its B where the model and the block may disagree (not
  seen in the seeds run); a B within 8 cycles of msitimeout leaves the error record uncompared.
  route_sweep covers the root and the first child domain only, with the block's own LHXW, HHXW
  and HHXS; genmsi_stall stalls one domain's external genmsi at a time; the one-per-entry
  release of deferred sources has no directed test.
- Code that no test reaches (`make coverage` on both configurations' runs, test plan, section
  "Coverage"): the gateway's always-on slice frozen while it waits for the fabric detector to
  hold (state StWait, two points) and the APLIC register engine waiting for an IDC answer; at
  bring-up alone also the top-identity engine's rescan issue, the read-modify-write pipeline
  on a row other than the first, the notifier's word select (one row and one word there) and
  an APLIC register access of the target RAM held behind a notifier grant.
- Coverage measurement (`make coverage`): a continuous assign has no point; toggle, expression and FSM coverage are not collected;
  tensor-array coverage was read from the top-level tests only (its unit testbench runs and a
  whole `make test` of both configurations with `make coverage` have not been run); the perf
  build is not instrumented.
- The AXI4 register slice's formal proof (`make formal`) covers the channel slice
  (`esk_axi_slice_chan`) only: the hold, the owed-W count and `req_pending_o` of `esk_axi_slice`
  are checked in simulation only (`tb_esk_axi_slice`, and the power tests at the top level).
- The random test judges CSR accesses overlapping MSIs and APLIC messages to the same file by
  port-level open orders, but does not judge the CSR hart's lines whose level differs between
  the orders still open (only within a bound after the order closes; the strict line rule, the
  default of every top-level test, is off there too); its hgeip and hgeie accesses never overlap an aperture MSI
  to a guest file, and an hgeip read does not compare the bits of guest files with open sets;
  at most three aperture writes per file are open at once; an APLIC message's order stays open
  for the whole APLIC bound after its event; open orders are tracked for the CSR hart only, and
  an access abandoned inside an open order, more than 10 non-commuting open sets or more than
  256 candidate states end the run with a mismatch instead of being judged (none occurred in the
  runs); which orders and which claim/set offsets it reaches has not been read from the
  coverage database.

## Repository layout

| path          | contents                                                                  |
|---------------|---------------------------------------------------------------------------|
| `rtl/`        | the design: `pkg/` shared definitions, `common/` common cells, one folder |
|               | per unit with its `.f` file list, `top/` the top level, `esk_aia.f`       |
| `dv/`         | tests, reference model, agents, scoreboards, formal proofs, `tests.list`  |
|               | and the test runner `run_tests.py`                                        |
| `doc/`        | specification: architecture, units, registers, integration, test plan     |
| `syn/`        | SDC and layout flow settings                                              |
| `lint/`       | lint and elaboration scripts, Verilator waivers, Verible format flags     |
| `sw/`         | C register header and bare-metal driver (`sw/README.md`)                  |
| `Makefile`    | the targets above                                                         |
| `.ci/run`     | the CI entry point                                                        |
