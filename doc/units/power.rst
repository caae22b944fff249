Power and quiesce controller
============================

The power and quiesce controller runs the block's three power states (run, light idle, deep
idle), its AMBA Low Power Interface Q-channel and the per-cluster sleep and wake handshakes. It
has an always-on half in ``clk_aon_i`` and ``rst_aon_ni`` (the Q-channel device state machine,
QACTIVE, the gateway's arming and freezing, clctrl.SLEEP and the cluster sleep state machines,
the wake request/acknowledge pairs) and a fabric half in ``clk_fabric_i`` and ``rst_fabric_ni``
(the quiesce decision, the port hold, the gateway resume, the clctrl write requests, the
interrupt line register, the light-idle clock gates). Every state that a wake depends on is in
the always-on half, so that a fabric reset, which the requirements allow at any time, loses
none of it. The architecture specification, sections "Power
and quiesce interfaces", "Power states", "Wired inputs and the gating transition" and "Latency
budgets", defines the boundary; the register specification, section "Control and status page",
the software view (pwrstatus, pwrctrl, clctrl, clstatus). Q-channel terms are those of "AMBA Low
Power Interface Specification", chapter "Q-Channel". This page is the unit's microarchitecture
and the exact handshake rules and cycle budgets that the tests check.

Files (``rtl/power/power.f``, paths from the repository root; the list needs the shared package
``rtl/pkg/pkg.f`` and the common cells ``esk_sync`` and ``esk_clk_gate``):

==========================  ==================================================================
file                        contents
==========================  ==================================================================
``esk_power.sv``            top: every crossing (``esk_sync``), the clock gates, the four
                            slices, light-idle status
``esk_power_aon.sv``        always-on: Q-channel device state machine, QACTIVE flop, deny
                            decision and cause, quiesce request to the fabric, gateway arm
                            and freeze, the exit sequence
``esk_power_sleep.sv``      always-on: clctrl.SLEEP per cluster and its write acknowledge,
                            one sleep state machine per cluster, cluster quiesce request,
                            ASLEEP, the wake condition
``esk_power_wake.sv``       always-on: one four-phase wake state machine per cluster
``esk_power_fab.sv``        fabric: quiesce decision (settle and timeout counters), port hold,
                            gateway resume, fabric busy level, power status register
``esk_power_cluster.sv``    fabric: clctrl write requests per cluster, the SLEEP read value,
                            the registered interrupt line OR (PENDING), the clusters' rest
                            level for the quiesce decision
==========================  ==================================================================

.. contents::
   :local:
   :depth: 1


Overview
--------

::

       always-on clock                                        fabric clock
   qreqn_i --sync--> +----------------+  pq_req --sync-->  +----------------+ --> hold_o
   qacceptn_o <----- | esk_power_aon  |                    | esk_power_fab  | <-- unit idles,
   qdeny_o    <----- | Q-channel FSM, | <--sync-- acc,     | quiesce FSM,   |     req_pending
   qactive_o  <----- | QACTIVE flop,  |   deny x3, resumed | settle/timeout | --> gw_resume_o
                     | exit sequence  |  fab_busy, rstflag |                | <-- gw_wait_resume_i,
   gw_arm_o   <----- |                | --sync--> status   | status filter  |     gw_resume_done_i
   gw_freeze_o <---- |                |   (8 bits)         +----------------+ --> pwrstatus
   gw_activity_next_i, gw_recording_i ->                        ^ rest    | rst release pending
   axi valids --sync--> rst rel. |                         +-------------------+
   hart_req_active --sync--+     v                         | esk_power_cluster | <-- clctrl write
        (masked by ASLEEP) +---->+-----------------+ <-sync-| clctrl write      | --> SLEEP read
                     | esk_power_sleep | set/clr req,      | requests, line    | <-- meip/seip/
                     | SLEEP, sleep FSM| quiesce_ack, line | register          |     sgeip
                     | per cluster     | --sync--> wr_ack, +-------------------+
                     +-----------------+   SLEEP, quiesce_req --> cluster_quiesce_req_o,
                        | wake_cond           ASLEEP, WAKE      clstatus
                     +----------------+
   wake_req_o[c] <-- | esk_power_wake |
   wake_ack_i[c] --> | 4-phase per c  |
                     +----------------+
                                        clk_req, pwrctrl --> esk_clk_gate x (2 + NumClusters)

Every signal between the two halves is a flop of one half read by the other through a two-flop
``esk_sync``; the sub-modules each run on one clock and one reset, and no signal of another reset
domain reaches a next-state term except through a synchronizer (the CSR channel's
``hart_req_active``, the wake acknowledges and QREQn through ``esk_sync`` into the always-on clock;
the CSR channel's quiesce acknowledge, ``cluster_idle`` and ``cluster_clk_req`` are flops of the
ungated fabric clock and the fabric reset by that unit's contract). Multi-bit values that cross (the
power status) are quasi-static and filtered at the receiver (section "Crossings").


Parameters
----------

==================  =====================  ==================================================
parameter           default                meaning
==================  =====================  ==================================================
``Cfg``             ``EskCfgTensorArray``  configuration, checked with ``esk_pkg::cfg_error``;
                                           the unit uses NumHarts, NumClusters and
                                           HartsPerCluster
==================  =====================  ==================================================

Fixed constants (parameters of ``esk_power_fab`` and ``esk_power_aon``, set by ``esk_power``
and not parameters of ``esk_power``; part of this specification):

====================  =======  ================================================================
constant              value    meaning
====================  =======  ================================================================
``QuiesceSettle``     8        fabric cycles in which every unit must report idle, with the
                               ports held and the gateway's fabric detector held, before the
                               fabric accepts
``QuiesceTimeout``    1024     fabric cycles the fabric waits in its decision for the units to
                               become idle before it denies (cause Busy)
``ArmGap``            4        always-on cycles between the fall of the gateway's arm and its
                               next rise (gateway rule 1; ``ArmLowCycles`` in ``esk_power``)
``ArmMinAge``         3        always-on cycles the gateway stays armed before the exit
                               sequence may start (gateway rules 2 and 4; ``ArmHighCycles``)
``SyncWaitCycles``    2        fabric cycles after a fabric reset until ``pq_req_s`` shows a
                               value sampled after it (the stages of its synchronizer)
====================  =======  ================================================================


Ports
-----

===============================  ====  =========  ==============================================
port                             dir   clock      meaning
===============================  ====  =========  ==============================================
``clk_fabric_i``,                in    --         ungated fabric clock and its synchronized
``rst_fabric_ni``                                 reset
``clk_aon_i``, ``rst_aon_ni``    in    --         always-on clock and its synchronized reset
``test_en_i``                    in    static     scan test: every clock gate open
``qreqn_i``                      in    async      Q-channel request (synchronized here)
``qacceptn_o``, ``qdeny_o``,     out   always-on  Q-channel answers and activity, each a flop
``qactive_o``
``wake_req_o[c]``                out   always-on  wake request of cluster c, a flop
``wake_ack_i[c]``                in    async      wake acknowledge of cluster c
``imsic_axi_valid_i[1:0]``,      in    async      raw AW and AR valid of the IMSIC and APLIC
``aplic_axi_valid_i[1:0]``                        slave ports, bit 0 AW, bit 1 AR
``hart_req_valid_i[h]``          in    hart       the CSR channel's ``hart_req_active[h]``: a
                                                  flop of the hart clock, the request valid
                                                  while the port is open, low while it is
                                                  closed or the cluster is in reset
``gw_arm_o``, ``gw_freeze_o``    out   always-on  gateway ``aon_arm_i``, ``aon_freeze_i``
``gw_activity_next_i``           in    always-on  gateway: next value of its activity flop
``gw_recording_i``               in    always-on  gateway: the always-on slice records
``gw_resume_o``                  out   fabric     gateway ``fab_resume_i`` (one-cycle pulse)
``gw_wait_resume_i``             in    fabric     gateway: the fabric detector is held, no
                                                  resume taken yet (StHeld)
``gw_resume_done_i``             in    fabric     gateway ``fab_resume_done_o``
``ingress_idle_i``,              in    fabric     unit idle levels (architecture, "Power and
``aplic_idle_i``,                                 quiesce interfaces")
``notifier_idle_i``,
``router_idle_i``,
``msi_master_idle_i``,
``bank_idle_i``,
``top_idle_i``, ``idc_idle_i``,
``cluster_idle_i[c]``
``hold_o``                       out   fabric     hold of both slave ports' register slices
``imsic_req_pending_i``,         in    fabric     a new AW or AR waits at a held slave port
``aplic_req_pending_i``
``bank_clk_req_i``,              in    fabric     clock requests: flops of the ungated fabric
``notifier_clk_req_i``,                           clock and the fabric reset, or a few gates
``cluster_clk_req_i[c]``                          from them (file bank and notifier: registered
                                                  terms; clusters: flops of the CSR channel)
``clk_bank_o``,                  out   --         gated clocks of the file bank, the MSI
``clk_notifier_o``,                               notifier and the fabric half of cluster c's
``clk_cluster_o[c]``                              crossings and engines
``light_idle_en_i``              in    fabric     pwrctrl bit 0 (page)
``sleep_wr_i[c]``,               in    fabric     a clctrl[c] write (one-cycle pulse, a page
``sleep_wdata_i``                                 flop) and the written SLEEP bit
``cl_sleep_o[c]``                out   fabric     clctrl[c].SLEEP as read: the always-on
                                                  SLEEP synchronized, or the last written value
                                                  while its write is in flight
``cluster_quiesce_req_o[c]``,    out,  fabric     cluster quiesce handshake (CSR channel)
``cluster_quiesce_ack_i[c]``     in
``fab_meip_i[h]``,               in    fabric     lines of hart h for the wake rule
``fab_seip_i[h]``,
``fab_sgeip_i[h]``
``pwr_qstate_o``,                out   fabric     pwrstatus fields, registered: Q-channel state
``pwr_light_idle_o``,                             (``esk_qstate_e``), light idle active, last
``pwr_denied_o``,                                 request denied, denial cause
``pwr_deny_cause_o``                              (``esk_qdeny_e``)
``cl_asleep_o[c]``,              out   fabric     clstatus[c] fields, flops: ASLEEP and WAKE
``cl_wake_o[c]``,                                 (the always-on ASLEEP and ``wake_req_o[c]``
``cl_pending_o[c]``                               through ``esk_sync``), PENDING (the
                                                  registered line OR)
===============================  ====  =========  ==============================================


Power states
------------

=============  ================================================================================
state          what runs
=============  ================================================================================
run            every clock; Q-channel in Q_RUN
light idle     the fabric clock runs; each of the file bank's, the notifier's and each
               cluster's clocks is gated in every cycle in which its unit does not request it
               (``clk_req`` low) while pwrctrl light-idle enable is 1 and ``test_en_i`` is 0.
               Light idle is not a Q-channel state: it is entered and left cycle by cycle, with
               no handshake, and coexists with Q_RUN and Q_REQUEST
deep idle      the Q-channel is in Q_STOPPED: the fabric may have been quiesced and its clock
               stopped by the clock controller; only the always-on slice runs (this unit's
               always-on half, the gateway's always-on slice, the wake pairs)
=============  ================================================================================

Gate enable: ``en = clk_req | ~light_idle_en`` into ``esk_clk_gate`` (which ORs in
``test_en_i``). Every enable is built from flops of the gated clock's own ungated domain, the
fabric clock with the fabric reset: ``light_idle_en`` is a page flop, the file bank's and the
notifier's ``clk_req`` come from their registered terms and the valids of registered inputs
(their unit pages, "Clock request"), each cluster's from flops of the CSR channel (architecture
specification, "Power and quiesce interfaces"); no term of a hart clock, of the always-on clock
or of a reset other than the fabric reset reaches an enable. The enable is not registered again
here (that would add a cycle to every budget); it settles within the cycle after the edge that
changed it and is captured by the gate's latch at the next rising edge, so the gated clock never
carries a cut pulse. The simulation check ``a_gate_en_from_fabric_flops`` (module end of
``esk_power``) fails when an enable changes at any time other than a rising edge of the fabric
clock (or the fabric reset's assertion), which is what a term of another clock or another
domain's asynchronous reset would do.
``pwr_light_idle_o`` is 1 in a cycle after one in which at least one of the gates was closed.


Q-channel device state machine (always-on)
------------------------------------------

States are ``esk_pkg::esk_qstate_e``. ``qacceptn_o`` and ``qdeny_o`` are flops loaded from the
next state: qacceptn low exactly in Q_STOPPED and Q_EXIT, qdeny high exactly in Q_DENIED and
Q_CONTINUE. ``qreqn_s`` is ``qreqn_i`` after the two-flop synchronizer (reset value 1).

==============  =======================================================  ====================
state           leaves when                                              to
==============  =======================================================  ====================
Q_RUN           ``qreqn_s`` low                                          Q_REQUEST
Q_REQUEST       a deny term (below) holds                                Q_DENIED
                the accept condition (below) holds                       Q_STOPPED
Q_STOPPED       ``qreqn_s`` high                                         Q_EXIT
Q_EXIT          the exit sequence has finished                           Q_RUN
Q_DENIED        ``qreqn_s`` high                                         Q_CONTINUE
Q_CONTINUE      the exit sequence has finished                           Q_RUN
==============  =======================================================  ====================

Deny has priority over accept in the same cycle. The unit comes out of reset in Q_RUN with
qacceptn high, qdeny low and qactive low; the clock controller holds ``qreqn_i`` high while
``rst_aon_ni`` is asserted and until two always-on cycles after its release (integration
guide).

Engagement. In Q_REQUEST, once the gateway's arm has been low for ``ArmGap`` always-on cycles,
every synchronized fabric level (accept, the three deny levels, resumed) is low and no deny term
holds, the always-on half raises, in one flop edge, the gateway's ``aon_arm_i`` and the quiesce
request ``pq_req`` to the fabric (the request is then "engaged"). A request denied before it
engaged has nothing to undo.

Deny terms, checked in every Q_REQUEST cycle, with the cause recorded (first match in this
order, ``esk_pkg::esk_qdeny_e``):

#. ``QDenyBusy``: the fabric half's reset release is pending (section "Fabric reset
   during a handshake");
#. the fabric denied: ``QDenyAxiImsic`` or ``QDenyAxiAplic`` (a new AW or AR waited at that held
   port), ``QDenyBusy`` (the units did not become idle within ``QuiesceTimeout``);
#. ``QDenyEdge``: the gateway's always-on slice saw a transition of an active source while armed
   (``gw_activity_next_i``);
#. ``QDenyAxiImsic``, ``QDenyAxiAplic``: the synchronized raw AW or AR valid of that port is high;
#. ``QDenyCsr``: the synchronized ``hart_req_active`` of a hart whose cluster is not ASLEEP (in
   the always-on sleep state, section "Cluster sleep and wake") is high;
#. ``QDenyWake``: a cluster wake is in progress (a wake state machine is in WReq or WAck, or its
   synchronized wake condition is high while it is in WIdle);
#. ``QDenyLate``: the fabric's busy level is high after the fabric's accept has been seen (work
   came in after the decision: the slave ports are held, so in practice a CSR access that a
   hart half took after the decision and that the always-on synchronizer missed, see "Known
   limits").

Accept condition: the fabric's accept level has been seen in this and the previous always-on
cycle, the gateway's always-on slice records (``gw_recording_i``), the fabric's busy level is
low and no deny term holds. Two cycles of the accept level make every fabric level that changed
before the accept visible first (each bit of a synchronizer bank may arrive one cycle late); this
is what makes the request/acknowledge race-free.

Exit sequence (Q_EXIT, Q_DENIED and Q_CONTINUE, for an engaged request):

#. Once the arm is ``ArmMinAge`` always-on cycles old, lower ``pq_req``.
#. The fabric, seeing ``pq_req`` low, waits for the gateway's fabric detector to hold (it always
   does within a few cycles of the arm), pulses ``gw_resume_o`` once and raises ``resumed``.
#. On the synchronized ``resumed``, raise ``gw_freeze_o``.
#. The gateway takes its recorded events and pulses ``fab_resume_done_o``; the fabric then lowers
   its accept or deny level, ``resumed`` and the port hold, in one edge.
#. On the synchronized ``resumed`` low (with ``gw_freeze_o`` high), lower ``gw_freeze_o`` and
   ``gw_arm_o`` together. The sequence has finished when, in addition, every synchronized fabric
   level (accept, the three deny levels, resumed) is low.

So the gateway's resume hand-over has run before the state machine returns to Q_RUN, after an
exit and after a deny alike, and a new request can engage only after the fabric half has returned
to its idle state. The gateway rules 1 to 6 of its unit page hold by construction: the arm rises
only while the fabric clock runs (Q_REQUEST) and ``ArmGap`` cycles after it fell; the fabric
clock may be stopped only in Q_STOPPED, which is entered at least ``ArmMinAge`` cycles after the
arm (the accept needs ``gw_recording_i``); the resume pulse comes once per arming, after the
arm is ``ArmMinAge`` cycles old; the freeze rises after the resume and falls with the arm after
the done.

QACTIVE. ``qactive_o`` is one flop, loaded every always-on cycle with the OR of:
``gw_activity_next_i`` (the D input of the gateway's own activity flop, so that the two rise at
the same edge), the four synchronized raw AXI valids, the synchronized ``hart_req_active`` of
the harts whose cluster is not ASLEEP (the mask of ``QDenyCsr``), the
synchronized fabric busy level, the wake-in-progress term of the deny list, and the reset-release
term of section "Fabric reset during a handshake" (the fabric needs its clock to leave its
reset and finish its release). It is glitch-free
(a flop) in every state. While the block is idle in Q_RUN it is low, so the clock controller may
ask for a quiesce; in Q_STOPPED it is the device's request to leave.


Fabric reset during a handshake
-------------------------------

The fabric reset (``rst_fabric_ni``) may be asserted without the always-on reset at any moment,
in any Q-channel state and at any step of the engagement or the exit sequence. It clears the
fabric half (its state machine returns to PIdle, every answer level and ``resumed`` fall), the
gateway's fabric slice and every unit whose state the gateway would hand its recorded events to:
the APLIC's source modes are Inactive and its pending bits clear after a fabric reset. The
always-on half learns of it through a level of its own handshake and abandons what the fabric
half can no longer complete:

* ``rst_flag`` is a fabric flop that the fabric reset sets asynchronously. It falls when the fabric
  sees the always-on acknowledge ``reset_ack`` high; ``reset_ack`` is an always-on flop loaded every
  cycle with the synchronized ``rst_flag``. The pair is a four-phase handshake: ``rst_flag`` rises
  (reset), ``reset_ack`` rises, ``rst_flag`` falls, ``reset_ack`` falls. Because ``rst_flag`` is set
  by the reset's asynchronous assertion, the always-on half sees it within 3 always-on cycles of the
  assertion, however short the reset pulse is and whether or not the fabric clock runs.
* Reset release, always-on: ``rst_release_pending`` = synchronized ``rst_flag`` OR ``reset_ack``.
  While ``rst_release_pending`` is high the always-on half does not engage. Outside Q_STOPPED an
  engaged request is abandoned at once: ``pq_req``, the gateway's arm and its freeze fall in one
  edge (whatever step the exit sequence had reached, and without the age rule); in Q_REQUEST the
  deny term ``QDenyBusy`` holds. Q_EXIT and Q_CONTINUE then finish at once (the arm is low, and
  every fabric level is low once the reset has cleared it); Q_DENIED waits for ``qreqn_i`` as
  always. In Q_STOPPED the engagement stays (``pq_req`` and the arm high, the freeze low): the
  fabric half decides the request again after its reset release and the exit then runs the normal
  resume; if ``qreqn_i`` rises while ``rst_release_pending`` is still high, the request is abandoned
  in Q_EXIT. ``rst_release_pending`` is a term of QACTIVE.
* Reset release, fabric: ``rst_release_pending`` = ``rst_flag`` OR the synchronized ``reset_ack``.
  While it is high PIdle does not take a quiesce request, so a ``pq_req`` that is still high from
  before the reset (the always-on half has not yet seen ``rst_flag``) never starts a decision; a
  request that engages after the reset release, or the one kept in Q_STOPPED, is taken when the
  synchronized ``reset_ack`` has fallen. The port hold is high in reset (its reset value) and in the
  first two cycles after it, until ``pq_req_s`` shows a value sampled after the reset; while the
  release is pending it then stays high while ``pq_req_s`` is high, which after a fabric reset alone
  means the request kept in Q_STOPPED; then in every state but PIdle as always. So in Q_STOPPED the
  slave ports stay held across the fabric reset without a gap (no AW or AR is taken while the
  channel is stopped), and after a reset of the whole block (``pq_req`` low) the ports are free two
  cycles after the reset.

Every handshake therefore completes after a fabric reset: a request in Q_REQUEST is denied
(``QDenyBusy``) within about 4 always-on cycles of the reset's assertion, an exit in Q_EXIT or
Q_CONTINUE returns to Q_RUN within about 6; in Q_DENIED the controller's QREQn rise leads to Q_RUN
at once; in Q_STOPPED the fabric half, once out of reset and released, holds the ports, decides the
kept request again (accept, or a deny level that the always-on half ignores in Q_STOPPED) and the
exit after the QREQn rise is the normal one; a request made while the fabric half's reset release is
still pending is denied. After the reset has been released and ``reset_ack`` has fallen, the next
request is handled as from reset.

The gateway: the abandonment lowers ``aon_arm_i`` without the resume and the done pulse. The
always-on slice drops its counts (StIdle); the fabric slice, reset or seeing the disarm, returns
to StRun and detects from its current samples. In Q_STOPPED the arm stays: the fabric slice,
reset, holds again on it and takes the always-on counts at the exit's resume, where every source
that the reset made Inactive takes nothing. Either way the events recorded before the reset are
discarded, not handed over: the sources are re-sampled. Nothing is lost by that, since the
fabric reset has cleared every source mode and pending bit the events would have reached; each
source that software configures after the reset starts from its input as it is then (the mode
change loads the gateway's reference, a level source that is high is pending at once, an edge
source sees every edge from the configuration on). MSIs: the slave ports' register slices are
reset with the fabric; an MSI that arrives after the reset waits at its port until the units
have cleared their RAMs and the hold, if any, is released, and none is taken and then dropped by
the reset release (a write taken before the reset goes with the rest of the interrupt state, as in
any fabric reset). The wake pairs, clctrl.SLEEP and the cluster sleep state machines run on in
the always-on clock and keep their state; what the fabric reset does to a cluster's handshake
is in section "Cluster sleep and wake", "Fabric reset".

Response bound. With the fabric clock running in Q_REQUEST, Q_EXIT and Q_CONTINUE (the
integration rule) and at least as fast as the always-on clock, the unit leaves each of these
three states within ``QuiesceTimeout`` + 64 always-on cycles, before or after a fabric reset
(``a_response_bounded``).


Quiesce decision (fabric)
-------------------------

=============  ================================================================================
state          behaviour
=============  ================================================================================
PIdle          no hold (except in reset, ``SyncWaitCycles`` after it, and while
               ``rst_release_pending`` with ``pq_req_s`` high); accept, deny and resumed levels
               low. ``pq_req_s`` high and ``rst_release_pending`` low: PHold
PHold          ports held. Each cycle, first match: ``pq_req_s`` low: PResume; a held port
               reports a waiting request: deny level of that port (IMSIC first), PDecided; the
               settle counter reaches ``QuiesceSettle``: accept level, PDecided; the timeout
               counter reaches ``QuiesceTimeout``: deny level Busy, PDecided
PDecided       levels held; ``pq_req_s`` low: PResume
PResume        ``gw_wait_resume_i``: one ``gw_resume_o`` pulse, ``resumed`` high, PWaitDone
PWaitDone      ``gw_resume_done_i``: every level low, hold released, PIdle
=============  ================================================================================

The settle counter counts consecutive PHold cycles in which every unit's idle level is high and
``gw_wait_resume_i`` is high, and restarts from zero otherwise; "every unit idle" is the AND of
the idle inputs, of ``cluster_idle_i`` (low while a cluster has an access in flight, owes a
rollback or its quiesce handshake is not at rest, CSR channel) and of the clusters' rest level
(``esk_power_cluster``): every ``cluster_quiesce_req_o[c]`` equal to its
``cluster_quiesce_ack_i[c]`` and no clctrl write in flight. So the fabric accepts only with no
cluster handshake in progress and no rollback owed: a quiesce or release in progress keeps the
fabric clock running until it has ended (it cannot be frozen half-way), and a clctrl write is in
flight until the always-on half has taken it and its new quiesce request is visible in the
fabric (section "Cluster sleep and wake"). The settle window of 8 cycles covers the stages that
a wired edge taken by the fabric just before the gateway held, or an answer just before the hold,
passes through without showing in any idle level (gateway to APLIC pending to the notifier's scan
register, the set to the line register of the top-identity engine); when it ends, the wake rule
has seen the final lines. The fabric busy level (``fab_busy``, one flop, the inverse of "every
unit idle") is sent in every state; in Q_RUN it is QACTIVE's fabric term.

Only one of the four levels (accept, deny IMSIC, deny APLIC, deny Busy) rises per request, and it
stays until the done of the resume, so each crosses as a stable level.


Cluster sleep and wake
----------------------

Where the state is. clctrl.SLEEP, each cluster's sleep state machine, its quiesce request,
ASLEEP, the wake condition and the wake state machine are flops of the always-on clock, reset by
``rst_aon_ni`` only (``esk_power_sleep``, ``esk_power_wake``). A fabric reset, allowed at any
time, therefore leaves a sleeping cluster asleep: after the reset and software's
re-initialisation, the first interrupt deliverable to one of its harts raises its wake request,
and the page reads ASLEEP, WAKE and SLEEP as they are. The fabric half keeps only what is
rebuilt from the fabric's own state: the clctrl write requests in flight, the registered line OR
and the rest level (``esk_power_cluster``).

clctrl writes (fabric to always-on, four-phase). A page write of clctrl[c] arrives as a one-cycle
pulse with the SLEEP bit (``sleep_wr_i[c]``, ``sleep_wdata_i``, page flops) and is kept as pending
in ``esk_power_cluster``; a later write replaces the pending value (the last write wins). Once
cluster c has no request up, the synchronized acknowledge is low and the fabric half has no reset
release pending (``rst_release_pending``, section "Fabric reset during a handshake"), the pending
value becomes one request level, ``set_req[c]`` for SLEEP = 1 or ``clr_req[c]`` for SLEEP = 0: the
value is which wire is high, so no data register has to stay stable across the crossing and a fabric
reset can only cut a request, never change its value. The always-on half takes a request when its
acknowledge ``wr_ack[c]`` is low (SLEEP and the acknowledge change at that edge), and lowers the
acknowledge when both request wires are low; the fabric lowers the request when it sees the
acknowledge, and starts the next one only after it has seen the acknowledge low again. A write is
"in flight" from the pulse until the fabric sees the acknowledge low. A fabric reset clears the
fabric's request and pending value: a write within a few cycles before a fabric reset either took
effect or did not, with its own value. No request starts while the reset release is pending, which
lasts until the always-on half has seen the reset (3 always-on cycles at most) and the fabric has
seen its acknowledge fall: by then a request cut by the reset has been taken or dropped, and a
raised acknowledge is visible to the fabric, so a new request is never answered by the acknowledge
of an old one.

clctrl.SLEEP reads (``cl_sleep_o``): while cluster c's write is in flight, the last written value;
otherwise the always-on SLEEP through ``esk_sync`` (it changed at least two always-on cycles
before the write stopped being in flight, so the synchronized value is the new one). In the
cycle of the page's pulse the page returns the written value itself. A read therefore returns
the last written value from the cycle after the write on, and the always-on value after a fabric
reset.

Sleep state machine, per cluster, always-on (``esk_power_sleep``), on the synchronized acknowledge
``ack_s`` of the CSR channel's ``cluster_quiesce_ack[c]`` and the always-on half's
``rst_release_pending`` (synchronized ``rst_flag`` or ``reset_ack``, section "Fabric reset during a
handshake"):

=============  ================================================================================
state          behaviour
=============  ================================================================================
ClAwake        quiesce request low. SLEEP = 1, ``ack_s`` low and not ``rst_release_pending``:
               ClQuiesce
ClQuiesce      request high; ``ack_s`` high and not ``rst_release_pending``: ClAsleep
ClAsleep       request high; ASLEEP. SLEEP = 0, ``ack_s`` high and not ``rst_release_pending``:
               ClRelease
ClRelease      request low; ASLEEP. ``rst_release_pending``: ClQuiesce (below). ``ack_s`` low in
               this and the previous cycle and not ``rst_release_pending``: ClAwake
=============  ================================================================================

The request is an always-on flop; its ``esk_sync`` in the fabric clock drives
``cluster_quiesce_req_o[c]`` (the synchronizer's last flop, reset by the fabric reset). The
pair is four-phase: the request never falls before the acknowledge was seen high and never
rises before it was seen low (except after a fabric reset, which has cleared the acknowledge).
The SLEEP bit is read in the edge that writes it, so a SLEEP = 1 write raises the request at the
edge that takes it. A SLEEP = 0 write while ClQuiesce waits takes effect after the acknowledge
(ClAsleep for one cycle, then ClRelease); a SLEEP = 1 write in ClRelease takes effect in ClAwake.
ASLEEP (``asleep``, a flop) rises with ClAsleep and falls only with ClAwake: it is high in
ClAsleep, ClRelease and in a ClQuiesce entered from ClRelease, so ASLEEP falls only when the
crossings have left reset in both halves.

Fabric reset. The CSR channel's quiesce sequence is reset with the fabric; the request, a fabric
synchronizer output, is low in the reset and for two cycles after it, then shows the always-on
request again. In ClQuiesce and ClAsleep the CSR channel therefore quiesces the cluster once more
(with a stopped hart clock its stop time-out ends that quiesce) and acknowledges again; no
transition is taken on the acknowledge while ``rst_release_pending`` is high, so an acknowledge
cleared by the reset is never taken for a release and a stale high one never for a completed
quiesce. In ClRelease a fallen acknowledge can come from the reset rather than from both halves
leaving reset; the two facts reach the always-on half at most one cycle apart (each through its own
synchronizer, from one reset assertion), which is why ClAwake needs the acknowledge low in two
consecutive cycles with ``rst_release_pending`` low. On ``rst_release_pending`` the cluster returns
to ClQuiesce instead (ASLEEP stays high) and releases again after the new acknowledge, so leaving
the sleep still waits for both halves to leave reset.

Wake condition: ``line[c]`` is the OR over the cluster's harts of ``fab_meip_i``, ``fab_seip_i`` and
``fab_sgeip_i``, registered in the fabric (``cl_pending_o[c]``, clstatus.PENDING) and synchronized
into the always-on clock. ``wake_cond[c]`` = ASLEEP and ``line[c]``, combinational from always-on
flops. ASLEEP covers every state in which the cluster may be down: ClAsleep, ClRelease (a cluster
whose SLEEP was cleared while its hart clock is stopped waits there for its halves to leave
reset, which needs the hart clock; the wake is the exit of that wait) and a ClQuiesce that
repeats a release after a fabric reset. A line already high when ASLEEP rises raises the wake at
once. ClQuiesce entered from ClAwake raises no wake: the cluster is still running (software
waits for ASLEEP before it stops the cluster), and an interrupt that it claims before ASLEEP
needs none; one that is still deliverable at ASLEEP raises the wake then. With the hart clock
already stopped, the CSR channel's stop time-out ends the quiesce (its unit page), so the wait
for ASLEEP is bounded.

Wake state machine, per cluster, always-on (``esk_power_wake``), on ``wake_cond`` and the
synchronized acknowledge ``wack_s``:

=============  ================================================================================
state          behaviour
=============  ================================================================================
WIdle          ``wake_req_o`` low; ``wake_cond`` high and ``wack_s`` low: WReq
WReq           ``wake_req_o`` high; ``wack_s`` high: WAck
WAck           ``wake_req_o`` low; ``wack_s`` low: WIdle
=============  ================================================================================

Four-phase rule on ``wake_req_o[c]`` / ``wake_ack_i[c]``: the request rises only while the
acknowledge is low (as seen through the synchronizer), stays high until the acknowledge is seen
high, falls then, and does not rise again before the acknowledge has been seen low. The cluster's
power controller raises the acknowledge when it has taken the request (for example when it has
started the cluster's power-up, or at once when the cluster is powered) and lowers it after it
saw the request fall.

A new wake after each acknowledge. The wake is a level condition served by handshakes: after each
handshake, when the acknowledge has been seen low, the state machine starts a new request if
``wake_cond`` is still high. So an interrupt that arrives after a wake was acknowledged, with the
cluster powered down again before software wrote SLEEP = 0, is signalled; and while a cluster is
powered and still ASLEEP with an interrupt deliverable, its power controller sees one request after
the other (at most one per about four always-on cycles plus its own answer times) until software
writes SLEEP = 0 and ASLEEP falls, or the interrupt is no longer deliverable. A request in progress
when ``wake_cond`` falls completes its handshake.

Deep idle: the sleep and wake state machines run in the always-on clock; the line register is a
fabric flop, static while the fabric clock is stopped. A wake whose condition was set before the
accept is raised in deep idle too; an interrupt that arrives in deep idle (an MSI at the
aperture, a wired edge) first raises QACTIVE, the clock controller restarts the fabric, the
interrupt reaches the line, and the wake rises in run.

CSR request activity of a sleeping cluster. ``hart_req_active[h]`` is already low while the hart's
port is closed or its cluster is in reset (CSR channel); in addition the always-on half masks it
with its own ASLEEP of the hart's cluster before QACTIVE and ``QDenyCsr`` (section "Q-channel
device state machine"), so a cluster that is asleep never raises QACTIVE or a CSR deny with its
port, whatever its port does.


Cycle budgets
-------------

A is an always-on cycle, F a fabric cycle. "Within" counts from the edge that makes the cause
visible; a synchronizer whose first flop resolves late adds one cycle of its clock.

==========================================  ======================================================
path                                        budget
==========================================  ======================================================
wired edge in deep idle to ``qactive_o``    3 A: A1, A2 the gateway's two-flop synchronizer, A3
                                            the QACTIVE flop (the same edge as the gateway's
                                            activity flop); the requirement's target
wired edge in Q_REQUEST to ``qdeny_o``      3 A once the gateway records (the deny and QACTIVE
                                            use the same term)
``qreqn_i`` fall to ``pq_req``, arm         2 A (synchronizer) + 1 A, or later while ``ArmGap``
                                            runs
``qreqn_i`` fall to ``qacceptn_o`` fall,    about 12 A at the reference clocks: arm, gateway hold
idle block                                  and recording (A4 to A5 after the arm), fabric
                                            synchronizer, settle 8 F, accept synchronizer 2 A, two
                                            cycles of the accept level
``qreqn_i`` rise to ``qacceptn_o`` rise     about 8 A: synchronizer, arm age, ``pq_req`` to the
                                            fabric, resume pulse, freeze, the gateway's take and
                                            done (about 5 F), ``resumed`` low, arm low, levels low
interrupt line to ``wake_req_o[c]``         1 F + 3 A: the line register (F1), the first always-on
(cluster ASLEEP, run)                       edge after F1 (within one A), the second synchronizer
                                            flop (``wake_cond`` is combinational from it and the
                                            sleep state), the ``wake_req_o`` flop; + 1 A with a late
                                            synchronizer. Budget: 1 F + 4 A, unchanged by the
                                            always-on sleep state (the fabric ``wake_cond`` flop it
                                            replaces sat at the same place as the line register)
MSI handshake to ``wake_req_o[c]``          6 F + 4 A at tensor-array: the line at F5 (the
(sleeping cluster, run, idle bank)          architecture's MSI budget), the line register at F6,
                                            then as above. This is the ``PERF`` figure for the
                                            wake
acknowledge seen low to the next request    1 A: with ``wake_cond`` still high, WIdle starts the
                                            next request in the cycle after WAck saw the
                                            acknowledge low
clctrl write to always-on SLEEP             1 F (page pulse) + 1 F (request flop), then 2 A (+ 1
                                            A late) to the edge that sets SLEEP, the acknowledge
                                            and, for SLEEP = 1, the quiesce request; the write is
                                            in flight for about 2 F + 2 x (2 A + 2 F) in all
SLEEP = 1 to ASLEEP                         the write as above, then the request to the CSR
                                            channel (2 F synchronizer), its drain and reset (its
                                            unit page), the acknowledge to the always-on half (2
                                            A), ASLEEP at that edge, then 2 F to clstatus
ASLEEP or WAKE change to clstatus           2 F (+ 1 F late): ``esk_sync`` in the fabric clock
==========================================  ======================================================

Measuring: the QACTIVE figure is the number of rising edges of ``clk_aon_i`` from the first edge
that samples the changed ``irq_i`` up to and including the edge at which ``qactive_o`` is high,
with the block in Q_STOPPED and the fabric clock stopped. The wake figure is the number of
fabric and always-on edges from the AW/W handshake of an MSI to a file of a hart of a cluster in
ASLEEP to the always-on edge at which ``wake_req_o[c]`` rises; both are observable at the top
level's ports.


Crossings
---------

======================  ==========  ============================================================
instance                clock       signals, and why the crossing is safe
======================  ==========  ============================================================
``i_sync_qreqn``        always-on   ``qreqn_i`` (reset 1); asynchronous input
``i_sync_axi``          always-on   the four raw AXI valids; asynchronous to the always-on clock,
                                    each bit used alone
``i_sync_csr``          always-on   the CSR channel's ``hart_req_active`` (hart-clock flops), each
                                    bit used alone (masked by ASLEEP and ORed after the sync)
``i_sync_wake_ack``     always-on   ``wake_ack_i``, each bit its own handshake
``i_sync_fab``          always-on   fabric flops: accept, three deny levels, resumed, busy,
                                    ``rst_flag``; each a level held for the whole handshake phase
                                    (``rst_flag`` until the acknowledge is seen); the accept is
                                    used only after two cycles
``i_sync_cluster``      always-on   per cluster: the fabric's clctrl write requests
                                    ``set_req`` and ``clr_req`` (one wire per value, never both
                                    high, each a level held until the acknowledge), the CSR
                                    channel's quiesce acknowledge (a fabric flop, a four-phase
                                    level) and the registered line OR (a level; a change seen
                                    one cycle late only delays the wake by one cycle)
``i_sync_pq_req``       fabric      ``pq_req`` and ``reset_ack`` (always-on flops), each a level;
                                    PIdle reads ``pq_req`` only with ``reset_ack`` seen low, and
                                    ``pq_req`` fell no later than ``reset_ack`` rose
``i_sync_status``       fabric      the 8-bit power status (state, denied, cause), always-on
                                    flops that change at most once per always-on cycle; the fabric
                                    register takes a value only when it was the same in two
                                    consecutive fabric cycles, so a mixed value (bits arriving one
                                    cycle apart) is never taken. Needs a fabric clock more than
                                    twice the always-on clock, as the gateway's hand-over does
``i_sync_sleep``        fabric      per cluster, always-on flops: the clctrl write acknowledge
                                    (four-phase), SLEEP (read only after the write's handshake
                                    ended, two or more always-on cycles after it changed), the
                                    quiesce request (a four-phase level; its last flop is
                                    ``cluster_quiesce_req_o``), ASLEEP and ``wake_req_o``
                                    (status only, each bit alone)
======================  ==========  ============================================================

Constraints: every first synchronizer stage is a false path (inputs) or a datapath-only maximum
delay of one receiving period (flop sources). The gateway's own crossings are in its unit page.

The power status crossing and its clock rule. Each of the 8 status bits passes its own two-flop
synchronizer, so one change of the always-on value reaches the fabric over two consecutive
fabric edges at most: with e the first fabric edge after the always-on edge of the change, the
sample at e + 1 may be mixed (some bits old, some new), the sample at e + 2 is complete. The
always-on value changes at most once per always-on cycle (period T_A); the fabric register (period
T_F) takes a value only when two consecutive samples are equal. If two changes follow each other
at e1 and e2, the samples e1 + 2 to e2 show the complete value between them: e2 - e1 - 1 samples,
with e2 - e1 at least the number of whole fabric periods in T_A. Hence:

* no mixed value is ever taken when T_A > 2 T_F: every change is then followed by at least one
  complete sample before the next one can start, so two consecutive samples are never both mixed,
  and a mixed sample never equals the complete one that follows or precedes it unless it is that
  value;
* every value that lasts at least one always-on cycle is taken when T_A >= 3 T_F (two complete
  consecutive samples); between 2 and 3 a value that lasts exactly one always-on cycle (a passing
  state such as Q_REQUEST before an immediate deny) may be skipped, a value that stays is always
  taken;
* the register shows a new value at most 4 fabric cycles after its always-on edge.

This is an integration rule (integration guide, section "Clocks and resets"): the fabric clock
runs more than twice as fast as the always-on clock, which the gateway's hand-over needs as well;
at the reference clocks the ratio is 5. A handshake crossing would not remove the block's rule
(the gateway keeps it) and would need both of its halves reset together, which a fabric reset
alone breaks, so the filtered synchronizer stays.


Known limits
------------

* A unit that stays busy (for example an MSI write whose B never comes) makes every quiesce
  request end in a deny with cause Busy after ``QuiesceTimeout`` cycles.
* Reset: the unit leaves reset in Q_RUN only; a clock controller that holds ``qreqn_i`` low
  through the always-on reset sees a request that the unit then accepts or denies. A fabric
  reset alone is allowed at any moment (section "Fabric reset during a handshake"); a request
  denied because of it reads cause Busy in pwrstatus.
* A CSR request that the crossing takes within a few hart cycles may be missed by the always-on
  synchronizer (100 MHz); it is then seen through the cluster's idle level (the fabric's settle
  window, or the fabric busy level after the accept, cause Late), not as cause Csr. The hart CSR
  ports are not held by the quiesce, only the AXI slave ports.
* The power status crossing and the gateway's hand-over assume a fabric clock more than about
  twice the always-on clock (section "Crossings"); the response bound above assumes a fabric
  clock at least as fast as the always-on clock.
* A cluster whose SLEEP is cleared while its hart clock is stopped stays in ClRelease (ASLEEP 1)
  until it is powered up, by its own power controller or by a wake for a deliverable interrupt;
  meanwhile its quiesce handshake is not at rest, so the block does not accept a quiesce request
  (the requests end in a deny with cause Busy). Software clears SLEEP after the cluster has
  powered up, as the register specification says.
* While a powered cluster is still ASLEEP (software has not yet written SLEEP = 0, or ASLEEP has not
  yet fallen) and an interrupt is deliverable to it, the wake pair runs one handshake after the
  other, and each is a QACTIVE and ``QDenyWake`` term, so the block does not enter deep idle then.


Assertions
----------

Always-on (``esk_power_aon``, ``esk_power_sleep``, ``esk_power_wake``):

* Q-channel: ``qacceptn_o`` falls only while ``qreqn_s`` is low, and only from Q_REQUEST;
  ``qacceptn_o`` rises only while ``qreqn_s`` is high; ``qdeny_o`` rises only while ``qreqn_s``
  is low and from Q_REQUEST, falls only while ``qreqn_s`` is high; ``qacceptn_o`` low and
  ``qdeny_o`` high never together; the outputs match the state (table above); ``qreqn_s`` does
  not rise in Q_REQUEST (the controller's rule: no withdrawal of a request before the answer).
* Gateway protocol: freeze only while armed; the arm rises only after ``ArmGap`` cycles low, with
  every fabric level low and not while a reset release is pending; the arm falls only with the
  freeze and after the synchronized resumed fell, or on a fabric reset; ``pq_req`` rises only with
  the arm and falls only once the arm is ``ArmMinAge`` cycles old, or on a fabric reset.
* Fabric reset: ``reset_ack`` follows the synchronized ``rst_flag``; no engagement while
  ``rst_release_pending``; abandonment outside Q_STOPPED, ``pq_req`` and the arm unchanged in
  Q_STOPPED; ``a_response_bounded``: Q_REQUEST, Q_EXIT and Q_CONTINUE each last at most
  ``QuiesceTimeout`` + 64 always-on cycles (simulation check; it assumes the clock rule of section
  "Fabric reset during a handshake").
* Wake: the request rises only while the synchronized acknowledge is low and only on the wake
  condition; it stays until the acknowledge was seen high and falls only then; it is low in WAck;
  the condition in WIdle with the acknowledge low raises it in the next cycle.
* Sleep (``esk_power_sleep``): never both clctrl request wires; the write acknowledge rises only on
  a request and falls only with both low; SLEEP changes only with a write taken; cluster quiesce
  four-phase order (the request rises only with the acknowledge seen low or after a fabric reset,
  falls only after the acknowledge was seen high and not while a reset release is pending); ASLEEP
  rises only on the acknowledge and falls only in ClAwake; the wake condition only while ASLEEP.
* Known outputs after reset.

Fabric (``esk_power_fab``, ``esk_power_cluster``, ``esk_power``):

* At most one of accept and the three deny levels; each stays until the done; ``gw_resume_o`` a
  single pulse per engagement, only while ``gw_wait_resume_i``; hold high in every state but PIdle.
* ``rst_flag`` only in PIdle; PIdle takes no request while the reset release is pending; the hold
  high in every state but PIdle and while the release is pending with ``pq_req_s`` high, low only in
  PIdle.
* clctrl write requests (``esk_power_cluster``): one wire at a time; a request rises only with the
  acknowledge seen low and not while a reset release is pending, holds until the acknowledge and
  falls only on it; a write is kept (pending, with its value) from the cycle after its pulse.
* Each clock gate's latched enable is stable while its clock is high (checked at every change
  of the latched enable: the ungated clock is then low); each gate's enable changes only in the
  time step of a rising edge of the fabric clock or with the fabric reset's assertion
  (``a_gate_en_from_fabric_flops``: built from flops of the ungated fabric domain).
* Known outputs after reset.


Verification status
-------------------

The top-level power tests of the test plan (``pwr_qch``, ``pwr_deny``, ``pwr_edge``, ``pwr_burst``,
``pwr_deep_wired``, ``pwr_deep``, ``pwr_wake``, ``pwr_claim_reset``, ``pwr_claim_sleep``,
``pwr_random``) are written from this page with the Q-channel agent, the clock controller and the
wake responder; the bound checkers of ``dv/assertions`` run in every top-level simulation. They pass
at bring-up (every Q-channel transition, accept and deny by the timeout, by a wired edge, by an MSI,
an APLIC access and a CSR stream, a wired edge in each always-on cycle around the accept, QREQn in
each beat of a burst and of an MSI stream, deep idle under wired and CSR traffic, the deep idle to
QACTIVE figure of 3 always-on cycles, cluster sleep and wake through the page, a cluster reset in
each stage of a claim, a cluster sleep at each fabric-cycle offset of a claim's crossing); at
tensor-array ``pwr_deep`` and ``pwr_deep_wired`` fail their own reach check as the README's known
issues say. The unit testbench ``tb_esk_power`` (test plan, "Unit testbenches") drives this unit
with the real gateway: the fabric reset alone at every fabric-cycle offset of a quiesce handshake,
with short and long pulses and the fabric clock running or stopped in Q_STOPPED; and cluster sleep
through the clctrl write pulse, with the testbench as the CSR channel's quiesce side (acknowledge
after a drain, or after a time-out with the hart clock stopped; release only with the hart clock
running) and as the clusters' power controllers: ASLEEP, a sleeping cluster's port activity raising
neither QACTIVE nor a deny, a new wake after each acknowledge while the interrupt stays deliverable,
a fabric reset in deep idle with the fabric clock stopped keeping SLEEP and ASLEEP and the first
interrupt after it waking the cluster, SLEEP = 0 with the hart clock stopped keeping ASLEEP until
the wake. Four deliberate faults, each applied to a copy of the unit and not kept (the wake state
machine waiting after an acknowledge while the condition holds, the wake condition without
ClRelease, the sleep state reset by the fabric reset, the CSR activity unmasked), each fail it; so
does an enable term of another reset domain (``a_gate_en_from_fabric_flops``). The top-level tests
``pwr_wake``, ``pwr_claim_sleep`` and ``pwr_status`` and the reference model follow this page's wake
rule (a new request after each acknowledge while the cluster is ASLEEP with an interrupt
deliverable); the directed tests ``pwr_rst_sweep``, ``pwr_sleep_reset``, ``pwr_wake_stopped``,
``pwr_qreq_quiesce``, ``pwr_rsp_hold``, ``pwr_sleep_valid``, ``pwr_claim_stop`` and
``pwr_burst_wake`` judge the reset-domain, sleep-state, liveness, Q-channel and port rules at the
ports (test plan). Light idle is enabled from reset (pwrctrl), so the gates open and close by the
units' clock requests in every top-level test; no test reads pwrstatus (its light-idle bit and
denial cause) or writes pwrctrl.