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
  external delivery goes on while fewer than 2 x AxiMstOutstanding retired writes wait for their
  B; past that no external MSI is sent until a late B arrives (register specification, item on
  msitimeout); the master is idle (for a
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
missing database fails (test plan, section "Coverage"). Each distinct testbench is built once
per configuration; builds, their C++ compilation jobs and runs share one budget of CPU slots
(`nproc`, or `JOBS=n`; the builds' make steps are clients of the runner's make job server), the
tensor-array builds first, each run as soon as its build is done, and every line gives the
run's seconds (`dv/run_tests.py` header). The test plan is `doc/testplan.rst`. `make mutants` applies each of the 30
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
targets. The rows of `perf`, `perf_loaded` and `pwr_edge` are of the design at commit 393635e
(its fresh-clone CI run); the other rows are of the design before this release's last changes
unless a row says otherwise. Fabric clock 2.0 ns, hart clock 2.22 ns in that test. The direct-delivery rows come
from the top-level test idc_perf (worst of 8 repetitions per seed; the hart clock follows the
seed) and from the IDC unit testbench tb_esk_idc (in fabric cycles at the IDC's ports), and have
as targets the design values of the IDC unit page, since the requirements give no figure for
direct delivery.

| figure | target | measured | make target |
|--------|--------|----------|-------------|
| AW/W utilization, 10,000 single-beat writes from 8 IDs to random files | at least 95% | 100.00% | `make test` (perf) |
| the same with CSR traffic on every hart | at least 95% | 100.00% | `make test` (perf) |
| the same with claims on every hart | at least 95% | 100.00% | `make test` (perf) |
| MSI handshake (at the block's port, through the AXI register slice) to meip/seip at the hart port | 6 F + 3 H | 5 F + 2 H | `make test` (perf) |
| wired edge to IMSIC pending, subsystem idle | 14 F | 13 F (the notifier's registered offer adds one cycle) | `make test` (perf) |
| claim response | 8 H | 7 H | `make test` (perf) |
| next top identity valid after a claim | 12 F | 8 F | `make test` (perf) |
| the same, aperture one write per cycle to random files and every other hart's CSR traffic | 12 F | 9 F (9, 8, 8 at seeds 1 to 3) | `make test` (perf_loaded) |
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

Soak (`make soak CONFIG=bringup`: the test `random` with `+strict_lines`, the scoreboard's
stable-line mode and the CSR hart's line rule, now the default; seeds 1 to 40, 30,000 stimulus
transactions a run, CSR accesses and MSIs on the same files, claims racing sets on the race
file, external error responses), with this release's port-level race oracles and read masking
and the RTL before this release's last changes: 40 runs, 2,113,520 checked transactions, 1
mismatch (seed 26, a known issue of the random test's stimulus). With the CSR channel's
changes (seeds 41 to 60): 20 runs, 916,143 checked transactions, 0 mismatches. The soak has not
been run on the design as it is.
Earlier, at tensor-array (`make soak CONFIG=tensor SOAK_SEEDS=1-12 SOAK_TXNS=20000 JOBS=4`, 23
rounds a run, on the design of the previous release): 12 runs, 1,233,719 checked transactions,
0 mismatches.
The test `random` with its overlap pairs and open orders (CSR accesses overlapping MSIs and
APLIC messages to the same files, judged at the ports), `make soak CONFIG=bringup
SOAK_SEEDS=1-10 SOAK_TXNS=10000` (run as the runner's soak mode with 3 runs at a time, 15
rounds a run): 10 runs, 176,408 checked transactions, 0 mismatches (21 to 31 s a run; 6,443
overlap pairs, 6,328 CSR responses judged over open orders, 969 APLIC messages to the CSR
hart's files, 17,996 CSR accesses judged by the strict line rule), on the design and tests of
the previous release.

Coverage (`make coverage` after `make test` of both configurations, in `bash .ci/run` of the
design at commit 393635e; test plan, section "Coverage"; line, branch and toggle coverage
from the unit testbenches of both configurations and the top-level tests at bring-up,
covergroups from the top-level tests of both, the state machines by covergroups over every state
register): RTL lines 99.9% (1,053 of 1,054 points), branches 99.7% (963 of 966) and toggles 95.4%
(82,060 of 85,994) against the requirements' 90% and the project's goal of 95%, after the
exclusions of `dv/coverage/exclusions.txt`; 1,099 of 1,107 cover bins hit; every state of the ten
state machines hit, three transitions not (known issues); the port toggles of two units below
95% (known issues).

Synthesis with the OpenROAD flow on ASAP7 (`make synth`: synthesis with each top-level unit kept
as its own module, then static timing at the slow corner before placement: ideal clocks, no wire
delay), fabric 2000 ps, hart 2222 ps, always-on 10000 ps, half-period input and output delays on
every port (`syn/esk_aia.sdc`). `make synth` also times every unit alone with the same SDC (make
pnr's view) and fails on a path from a unit input to a unit output. The per-unit breakdown is in
the integration guide, section "Synthesized area and timing". Both rows are of the design at
commit a9deda8, the commit of the layout and gate-level runs below.

| configuration | design | area | cells | flops | SRAM macros | worst setup slack, fabric / hart / always-on | make target |
|---------------|--------|------|-------|-------|-------------|----------------------------------------------|-------------|
| tensor | a9deda8 | 64,297.2 um2 | 416,337 | 58,461 | 26: 24 x 128x64, 2 x 256x32 | +161.6 / +756.1 / +4811.5 ps | `make synth CONFIG=tensor` |
| bringup | a9deda8 | 8,592.8 um2 | 60,002 | 11,207 | none | +687.2 / +801.6 / +4826.5 ps | `make synth CONFIG=bringup` |

Neither configuration has a failing endpoint or a path from a block input to a block output.
At both configurations `make synth` fails on its unit check: three paths from a unit input to a
unit output remain (known issues). The worst fabric path at tensor-array (+161.6 ps) ends at a
file bank claim holding register (through the claim readies and the claim port's round robin).

Layout (`make pnr`, outside CI, on the design at commit a9deda8): the bring-up configuration
(60,002 cells after synthesis, past the requirements' 40,000 for a whole-block run) unit by unit
on ASAP7 with the stock OpenROAD flow scripts, each unit cut from the whole block's netlist and
constrained by `syn/esk_aia.sdc` (half-period delays on its ports, measured from the clock at a
reference flop of the unit, minimum delays of 25 ps either way of it, a BUFx2 driving cell and a
3.898 fF load; integration guide, sections "Timing constraints" and "Layout"), 35% utilization,
placement density 0.50, hold repair to a 10 ps margin, 2 or 3 threads, timed at the slow (WC)
and fast (BC) corners with the macro libraries at both. The units ran as `make pnr
PNR_UNITS=...` in three to five invocations side by side on one build of the netlist; the
APLIC and the IMSIC register slice were laid out a second time after the out-of-memory killer
stopped their first detailed route (other work shared the machine), and the table gives the
second runs. Times are of a machine shared with those runs.

| unit | routed nets | DRC | worst setup, WC / BC | worst hold, WC / BC | worst port hold at BC, from inputs / to outputs | time, peak memory |
|------|-------------|-----|----------------------|---------------------|--------------------------------------------------|-------------------|
| aplic | 14,987 of 14,987 | 0 | +144.0 / +570.8 ps | +47.3 / +7.4 ps | +7.4 / +31.4 ps | 88 min, 5.3 GB |
| msi_notifier | 7,801 of 7,801 | 0 | +132.9 / +584.5 ps | +51.6 / +7.6 ps | +7.6 / +36.7 ps | 30 min, 3.3 GB |
| imsic_axi_slice | 4,875 of 4,875 | 0 | +474.9 / +751.9 ps | +47.7 / +8.0 ps | +8.0 / +37.9 ps | 26 min, 2.0 GB |
| csp | 1,981 of 1,981 | 0 | +342.0 / +691.0 ps | +49.1 / +7.3 ps | +7.3 / +35.2 ps | 31 min, 1.6 GB |
| file_bank | 13,046 of 13,046 | 0 | +35.7 / +513.3 ps | +19.4 / -1.1 ps (1 endpoint: rst_ni to bank 0 i_set1_queue.rd_ptr_q RESETN) | -1.1 / +36.1 ps | 63 min, 5.2 GB |
| idc | 4,304 of 4,304 | 0 | -251.9 / -116.0 ps (1 endpoint: src_cfg_wr_valid_i to req_ready_o) | +27.6 / -13.2 ps (1 endpoint: req_i to req_ready_o) | -13.2 / -13.2 ps | 19 min, 2.3 GB |
| msi_ingress | 4,247 of 4,247 | 0 | +252.7 / +657.2 ps | +36.1 / +4.4 ps | +4.4 / +39.6 ps | 20 min, 2.4 GB |
| axi_master | 3,351 of 3,351 | 0 | +353.5 / +689.0 ps | +44.8 / +8.4 ps | +8.4 / +38.7 ps | 18 min, 2.1 GB |
| power | 793 of 793 | 0 | +678.5 / +849.1 ps | +46.2 / +7.8 ps | +7.8 / +36.4 ps | 10 min, 1.3 GB |
| gateway | 3,606 of 3,606 | 0 | +448.1 / +760.9 ps | +48.3 / +8.0 ps | +8.0 / +37.9 ps | 33 min, 2.0 GB |
| csr_channel | 3,905 of 3,905 | 0 | -280.9 / -131.3 ps (10 endpoints: claim_ready_i to claim_req_o) | +43.0 / +6.8 ps | +6.8 / +30.6 ps | 24 min, 2.2 GB |
| top_identity | 1,371 of 1,371 | 0 | +508.9 / +781.0 ps | +41.8 / +4.8 ps | +4.8 / +34.5 ps | 13 min, 1.5 GB |
| delivery_router | 1,471 of 1,471 | 0 | +478.2 / +755.6 ps | +45.5 / +6.9 ps | +6.9 / +35.8 ps | 13 min, 1.5 GB |

Ten units pass every check of make pnr. Three fail, each on one path (known issues): the CSR
channel's and the IDC's paths from a unit input through logic to a unit output (setup, and at
the IDC hold at the fast corner as well: the input may change 25 ps before the reference and
the output must hold until 25 ps after it, so the path needs 50 ps of delay that setup does not
leave), and the file bank's synchronized reset input into one flop's reset pin (removal at the
fast corner, -1.1 ps after the detailed route's parasitics). The platform's SRAM macro libraries
exist only at the typical corner; the bring-up configuration has no macro.

Gate level (`make gate`, outside CI, on the design at commit a9deda8): the `make synth
CONFIG=bringup` netlist with the platform's cell models in Icarus leaves an all-X reset with
every control output known at every fabric and hart edge after reset release, and a directed
smoke test (MSIs to a machine, a supervisor and a guest file with their lines, topei and claims;
a wired edge through the root domain in MSI mode and its claim; a Q-channel quiesce; an MSI
after it) passes with expected values typed from the register specification.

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
- test perf_claim_all.tensor: with all 32 harts claiming in the same hart cycle under aperture
  load the worst hart's claim response is 34 to 35 hart cycles against the requirements' 8 (35,
  35, 34 at seeds 1 to 3); the next topei answer after it meets 8 H + 12 F (28,860 to 33,300 ps
  against 41,760). Best figure 34 H. Second attempt (analysis, no change): the one claim port of
  the CSR channel takes one claim per fabric cycle for the whole block and a bank takes one
  claim per two cycles, so 32 claims need at least 32 F (about 29 H) beyond one claim's 7 H; a
  claim port per bank would still leave about 15 H, and 8 H needs a file bank that captures
  several claims of one bank in one cycle and a top-identity engine that takes several claim
  notices a cycle (hart CSR channel unit page, section "Claim sequence and atomicity").
- make pnr (the bring-up configuration, unit by unit, commit a9deda8): three of the thirteen
  units fail, so make pnr does not pass. Two unit input-to-output paths remain (also reported by
  `make synth` at both configurations, each unit alone): the CSR channel's claim_ready_i to
  claim_req_o and claim_req_valid_o (after layout -280.9 / -131.3 ps setup at WC / BC, 10
  endpoints; a claim goes only to a bank ready in its cycle, and the file bank's claim ready can
  fall without a claim; removing it needs the file bank's claim ready to fall only on a capture,
  hart CSR channel unit page, section "Unit-boundary paths") and the IDC's register ready
  (src_cfg_wr_valid_i to req_ready_o -251.9 / -116.0 ps setup, and req_i to req_ready_o -13.2 ps
  hold at BC; the IDC port's ready rules need a configuration pulse of the same cycle on the
  ready). The file bank misses removal at BC by 1.1 ps on one flop (rst_ni into
  i_set1_queue.rd_ptr_q of bank 0): the hold repair's 10 ps margin was used up by the detailed
  route's parasitics on the reset tree, and no step repairs after it. The platform's SRAM macro
  libraries exist only at the typical corner.
- Area: the project's goal of at most 0.3 um2 per interrupt identity for the whole block at
  tensor-array (about 29,400 um2) is not met. Best measured figure: 64,297.2 um2 (0.66 um2 per
  identity, `make synth CONFIG=tensor` at commit a9deda8).
  Left: the gateway's fabric-to-always-on crossings are two-flop synchronizer banks on held
  values (8 flops a source, 4,102 at tensor-array; the common cells have no held-payload crossing
  with capture registers, which would halve them); the top-identity engine (9,974.4 um2)
  keeps a registered threshold-filtered top identity and the line logic per file; the APLIC
  holds 23 flops a source (4,185 um2 of reset flops at tensor-array), the IDC's eligibility
  summary scales with sources times IDCs. First attempt.
- Code: esk_aia_top (about 800 lines, wiring) and esk_csr_channel (about 700) are past the
  coding standard's split point and were not split.
- test perf_pat_bursts.tensor: (cause found, not fixed) the MSI ingress holds beat 1 of every
  burst one cycle (it forms beat 1's address in the cycle after beat 0), so W acceptance is at
  most 9/10 at the pattern's mean burst of 9 beats (89.4 and 89.5% at bring-up, 90.0 and 90.2% at
  tensor-array, seeds 1 and 2, against 95%); forming beat 1's address from the AW in beat 0's
  cycle reached 97.8 and 97.9% at bring-up on a copy, not in the design.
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
- CI (`bash .ci/run` in a fresh clone of commit 393635e, 8 cores, nothing else running) took
  3,578 s (60 minutes) against the requirements' aim of half an hour: `make test` 2,974 s (505
  runs, 40 builds; the runs 12,885 s and the builds 4,162 s in all; the longest build
  smoke.tensor, 704 s, against the runner's limit of 1,800 s), with `make lint` (100 s), `make
  elab` (112 s) and `make formal` (53 s, 24 proofs) beside it, then `make mutants` 593 s (26
  killed, 2 proved equivalent, 2 waived) and `make coverage` (11 s). `make test` is bound by CPU
  time: sampled every 15 s, the load average stayed between 6.4 and 9.8 from its second minute
  to its last three, so only less work shortens it. Not done: one tensor-array build for both perf testbenches, testbench tasks that
  Verilator copies into every call (18 MB of the C++ of tb_esk_idc, 16 MB of the perf
  scenarios'), mutants overlapping the test runs.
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
- Coverage measurement (`make coverage`): a continuous assign has no line point; expression
  coverage is not collected; the state machines are covered by hand-listed covergroups
  (`dv/coverage/fsm`; Verilator 5.052's --coverage-fsm finds none of them); line, branch and
  toggle coverage come from the unit testbenches of both configurations and the top-level
  tests at bring-up only (toggle coverage makes the top-level runs two to three times slower;
  with five tensor-array top-level tests added, on the design before this release's last
  changes, lines were 99.8%, branches 99.9% and toggles 95.0%); the perf build is not
  instrumented.
- coverage ports.idc: 90.5% of the IDC's port toggle points against 95%: the padded pending and
  hart vectors of the any-pending tree above the configuration's sources never change.
- coverage ports.top_identity: 93.3% at bring-up (one row per file there: the rescan's row and
  issue ports never change); the tensor-array top-level runs are not toggle-instrumented.
- coverage cg_fsm_gateway_aon.cp_arc: the always-on slice frozen from StWait or StStart is not
  reached (no test freezes it while it waits for the fabric detector).
- coverage cg_fsm_power_sleep.cp_arc: a cluster quiesce requested again in ClRelease (a fabric
  reset or a new sleep while the cluster is released) is not reached.
- coverage cg_idc.x_thr_force: iforce with ithreshold at its maximum is not reached in the
  tests' current stimulus (it was hit before this release's test changes; cause not
  established).
- coverage cg_qreq.cp_burst: QREQn falling right after the first W beat of an APLIC write burst
  is not reached; cg_qreq.x_burst_wake misses the same beat with and without a wake.
- coverage cg_qreq.x_burst_wake: see cg_qreq.cp_burst (write_first crossed with each wake kind).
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
