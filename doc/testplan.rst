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
                       backpressure, several banks' events to one file in a cycle; the stable line
                       in every cycle against the bank's reference: high two cycles after the row
                       event that makes an identity deliverable and while one remains, rising only
                       with one, exact while ``top_busy`` is low (so falling by then), low two
                       cycles after eidelivery 0, changing only at clock edges; after an
                       eithreshold or eidelivery write during a search it may rise late, by the
                       fall of ``top_busy``; eidelivery 0x40000000 on the M and S files of IDC
                       harts (line = random IDC input one cycle later) and its refusal elsewhere
                       (reads back 0); next top within 12 fabric cycles after a claim
                       (``PERF next_top``)
``tb_esk_idc``         the IDC unit (``esk_idc``) against an independent model written from the
                       IDC unit page, the testbench playing the APLIC (per source an owner
                       domain, target IDC, IPRIO, pending, enable and level input; IE and DM per
                       domain; configuration pulses with every change; the claimed source
                       removed in the cycle after the claim pulse; the effects of register
                       accesses held back from the cycle before a topi or claimi read's first
                       cycle to its response, since the APLIC's register slave is serial; wire
                       events in any cycle): directed claims, iforce and reserved words per IDC,
                       then random phases of source, domain and register traffic ending in quiet
                       windows. Checks from the ports only: responses one cycle after acceptance
                       with the old value; only topi and claimi reads wait; every topi/claimi
                       answer against the read's commit point (first cycle P, acceptance A: a
                       source eligible for the IDC in some cycle from P-3 to A with the
                       configuration of A, its IPRIO, passing ithreshold, and no source eligible
                       from P-1 to A better; 0 only when none such passes); the claim pulse and
                       the iforce clear of a claimi that answers 0; the read wait (at most
                       NumWords + 4 cycles, whatever the triggers do); the line rule (exact after
                       2 x (NumWords + 4) + 3 quiet cycles, no rise unless the rule held in one
                       of the two cycles before, no fall while a passing source has been eligible
                       for one rescan and one drain, low when no source at all was eligible for
                       the IDC three cycles before and iforce has been 0 for two cycles). PERF
                       lines, each against the unit page's design value (a FAIL above it):
                       ``idc_claim_next_topi`` (claim pulse to the acceptance of a topi read
                       presented right after the claimi, NumWords + 4), ``idc_read_wait``
                       (NumWords + 4), ``idc_rise_to_line`` (6), ``idc_fall_after_claim`` (claim
                       pulse to the line output low, 4). ``tb_esk_idc_toggle`` adds, per IDC, a
                       topi read while a level source of the IDC toggles every 2 to 6 cycles,
                       against the same wait bound (``PERF idc_wait_toggling``, NumWords + 4)
``tb_esk_msi_notifier``  scan fairness (a bound on any source's wait), the in-flight limit, the
                       commit point swept cycle by cycle for a pending fall and for six kinds of
                       configuration write, bad targets (also hart or guest indices that do not
                       fit the address formula) held until rewritten, genmsi busy, MSI address
                       formation; internal tags and external entries counted apart, external
                       messages never stalled by the router model
``tb_esk_gateway``     every source mode's rectified level and rise, F1 to F3, and the hand-over
                       across a stopped fabric clock: every edge counted once, swept against arm,
                       clock stop, restart, resume and freeze; always-on activity by A3
``tb_esk_power``       the power controller with the real gateway, the testbench as clock
                       controller: a quiesce and a wired edge in deep idle (QACTIVE within 4
                       always-on cycles, the edge delivered once); a fabric reset alone, pulses
                       below one fabric period to a few and of 20 to 60 always-on cycles,
                       asserted at each of 200 fabric-cycle offsets from the QREQn fall (through
                       Q_REQUEST, Q_STOPPED with the fabric clock running or stopped, and the
                       exit): every handshake answered and back in Q_RUN within a bound, a
                       request made while the reset is held denied, the port hold released, then
                       a clean quiesce accepted and a wired edge delivered exactly once in run and
                       across deep idle; the unit's assertions (Q-channel rules,
                       ``a_response_bounded``) throughout; fabric-to-always-on clock ratios 5,
                       2.3 and 30
``tb_esk_csr_channel``  every CSR select at XLEN 32 and 64 against a register model, errors,
                       claims, line synchronizers, at several unrelated hart/fabric clock ratios
                       with random phase (``PERF claim_response``); the cluster quiesce against a
                       claim in flight at 48 fabric-cycle offsets from its handshake, with the
                       hart taking answers at random (10, 40 or 100% ready per cycle) and, every
                       eighth, with the answer at the port and the hart clock stopped (the stop's
                       time-out): an answer taken at the port is never rolled back, one not taken
                       is pending again, by exactly one Set of its bit when its Clear reached the
                       bank and by none otherwise, no handshake is offered while the port is
                       closed; the sweep must reach taken answers within 8 fabric cycles of the
                       port's closing, rollbacks and the time-out
``tb_esk_axi_slice``   the AXI4 register slice, ReadChannels 1 and 0, between a manager and a
                       subordinate model with random IDs, bursts of 1 to 4 beats, valid gaps,
                       backpressure and hold periods: per channel a scoreboard of the transfers
                       held gives every cycle's output valid and payload (each transfer once, in
                       order, unchanged), input ready (low only with two held or the hold in
                       effect) and ``idle_o``; no AW or AR taken from the cycle after the hold
                       rises, W beats of taken writes pass and none ahead of a held AW is taken,
                       ``req_pending_o`` cycle-exact, every accepted access answered within 1,500
                       cycles under any hold, the read-channel ties at ReadChannels 0, reset
                       values, reset under traffic, a drain to idle; one transfer per cycle per
                       channel over 1,000 stall-free cycles (``PERF axi_slice_throughput``,
                       enforced). ``make formal`` proves the channel slice at its ports
                       (``esk_axi_slice_chan.sby``, 1- and 4-bit payloads: fill level, order,
                       stable output, ready rule, idle); ``tb_esk_axi_slice_chan`` runs that
                       harness in simulation beside the same properties as concurrent SVA
                       (``_fv_forms``: with the slice's own formal forms too). The hold, W and
                       req_pending logic of ``esk_axi_slice`` is checked in simulation only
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
output to reach the predicted level within the latency bound and stay there. meip and seip of an
IDC hart whose file has eidelivery 0x40000000 are the IDC line: their bound after a wire change,
an APLIC write or a read of an IDC structure is the direct-mode path of the specification (the
wire or the APLIC register pipeline to the IDC's inputs, the IDC's read wait for a claimi, one
rescan and one drain, the IDC and top-identity line registers, 3 H of synchronizer; named
constants in ``esk_scoreboard``, each with its source), not the notifier's bound. Since the IDC
line holds while a rescan runs and falls late by at most one rescan and one drain after the last
trigger, a later event that may be a trigger gives a line still in transition that bound again,
and a line whose expected level changes before it reached the previous one is not judged until
the previous deadline. The hart clock
period follows the seed (1.53 to 4.47 ns, unrelated to the 2 ns fabric clock) with a random phase.

=================  ================================================================================
test               stimulus
=================  ================================================================================
``smoke``          one MSI to each kind of file, one wired edge through the direct channel, claims
``aplic_regs``     every APLIC register: reset value, access rules, WARL rules, delegation views
                   (at tensor-array reserved ranges and words above NumSources by their ends)
``errors``         every error response of both subordinate ports and every illegal CSR access
``src_modes``      every source mode in MSI delivery mode, edges and levels, rectified inputs
``delegation``     static delegation to each child domain, ownership, read-zero in other domains
``random``         constrained-random traffic on all ports with backpressure and error bursts, then
                   exact checks of all state; internal and external MSIs; each domain's DM written
                   before its targets; random msiaddrcfg fields and guest indices (also unreachable
                   ones); the CSR hart's files take the aperture's MSIs and the APLIC's messages
                   (the first three sources of a round aim there) while its CSR accesses run (eip,
                   eie, eithreshold, eidelivery in every operation, topei reads and claims, hgeip,
                   hgeie), overlapping them; about a third of the accesses are overlap pairs, one
                   to three MSIs to the file on consecutive cycles (identities of the access's
                   word) and the access launched at offsets of 0 to 12 fabric cycles either way.
                   The order is judged at the ports (the scoreboard's open orders, class
                   ``esk_file_orders`` of the model): a set whose B came before the access's
                   request (an APLIC message: the scoreboard's APLIC bound from its event) is
                   before it, a set accepted after the access's response is after it, any other
                   order is legal, and the response and the state after it must come from one
                   order; states an answer leaves open are decided by the next answer that depends
                   on them, at the latest by the eip reads of every CSR hart file in the exact
                   checks. Lines whose level differs between open orders are not judged until the
                   order closes (test header). Claims followed back to back by eithreshold and eie
                   writes that land during the rescan; on a race file of another hart, claims
                   racing MSIs of one identity at offsets of 0 to 12 fabric cycles either way,
                   judged by the scoreboard's claim oracle; the external target answers out of
                   order, with long stalls and now and then SLVERR or DECERR. Size: a default per
                   configuration, or ``+txns=<n>``. ``random_lines`` adds ``+strict_lines``: the
                   scoreboard's stable-line mode (a line at the model's level must stay there, also
                   through CSR writes and rescans) and the CSR hart's lines judged at every hart
                   clock edge of each access that leaves a deliverable identity
``reset_traffic``  a whole-block reset in the middle of random traffic, three times
``claim_race``     a claim and an MSI re-setting the claimed identity under load (one aperture
                   write per cycle to the same bank, other harts' back-to-back CSR accesses), the
                   MSI's launch swept cycle by cycle from before the claim request to after its
                   answer, then steered just after the answer, then claims launched just after
                   the MSI's B, on machine, supervisor and guest files; port-level oracle from the
                   handshake times: a set accepted after the hart took the answer must stay
                   pending, a set whose B came before the claim request must be consumed, in
                   between either (the model takes the outcome read at the port)
``level_drop``     a level source falling at each cycle between the notifier's scan and its commit
``cfg_race``       re-delegation and domain disable written at each cycle around the issue of a
                   message in flight
``msiaddr_race``   mmsiaddrcfg (root source, machine file) and smsiaddrcfg (child source,
                   supervisor file) written at each cycle from 4 before a wired edge to 8 after
                   its message's issue, moving the base from the block's files to an external
                   address; the model ordered by the commit point seen at the notifier's issue;
                   at the ports: exactly one message, at the old address (the file, no external
                   write) when issued before the write's notice, else at the new address (one
                   external write at the address of the formula, data the identity, the file
                   empty); each variant must cancel at least one message between scan and issue
``driver``         the bare-metal driver of ``sw/`` run on the block through a DPI-C coroutine
                   bridge, every access through the agents: MSI-mode bring-up, delegation,
                   source and file setup, random edges serviced by the driver's claim loop on
                   the lines, genmsi and aperture MSIs; each interrupt claimed exactly once with
                   its identity, nothing pending at the end
``route``          targets that do not fit the block's files, judged at the ports (scoreboard held):
                   guest indices NumGuests+1..63 masked or refused, never on another hart or the
                   MSI manager port; hart indices that do not fit LHXW/HHXW refused from both
                   domains; an in-aperture address naming no file (tensor-array) refused; every
                   refusal counted in routeerrcount and routeerrlast; external targets beyond the
                   block's files sent to the address of the MSI address formula; more refused
                   genmsi than messages in flight, then a good one; sourcecfg D = 1 in a leaf
                   domain reads 0
``stable_lines``   the file's line sampled at every hart clock edge through back-to-back claims,
                   eie and eip writes and threshold changes that leave a deliverable identity: it
                   must never fall
``isolation``      claims of one hart while the aperture runs one write per cycle and every other
                   hart issues back-to-back CSR accesses: claim answer within 8 H and the next
                   topei answer within 8 H + 12 F of it (enforced at tensor-array, printed at
                   bring-up as PERF claim_response_loaded and next_top_at_port_loaded), a watchdog
                   on every access; hart clock 2.22 ns
``no_hol``         the external target stalled (B held, then AW held): internal messages and genmsi
                   must still be delivered while it stalls, and afterwards every external message
                   appears exactly once (scoreboard held, port oracle)
``msi_error``      SLVERR, DECERR (twice: OVF), a B timeout and a genmsi error at the MSI manager
                   port: the control and status page's msierrstatus, address, count and timeout
                   registers, the source pending again, no retry storm, the recovery by V = 1 and
                   a target rewrite, every file empty at the end (model, and a port oracle beside
                   it)
``aperture_lanes`` every strobe pattern of a 64-bit aperture beat with different little- and
                   big-endian identities, 32-bit beats at offset 4, the reserved word at offset 8;
                   every eip register read back (model)
``aplic_access``   APLIC word registers, numbers and targets written from every domain, owning or
                   not, with 32-bit beats, 64-bit beats over two registers and multi-beat INCR
                   bursts with partial and empty strobes; every range read back in bursts (model)
``ext_backpressure``  external MSIs of every domain while the external target holds AW and W,
                   holds B, answers out of order with long stalls, or is slow: each matched once
``dropped_msgs``   more route-refused genmsi and masked sources than messages in flight, then good
                   messages, which must still be delivered (model)
``idc_regs``       every IDC register and rule from the register specification: DM writable only
                   in domains with IDC harts, IDC structures of other harts and reserved words
                   read zero, idelivery/iforce/ithreshold WARL, iforce (line with topi 0, cleared
                   by a claimi that returns 0), topi order (lowest IPRIO, ties to the lowest
                   source, across source words) under ithreshold, the claimi loop, Level1
                   (pending follows the input) and Detached sources, target IPRIO WARL; the line
                   at the hart port and every value read also against the test's own values
``idc_handoff``    eidelivery 0x40000000 kept only in the M and S files of IDC harts; meip/seip
                   from the file under 1, from the IDC under 0x40000000, low under 0, for all
                   four combinations of the two sides; eight switches between 1 and 0x40000000
                   with both sides high (then both low) sampled on every hart clock edge: no
                   glitch
``idc_perf``       PERF lines of direct delivery: wired edge to meip at the hart port (10 F + 3 H);
                   the APLIC slave's read-to-read spacing after a claimi (``idc_claim_next_read``,
                   no target); claimi to the next topi at the APLIC port
                   (``idc_claim_next_topi_port``, at most the larger of that spacing and the IDC
                   budget carried to the port, NumWords + 5); the IDC's own claim-to-next-topi
                   wait is measured by ``tb_esk_idc``
``idc_race``       a claimi read racing a rising edge of another, better source and of the
                   claimed source itself (offsets -8..+24 cycles from the read's launch), and a
                   domaincfg write switching DM (offsets -4..+4), per IDC (at tensor-array the
                   first of the root and the last of S1, every other edge offset): the scoreboard held during each race; the order
                   the block shows (the claimi value, a held topi read afterwards) judged against
                   the certain windows of the read's commit point (IDC unit page: first
                   presentation after the AR handshake, acceptance before the R handshake; a
                   wire reaches the APLIC between t + F and t + 3 F) and of the slave's
                   transaction order (AR and AW at least two cycles apart), then applied to the
                   model in that order and compared; each source delivered exactly once per race
                   (claimi, or topei in MSI mode); both orders of each kind and the uncertain
                   window reached
``idc_read_toggle``  topi and claimi reads while a level source of the same IDC toggles every 2
                   to 6 cycles, faster than a rescan at tensor-array: each read must answer
                   within the test's watchdog (the APLIC round trip plus four rescans, ``PERF
                   idc_read_toggling``), with S or L, and S claimed exactly once per round
``direct_switch``  DM switched both ways with sources pending and edges in flight around the
                   domaincfg write (the window applied to the model in the order the race
                   monitor saw); drained through claimi and topei; every interrupt claimed
                   exactly once
``direct_driver``  the ``sw/`` driver's direct-mode sequence: hwcfg read, esk_aplic_direct_init,
                   direct-mode source configuration and enables, random edges serviced by
                   esk_idc_claim_loop on the lines at the hart port; each edge claimed exactly
                   once by its source number; the driver's cluster sleep and wake
``direct_random``  random direct-mode domains beside MSI-mode ones, random source modes, targets
                   and IPRIOs, wire bursts, register operations and service rounds kept apart;
                   each register operation waits out the scoreboard's APLIC bound, so that no
                   clear or IE = 0 write cancels a message the untimed model has already sent
=================  ================================================================================

The tests ``route``, ``stable_lines``, ``isolation``, ``no_hol`` and ``msi_error`` judge the
block with oracles typed from the specification at the ports; the scoreboard's ``hold_*`` knobs
take those ports' events out of the model for them (``route``, ``no_hol``), or the test checks in
addition to the scoreboard (``stable_lines``, ``isolation``, ``claim_race``, ``msi_error``). The
register offsets the tests use are typed from the register specification in ``esk_dv_pkg``, not
taken from the design's package.

Soak
====

``make soak`` (not in CI) runs the test ``random`` over seeds ``SOAK_SEEDS`` (default 1-40) at
each configuration of ``CONFIG`` with ``+txns=SOAK_TXNS`` (default 30,000 stimulus transactions
a run) and the plusargs ``SOAK_PLUSARGS`` (default ``+strict_lines``: the stable-line mode of
``random_lines``), and prints, per configuration and in total, the runs, the checked
transactions (the scoreboard's comparisons with the reference model, summed from each run's
``SCOREBOARD`` line) and the mismatches. A run without its ``SCOREBOARD`` line fails. A
mismatch is kept with its seed and analysed from the run's log.

Power tests (``dv/tests/esk_test_pwr_*.svh``) use three more agents: the Q-channel agent
(``dv/agents/qchannel``: the SoC's controller, with random request timing, and a monitor that
checks every change against the Q-channel state diagram), the clock controller
(``dv/agents/clock``: it stops the block's fabric clock in Q_STOPPED and restarts it on QACTIVE,
and stops a cluster's hart clock) and the wake responder (``dv/agents/wake``: each cluster's power
controller, with random acknowledge delay, clusters that power down with their reset held and
come back). The AXI ports, the wires and the watchdog run on the free-running fabric clock, the
block on the gated one. The checkers ``dv/assertions/esk_pwr_checker.sv`` (Q-channel rules, wake
four-phase order, no AW or AR handshake in Q_STOPPED) and ``esk_clk_gate_checker.sv`` (latched
enable stable while the clock is high, no cut pulse) are bound to the block and to every clock
gate in every top-level run. While the fabric clock is stopped the scoreboard's line checks are
held and reopen from the model after the exit.

====================  =============================================================================
test                  stimulus and oracle
====================  =============================================================================
``pwr_qch``           each Q-channel transition: accept with the clock running and stopped, deny by
                      the quiesce timeout (a B held back); bounds on the answer and the exit,
                      QACTIVE low when idle
``pwr_deny``          requests raced by a wired edge, an MSI, an APLIC read and a CSR stream at
                      0..6 always-on cycles after QREQn: at least one deny per kind, an edge not
                      denied is delivered or raises QACTIVE, nothing lost
``pwr_edge``          a wired edge in each always-on cycle from 5 before to 5 after the accept;
                      deep idle to QACTIVE (``PERF pwr_qactive_edge``, target 3 always-on cycles)
``pwr_burst``         QREQn in each beat of an 8-beat APLIC write and read burst and of a stream of
                      8 MSIs: an accept only after the whole burst or stream was answered
``pwr_deep_wired``    deep idle entered and left under random wired edges and CSR reads, the agent
                      requesting at random; every interrupt claimed at the end against the model.
                      The CSR reads come from at most 4 harts spread over the clusters, in bursts
                      of 60 to 240 always-on cycles with pauses of 100 to 300, so that requests
                      also meet a block with no CSR request waiting; at least one accept with the
                      fabric clock stopped (reach check)
``pwr_deep``          the same with MSIs at random times, also while the block is in Q_STOPPED
``pwr_wake``          cluster sleep through the page, power-down, wake on an MSI, one wake per
                      sleep period, a wake for an interrupt pending at sleep, a wake from deep idle
                      (``PERF pwr_wake_msi``, budget 6 F + 4 A)
``pwr_claim_reset``   a cluster reset 0..23 hart cycles into a claim: the identity claimed once if
                      the answer was taken more than the stated confirmation delay (synchronizer
                      plus two fabric cycles) before the reset, pending again if it was not taken,
                      either (and nothing else) within that delay
``pwr_random``        the traffic of ``pwr_deep`` with Q-channel requests and cluster sleep,
                      power-down and wake periods mixed in; 40 rounds of edges and MSIs at
                      bring-up, 80 at tensor-array (four clusters sleeping and waking in turn
                      deny many requests; the longer traffic phase keeps the reach check met)
``pwr_status``        pwrstatus read over the APLIC port after reset (light idle enabled and
                      disabled), after accepts, and after a deny of each cause of the register
                      specification, in Q_DENIED and again in Q_RUN: Busy (a B held back past the
                      quiesce timeout), AxiImsic, AxiAplic and Edge (the held B keeps the fabric
                      deciding; an MSI, an APLIC read or a wired edge once the request engaged),
                      Csr (a CSR request held at the port by stopping its cluster clock), Wake
                      (a sleeping cluster's wake request not acknowledged), Late (a CSR request
                      swept in 1 ns steps over the accept; Csr or Late, Late at least once);
                      clstatus asleep, with the wake request raised, after its handshake and
                      after SLEEP = 0. Every read against the model, given the answers seen at
                      the Q-channel port and the causes each step can provoke
``pwr_fab_reset``     the fabric reset alone (rst_fabric_ni) in Q_REQUEST before the decision, in
                      Q_STOPPED with the clock stopped and in Q_EXIT: the request answered and the
                      Q-channel back in Q_RUN within the quiesce timeout (1024 F) plus the idle
                      bounds of the release; an MSI and a wired edge claimed before and after each
                      reset, then an idle request accepted and left; the model reset with the
                      fabric. A step that hangs is reported and the whole block reset
====================  =============================================================================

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
flight. ``random`` reaches the configuration-write phases; it races claims against sets on its
race file, but which claim/set offsets it reaches has not been read from the coverage database;
it reaches no level-drop phase other than idle, which only ``level_drop`` reaches.

``dv/coverage/esk_idc_coverage.svh``, sampled by the APLIC port, CSR and wire monitors ahead of
the scoreboard: delivery mode crossed with source mode and owner domain (per wire change,
setipnum write and claimed source), the IDC's ithreshold class crossed with iforce, with
idelivery and with "topi found a source" (per topi or claimi read), and each eidelivery value
written (0, 1, 0x40000000, other) crossed with the file kind and whether the hart has IDCs.

``dv/coverage/esk_pwr_coverage.svh``, sampled by the Q-channel monitor, the wake responder and
the block's fabric clock: every Q-channel state and transition, accept and deny by the recorded
denial cause, QACTIVE rises by state, each light-idle clock gate closing (file bank, notifier,
cluster) in and out of Q_RUN, each entry into Q_STOPPED by clock stopped and each gate's state,
and cluster sleep, wake and power-down crossed with a claim in flight; each pwrstatus read that
the model judged by state (Q_RUN, Q_DENIED), "denied", the cause of a denied request (every
cause of the register specification) and the cause kept after a later accept (None and every
cause), and each judged clstatus read by ASLEEP, WAKE and PENDING (``pwr_status``).

Deliberate test bugs (mutants)
==============================

Each row below is a deliberate test bug: a one-line fault applied to a copy of the design in a
temporary build folder, never to the design itself and never behind a switch, to show that a
test observes the behaviour of that line. They cover the behaviours that an earlier mutation
probe found unobserved by every test. Each copy was run at bring-up against the test named
(``dv/run_tests.py --config bringup --tests <test>`` in the copy, seeds 1 and 2), which passes
on the design as it is.

.. list-table::
   :header-rows: 1

   * - line
     - old text
     - new text
     - result
   * - ``esk_msi_ingress.sv`` 192 (seteipnum_be strobes)
     - ``(w_head.strb[7:4] == '1)``
     - ``(w_head.strb[7] == 1'b1)``
     - ``aperture_lanes`` fails (172 and 182 mismatches: eip after partial upper strobes)
   * - ``esk_delivery_router.sv`` 80 (accept_ext)
     - ``msg_valid_i & ~msg_i.internal & ext_push_ready;``
     - ``msg_valid_i & ~msg_i.internal;``
     - survives ``ext_backpressure`` (AW held: the external queue full). Proved equivalent at
       the router's ports by ``make formal`` (``dv/formal/esk_delivery_router_mut.sby``: the
       router and a copy with this line, written by ``dv/formal/mutant.py`` into the proof's
       work folder, side by side in the bring-up configuration, the same free inputs, reset in
       the first cycle as the only assumption; every control output equal in every cycle, the
       set request and the external message equal while valid; abc pdr). ``accept_ext`` is now
       read only by the simulation-only assertion that it never coincides with ``accept_int``,
       which holds in both copies, so the line is dead in the netlist. The proof reads the
       design as synthesized; the same miter with ``credit_avail`` removed from
       ``accept_int`` fails, so it can fail
   * - ``esk_msi_notifier_tags.sv`` 112 (tag release of a dropped message)
     - ``in_use_d[drop_tag_i] = 1'b0;``
     - ``in_use_d[drop_tag_i] = 1'b1;``
     - ``dropped_msgs`` fails (1,018 mismatches: genmsi Busy stays set, later messages lost)
   * - ``esk_msi_notifier.sv`` 131 (previous domain configuration)
     - ``prev_dom_q       <= dom_cfg_wr_i;``
     - ``prev_dom_q       <= '0;``
     - survives ``cfg_race``, ``level_drop``, ``random``, ``dropped_msgs``,
       ``ext_backpressure``, ``smoke`` and ``delegation`` (19 runs) and
       ``tb_esk_msi_notifier`` (seeds 1 to 3 at both configurations). Not equivalent: the
       behaviour is observable at the notifier's ports and, through them, at the block's. A
       bounded model check of the notifier against the copy (bring-up, both fed by one
       stimulus, each with its own pending bits cleared by its own ``msi_sent``, target reads
       answered in the next cycle, IE and DM set, domain configuration writes at least four
       cycles apart; not part of the repository) found at depth 7: source 32 of domain 1
       pending from cycle 2 and a ``dom_cfg_wr`` of domain 1 in cycle 2 that changes nothing.
       The design drops the candidate chosen in cycle 3 from the summary of cycle 2 (the unit
       page's staleness rule), scans the source again and reads its target in cycle 7; the copy
       reads it in cycle 4 and issues the message in cycle 7, three cycles ahead of the design,
       so the IMSIC pending bit (or the external write) comes three cycles earlier. A test that could catch it: in
       ``tb_esk_msi_notifier``, a directed sequence that pends a source and writes its domain's
       configuration unchanged in the cycle its pending bit becomes visible, with the check,
       from the staleness rule, that no target read of the source comes in the next two cycles
       (the candidate is dropped and scanned again); at the block, the same timing through a
       wired edge and an unchanged domaincfg write, judged by the wired-edge-to-pending figure
       against the budget plus the rescan. Not written: the tests have another owner
   * - ``esk_file_bank.sv`` 317 (the claim's stand-in in the clock request)
     - ``~(&cluster_idle_i);``
     - ``1'b0;``
     - ``smoke`` fails at seeds 1 to 3 (bring-up): ``a_bank_gate_open`` of ``esk_aia_top``, a
       claim reaches the file bank while its light-idle gate is closed
   * - ``esk_msi_notifier.sv`` 704 (the domain configuration write's stand-in in the clock
       request)
     - ``src_cfg_wr_valid_i | ~aplic_idle_i |``
     - ``src_cfg_wr_valid_i | 1'b0 |``
     - ``smoke`` and ``cfg_race`` fail at seeds 1 to 3 (bring-up): ``a_notifier_gate_open`` of
       ``esk_aia_top``, a ``dom_cfg_wr`` pulse reaches the notifier while its gate is closed
   * - ``esk_aplic_axi.sv`` 214 (beats left of a write burst)
     - ``len_d     = len_q - 8'd1;``
     - ``len_d     = '0;``
     - ``aplic_access`` fails: the APLIC slave answers B before the burst's last W beat and
       takes the next beats as new bursts (protocol mismatches from 4 us), then hangs, ended by
       the testbench's cycle watchdog (``+watchdog_cycles=300000``; the test takes about
       9,500 cycles)
   * - ``esk_aplic_src.sv`` 119 (domain ownership of a register operation)
     - ``(owner_q[i] == op_dom_i) & (sm_q[i] != SmInactive);``
     - ``(sm_q[i] != SmInactive);``
     - ``aplic_access`` fails (3 and 10 mismatches: a non-owning domain's setie/setip writes
       take effect)
   * - ``esk_aplic_regs.sv`` 474 (registered word select)
     - ``op_word_sel_d[idx_q[WordW-1:0]] = 1'b1;``
     - ``op_word_sel_d[0] = 1'b1;``
     - ``aplic_access`` fails (16 mismatches: word registers above word 0 written into word 0)
   * - ``esk_file_bank_rmw.sv`` 261 (eip forwarding from S3 to S2)
     - ``eip_old = s2_fwd_q ? s3_eip_q : eip_rdata;``
     - ``eip_old = (s2_fwd_q && !(s2_kind_q == OpCsr && s3_kind_q == OpSet)) ? s3_eip_q :
       eip_rdata;``
     - ``random`` (seeds 1 to 3) and ``random_lines`` (seeds 1 and 2) fail, all five runs (13,
       10, 3, 13 and 1 mismatches: a set lost behind a CSR access of its row, seen in the
       access's old value, a later eip read, or a topei read or claim). The same two tests as
       they were before their overlap pairs and open orders pass all five runs on this copy.

Not covered yet
===============

* Power: the reference model has no power states: the power oracles are port-level, from the
  power controller unit page; pwrstatus and the ASLEEP and WAKE bits of clstatus are predicted
  only from the Q-channel answers and handshakes that a test reports to the model
  (``pwr_status``), and are not judged in the other tests. The light-idle bit is judged only with
  the block idle (1 while enabled) and with light idle disabled (0).
  A cluster quiesce against a claim's answer at the hart port is tested by the unit testbench
  ``tb_esk_csr_channel`` only, not at the top level.
* Direct delivery: two direct-mode domains sharing one hart line at one privilege level (no
  shipped configuration has two).
* CSR accesses overlapping sets of the same file (``random``, open orders): the lines of the
  CSR hart whose level differs between the orders still open are not judged in that window
  (neither the scoreboard's line rule nor the strict rule of ``+strict_lines``), only within
  the close bound after it; an hgeip or hgeie access never overlaps an aperture MSI to a guest
  file (it waits for them, and they for it), and an hgeip read does not compare the bits of
  guest files with open sets or that took an APLIC message during the read; at most three
  aperture writes per file are open at once. An APLIC message's order is open for the whole
  APLIC bound after its event, not from the block's commit point. Which orders the accesses
  reach (set before, after, both ways open) is counted only in total (``TEST random:`` line),
  not per kind of access in the coverage database.
* Direct delivery: a claimi read racing an edge or a DM switch is not tested (the untimed model
  takes a read at its AR; the tests keep such reads apart from wire changes), nor two
  direct-mode domains sharing a hart's line at one privilege level (no shipped configuration
  has two). The random direct-mode test does not switch DM (``direct_switch`` does).
* Line, branch and toggle coverage of the RTL are not collected by ``make test``; the covergroup
  counts are read with ``verilator_coverage`` from a ``--coverage-user`` build by hand.
