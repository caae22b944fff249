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

See doc/architecture.rst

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
make formal                               # SymbiYosys proofs in dv/formal/
make help
```

`CONFIG` defaults to `all`. The whole design is the file list `rtl/esk_aia.f`; the tests are
listed in `dv/tests.list`, and `make test` prints one line per run, the `PERF` figures the tests
measured (also in `build/test/perf.txt`) and last `N passed, M failed`. CI runs `bash .ci/run`,
which checks the tools and runs `make lint`, `make elab` and `make test`.

## Measured results

| figure | target | measured | make target |
|--------|--------|----------|-------------|

## Known issues

One line each for a failing test, a missed target and a feature not yet built. A failing test
is written `- test <name>[.<config>]: <reason>`; `make test` reports it as XFAIL and does not
fail on it.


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
| `sw/`         | register header and driver                                                |
| `Makefile`    | the targets above                                                         |
| `.ci/run`     | the CI entry point                                                        |
