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
                       post-reset clear (one cycle per RAM row, the RAM rows computed from the
                       unit page's "RAM layout" rule); every row event, CSR response and done
                       bit; the rescan ready against the skid register rebuilt from the ports (a
                       read offered to a bank whose ``rescan_free_o`` bit is low waits there).
                       The row key and bank mapping that route the stimulus to the bank ports and
                       place each row event are typed from the file bank unit page (section
                       "Banking"), not taken from the design's package, and checked at the start
                       against that section's formulas for the two shipped configurations and
                       its bijection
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
                       events in any cycle): directed claims, iforce and reserved words per IDC;
                       per IDC and for a topi and a claimi read, a rescan trigger of the page's
                       kinds that can meet a waiting read (the cached level source falling, an
                       IPRIO rewrite of the cached source with its src_cfg_wr, a domaincfg
                       rewrite, a DM switch to MSI delivery) in every cycle from two before the
                       read's first cycle P to two after the bound, the read made to wait by a
                       rise in P-1, a topi read presented in the cycle after its acceptance;
                       then random phases of source, domain and register traffic ending in quiet
                       windows. Checks from the ports only: responses one cycle after acceptance
                       with the old value; only topi and claimi reads wait; every topi/claimi
                       answer against the read's commit point (first cycle P, acceptance A: a
                       source eligible for the IDC in some cycle from P-3 to A with the
                       configuration of A, or with the configuration of P while it lasted, its
                       IPRIO, passing ithreshold, and no source eligible from P-1 to A with
                       unchanged configuration better; 0 only when none such passes); held
                       triggers: a trigger after P leaves the read's acceptance cycle unchanged,
                       a read presented in the cycle after the acceptance of one that held a
                       trigger waits, and after a held IPRIO rewrite it answers the second
                       source; the count of reads that met a held trigger (the IDC's internal
                       held flag, read for coverage only) is printed and must not be 0; the
                       claim pulse and the iforce clear of a claimi that answers 0; the read
                       wait (at most NumWords + 4 cycles, whatever the triggers do); the line
                       rule (exact after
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
                       against the same wait bound (``PERF idc_wait_toggling``, NumWords + 4),
                       and leaves out the held-trigger scenario (its stimulus does not depend
                       on the seed)
``tb_esk_msi_notifier``  scan fairness (a bound on any source's wait), the in-flight limit, the
                       commit point swept cycle by cycle for a pending fall and for six kinds of
                       configuration write; the staleness rule at exact cycles: a source eligible
                       from cycle v and an unchanged domaincfg or sourcecfg write of it (and of
                       another domain or source) in v-2 to v+7, every target read and sent
                       notice of the source compared with the cycles that the unit page's stage
                       table, staleness, tag and commit rules give (commit in F9, notice in
                       F10); the testbench plays the APLIC's side of the commit point (the
                       offered source commits and its pending bit clears where it is eligible in
                       the offered domain with no configuration pulse of it or its domain), every
                       sent notice names its commit of the cycle before, and the messages leave
                       in commit order; bad targets (also hart or guest
                       indices that do not
                       fit the address formula) held until rewritten, genmsi busy, MSI address
                       formation; internal tags and external entries counted apart, external
                       messages never stalled by the router model. The aperture decode of the
                       reference (region spans, guest_sel_w, file numbers) is typed from the
                       register specification (section "IMSIC aperture"), not taken from the
                       design's package
``tb_esk_gateway``     every source mode's rectified level and rise, F1 to F3, and the hand-over
                       across a stopped fabric clock: every edge counted once, swept against arm,
                       clock stop, restart, resume and freeze; always-on activity by A3. Around a
                       mode change (gateway unit page, section "Source modes and
                       rectification"): in the cycle of ``src_mode_chg_i`` the level is checked
                       against the old mode and a rise allowed only where the old mode rectifies
                       (the APLIC ignores that rise); from the next cycle on the level is checked
                       against the new mode, and a transition sampled one cycle before the change
                       must rise in the new mode; one sampled two cycles before may rise if the
                       old or the new mode rectifies it to 1, one sampled three cycles before
                       only if the old mode does
``tb_esk_power``       the power controller with the real gateway, the testbench as clock
                       controller: a quiesce and a wired edge in deep idle (QACTIVE within 4
                       always-on cycles, the edge delivered once); a fabric reset alone, pulses
                       below one fabric period to a few and of 20 to 60 always-on cycles,
                       asserted at each of 200 fabric-cycle offsets from the QREQn fall (through
                       Q_REQUEST, Q_STOPPED with the fabric clock running or stopped, and the
                       exit): every handshake answered and back in Q_RUN within a bound, a
                       request made while the reset is held denied, the port hold released, then
                       a clean quiesce accepted and a wired edge delivered exactly once in run and
                       across deep idle; then the always-on reset alone in Q_RUN (the fabric
                       half out of reset) and the same clean quiesce and edge paths after it;
                       the unit's assertions (Q-channel rules, ``a_response_bounded``)
                       throughout; fabric-to-always-on clock ratios 5, 2.3 and 30. ``make
                       formal`` proves the always-on Q-channel state machine alone
                       (``esk_power_aon.sby``) against models of the Q-channel controller, the
                       fabric half and the gateway: QACCEPTn and QDENY change only as the AMBA
                       Low Power Interface allows, never both answers, the outputs follow the
                       state, and every wait is left within 40 cycles (Q_REQUEST, Q_EXIT,
                       Q_CONTINUE, and Q_STOPPED or Q_DENIED once QREQn is high), with fabric
                       resets at any time; its cover task reaches every state, both ways back to
                       Q_RUN and a fabric reset in Q_STOPPED. The fabric half model takes a
                       request within one always-on cycle, as the clock rule (fabric more than
                       twice the always-on clock) makes it. A copy that waits in Q_STOPPED on a
                       wake in progress fails the bound, and one that drops QACCEPTn in
                       Q_CONTINUE fails the Q-channel rules
``tb_esk_csr_channel``  every CSR select at XLEN 32 and 64 against a register model, errors,
                       claims, line synchronizers, at several unrelated hart/fabric clock ratios
                       with random phase (``PERF claim_response``); the cluster quiesce against a
                       claim in flight at 48 fabric-cycle offsets from its handshake, with the
                       hart taking answers at random (10, 40 or 100% ready per cycle) and, every
                       eighth, with the answer at the port and the hart clock stopped (the stop's
                       time-out): an answer taken at the port is never rolled back, one not taken
                       is pending again, by exactly one Set of its bit when its Clear reached the
                       bank and by none otherwise. The port rules are judged from the quiesce
                       handshake at the ports (unit page, "Clocks, resets, quiesce and
                       rollback"): an answer offered at the hart port stays until taken, and may
                       be withdrawn only StopTimeout (128) fabric cycles or more after the quiesce
                       request (the stop time-out and the crossing reset); no handshake is offered
                       from the acknowledge's rise to the request's fall (the design's port
                       enable is read only as an extra assertion); the lines are judged through
                       the quiesce (the line synchronizers are reset by the cluster's reset only),
                       with a stopped hart clock from its restart on; the sweep must reach answers
                       taken within 17 fabric cycles before the acknowledge (8 before the close),
                       rollbacks and the time-out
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
                       six clock ratios; the formal forms of the proved properties also run here.
                       ``make formal`` proves the FIFO's ordering and no-loss
                       (``esk_fifo_order_chk``: one entry, chosen by a free input, followed from
                       push to pop: still stored, offered at the head, popped with its data;
                       a push passing through an empty fall-through FIFO in its own cycle and a
                       push in a flush cycle are not followed) at depths 1, 3 and 4, both
                       modes, with cover tasks reaching full, both pointers' wrap, a followed
                       entry popped behind a full FIFO and one flushed; and the credit counter's
                       conservation against a receiver model (counter and receiver credits
                       always add up to MaxCredits), with a cover task. ``tb_esk_fifo`` runs the
                       ordering checker on every configuration, following random pushes, and
                       ``tb_esk_credit_cnt`` the conservation property as concurrent SVA. The
                       FIFO's two properties that restated an assign (no push when full, no pop
                       when empty) were dropped. A copy with the pop data read at the write
                       pointer fails the ordering proof (``a_fv_order_data``), and one whose
                       take wins over a simultaneous give fails the conservation proof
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
the previous deadline; but when the model leaves no source at all eligible for the hart's IDCs
at the line's level, the fall is judged by the IDC unit page's own bound (section "Line": low 3
cycles after the last eligible source left ``idc_pend``, whatever rescans run; the event's path
to ``idc_pend``, a claimi's one cycle from its claim pulse, the top-identity line register and 3
H), and no later trigger extends it. For a claimi the path also counts the APLIC AXI front end's
take of the AR and its per-beat decode before the register pipeline's accept, one cycle each
(the APLIC unit page, "AXI slave behaviour", names both steps but gives no cycle count; without
them ``direct_driver`` at tensor-array, seed 1, saw seip fall one fabric cycle after the bound).

Line rules in every top-level test: the scoreboard's stable-line mode is the default (the strict
line rule that ``+strict_lines`` used to select: a line at the model's level must stay there
until the model's level changes, also through CSR writes and rescans; a CSR write's lines wait
for its response and are then due within 24 F + 4 H). A test holds a hart's lines
(``hold_lines``) only for its own port oracle (the race and power-corner tests) or, in
``pwr_deny``, ``pwr_edge``, ``pwr_fab_reset`` and ``pwr_sleep_reset``, across a wired edge that
the gateway holds through a Q-channel handshake, a Q_STOPPED with the fabric clock running or a
fabric reset, none of which the untimed model follows (without the hold, ``pwr_deny`` at
bring-up sees meip rise after the APLIC bound of an edge that raced a request). While the block's fabric clock is stopped (deep
idle) every hart's lines must hold the level they show 3 hart edges after the stop (the line
synchronizer, common cells page) until the restart, held harts included; from the restart to the
Q-channel pins' return to Q_RUN they are not judged, then every window reopens from the model
with the APLIC bound. A cluster asleep is judged as in run while its hart clock runs (the
quiesce resets its crossings, not its line synchronizers); a cluster in reset gives no sample and
is left out of the end-of-step line checks, and from its reset's release the windows reopen
within 7 hart edges (reset synchronizer and line synchronizer, each 2 edges and one more at a
metastable edge, and the sample). The hart clock
period follows the seed (1.53 to 4.47 ns, unrelated to the 2 ns fabric clock) with a random phase.

Two rules of the scoreboard hold in every top-level test. genmsi Busy, which the untimed model
always reads as 0, is judged at the ports: a genmsi read whose AR came after the genmsi write's B
must read Busy 1 while the genmsi's external write has not been answered at the MSI manager port
(nor come within 8 cycles of msitimeout) at its R, and Busy 0 once the APLIC bound of the write has
passed, no external MSI of the domain is predicted or unanswered and an external genmsi's B came
16 fabric cycles before its AR (``GenmsiDoneSlack``). A source message the model sent that a later
APLIC write within the APLIC bound would make ineligible is recorded (the clear window of
``clear_race``, for internal messages in every test): when the line of its file at the hart port
shows it (low at the write, and in the model high with the message and low without it), the
scoreboard resolves it after ``ClearToLine`` past the write's B from the line (risen: sent; not:
cancelled, so that a later rise is a line mismatch); otherwise it is taken as sent, as the model
was before, and counted (``SCOREBOARD clear records`` line).

The port rule of the race tests (``esk_race_window``) was run against deliberate test bugs, each
on a copy of the repository (none is in it), at bring-up, seeds 1 to 3: an edge-to-commit budget
of 4 cycles instead of 14 fails level_drop on every seed (pulses of 5 cycles not delivered); a
budget of 0 together with a write counted first up to 20 fabric cycles after the edge's sample
fails cfg_race, msiaddr_race, direct_switch and level_drop on every seed (edges delivered although
their write was counted first; pulses within no budget not delivered; the sweeps' class counts);
a write counted first up to 10 cycles after the sample fails cfg_race and msiaddr_race through
their class counts only, since the design's write then still takes effect before the commit.

=================  ================================================================================
test               stimulus
=================  ================================================================================
``smoke``          one MSI to each kind of file, one wired edge through the direct channel, claims
``aplic_regs``     every APLIC register: reset value, access rules, WARL rules (reserved SM
                   encodings in the root and in a child), delegation views
                   (at tensor-array reserved ranges and words above NumSources by their ends)
``errors``         every error response of both subordinate ports (reserved bursts to holes too,
                   INCR beats past a 4 KiB page at the APLIC slave) and every illegal CSR access;
                   hgeip and hgeie from S, a guest and encoding 3; mtopei and stopei claims by
                   csrrs and csrrc
``src_modes``      every source mode in MSI delivery mode, edges and levels, rectified inputs
``delegation``     static delegation to each child domain, ownership, read-zero in other domains
``child_modes``    each child domain in MSI delivery mode: a delegated source left inactive and then
                   made detached; its wire raised, dropped and pulsed in each mode (ignored:
                   sourcecfg, setip and target of every domain read exactly after each step, the
                   lines), then setipnum of the detached source and its claim, against the model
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
                   order, with long stalls and now and then SLVERR or DECERR. APLIC reads during
                   the traffic are compared except the setip and in_clrip bits and the target
                   registers of sources with an event in flight (the scoreboard's
                   ``src_in_flight``: within the APLIC bound of a wire change, a message or the
                   end of an external write of the source, or an external MSI of it predicted or
                   unanswered); genmsi Busy is judged by the scoreboard's port rule (every test:
                   1 while the AR came after the genmsi write's B and its external write is
                   unanswered at the MSI manager port at the R, 0 once the APLIC bound of the
                   write has passed, no external MSI of the domain is open and an external
                   genmsi's B came 16 cycles before the AR); the run fails if no Busy bit was
                   judged. Size: a default per
                   configuration, or ``+txns=<n>``. The strict line rule is on: the scoreboard's
                   stable-line mode (a line at the model's level must stay there, also through CSR
                   writes and rescans) and the CSR hart's lines judged at every hart clock edge of
                   each access that leaves a deliverable identity. ``random_lines`` is ``random``
                   on seeds 4 and 5 (its ``+strict_lines`` is the default now)
``reset_traffic``  a whole-block reset in the middle of random traffic, three times
``claim_race``     a claim and an MSI re-setting the claimed identity under load (one aperture
                   write per cycle to the same bank, other harts' back-to-back CSR accesses), the
                   MSI's launch swept cycle by cycle from before the claim request to after its
                   answer, then steered just after the answer, then claims launched just after
                   the MSI's B, on machine, supervisor and guest files; port-level oracle from the
                   handshake times: a set accepted after the hart took the answer must stay
                   pending, a set whose B came before the claim request must be consumed, in
                   between either (the model takes the outcome read at the port). At
                   tensor-array the bring-up density (every race file of both race harts, four
                   sweeps, 64 and 8 steered attempts) is dealt over 8 shards, one (race hart,
                   file) pair each (``claim_race``, ``claim_race_shard1..7``), each reaching
                   every class
``level_drop``     a level source pulsed for 1 to max(P, 14) + 3 fabric cycles (P: a calibration's
                   rise-to-issue latency, placement only), each width at two phases against the
                   hart clock; port oracle: the width between the first synchronizer samples of
                   the rise and the fall; wider than the edge-to-commit budget (14 fabric cycles,
                   the requirements' wired-edge target from that sample) the message must be
                   delivered, else either; the identity's eip bit read at the hart port (the
                   scoreboard holding that access) decides, the pulse is applied to the model in
                   that order, and the eip word, setip, in_clrip, topei and claims are compared
                   through the scoreboard; the race monitor's views (no issue while pending is
                   clear, at most one issue) stay as extra assertions; fails unless the sweep
                   had pulses within the budget that sent and that did not, one beyond it, and
                   falls between scan and issue and after the issue (race monitor, coverage)
``cfg_race``       re-delegation and domain disable (root, Edge1 source aimed at hart 0's machine
                   file) written from L + 4 cycles before a wired edge to max(P, 14) + 8 after it
                   (L the write's launch-to-B latency, P the edge-to-issue latency of a
                   calibration, placement only); port oracle (``esk_race_window``): a write whose
                   B came no later than the edge's first synchronizer sample must win (identity
                   not delivered), an edge sampled more than the edge-to-commit budget (14 fabric
                   cycles) before the write's AW must be delivered, in between either order; the
                   identity's eip bit read at the hart port (scoreboard holding it) decides, the
                   edge and the write are applied to the model in that order, and the B, the eip
                   word, setip, setie and sourcecfg in both domains, topei, claims and lines are
                   compared; the race monitor's views (at most one issue, none after the write's
                   notice) stay as extra assertions; fails unless each variant reached both
                   certain classes and both outcomes of the open one
``clear_race``     31 pending sources of the root domain, a third aimed at machine files (the
                   highest of them alone at the last hart's, the others at hart 0's), the rest at
                   external addresses (one AW each), released at
                   once by an IE = 1 write; d fabric cycles after the release's write handshake,
                   d from 0 to the scoreboard's APLIC bound at the release plus 8, one clear per
                   attempt, every kind at every d (at tensor-array one kind per d, in turn,
                   unless ``+all_kinds``): clripnum, in_clrip (three sources), clrie (two) or
                   clrienum, domaincfg IE = 0, sourcecfg (delegation or Inactive), aimed at the
                   last sources in scan order, internal and external in turn. Oracle: the
                   scoreboard's clear window (the model evaluates the clear as if the message had
                   not been sent; a source it would make ineligible may have been sent or
                   cancelled): an external cleared source sent at most once, its AW at the MSI
                   manager port at most ``ClearToAw`` (2) fabric cycles after the clear's B, else
                   cancelled in the model and any later write a mismatch; an internal one
                   resolved from its eip bit read at the hart port, and one whose file's line
                   shows it (the last hart's file) and that was sent must have raised the line
                   at the hart port within ``ClearToLine`` (12 F, plus 2 F per message tag and
                   aperture write outstanding, plus 4 H) of the clear's B; every other source sent
                   exactly once; after restoring (setie, IE = 1, a new sourcecfg) setip, setie,
                   sourcecfg and target, claims, and a topei read once the scoreboard's bound of
                   the last send has passed (no second delivery) against the model. Fails when
                   no clear landed while a cleared source was eligible and not yet issued (race
                   monitor count, coverage only), or when no cleared source was sent or none was
                   cancelled over the sweep, or when no internal record was judged by the line;
                   prints the sweep's counts (``TEST clear_race: sweep``)
``msiaddr_race``   mmsiaddrcfg (root source, machine file) and smsiaddrcfg (child source,
                   supervisor file) written from L + 4 cycles before a wired edge to max(P, 14) +
                   8 after it, moving the base from the block's files to an external address;
                   port oracle (``esk_race_window``): a write whose B came no later than the
                   edge's first synchronizer sample must win (new address), an edge sampled more
                   than 14 fabric cycles before the write's AW goes to the old address, in
                   between either; exactly one message, decided at the ports: one write at the
                   MSI manager port (new address, at the address of the formula, data the
                   identity) or the identity pending in the file at the hart port (old address),
                   never both or none; the model ordered by that outcome, then the B, the
                   external write, the eip word, topei and claims against it; the race monitor's
                   views (one issue, never in the notice's cycle) stay as extra assertions; each
                   variant must reach both certain classes, both open outcomes, and a message
                   cancelled between scan and issue (race monitor, coverage)
``driver``         the bare-metal driver of ``sw/`` run on the block through a DPI-C coroutine
                   bridge, every access through the agents: MSI-mode bring-up, delegation,
                   source and file setup, random edges serviced by the driver's claim loop on
                   the lines, genmsi and aperture MSIs; each interrupt claimed exactly once with
                   its identity, nothing pending at the end
``route``          targets that do not fit the block's files, judged at the ports (scoreboard held):
                   guest indices NumGuests+1..63 refused (no file of the block is the target's
                   own), never on another file or the MSI manager port; hart indices that do not fit LHXW/HHXW refused from both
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
                   registers, the source pending again (after the time-out too, whose late B
                   records and re-pends nothing), no retry storm, the recovery by V = 1 and
                   a target rewrite, every file empty at the end (model, and a port oracle beside
                   it); msiaxattr written first, so every external write's AWPROT, AWCACHE and
                   AWQOS are judged against a value other than the reset one
``aperture_lanes`` every strobe pattern of a 64-bit aperture beat with different little- and
                   big-endian identities, 32-bit beats at offset 4, the reserved word at offset 8;
                   every eip register read back (model)
``aplic_access``   APLIC word registers, numbers and targets written from every domain, owning or
                   not, with 32-bit beats, 64-bit beats over two registers and multi-beat INCR
                   bursts with partial and empty strobes; every range read back in bursts; last,
                   six writes queued while BREADY is held low (the slave waits with its B) (model)
``aplic_bursts``   APLIC INCR bursts the other tests do not make, in every domain: 32-bit bursts
                   of 2 to 8 beats over setie, setip and target words, written and read; 64-bit
                   bursts, written and read, from one or two beats below each 4 KiB boundary of
                   the region to one to three beats past it (SLVERR, no effect for those beats),
                   with data that would change the start page's first registers; the domain's
                   registers read back (model)
``ext_backpressure``  external MSIs of every domain while the external target holds AW and W,
                   holds B, answers out of order with long stalls, or is slow: each matched once
``dropped_msgs``   more route-refused genmsi and masked sources than messages in flight, then good
                   messages, which must still be delivered (model)
``repend_stale``   an external MSI answered SLVERR (the target late by 800 cycles, the MSI
                   responder's per-target mode) after its source was re-delegated to the first
                   child domain and set up there, after the child domain switched to direct mode,
                   after a target rewrite, after an SM change (Edge1 to Edge0), and with nothing
                   written meanwhile; and a B time-out (msitimeout 300, a target that never
                   answers until released) after a target rewrite: only the SLVERR with nothing
                   written meanwhile re-pends and holds its source; in the other cases setip
                   stays 0 (the IDC's topi too), the late B of the time-out completes nothing,
                   and the next wire edge is delivered once to the source's current target; the
                   error record read and cleared after each case (model: the stale rule of
                   esk_aplic_model::msi_failed; port counts of the writes per target)
``genmsi_stall``   every external entry held by a target that never answers: the external
                   domain's genmsi stays Busy and writes nothing, while the genmsi of every
                   domain of the other privilege level (internal then) to its own files clears
                   Busy and is delivered (line, claim); then the
                   target answers and the waiting genmsi completes; once with the root external
                   and the child domains internal, once the other way round (Busy at the port,
                   the rest against the model)
``ext_timeout``    msitimeout 300: waves of AxiMstOutstanding messages to a target that never
                   answers (three times the entries), each wave timed out (error record, the
                   sources re-pended and held), then a message to a healthy target must leave
                   within 200 cycles; a target answering SLVERR 700 cycles after its write, its
                   entry taken by a healthy message before the late B, which records and
                   re-pends nothing; the silent targets released at last (late B, in ID order);
                   no AWID used again while a write of it owes its B (responder's id_reuse)
``route_sweep``    from the ports, sLHXS 0..7 times hart index 0..15 times guest index 0..7 of a
                   source of the first child domain (1,024 settings) and mLHXS 0..7 times hart
                   index 0..15 of a root source (128), the other msiaddrcfg fields of the
                   block's own layout, every file of every hart delivering the identity: each
                   message delivered only to the file its target names, else refused
                   (routeerrcount and routeerrlast read after each setting) or sent out when
                   its address leaves the aperture, all against the model; the test prints the
                   settings whose refusal count at the port differs from the model's
``idc_regs``       every IDC register and rule from the register specification: DM writable only
                   in domains with IDC harts, IDC structures of other harts and reserved words
                   read zero, idelivery/iforce/ithreshold WARL (topi under the maximum
                   ithreshold), iforce (line with topi 0, also under ithreshold 1, cleared by a
                   claimi that returns 0), topi order (lowest IPRIO, ties to the lowest
                   source, across source words) under ithreshold, the claimi loop, Level1
                   (pending follows the input) and Detached sources, target IPRIO WARL; per
                   domain, a pending source aimed at hart indices that are not its IDC harts
                   (NumIdcHarts, each IDC hart plus the power of two at or above NumIdcHarts,
                   the last hart, 16383): the target reads back, no IDC shows the source and it
                   stays pending, until it is aimed at an IDC hart and delivered there; the line
                   at the hart port and every value read also against the test's own values.
                   At tensor-array hart index NumIdcHarts (4) has the two low bits of IDC hart
                   0; at bring-up (NumIdcHarts 1, a one-bit IDC hart field) hart index 1 keeps
                   its bit and is no IDC hart, so a fault that lets index NumIdcHarts through
                   shows only at tensor-array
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
                   domaincfg write; port oracle per edge (``esk_race_window``, the budget 14
                   fabric cycles plus 2 per other edge of the window): to direct mode, an edge
                   sampled no earlier than the write's B must not be sent as an MSI, one sampled
                   more than the budget before its AW must be, in between either, decided by the
                   identity's eip bit read at the hart port after the APLIC bound; to MSI mode
                   both orders deliver an MSI and the port class orders the model; the window
                   applied to the model in that order and the eip words re-read through the
                   scoreboard; drained through claimi and topei; every interrupt claimed exactly
                   once; the windows to direct mode must have edges on both sides
``direct_driver``  the ``sw/`` driver's direct-mode sequence: hwcfg read, esk_aplic_direct_init
                   with the hand-off of each IDC hart (eidelivery 0x40000000 written and read
                   back by the driver; no write of the testbench: a copy of the repository
                   whose driver skips the hand-off, a deliberate test bug, fails at bring-up,
                   seeds 1 to 3: no line rises, "edges left unclaimed", then the cycle
                   watchdog), esk_imsic_direct_handoff refused on a hart
                   without an IDC, direct-mode source configuration and enables, random edges
                   serviced by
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
a run) and the plusargs ``SOAK_PLUSARGS`` (default ``+strict_lines``, which the
strict line rule now on in every test makes redundant), and prints, per configuration and in total, the runs, the checked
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
block on the gated one. The checkers ``dv/assertions/esk_pwr_checker.sv`` (Q-channel rules, an answer
withdrawn within 1,092 always-on cycles of QREQn high, wake four-phase order, no AW or AR
handshake in Q_STOPPED) and ``esk_clk_gate_checker.sv`` (latched
enable stable while the clock is high, no cut pulse) are bound to the block and to every clock
gate in every top-level run. While the fabric clock is stopped the lines must hold their level,
and they reopen from the model after the exit (section "Top-level tests", line rules); a sleeping
cluster's lines are judged whenever its hart clock runs out of reset.

Shards. A sweep too long for the runner's per-run limit at tensor-array is not thinned there: the
test deals its points over ``+shards=<n>`` runs in turn (point k in shard k mod n, ``+shard``),
each an entry of ``dv/tests.list`` (the test's own entry at tensor-array is shard 0, written
``tensor:+shards=<n> tensor:+shard=0``, and ``<test>_shard<i>`` the others, at tensor-array
only) that the runner runs in parallel; together the shards cover the bring-up density. Sharded
so: ``claim_race`` (8), ``pwr_claim_sleep`` (3), ``pwr_burst_wake`` (2), ``pwr_claim_stop`` (6).

====================  =============================================================================
test                  stimulus and oracle
====================  =============================================================================
``pwr_qch``           each Q-channel transition: accept with the clock running and stopped, deny by
                      the quiesce timeout (a B held back); bounds on the answer and the exit,
                      QACTIVE low when idle; both accepts again with light idle disabled (clock
                      gates open into Q_STOPPED)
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
``pwr_wake``          cluster sleep through the page, power-down, wake on an MSI, a new wake after
                      the acknowledge while ASLEEP with an interrupt deliverable and none after the
                      release, a wake for an interrupt pending at sleep, a wake from deep idle
                      (``PERF pwr_wake_msi``, budget 6 F + 4 A)
``pwr_claim_reset``   a cluster reset 0..23 hart cycles into a claim: the identity claimed once if
                      the answer was taken more than the stated confirmation delay (synchronizer
                      plus two fabric cycles) before the reset, pending again if it was not taken,
                      either (and nothing else) within that delay
``pwr_claim_sleep``   a cluster going to sleep with an access crossing, on the first hart of the
                      first cluster and the last hart of the last cluster, whose machine,
                      supervisor and last guest file hold pending, enabled identities: SLEEP = 1
                      written at each fabric-cycle offset from 24 before to 40 after the start of
                      a claim, and of a topei read or an eip read, eie Set or eip Set of a bit
                      already 1 in turn (at both configurations; at tensor-array its steps are
                      dealt over 3 shards in turn, ``pwr_claim_sleep`` and
                      ``pwr_claim_sleep_shard1..2``; one run without shards thins the claims
                      outside 12 before to 14 after to every fourth offset and the other accesses
                      to every eighth); the hart takes the answer at once, after a random hold of
                      its response ready, or not at all. Then ASLEEP, the power-down (hart clock
                      stopped, cluster reset held), an MSI while asleep, the wake responder's
                      power-up, a second MSI, SLEEP = 0 and a drain of the three files. In some
                      steps only the accessed file's line is enabled, with one identity, so that
                      a wake is due at ASLEEP only when its claim did not take effect. Oracles at
                      the ports: a claim answer taken is never delivered again and its bit reads
                      0 after the wake; one not taken (left at the port at its close, or its request
                      discarded in the crossing) leaves the identity pending, delivered once; a
                      ledger of every identity sent is delivered exactly once over the sleep;
                      a wake request at once when the model has an interrupt deliverable at
                      ASLEEP, on the MSI otherwise, and a new one after its acknowledge while the
                      cluster is still ASLEEP with the second MSI deliverable; every answer taken
                      against the model, which abandons the accesses not answered. Probes of the
                      cluster quiesce request and the hart-port enable count the claims inside
                      the crossing at the quiesce request and where each access was when the port
                      closed; the test fails if no claim was inside the crossing, none had its
                      answer waiting at the port close, or none was taken or none rolled back
``pwr_random``        the traffic of ``pwr_deep`` with Q-channel requests and cluster sleep,
                      power-down and wake periods mixed in; 40 rounds of edges and MSIs at
                      bring-up, 80 at tensor-array (four clusters sleeping and waking in turn
                      deny many requests; the longer traffic phase keeps the reach check met)
``pwr_status``        pwrstatus read over the APLIC port after reset (light idle enabled and
                      disabled), after accepts, and after a deny of each cause of the register
                      specification, in Q_DENIED and again in Q_RUN: Busy (a B held back past the
                      quiesce timeout), AxiImsic, AxiAplic and Edge (the held B keeps the fabric
                      deciding; an MSI, an APLIC read or a wired edge once the request engaged),
                      Csr (a CSR request taken at the port, its cluster clock stopped at the next
                      edge so that its request-active flop stays high), Wake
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
``pwr_rst_sweep``     a cluster reset (rst_hart_ni) asserted s = 0..15 free-running fabric edges
                      after the request handshake of a topei read, a claim, an eie Set of a bit
                      already set and an eidelivery Set of 1 (every state of the fabric-side
                      engine), each at phase p = 0 (in the timestep of a fabric edge) and every
                      250 ps of the fabric period (500 ps at tensor-array), with the seed's hart
                      clock drifting against the fabric clock; after each release, at the ports:
                      every hart of the cluster answers a topei read within its bound, and (every
                      second step, every eighth at tensor-array, and every step of the last
                      phase) the idle block accepts a quiesce request and SLEEP = 1 reaches
                      ASLEEP. A claim cut by the reset leaves its identity pending if its answer
                      was not taken, claimed if it was taken longer than the confirmation delay
                      before. Verilator is two-state, so an X or random value at the reset's
                      asynchronous edge is not simulated; the deliberate test bug below shows
                      the check at the ports
``pwr_sleep_reset``   a fabric reset alone while a cluster is asleep and powered down (hart clock
                      stopped, cluster reset held): clctrl SLEEP reads 1 (against the model,
                      which keeps the always-on state), clstatus ASLEEP 1 and WAKE 0 in four
                      reads, an idle request accepted; then the cluster's own power-up, SLEEP = 0,
                      its file re-initialised, asleep again: the first deliverable interrupt
                      raises the wake and is claimed. An interrupt deliverable to the sleeping
                      cluster between the fabric reset and its power-up cannot be made at the
                      ports (the reset clears every file's eidelivery and enables, which only the
                      cluster's harts set)
``pwr_wake_stopped``  with the hart clock stopped and the cluster's reset held: SLEEP = 0 written
                      while it is down, then an MSI to its hart: the wake must rise (the release
                      phase is still asleep for the wake rule); woken, acknowledged and powered
                      down again with SLEEP = 1, then an MSI: a new wake must rise. Claims
                      against the model, whose wake rule holds through the release phase
``pwr_qreq_quiesce``  the hart clock stopped, SLEEP = 1, and QREQn k = 0..170 fabric cycles after
                      the write's B (every third at tensor-array): the cluster quiesce runs on its
                      time-out; after an accept (fabric clock stopped, then the exit) the first
                      clstatus read shows ASLEEP = 1, so the block never accepted with a cluster
                      quiesce in progress; the answer within the quiesce timeout
``pwr_rsp_hold``      a claim, a topei read and an eie Set whose answer the hart leaves waiting at
                      the port; SLEEP = 1, and rsp_ready raised 0..200 hart cycles later: the
                      answer is taken (never withdrawn: the CSR monitor's rule, in every test),
                      a claim taken is not rolled back (its identity reads 0 after the wake)
``pwr_sleep_valid``   a request valid held at the port of a sleeping cluster (hart clock running,
                      reset released) and of a cluster held in reset: QACTIVE low within 40
                      always-on cycles and an idle request accepted within its bound; the held
                      request is taken after the wake and answered against the model
``pwr_burst_wake``    QREQn 100 ps after each beat's handshake of an 8-beat APLIC write and read
                      burst and of an 8-MSI stream, at every beat at both configurations, while
                      a wake races in d always-on cycles later (d = 0..24, stepped through by
                      the 48 points of the sweep, the same at every seed): a rising edge of a
                      source aimed at a sleeping, powered-down hart, or an MSI to it. An accept
                      only after the burst was answered; an edge in Q_STOPPED raises QACTIVE
                      within 5 always-on cycles; the wake rises after the return to Q_RUN; the
                      claim against the model; the lines by the scoreboard's line rules
                      throughout (held in deep idle); both accepts and denies seen. At
                      tensor-array the points are dealt over 2 shards (``pwr_burst_wake`` and
                      ``pwr_burst_wake_shard1``)
``pwr_claim_stop``    a claim on a hart with one pending identity i, SLEEP = 1 q fabric cycles
                      after it (0, 2, 4, 6, 9, 14 across the claim's crossing; 32 and 48 after
                      its answer), the hart clock stopped 0, 3 or 8 cycles after that write (the
                      cluster quiesce runs on its time-out), and an MSI re-setting i m cycles
                      from the claim's hand-off (-24, -14, -8, -4: sent first; 0, 3, 6, 9, 14,
                      24, 32), every combination (264) at both configurations, at tensor-array
                      dealt over 6 shards in turn (``pwr_claim_stop``,
                      ``pwr_claim_stop_shard1..5``); the whole sweep (bring-up) must reach taken
                      and untaken answers, an MSI whose B came before the claim's request and
                      one accepted after its answer, a shard prints its counts; then ASLEEP, the
                      reset held with the clock stopped, the wake, SLEEP = 0 and i's bit read. At
                      the ports: an answer taken is i; i pending afterwards when the MSI was
                      accepted after the answer was taken, not pending when its B came before
                      the claim's request, either in between; pending when the answer was not
                      taken; a wake exactly when i was pending while asleep
====================  =============================================================================

Performance
===========

``dv/perf/tb_aia_perf.sv`` measures the requirements' targets in cycles and prints one line per
figure, ``PERF <name> <measured> <unit> target <bound>``; at tensor-array a missed bound fails
the test, at bring-up the figures are printed only (the targets are stated at tensor-array).
Figures: aperture utilization over 10,000 single-beat writes from 8 IDs to random files, with and
without CSR traffic on every hart; MSI handshake to meip/seip (fabric and hart parts); wired edge
to IMSIC pending; claim response; next top identity after a claim.

Traffic patterns and stalls, on the same build, each selected by a plusarg and taken at the
ports only (AXI handshakes, the hart CSR ports and lines; a probe, claim or answer that does not
come, or a cycle watchdog, fails the run):

=====================  ============================================================================
test                   figures (PERF names) and bounds
=====================  ============================================================================
``perf_patterns``      10,000 writes from 8 AXI IDs, B ready high, every B checked, for each of:
                       one identity of the supervisor file of every hart in turn
                       (``same_id_all_harts``), one file with random identities (``one_file``),
                       one identity repeated (``one_id``), one row of identities in random files
                       of one hart (``one_row_all_files``), and random files with INCR bursts of
                       2 to 16 32-bit beats (seteipnum_le, seteipnum_be, then words that ignore
                       writes; bursts until 10,000 beats, ``bursts``). ``util_<pattern>``: W beats
                       per fabric cycle, first AW valid to last W handshake, at least 95%, and the
                       steady state on W (and AW for single beats) at least 95%. Eight probe
                       writes to files the pattern never writes, spread over the stream:
                       ``msi_to_meip_<pattern>``, the probe's AW/W handshake edge to meip/seip at
                       the hart port, at most 6 F + 3 H; then the probe hart claims while the
                       stream runs: ``claim_response_<pattern>``, at most 8 H. Every eip and eie
                       register read back against the testbench's own record at the end
``perf_claim_all``     every hart's machine file holds identities a < b (the same row, or b in a
                       higher row, alternating), a broadcast to every hart; with the aperture
                       loaded by random writes to the other files and every cluster's clock at one
                       phase, every hart claims in the same hart cycle (checked at the ports) and
                       reads topei in the next: ``claim_response_all_harts``, the worst hart's
                       claim response, at most 8 H; ``next_top_at_port_all_harts``, the worst
                       hart's claim answer to its topei answer naming b, at most 8 H + 12 F (the
                       claim-response and next-top targets together: the read is answered once
                       the next top identity is valid); ``util_claim_all``, the load's
                       utilization, at least 95%; four rounds
``perf_ext_stall``     an Edge1 source of the root domain aimed at a hart's machine file, input
                       change to meip at the hart port, while the first child domain's messages go
                       to an external target that stalls: idle (``wired_to_meip_idle``), the target
                       taking every write and returning no B with more external messages pending
                       than external entries and every entry's write unanswered at the port
                       (``wired_to_meip_ext_b_stalled``), and the target taking no AW with a write
                       waiting at the port (``wired_to_meip_ext_aw_stalled``); each at most
                       16 F + 3 H: the requirements' 14 F to IMSIC pending plus the top-identity
                       cache and line stages (2 F) and the hart synchronizer (3 H) of the
                       architecture specification's latency budgets. At the end every external
                       message appears once at the MSI master port, at the formula's address
=====================  ============================================================================

At tensor-array a missed bound fails the run; at bring-up the figures are printed only.

Cover points
============

``dv/coverage/esk_coverage.svh``, sampled by the monitors: source modes and delivery modes,
domaincfg, files (machine, supervisor, guest), CSR selects and operations, thresholds, response
kinds per port, and the three corner cases: the claim/set offset (-3..+3), the phase of a level
drop relative to scan and commit, and the phase of a configuration write relative to a message in
flight. ``random`` reaches the configuration-write phases; it races claims against sets on its
race file, but which claim/set offsets it reaches has not been read from the coverage database;
it reaches no level-drop phase other than idle, which only ``level_drop`` reaches.
Three more in the same file, all read from the reference model's state before the event is
applied (the coverage collector is the first subscriber of every monitor):

* ``cg_wire.x_mode_dm_dom``, every wired input change by the source's mode (every mode the
  register specification names, inactive and detached included) by the delivery mode of the
  source's owner domain by that domain (0..3). Direct mode in domains 2 and 3 is excluded at
  tensor-array (no IDC hart there, DM is read-only 1), and domains 2 and 3 in a database of
  bring-up runs only (two domains).
* ``cg_thr_top``, every topei read or claim at a hart CSR port: the file's eithreshold against
  its pending-and-enabled top identity T (none pending; eithreshold 0; T below
  eithreshold - 1; T = eithreshold - 1, the last identity delivered; T = eithreshold, the first
  one masked; T above eithreshold; register specification, eithreshold) by file kind.
* ``cg_target``, which file of which hart: every aperture write beat that decodes to an
  interrupt file, and every ireg or topei access at a hart CSR port that names a file, by hart
  (0..31) and file (M, S, guest 1..4). Harts 2..31 and guests 2..4 are excluded in a database
  of bring-up runs only.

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
cause), and each judged clstatus read by ASLEEP, WAKE and PENDING (``pwr_status``). And
``cg_qreq``, each Q-channel request (QREQn falling in Q_RUN), sampled when the channel is back
in Q_RUN: the beat that the burst at the IMSIC and APLIC ports was at when QREQn fell (no
transaction outstanding; single-beat writes only; a write burst after its first W beat, after a
middle beat, with every beat taken and its B outstanding; a read burst after its first R beat,
after a middle one; taken from the port monitors' outstanding transactions, a burst ranking
above single beats) crossed with the wake that raced in between QREQn falling and the return to
Q_RUN (none, a wired input change, an aperture write beat to a hart of a cluster whose ASLEEP
was set), and the wake crossed with the answer (accept, deny).

State machines (``dv/coverage/fsm``): one module per state register of the design, bound into
its module (``bind``), with a covergroup ``cg_fsm_<unit>_<machine>`` of a bin per state and a
bin per transition between two different states: the Q-channel device states
(``esk_power_aon``), the fabric half of the quiesce handshake (``esk_power_fab``), each
cluster's sleep and wake handshakes (``esk_power_sleep``, ``esk_power_wake``, the clusters
sharing the bins), the gateway's fabric hold and always-on recording (``esk_gateway_fab``,
``esk_gateway_aon``), the CSR channel's cluster quiesce and access engine (``esk_csr_quiesce``,
``esk_csr_engine``), and the APLIC port's beat engine and register engine (``esk_aplic_axi``,
``esk_aplic_regs``). The transitions are those of each unit page's state description and of the
next-state logic; a transition out of reset and a state held are not counted. The state comes
into the module one-hot, compared with the design's own state names in the bind, so an encoding
change cannot move a bin; the two per-cluster arrays come as their encoded values, typed from
the unit page's state table. Each sample is taken at the edge of the state register's own clock
that ends the cycle. The modules are in the top-level build (``dv/coverage/fsm/fsm.f``) and in
the unit testbenches of the gateway, the power controller and the CSR channel. Verilator 5.052
has ``--coverage-fsm``, but in the build of ``tb_esk_power`` (the power controller's and the
gateway's machines) it recorded no point, nor in a three-state machine written like the
design's (next state in an ``always_comb``, a register with an asynchronous reset); it found
only a one-block machine with a synchronous reset. So the covergroups stand in for it.

Coverage
========

``make coverage`` runs in CI after ``make test`` and reads the coverage database that the last
``make test`` merged, ``build/test/coverage.dat``, with the list of its runs,
``build/test/coverage.runs``. ``dv/run_coverage.py`` states its rules in full; a missing
database, a database without a line or a toggle point of the design, an unreadable record, an
exclusion that removes nothing and a declared cover point with no bin in the database are
failures.

What is collected. The top-level tests (every test of ``tb_aia_top``) at bring-up and the unit
testbenches (the common cells, the CSR crossing, ``tb_esk_file_bank``, ``tb_esk_idc``,
``tb_esk_top_identity``, ``tb_esk_gateway``, ``tb_esk_power``, ``tb_esk_msi_notifier``,
``tb_esk_csr_channel``, ``tb_esk_axi_slice`` and ``tb_esk_axi_slice_chan``) at bring-up and in
their configuration-independent builds are built with Verilator's ``--coverage-line``, a point
per block of statements (type ``line``) and a point per arm of every if/else, case item and
``?:`` (type ``branch``), and ``--coverage-toggle``, two points per bit of every signal (0->1
and 1->0, type ``toggle``; structure fields and array elements each have their own). At
tensor-array the unit testbenches have line coverage only and the top-level build neither
(``bringup:`` in ``dv/tests.list``; their cost there is in the figures below). A continuous
``assign`` has no line point, so the logic written as assigns is judged through the toggles of
the nets it drives and the blocks that read them. ``dv/coverage/coverage.vlt`` (in each
testbench's file list) turns counting off in ``dv/``, so only ``rtl/`` gets points. The
top-level builds, and the unit testbenches of the gateway, the power controller and the CSR
channel, also have ``--coverage-user``, for the covergroups of ``dv/coverage`` and the state
machine covergroups of ``dv/coverage/fsm`` (section "Cover points"). Not collected: ``perf``,
``perf_loaded``, ``perf_patterns``, ``perf_claim_all`` and ``perf_ext_stall`` (the
``tb_aia_perf`` build), the formal forms (``+define+ESK_FORMAL``), the model and scoreboard
self-tests (no design), and expression coverage.

How points combine. A code point is named by its source location (file, line, column, type and
arm; a toggle point by its signal's bit and direction). The instances of a module (every hart,
bank, domain, IDC) and the builds (the top level and the unit testbenches, every configuration
in the database) are combined: a point is hit when any instance in any build hit it. A point
that only one configuration elaborates (a generate branch, a wider field) exists only when that
configuration ran. The figures are hit points over the points left after the exclusions, lines,
branches and toggles apart, per unit (the folder under ``rtl/``) and in all. The requirements'
90% of the RTL in all, for lines, branches and toggles, is the floor that fails the stage; the
project's goal is 95% for each, and a figure below the goal is flagged but does not fail. The
ports: the toggle points of the signals declared on an ``input``, ``output`` or ``inout`` line
(one port a line, the coding standard) of every module of a unit's folder; each unit must
toggle at least 95% of them, or the stage fails (item ``ports.<unit>``).

Cover points. The cover points of the test plan are every bin of every coverpoint and cross of
``dv/coverage/*.svh`` and ``dv/coverage/fsm/*.sv`` (section "Cover points"), combined over
builds and instances like code points: each must be in the database and hit, apart from the
excluded bins; so every state and every listed transition of every state machine must be hit.
At the top level the two configurations share the covergroups, so a bin may be hit at either.
``make coverage`` also prints, per state machine, its states and transitions hit.

Exclusions. ``dv/coverage/exclusions.txt``, one line and a reason each, in five classes:

* code under ```ifndef SYNTHESIS``: the concurrent assertions and the logic only they read
  (their signals' toggle points too);
* the behavioural model of the RAM wrapper (``esk_ram_sp``, outside ``ESK_ASAP7_MACROS``): the
  layout flow maps the array to the platform's macros or to flops;
* twelve functions that compute constant tables for localparams or generate conditions:
  evaluated at elaboration, never at run time;
* the default arm of a state machine's case statement where the state register is reset and
  only ever loaded with one of the listed states: unreachable by construction;
* cover bins that the specification, the sampling or a shipped configuration rules out: an
  accept with a denial cause, a deny without one, an R beat on the MSI manager port, an OKAY
  answer to a WRAP, FIXED or reserved burst, a topi that finds a source under ithreshold 1,
  direct mode in domains 2 and 3 (at tensor-array they hold no IDC hart, so DM is read-only 1);
  and, in a database of bring-up runs only, the bins of domains 2 and 3 (bring-up has two
  domains), of harts 2 to 31 and of guest files 2 to 4.

No code is excluded because no test reaches it.

Known misses. A figure below 90%, a unit's ports below 95% or a missed bin fails the stage
unless the README's known-issues list has its line, ``- coverage lines: <reason>``,
``- coverage branches: <reason>``, ``- coverage toggles: <reason>``,
``- coverage ports.<unit>: <reason>`` or ``- coverage <covergroup>.<point>: <reason>``; such a
miss is printed ``XFAIL`` with the figure or the bins and does not fail the stage, and a listed
item that is met is printed ``XPASS``.

Holes. ``make coverage`` lists the ``COV_HOLES`` (default 10) largest uncovered areas of each
unit (runs of uncovered line and branch points in one file) and the ``COV_HOLES`` signals with
the most untoggled points of each unit (ports first), and writes the sources annotated by
``verilator_coverage --annotate`` to ``build/coverage/annotate``.

Figures with toggle and state machine coverage, measured at bring-up on the design of commit 5cd81c3
(an earlier design than main's) with ``make test CONFIG=bringup JOBS=2`` (265 runs, 235 of them with
a coverage file, all passed) and then ``make coverage``: lines 99.8% (1,007 of 1,009), branches
99.4% (940 of 946), toggles 94.8% (78,734 of 83,024: above the 90% floor, below the 95% goal), 670
of 676 cover bins hit. Per unit:

=================  ===========  ===========  ===========  ==============
unit               lines        branches     toggles      ports (toggle)
=================  ===========  ===========  ===========  ==============
aplic              100.0%       99.0%        95.2%        98.2%
axi_master         100.0%       100.0%       90.5%        90.8%
common             100.0%       100.0%       97.6%        97.9%
csp                100.0%       100.0%       82.8%        92.1%
csr_channel        100.0%       99.2%        99.8%        99.8%
delivery_router    100.0%       100.0%       94.3%        93.9%
file_bank          100.0%       98.7%        99.7%        99.7%
gateway            95.3%        100.0%       99.9%        99.8%
idc                100.0%       100.0%       82.6%        90.9%
msi_ingress        100.0%       100.0%       88.8%        96.8%
msi_notifier       100.0%       99.2%        91.5%        98.9%
power              100.0%       100.0%       99.3%        99.5%
top                100.0%       (no point)   96.7%        95.5%
top_identity       100.0%       95.8%        84.0%        93.3%
=================  ===========  ===========  ===========  ==============

Five units' ports stay below 95% at bring-up alone: the MSI master, the control and status page
and the delivery router (bits of the external MSI address and data that no test's external
target uses), the IDCs (the padded pending and hart vectors of the any-pending tree above the
32 sources of bring-up) and the top-identity engine (one row per file at bring-up: the rescan's
row and issue ports never change). A tensor-array database has not been read with toggle
coverage (its top-level runs have not been made with the toggle build), so which of these
tensor-array closes is not known. Every state of every state machine is hit; three transitions
are not: the gateway's always-on slice from StWait and from StStart straight to StFrozen (a
freeze before the fabric detector has held, or in the first recording cycle, which the power
controller's handshake never produces in the tests; the StWait lines are the known uncovered
line points) and a cluster's sleep from ClRelease back to ClQuiesce (a fabric reset while a
cluster is being released: ``pwr_sleep_reset`` resets the fabric while the cluster is asleep,
not in the release). Missed bins besides those: ``cg_qreq.x_burst_wake`` write_first with a
wired edge and with an MSI (QREQn right after the first W beat of the APLIC write burst with a
wake racing in: ``pwr_burst_wake`` drops QREQn after a later beat even for its beat 0, and
``pwr_burst`` hit write_first in one seed of three, without a wake; the cause is not
established), and ``cg_wire.x_mode_dm_dom`` inactive by MSI mode in domain 1 (``src_modes``
exercises every mode in the root domain only). The test ``child_modes``, added after these
figures, hits that bin at bring-up (seeds 1 to 3, read from its own coverage database); it has
not run at tensor-array, where its domains 2 and 3 would add the same bins of those domains.

Cost of the toggle coverage at bring-up, the same builds with and without ``--coverage-toggle``
(both with line coverage and the covergroups; on a machine loaded by other work, load average 20
to 40 on 8 cores, so wall times vary): ``claim_race`` seed 1 43 s against 15 s,
``clear_race`` 130 s against 66 s, ``random`` 13 s against 4 s; the top-level build 584 s at
``-j 1`` against 491 s at ``-j 2``; the simulator 18 MB against 15 MB; the top-level build
folder with its runs' coverage files 2.7 GB. The whole ``make test CONFIG=bringup JOBS=2``:
2,804 s wall (builds 2,573 s, runs 2,100 s summed); ``clear_race`` runs take up to 186 s of
the runner's 300 s limit. ``make coverage`` on that database (31 MB) takes 18 s. The
tensor-array top-level build with line and toggle coverage has not been measured here (with
line coverage alone it took over 30 minutes, above the runner's build limit of 1,800 s).

Earlier figures, line and branch coverage only, of an earlier design, measured with ``make test
CONFIG=bringup JOBS=3`` (206 runs, 192 of them with a coverage file) and then ``make coverage``:

.. list-table::
   :header-rows: 1

   * - database
     - lines
     - branches
     - cover bins
     - make target
   * - bring-up, the tests before the directed additions below
     - 99.8% (922 of 924)
     - 99.1% (880 of 888)
     - 404 of 422 hit
     - ``make test CONFIG=bringup``, ``make coverage``
   * - the same database merged (``verilator_coverage --write``) with the bring-up runs of the
       six tests that gained directed additions, read by ``dv/run_coverage.py``
     - 99.8% (922 of 924)
     - 99.4% (883 of 888)
     - 418 of 422 hit
     - ``make test CONFIG=bringup TESTS=errors,aplic_regs,idc_regs,pwr_qch``,
       ``TESTS=msi_error,aplic_access`` and ``TESTS=errors`` (its last form), merged by hand;
       not one ``make coverage`` run
   * - tensor-array, the 41 top-level tests only (112 runs, with every directed addition), no
       unit testbench
     - 99.2% (921 of 928)
     - 98.8% (877 of 888)
     - 425 of 434 hit
     - ``make test CONFIG=tensor TESTS=<the tb_aia_top tests>``, ``make coverage``
   * - the second row's database merged with the third's (both configurations, as CI's
       database would hold them), read by ``dv/run_coverage.py``
     - 99.8% (926 of 928)
     - 99.9% (887 of 888)
     - 430 of 434 hit
     - the runs above, merged by hand; not one ``make test`` run

All meet the 90% target. With both configurations the points that only tensor-array reaches
(below) are hit; the uncovered points left are the gateway's two and the APLIC register
engine's wait for an IDC answer, and the missed bins the four of ``cg_cluster``.

Missed at bring-up after the additions: the four bins of ``cg_cluster`` with a claim in flight
(no top-level test drives a claim across a cluster sleep, wake or power-down: README known
issues). Uncovered points at bring-up: the gateway's always-on slice frozen while it waits for
the fabric detector to hold (``esk_gateway_aon``, state StWait, two points); the APLIC register
engine waiting for an IDC answer, and a register access of the target RAM held behind a notifier grant
(``esk_aplic_regs``, ``esk_aplic_target``); and three points that a single row or word makes
unreachable at bring-up (63 identities, 32 sources) and that tensor-array reaches: a row other
than the first in the read-modify-write pipeline (``esk_file_bank_rmw``), the scan's word select
(``esk_msi_notifier_scan``) and the load of the top-identity engine's rescan issue register
(``esk_top_identity_rescan``: with one row a file never searches).

Cost at bring-up, the same runner and machine before and after line coverage was turned on
(``make test CONFIG=bringup JOBS=3``, both through the machine's shared run slots, on a machine
loaded by other work, so wall times vary by about 30% between identical builds): simulation CPU
time as Verilator reports it per run, top-level runs 222 s before and 248 s after (+12%), unit
testbench runs 83 s and 93 s (+12%), the uninstrumented ``perf`` runs 33 s and 32 s (the noise);
generated C++ of all builds 117 MB and 130 MB (+11%), of the top-level build 27.0 MB and
33.9 MB (+26%); the runner's wall time 3,123 s and 3,194 s. ``make coverage`` itself takes
about 2 s. Line coverage is therefore collected in every build that counts.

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
     - ``tb_esk_msi_notifier`` fails at seeds 1 to 3 at both configurations (this row's copy was
       run at tensor-array too), in its staleness phase, at the first case that differs: a
       source of domain 0 eligible from cycle v and a domaincfg rewrite of its domain in v,
       "reads v+2; sent v+5, expected reads v+5; sent v+8" (the candidate chosen from the
       summary of v is launched instead of dropped and scanned again, so the message leaves
       three cycles early). As recorded earlier for this row, the top-level tests
       ``cfg_race``, ``level_drop``, ``random``, ``dropped_msgs``, ``ext_backpressure``,
       ``smoke`` and ``delegation`` (19 runs) and the version of ``tb_esk_msi_notifier``
       without the staleness phase passed with this line, and a bounded model check of the
       notifier against the copy (bring-up, not part of the repository) showed the same
       difference at depth 7
   * - ``esk_idc_dom.sv`` 190 (a held trigger of a waiting read is kept until the acceptance)
     - ``defer_d[k] = hold_q[k] && (raw_trig[k] || defer_q[k]);``
     - ``defer_d[k] = hold_q[k] && raw_trig[k];``
     - ``tb_esk_idc`` fails at seeds 1 to 3 (bring-up), in its held-trigger scenario: the
       design's ``a_cache_exact`` (the cache left stale after the read) and, run again with
       ``+verilator+noassert``, the testbench's own model: "topi 0x00040001: IPRIO 1, the source
       has 7" (an IPRIO rewrite of the cached source during a topi read's wait is held, then
       forgotten, and the next read answers the old IPRIO). The version of ``tb_esk_idc``
       without that scenario passes with this line (``tb_esk_idc`` seeds 1 to 3 and
       ``tb_esk_idc_toggle`` seeds 1 and 2, bring-up)
   * - ``esk_idc_dom.sv`` 182 (no trigger is applied while a read of the IDC waits)
     - ``trig[k] = !hold_q[k] && (raw_trig[k] || defer_q[k]);``
     - ``trig[k] = raw_trig[k] || defer_q[k];``
     - ``tb_esk_idc`` fails at seeds 1 to 3 (bring-up), in its held-trigger scenario: the
       design's ``a_hold_defers`` and, run again with ``+verilator+noassert``, the testbench's
       wait bound: "domain 0 IDC 0 read waits 6 cycles: bound 5" (a trigger during the wait
       restarts the walk the read waits for). The version of ``tb_esk_idc`` without that
       scenario fails too, through ``a_hold_defers`` only (in its random phases at seeds 1 to 3
       and in the toggling read of ``tb_esk_idc_toggle``)
   * - ``esk_idc_dom.sv`` 446 (a read presented after one that held a trigger waits)
     - ``rdy_d[k] = InDom[k] && !walk_set_d[k] && (hold_d[k] || (quiet_now && !defer_d[k]));``
     - ``rdy_d[k] = InDom[k] && !walk_set_d[k] && (hold_d[k] || quiet_now);``
     - ``tb_esk_idc`` fails at seeds 1 to 3 (bring-up), in its held-trigger scenario: the
       design's ``a_ready_no_defer`` and, run again with ``+verilator+noassert``, the
       testbench's model: "domain 0 IDC 0 topi 0x00040001: source 4 not eligible in cycles
       370..373" (the second read is accepted in its first cycle, before the held loss of the
       cached source is applied)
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
   * - ``esk_msi_notifier.sv`` 482 (the issue stage's eligibility re-check)
     - ``iss_dom_eligible[d] = |(msi_pend_i[d] & iss_src_onehot);``
     - ``iss_dom_eligible[d] = 1'b1;``
     - ``clear_race`` (bring-up, seed 1) prints 41 scoreboard mismatches (an external MSI of a
       cleared source leaving 5 to 110,366 fabric cycles after the B of the write that made it
       ineligible, against the clear window's bound of 1); on a machine loaded by other work
       the run then reached the runner's wall-clock limit, so the run ended as a time-out
       after those mismatches

   * - ``esk_csr_engine.sv`` 264 (the execute state left when the crossing was reset: a split
       of the engine's state by the cluster reset's asynchronous edge, which a two-state
       simulator cannot show otherwise)
     - ``state_d = StIdle;``
     - ``state_d = (cls_topei_q && cls_write_q) ? StClaimRsp : StIdle;``
     - ``pwr_rst_sweep`` fails at seeds 1 to 3 (bring-up), in its first claim step with the
       reset in the engine's execute cycle (3 fabric edges after the request, phase 0): "hart 0:
       no answer to a topei read within 471600 ps after a cluster reset 3 F + 0 ps after the
       request of a claim" (the engine waits in StClaimRsp for a claim that was never captured).
       The test passes at seeds 1 to 3 on the design as it was before the cluster reset was
       synchronized into the fabric clock, since there one asynchronous edge reaches every state
       flop in the same simulated cycle. The same line (now 270) on a copy of the design with
       the cluster reset asserted and released on fabric edges fails the test at seeds 1 to 3
       likewise, with the reset 0 or 1 fabric edges after the claim's request (the accept stage
       runs on the free-running clock there), and the design as it is passes it

Mutant table
============

``make mutants`` runs the mutant table ``dv/mutants/mutants.tsv``: 30 deliberate test bugs, each
a one-line fault on a line drawn at random from the units' RTL, applied to a copy of the
repository and run against one test of ``dv/tests.list``. They are test bugs only: the runner
writes each into its copy under ``build/mutants/<id>/``, never into ``rtl/``, and the design has
no switch for any of them.

Draw. ``dv/mutants/lines.py`` lists the lines of ``rtl/<unit>/*.sv``, ``rtl/top`` and
``rtl/common`` (without ``rtl/pkg``, the technology wrappers and the protocol checker) that hold
logic: assignments, conditions, case item labels and their continuation lines; not comments,
declarations, ports, instance connections, generate and loop headers, the reset condition, the
parameter checks and everything under ```ifndef SYNTHESIS`` (the assertions). A line is control
when it is a condition, or assigns a one-bit signal, an enumerated state or a signal whose own
name has a flag word (valid, ready, req, ack, grant, busy, pend, en, sel, idle, done, full,
empty, hit, last, state and the like); every other assignment is datapath. From the RTL of
commit ``b9bd862`` (1,801 control and 1,155 datapath lines) the table's header commands drew 15
of each with ``shuf -n 15 --random-source=<(yes 7041)``, once with ``lines.py`` as it is (two
earlier draws with the same seed, while ``lines.py`` still listed lint tie-offs, read flag words
in struct names and took part selects for case labels, were discarded before any fault was
written); rows m01 to m15 are the control draw and m16 to m30 the datapath draw, in the order
drawn. Each line got one fault that a
designer could write: an inverted or swapped select, a dropped term, a wrong index or field, an
off-by-one, a wrong signal or a stuck or wrong reset value. The random source of both draws
is a repeating byte stream (``yes 7041``), not a random one, and the draw fell unevenly: 11 of
the 30 lines are in the APLIC (seven in its AXI slave) and none in the delivery router, the AXI
master or the top level. The table is kept as drawn; a new draw with a random source has not
been made.

Run. ``dv/mutants/run_mutants.py`` copies ``rtl/``, ``dv/``, ``lint/``, ``sw/`` and the README
into the row's folder, replaces the old text (which must occur in exactly one line of its file)
by the new one, and runs ``dv/run_tests.py`` there for the row's test, configuration and seeds,
built without coverage points (``--no-coverage``: no check of a run reads coverage).
A row is killed when a run fails by the test's own checks (an assertion, a model mismatch, a
FAIL line, the testbench's cycle watchdog); a build error, a run that hits the runner's
wall-clock limit or dies on a signal, or an old text that is missing or not unique is an error
of the stage. Rows run in parallel, two CPU slots each on the machine's budget
(``JOBS=n``); where ccache is installed, the C++ compilations go through it with its cache in
``build/mutants/ccache`` and each model split into 16 files, so that the code the copies share
is compiled once: the first row of each testbench and configuration starts first (the
tensor-array and top-level ones before the others) and the testbench's other rows start once
it has ended. The stage prints one line per row and last ``N killed, M survived, K
errors``, and fails on a survivor that is neither proved equivalent nor waived and on any
error. A row counts as proved equivalent only when the proof it names has a passing result in
the output of the last ``make formal`` (its eqy log ends in ``DONE (PASS``, or its sby status
files read PASS); a missing or failing result is an error of the stage. Each row names the cheapest test found to kill it (a unit testbench where the unit has
one); the configuration is the smallest that has the line: bring-up everywhere but m10, whose
rescan issue register is never used at bring-up (one row per interrupt file, so no rescan read
is ever requested) and which runs ``tb_esk_top_identity`` at tensor-array.

Results (``python3 dv/mutants/run_mutants.py --jobs 3 --slots-per-row 1``, the runner of
``make mutants`` with three rows at a time and one CPU slot each, on a machine shared with
other work, from an empty cache): 27 killed, 3 survived (m04 proved equivalent, m01 and m13
waived), 0 errors, in 1,329 s wall and about 62 CPU minutes (user and system). The first
top-level bring-up build (m01) took 383 s at one slot, the later top-level copies 33 to 315 s
(most under 50 s; a change that reaches many of the model's files recompiles more), the unit
testbenches 7 to 167 s, and the tensor-array ``tb_esk_top_identity`` build of m10, the longest
row, 665 s. In ``bash .ci/run`` of commit 393635e (a fresh clone on eight cores, four rows at a
time and two CPU slots each, the tests built without coverage points): 26 killed, 2 proved
equivalent (m04, m10), 2 waived (m01, m13), 0 errors, in 593 s wall; the longest row took
210 s.

Survivors of the first choice of tests, and what was done for each:

* m14 (a beat past the page takes effect) and m30 (every beat steps 8 bytes) survived
  ``aplic_access``, ``aplic_regs`` and ``errors``: no test made a 32-bit multi-beat burst or a
  burst past its 4 KiB page at the APLIC slave. The new test ``aplic_bursts`` makes both; the
  model gained the register specification's rule for a beat past the page (SLVERR, no effect,
  also for the later beats), which the scoreboard applies with the burst's start address. It
  kills both.
* m11 (the always-on half's arm flag reset to 1) survived ``tb_esk_power``: every scenario
  reset the fabric together with the always-on slice, and the fabric reset's recovery clears
  the flag. ``tb_esk_power`` gained scenario 3, the always-on reset alone in Q_RUN, after which
  the quiesce of an idle block is never answered in the copy (``a_response_bounded``).
* m10 survived ``tb_esk_top_identity`` at bring-up, seeds 1 to 3, with no rescan read at all:
  at bring-up every file has one row and never requests one. It runs at tensor-array, where
  the design's assertion ``a_rescan_stable`` fired under the testbench's rescan backpressure.
  Since the rescan issue loads a read only for a bank whose rescan register is free, the file
  bank takes every offered read (the top level asserts it, ``a_rescan_taken``), the guard the
  fault removes is never false while a request wins, and the row survives at tensor-array too.
  It is proved equivalent under that rule by ``dv/formal/esk_top_identity_rescan_mut.sby``
  (``make formal``: the module and its copy side by side at the bring-up configuration, reset
  in the first cycle and the file bank's rule as the assumptions, every output equal; abc pdr;
  the same miter without the rule fails, so it can fail; at tensor-array the proof had not
  finished after 10 minutes).
* m04 (the slave's case on ``state_d``, which equals ``state_q`` where the case reads it) is
  proved equivalent by ``dv/formal/esk_aplic_axi_mut.eqy`` (``make formal``, eqy with the sat
  strategy over the module at its default configuration; the same proof fails for the copy of
  m14, so it can fail).
* m01 and m13 are the two waivers, with their reasons in the table: m01 equivalent by
  reasoning, not proved; m13 not equivalent: it keeps the notifier's clock request high one
  cycle longer after reset, which no test judges (README, known issues).

.. list-table::
   :header-rows: 1

   * - row
     - line
     - old text
     - new text
     - test
     - result
   * - m01
     - ``esk_aplic.sv`` 164
     - ``assign acc_ready     = acc_csp ? csp_ready_i : regs_ready;``
     - ``assign acc_ready     = acc_csp ? regs_ready : csp_ready_i;``
     - ``pwr_status`` (bring-up, seed 1)
     - survives; waived (reason in the table)
   * - m02
     - ``esk_idc_dom.sv`` 362
     - ``s3_last_q <= s2_last_q & ~restart;``
     - ``s3_last_q <= s2_last_q;``
     - ``tb_esk_idc`` (bring-up, seed 1)
     - killed: cycle 1843: domain 1 IDC 0 topi 0: source 1 eligible from P-1 to A
   * - m03
     - ``esk_power_aon.sv`` 184
     - ``QRequest: begin``
     - ``QDenied: begin``
     - ``tb_esk_power`` (bring-up, seed 1)
     - killed: no answer to a quiesce request: power-on, clean request (time ...
   * - m04
     - ``esk_aplic_axi.sv`` 199
     - ``unique case (state_q)``
     - ``unique case (state_d)``
     - ``aplic_access`` (bring-up, seed 1)
     - survives; proved equivalent (``dv/formal/esk_aplic_axi_mut.eqy``)
   * - m05
     - ``esk_csr_decode.sv`` 134
     - ``isel_eithreshold ? esk_pkg::IregEithreshold : esk_pkg::IregEidelivery;``
     - ``isel_eithreshold ? esk_pkg::IregEidelivery : esk_pkg::IregEithreshold;``
     - ``tb_esk_csr_channel_2220_2000`` (bring-up, seed 1)
     - killed: hart 0: access {op 1 csr 0 priv 1 vgein 0 isel 0x072 wdata ...
   * - m06
     - ``esk_file_bank_bank.sv`` 226
     - ``rescan_busy_d = rescan_busy_q;``
     - ``rescan_busy_d = 1'b0;``
     - ``tb_esk_file_bank`` (bring-up, seed 1)
     - killed: [cycle 464] idle_o high with an operation accepted three or more ...
   * - m07
     - ``esk_msi_ingress.sv`` 425
     - ``axi_rsp_o.r_valid  = r_valid;``
     - ``axi_rsp_o.r_valid  = b_valid;``
     - ``aperture_lanes`` (bring-up, seed 1)
     - killed: 384 mismatches against the reference model
   * - m08
     - ``esk_power_fab.sv`` 223
     - ``deny_aplic_q  <= 1'b0;``
     - ``deny_aplic_q  <= 1'b1;``
     - ``tb_esk_power`` (bring-up, seed 1)
     - killed: power-on: an idle block denied the first quiesce after the recovery ...
   * - m09
     - ``esk_csr_quiesce.sv`` 142
     - ``xing_rst_q <= xing_rst_d;``
     - ``xing_rst_q <= 1'b0;``
     - ``tb_esk_csr_channel_2220_2000`` (bring-up, seed 1)
     - killed: quiesce: no acknowledge (fabric cycle 38573, time 77143470)
   * - m10
     - ``esk_top_identity_rescan.sv`` 116
     - ``assign load = hart_valid && (!valid_q || rescan_ready_i);``
     - ``assign load = hart_valid;``
     - ``tb_esk_top_identity`` (tensor-array, seed 1)
     - killed: assertion ``a_rescan_stable`` of ``esk_top_identity.sv``
   * - m11
     - ``esk_power_aon.sv`` 220
     - ``arm_q       <= 1'b0;``
     - ``arm_q       <= 1'b1;``
     - ``tb_esk_power`` (bring-up, seed 1)
     - killed: assertion ``a_response_bounded`` of ``esk_power_aon.sv``
   * - m12
     - ``esk_file_bank_rmw.sv`` 226
     - ``unique case (csr_func_i)``
     - ``unique case (esk_pkg::BankFuncWrite)``
     - ``tb_esk_file_bank`` (bring-up, seed 1)
     - killed: [cycle 193] bank 0: row event of (hart 0 file 0 row 0) (rescan 0 ...
   * - m13
     - ``esk_msi_notifier.sv`` 127
     - ``prev_src_valid_q <= 1'b0;``
     - ``prev_src_valid_q <= 1'b1;``
     - ``tb_esk_msi_notifier`` (bring-up, seed 1)
     - survives; waived (reason in the table)
   * - m14
     - ``esk_aplic_axi.sv`` 138
     - ``assign beat_ok = beat_hit & burst_ok_q & ~crossed_q;``
     - ``assign beat_ok = beat_hit & burst_ok_q;``
     - ``aplic_bursts`` (bring-up, seed 1)
     - killed: assertion ``a_crossed_no_access`` of ``esk_aplic_axi.sv``
   * - m15
     - ``esk_aplic_axi.sv`` 135
     - ``assign hi_lanes = addr_q[2] | (size_q == 3'd3);``
     - ``assign hi_lanes = addr_q[2];``
     - ``aplic_access`` (bring-up, seed 1)
     - killed: 219 mismatches against the reference model
   * - m16
     - ``esk_top_identity_file.sv`` 325
     - ``top_q        <= '0;``
     - ``top_q        <= '1;``
     - ``tb_esk_top_identity`` (bring-up, seed 1)
     - killed: assertion ``a_top_in_summary`` of ``esk_top_identity_file.sv``
   * - m17
     - ``esk_msi_notifier_launch.sv`` 191
     - ``ctx_push.gm_eiid       = gm_eiid_i;``
     - ``ctx_push.gm_eiid       = '0;``
     - ``tb_esk_msi_notifier`` (bring-up, seed 1)
     - killed: [cycle 7483] genmsi_done of domain 0 before its message was issued
   * - m18
     - ``esk_msi_notifier_form.sv`` 139
     - ``32'(msi_addr_cfg_i.hhxs) + 12 + GgBias - lhxw``
     - ``32'(msi_addr_cfg_i.hhxs) + 11 + GgBias - lhxw``
     - ``tb_esk_msi_notifier`` (bring-up, seed 1)
     - killed: [cycle 91414] source 5 (domain 1, target 0x0004001f): external ...
   * - m19
     - ``esk_aplic.sv`` 166
     - ``assign acc_rsp_rdata = csp_rsp_valid_i ? csp_rsp_i.rdata : regs_rsp_rdata;``
     - ``assign acc_rsp_rdata = csp_rsp_valid_i ? regs_rsp_rdata : csp_rsp_i.rdata;``
     - ``smoke`` (bring-up, seed 1)
     - killed: 3 mismatches against the reference model
   * - m20
     - ``esk_csp.sv`` 345
     - ``rdata    = cl_hit ? rdata_cl : rdata_fixed;``
     - ``rdata    = rdata_fixed;``
     - ``pwr_status`` (bring-up, seed 1)
     - killed: cluster 0: ASLEEP did not become 1
   * - m21
     - ``esk_aplic_axi.sv`` 344
     - ``next_addr;``
     - ``addr_q;``
     - ``aplic_access`` (bring-up, seed 1)
     - killed: 339 mismatches against the reference model
   * - m22
     - ``esk_msi_notifier_launch.sv`` 186
     - ``ctx_push.gm            = gnt_gm;``
     - ``ctx_push.gm            = 1'b0;``
     - ``tb_esk_msi_notifier`` (bring-up, seed 1)
     - killed: assertion ``a_busy_as_specified`` of ``esk_msi_notifier.sv``
   * - m23
     - ``esk_aplic_axi.sv`` 379
     - ``wdata_q <= axi_req_i.w.data;``
     - ``wdata_q <= {axi_req_i.w.data[31:0], axi_req_i.w.data[63:32]};``
     - ``smoke`` (bring-up, seed 1)
     - killed: 4 mismatches against the reference model
   * - m24
     - ``esk_fifo.sv`` 97
     - ``rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrW'(1);``
     - ``rd_ptr_d = (rd_ptr_q == LastPtr - 1) ? '0 : rd_ptr_q + PtrW'(1);``
     - ``tb_esk_fifo`` (any, seed 1)
     - killed: cfg 2: pop data 024525, expected 036c06
   * - m25
     - ``esk_msi_ingress.sv`` 340
     - ``d_resp_q  <= beat_resp;``
     - ``d_resp_q  <= '0;``
     - ``errors`` (bring-up, seed 1)
     - killed: 48 mismatches against the reference model
   * - m26
     - ``esk_aplic_axi.sv`` 363
     - ``rdata_q <= rdata_d;``
     - ``rdata_q <= {32'b0, rdata_d[31:0]};``
     - ``aplic_access`` (bring-up, seed 1)
     - killed: 246 mismatches against the reference model
   * - m27
     - ``esk_aplic_axi.sv`` 149
     - ``next_addr = addr_q;``
     - ``next_addr = '0;``
     - ``aplic_access`` (bring-up, seed 1)
     - killed: 396 mismatches against the reference model
   * - m28
     - ``esk_gateway_fab.sv`` 212
     - ``assign fab_active_o      = active_q;``
     - ``assign fab_active_o      = '0;``
     - ``tb_esk_power`` (bring-up, seed 1)
     - killed: power-on: no QACTIVE within 4 always-on cycles of a wired edge ...
   * - m29
     - ``esk_aplic_target.sv`` 201
     - ``idc_hart_d[i] = wr_hart;``
     - ``idc_hart_d[i] = reg_wdata_i[IdcW-1:0];``
     - ``idc_regs`` (bring-up, seed 1)
     - killed: 36 mismatches against the reference model
   * - m30
     - ``esk_aplic_axi.sv`` 148
     - ``((PageLsb + 1)'(1) << size_q);``
     - ``((PageLsb + 1)'(1) << 3);``
     - ``aplic_bursts`` (bring-up, seed 1)
     - killed: 28 mismatches against the reference model


Not covered yet
===============

* Power: the reference model has no power states: the power oracles are port-level, from the
  power controller unit page; pwrstatus and the ASLEEP and WAKE bits of clstatus are predicted
  only from the Q-channel answers and handshakes that a test reports to the model
  (``pwr_status``), and are not judged in the other tests. The light-idle bit is judged only with
  the block idle (1 while enabled) and with light idle disabled (0).
  A cluster quiesce against a claim's answer at the hart port is tested at the top level with
  the hart clock running through the quiesce (``pwr_claim_sleep``, ``pwr_rsp_hold``) and with
  it stopped 0 to 8 fabric cycles after the SLEEP write (``pwr_claim_stop``, one claim and one
  MSI per step, on the first hart only); a hart clock that restarts within the quiesce's settle
  window after the stop time-out (the stated duplicate) is not tested at the top level. The
  split of the engine's state by the cluster reset's asynchronous edge is shown only on a copy
  (deliberate test bugs): the simulator is two-state and evaluates every flop of one edge at
  once. A wake for an interrupt made deliverable to a sleeping cluster between a fabric reset and
  the cluster's power-up is not reachable at the ports (``pwr_sleep_reset``). In
  ``pwr_claim_stop`` the MSI is also sent up to 24 fabric cycles before the claim, and the whole
  sweep must reach the branch "consumed by the claim" (the MSI's B before the claim's request)
  of its oracle; at tensor-array its shards do not check that reach each (they print it). The
  scoreboard's wake rule
  (``wake_sample``) runs in its self-test only; at the top level each power test judges the wake
  pairs itself and the scoreboard reads the wake request only for clstatus WAKE. A state-changing write (an eip or eie Clear, an eidelivery
  or eithreshold write) crossing a cluster sleep is not judged: ``pwr_claim_sleep`` crosses the
  sleep with reads, claims and Sets of bits already set only, whose effect is the same whether
  or not an access abandoned by the quiesce ran.
* Direct delivery: two direct-mode domains sharing one hart line at one privilege level (no
  shipped configuration has two).
* Glitches on crossing signals: no simulation here can show a pulse of logic ahead of a
  synchronizer or of another domain's asynchronous reset. Verilator and Icarus run the RTL at
  zero delay, and ``make gate`` runs the platform's cell models, whose specify blocks give every
  path 0 ps (no SDF-annotated simulation is built). So no test fails on a decode of state bits
  before a synchronizer, such as the CSR channel's quiesce acknowledge was. The synthesized
  netlist shows the flop instead: in ``1_2_yosys.v`` of ``make synth CONFIG=bringup``, module
  ``esk_csr_channel``, the output ``cluster_quiesce_ack_o`` is an inverter (``INVx1``) of the
  QN output of the flop ``gen_cluster[0].i_quiesce.ack_o$_DFF_PN0_`` (``DFFASRHQNx1``), whose
  D input is ``ack_d``. Every other synchronizer input and every asynchronous reset that enters
  another domain was read once by hand, on the design flattened by Yosys at bring-up
  (``read_slang``, ``proc``, ``flatten``), from the first stage of each ``esk_sync`` back to its
  driver. Each synchronizer input comes from a flop or straight from a block port (``irq_i``,
  ``qreqn_i``, ``wake_ack_i`` and the AXI valids, which the integration guide asks to be
  glitch-free). Each reset is a flop, a reset input, or the AND of those, and an AND whose
  inputs stay high cannot pulse low. No test repeats that reading.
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
* Clears racing messages the notifier still holds are judged in ``clear_race`` only, in the root
  domain, with sources 1..31 (one summary word): the scoreboard's clear window is off in the
  other tests, and ``direct_random`` still waits out the APLIC bound after each register
  operation. An internal cleared source is judged for at most one delivery only: its eip bit
  shows whether it was sent, not when, so a message to a file issued after the clear took
  effect and delivered once is not caught (external ones are, by their AW time). A target or
  msiaddrcfg write in the window (the block cancels the message and forms it anew) is not
  judged by the window; ``cfg_race`` and ``msiaddr_race`` judge single messages with the
  scoreboard held.
* Expression coverage of the RTL is not collected, and the state machines are covered by
  covergroups bound into their modules, not by the simulator's FSM coverage (section
  "Coverage" gives what is); a continuous ``assign`` has no line point (its nets have toggle
  points). The state machine covergroups list the transitions of today's next-state logic and
  unit pages by hand: a transition added to a state machine needs its bin added. A toggle
  point (one bit, one direction) is hit when that bit made that change once in any instance,
  so a bit toggled in one hart's instance covers every hart's. Verilator 5.052 never counts the
  taken arm of ``if (c) return v;`` in a function (it reads 0 although it ran), so the RTL's
  functions that run at run time are written as one assignment per branch (the APLIC register
  decoder, the IDC priority compare) or as one ternary; the package's functions get no point.
