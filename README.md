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

  direct-mode delivery controllers (IDCs)      power and quiesce controller:
                                               Q-channel, wake request/acknowledge per cluster
```

## Features

What is built and runs at the top level, each part checked by the tests that `make test` runs:

- IMSIC aperture (`msi_ingress`): AXI4 64-bit subordinate, 8-bit IDs, a 16-entry write buffer
  (WriteBufDepth), seteipnum_le and seteipnum_be, INCR bursts beat by beat, WRAP and FIXED bursts
  answered SLVERR, holes answered DECERR; the B response leaves only after the file update has
  committed, in AXI order per ID; one write accepted per fabric cycle.
- Interrupt files (`file_bank`): eip and eie of the machine, supervisor and guest files of every
  hart in single-port 64-bit RAM rows behind the RAM wrapper, eight banks at tensor-array, a
  three-stage read-modify-write pipeline per bank with forwarding, a scheduler that never lets CSR
  traffic hold up set traffic (a 32-cycle starvation guard serves CSR operations), a direct
  channel port with credits, and a post-reset clear of the RAMs.
- Top identities (`top_identity`): per-file row summaries and a cached top identity updated on
  every row event, a rescan that reads one marked row, eidelivery and eithreshold, meip, seip and
  the guest lines (hgeip).
- Hart CSR port (`csr_channel`): per hart an asynchronous request/response crossing, the indirect
  registers behind miselect/siselect/vsiselect (eidelivery, eithreshold, eip, eie at XLEN 32 and
  64), mtopei/stopei/vstopei reads and claims, hgeip and hgeie, the error answer for every
  illegal or unimplemented select; meip, seip, the guest vector and SGEIP through synchronizers
  in the hart's clock.
- Wired sources (`gateway`): every source through two-flop synchronizers, the AIA source modes
  (inactive, detached, Edge1, Edge0, Level1, Level0), rectified inputs and edges, and the
  always-on slice with saturating transition counters and the hand-over protocol across a
  fabric-clock stop (tested in the gateway's own testbench; nothing at the top drives it yet).
- APLIC (`aplic`): a root machine domain and the supervisor child domains of the configuration's
  domain tree, each with its AXI4 region; domaincfg, sourcecfg with delegation, the target array
  in RAM, setip/setipnum/in_clrip/clripnum/setie/setienum/clrie/clrienum, setipnum_le/_be,
  mmsiaddrcfg/h and smsiaddrcfg/h with the lock, genmsi; MSI delivery mode.
- MSI notifier (`msi_notifier`): a per-domain round-robin scan over a 64-bit word summary,
  address formation, a route check that masks a bad configuration instead of misrouting it, up to
  MsiInFlight messages in flight, the commit point and cancel rules of the architecture
  specification.
- Delivery router and AXI MSI master (`delivery_router`, `axi_master`): internal messages over the
  credited direct channel into the file bank, external ones as AXI4 writes with up to 8 IDs
  outstanding.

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

Tools: Verilator 5.052 or later, slang, Yosys with `read_slang`, Verible, SymbiYosys, Icarus
Verilog, Python 3, make and a C++ compiler.

```
make lint   [CONFIG=tensor|bringup|all]   # Verilator -Wall, slang, Verible format check
make elab   [CONFIG=tensor|bringup|all]   # Yosys: no latch, loop, undriven or multiple driver
make test   [CONFIG=tensor|bringup|all] [TESTS=name1,name2]
make soak   [CONFIG=...] [SOAK_SEEDS=1-40] [SOAK_TXNS=30000] [SOAK_PLUSARGS=+strict_lines]
make formal                               # SymbiYosys proofs in dv/formal/
make synth  [CONFIG=tensor|bringup|all]   # ASAP7 synthesis and slow-corner timing (not in CI)
make help
```

`CONFIG` defaults to `all`. The whole design is the file list `rtl/esk_aia.f`; the tests are
listed in `dv/tests.list`, and `make test` prints one line per run, the `PERF` figures the tests
measured (also in `build/test/perf.txt`) and last `N passed, M failed`; the covergroups of
the top-level tests go into the coverage database `build/test/coverage.dat` (read it with
`verilator_coverage`). The test plan is `doc/testplan.rst`. CI runs `bash .ci/run`,
which checks the tools and runs `make lint`, `make elab`, `make formal` and `make test`.
`make soak` (not in CI) runs the test `random` over the seeds `SOAK_SEEDS` with `+txns=SOAK_TXNS`
stimulus transactions a run and prints, per configuration and in total, the runs, the checked
transactions (the scoreboard's comparisons with the reference model) and the mismatches.

## Measured results

Cycle counts printed by `make test` (the `PERF` lines of the test `perf`, `dv/perf/tb_aia_perf.sv`,
at tensor-array, worst case over its repetitions and seeds 1 to 3), against the requirements'
targets. Fabric clock 2.0 ns, hart clock 2.22 ns in that test.

| figure | target | measured | make target |
|--------|--------|----------|-------------|
| AW/W utilization, 10,000 single-beat writes from 8 IDs to random files | at least 95% | 99.98% | `make test` (perf) |
| the same with CSR traffic on every hart | at least 95% | 99.94% | `make test` (perf) |
| MSI handshake to meip/seip at the hart port | 6 F + 3 H | 4 F + 2 H | `make test` (perf) |
| wired edge to IMSIC pending, subsystem idle | 14 F | 12 F | `make test` (perf) |
| claim response | 8 H | 6 H | `make test` (perf) |
| next top identity valid after a claim | 12 F | 10 F | `make test` (perf) |
| claim response, aperture one write per cycle and every other hart's CSR traffic | 8 H | not measured at tensor-array (see known issues) | `make test` (isolation) |
| claim answer to the next topei answer at the port, same load | 8 H + 12 F (21 F) | not measured at tensor-array (see known issues) | `make test` (isolation) |
| deep idle to QACTIVE on a wired edge | 3 always-on cycles | not measured | none (no power controller) |

The unit testbenches print the same kinds of figures for their units (for example
`PERF next_top` of `tb_esk_top_identity`). The test `isolation` measures at the hart port under
load (`PERF claim_response_loaded`, `PERF next_top_at_port_loaded`); at bring-up (hart clock
2.22 ns, seeds 1 and 2) it measured 7 H and 15 F.

Soak (`make soak CONFIG=bringup SOAK_PLUSARGS=`: the test `random` without its strict line rule,
seeds 1 to 40, 30,000 stimulus transactions a run, 51 rounds each): 40 runs, 1,994,898 checked
transactions, 0 mismatches at bring-up. Not run at tensor-array, and not run with the strict line
rule, under which the design fails today (known issues, test random_lines).

Synthesis with the OpenROAD flow on ASAP7 (`make synth`: synthesis, then static timing at the
slow corner, before placement: ideal clocks, no wire delay), fabric 2000 ps, hart 2222 ps,
always-on 10000 ps:

| configuration | cells | SRAM macros | worst setup slack, fabric / hart / always-on | make target |
|---------------|-------|-------------|----------------------------------------------|-------------|
| tensor | 234,789 | 16 x 256x64, 2 x 256x32 | +493.5 / +1255.2 / +6930.8 ps | `make synth CONFIG=tensor` |
| bringup | 34,989 | none | +542.5 / +1277.9 / +6930.8 ps | `make synth CONFIG=bringup` |

## Known issues

One line each for a failing test, a missed target and a feature not yet built. A failing test
is written `- test <name>[.<config>]: <reason>`; `make test` reports it as XFAIL and does not
fail on it.

- Power and quiesce controller not built: `qacceptn_o` is held 1 and `qdeny_o` follows the
  synchronized `qreqn_i` (every quiesce request is denied), `qactive_o` is held 1, `wake_req_o` is
  held 0, the gateway's arm, freeze and resume inputs are tied 0, and no clock is gated. So an
  MSI for a hart that is off raises no wake request, and deep idle is never entered.
- Deep idle to QACTIVE on a wired edge (target 3 always-on cycles): not measured, since the power
  controller does not exist; the gateway's always-on activity output rises at A3 in its own
  testbench, and a QACTIVE flop after it would make A4.
- Direct delivery mode not built (the IDCs): a domain with domaincfg.DM = 0 holds its sources'
  pending bits but delivers nothing; the target registers store the direct-mode hart index and
  IPRIO for later.
- Corner cases not tested until the power controller exists: QREQn arriving mid-burst while a
  wake races in, and a cluster powering down with a claim crossing.
- The MSI manager port drops a message whose write answers SLVERR or DECERR (the AXI master's
  unit page); no status register records it (test msi_error). The reference model does not
  model an error answer at the MSI manager port, so only msi_error (scoreboard held, port
  oracle) makes the responder answer errors; the random test's responder answers OKAY.
- A claim takes effect at its Clear in the file bank, three fabric cycles after the answer at an
  idle bank and up to the CSR starvation guard (32 cycles) later under saturating set traffic; a
  set of the claimed identity applied in that window is consumed by the claim (the hart CSR
  channel's unit page).
- test claim_race: a set of the claimed identity whose write is accepted after the hart took the
  claim answer is erased by the claim's later Clear (at bring-up under load 59 and 112 of about
  700 such sets with hart clocks of 2.73 and 1.79 ns; none with 3.31 ns, seed 3, which passes).
- test route: the control and status page (routeerrcount, routeerrlast) does not exist (DECERR);
  at bring-up guests 2 and 3 of hart 0 land on hart 1, guests 4 and above leave through the MSI
  manager port, hart indices 2 and 3 alias onto harts 0 and 1, a genmsi to a hart index that does
  not fit is delivered, and a sourcecfg write with D = 1 in the leaf domain keeps SM.
- test stable_lines: a line falls for some cycles on every claim, eie or eip write and threshold
  change while the file's top is recomputed, although a deliverable identity remains.
- test random_lines: the random test's strict line rule: a CSR hart's line falls during claims
  and other CSR accesses while a deliverable identity remains (the same finding as
  stable_lines, under random traffic).
- test no_hol: internal messages and genmsi wait for the notifier's tags, which external messages
  hold until their B: a stalled external target stops internal delivery.
- test msi_error: the control and status page (msierrstatus, the address and count registers,
  msitimeout) does not exist; an external write answered SLVERR or DECERR is dropped and its
  source not re-pended.
- Timing is known only before placement (`make synth`): no wire delay, ideal clocks, no
  recovery/removal checks, and the platform's SRAM macro libraries exist only at the typical
  corner; `make pnr` (place, route, both corners, hold) has not been run. The tightest paths are
  the APLIC port's combinational AW/AR valid-to-ready (+493.5 ps) and the ingress address decode
  from the AW inputs (+649 ps).
- CI stages not in place yet: coverage of lines and branches (90%) with the test plan's cover
  points, the mutant table, and `make pnr`.
- The loaded claim figures of the test isolation at tensor-array (PERF claim_response_loaded,
  next_top_at_port_loaded) and the run times of the new directed tests there have not been
  measured: their tensor-array runs were not made.
- The top-level tests aplic_regs, src_modes, random and reset_traffic run at bring-up only: at
  tensor-array (512 sources, 32 harts) each takes longer than the runner's 300 s limit per run.
  At tensor-array the top level runs smoke, errors, delegation, the three corner-case tests and
  the performance test.
- CI (`bash .ci/run` in a fresh clone, 8 cores) takes about 16 minutes against the ten-minute
  aim: `make lint` 61 s, `make elab` 48 s, `make formal` 3 s, `make test` 867 s, most of it the
  tensor-array builds of the top-level and performance testbenches (about 6 minutes each).
- Two behaviours that a mutation probe found unobserved are not observed by any test (test plan,
  section "Deliberate test bugs"): the delivery router's accept_ext (read only by its idle
  output, which no unit reads until the power controller exists) and the notifier's record of
  the previous cycle's domain configuration write (argued equivalent at the ports, not proved).
- Weaknesses found by review, not by a failing test: the gateway's hand-over across a fabric
  clock stop assumes the fabric clock runs more than about twice the always-on clock; an
  internal message queued behind a stalled external one in the notifier's single message port
  waits for it (no deadlock, coupled latency); the notifier offers one candidate per domain every
  two cycles.
- No register header or driver under `sw/`.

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
| `Makefile`    | the targets above                                                         |
| `.ci/run`     | the CI entry point                                                        |
