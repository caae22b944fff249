====================
Esker-AIA test plan
====================

What is tested, where, and how each result is judged. Every test listed here is a line of
``dv/tests.list`` and runs in ``make test``; the runner, ``dv/run_tests.py``, describes the pass
rule (exit status 0, a ``PASS`` line, no ``FAIL``, ``%Error`` or ``%Fatal`` line, no time-out).
Every build uses Verilator with ``--assert``, ``--x-initial unique`` and ``--x-assign unique``, and
every run ``+verilator+rand+reset+2``: the design starts from random state with its concurrent
assertions on. Every testbench has a cycle watchdog. Expected values come from the reference
model (``dv/model``) or from a testbench's own computation written from the specification, never
from the design.

.. contents::
   :local:

Reference model
===============

``dv/model``: one transaction-level model of the APLIC domains and the IMSIC files, written from
the register specification and the architecture specification: every register with its WARL
rules, delegation, source modes and pending rules, MSI address formation and the route check,
genmsi, file state, eidelivery, eithreshold and the top identity, and the level each interrupt
output settles to. It predicts every B and R response, every CSR response and every line level.
``tb_esk_model`` checks the model itself against hand-computed cases from the specification.

Unit testbenches
================

The hardest units have testbenches of their own, each with its own model of the unit's contract.

=====================  ==========================================================================
test                   what it checks
=====================  ==========================================================================
``tb_esk_file_bank``   eip/eie rows against a row model: back-to-back updates of one row on both
                       set ports, set and clear in consecutive cycles, a claim Clear against a set
                       of the same identity at offsets -3..+3, bank conflicts, ingress priority
                       (port 0 never held up by saturating CSR traffic), port-1 credits, the CSR
                       starvation guard, rescan reads, identity 0, reset under traffic and the
                       post-reset clear; every row event, CSR response and done bit
``tb_esk_top_identity``  cached top identity and lines against the AIA rules computed from a
                       behavioural file bank: sets, eie and threshold changes, claims, rescans with
                       backpressure, several banks' events to one file in a cycle; next top within
                       12 fabric cycles after a claim (``PERF next_top``)
``tb_esk_msi_notifier``  scan fairness (a bound on any source's wait), the in-flight limit, the
                       commit point swept cycle by cycle for a pending fall and for six kinds of
                       configuration write, bad targets masked until rewritten, genmsi busy, MSI
                       address formation
``tb_esk_gateway``     every source mode's rectified level and rise, F1 to F3, and the hand-over
                       across a stopped fabric clock: every edge counted once, swept against arm,
                       clock stop, restart, resume and freeze; always-on activity by A3
``tb_esk_csr_channel``  every CSR select at XLEN 32 and 64 against a register model, errors,
                       claims, line synchronizers, at several unrelated hart/fabric clock ratios
                       with random phase (``PERF claim_response``)
common cells           FIFO, arbiter, credit counter, first-set finder, synchronizers, reset
                       synchronizer, clock gate, RAM model, and the request/response crossing at
                       six clock ratios; the formal forms of the proved properties also run here
=====================  ==========================================================================

Top-level tests
===============

``dv/tb/tb_aia_top.sv`` with the class-based environment of ``dv/env`` (AXI manager agents on the
two subordinate ports with random IDs, lengths, sizes, bursts, strobes, holes, valid gaps and
response backpressure, and protocol checks; a responder on the MSI manager port; one CSR agent
per hart in its clock; the wire driver and monitor; line monitors; the scoreboard and the
coverage collector). The scoreboard checks every response against the model and each interrupt
output to reach the predicted level within the latency bound and stay there. The hart clock
period follows the seed (1.53 to 4.47 ns, unrelated to the 2 ns fabric clock) with a random phase.

=================  ================================================================================
test               stimulus
=================  ================================================================================
``smoke``          one MSI to each kind of file, one wired edge through the direct channel, claims
``aplic_regs``     every APLIC register: reset value, access rules, WARL rules, delegation views
``errors``         every error response of both subordinate ports and every illegal CSR access
``src_modes``      every source mode in MSI delivery mode, edges and levels, rectified inputs
``delegation``     static delegation to each child domain, ownership, read-zero in other domains
``random``         constrained-random traffic on all ports with backpressure and error bursts,
                   then exact checks of all state; internal and external MSIs
``reset_traffic``  a whole-block reset in the middle of random traffic, three times
``claim_race``     a claim and an MSI re-setting the same identity, the set swept -3..+3 cycles
                   around the claim's Clear at the bank
``level_drop``     a level source falling at each cycle between the notifier's scan and its commit
``cfg_race``       re-delegation and domain disable written at each cycle around the issue of a
                   message in flight
``driver``         the bare-metal driver of ``sw/`` run on the block through a DPI-C coroutine
                   bridge, every access through the agents: MSI-mode bring-up, delegation,
                   source and file setup, random edges serviced by the driver's claim loop on
                   the lines, genmsi and aperture MSIs; each interrupt claimed exactly once with
                   its identity, nothing pending at the end
=================  ================================================================================

Performance
===========

``dv/perf/tb_aia_perf.sv`` measures the requirements' targets in cycles and prints one line per
figure, ``PERF <name> <measured> <unit> target <bound>``; at tensor-array a missed bound fails
the test, at bring-up the figures are printed only (the targets are stated at tensor-array).
Figures: aperture utilization over 10,000 single-beat writes from 8 IDs to random files, with and
without CSR traffic on every hart; MSI handshake to meip/seip (fabric and hart parts); wired edge
to IMSIC pending; claim response; next top identity after a claim.

Cover points
============

``dv/coverage/esk_coverage.svh``, sampled by the monitors: source modes and delivery modes,
domaincfg, files (machine, supervisor, guest), CSR selects and operations, thresholds, response
kinds per port, and the three corner cases: the claim/set offset (-3..+3), the phase of a level
drop relative to scan and commit, and the phase of a configuration write relative to a message in
flight. ``random`` reaches the configuration-write phases but not the claim/set offsets nor the
level-drop phases other than idle; those are reached only by their directed tests.

Not covered yet
===============

* The power and quiesce controller does not exist: no Q-channel or wake agent, no power-state
  cover points, and no test of "QREQn arriving mid-burst while a wake races in" or "a cluster
  powering down with a claim crossing".
* Direct delivery mode (the IDCs) does not exist; domains are tested in MSI mode only.
* The MSI manager port's responder answers OKAY only; error responses there are not tested.
* Line, branch and toggle coverage of the RTL are not collected by ``make test``; the covergroup
  counts are read with ``verilator_coverage`` from a ``--coverage-user`` build by hand.
