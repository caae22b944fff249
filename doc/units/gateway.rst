Wired-source gateway
====================

The wired-source gateway takes the block's interrupt wires (512 at tensor-array, 32 at bring-up)
through the common synchronizers, rectifies each input by its source mode, detects rising
rectified edges and hands both to the APLIC domain block, which keeps the pending state. An
always-on slice detects input activity while the fabric clock is stopped and records, per
source, the transitions it sees, so that no edge is lost or reported twice when the fabric clock
stops and restarts. The architecture specification, sections "Clocks and resets", "Wired inputs
and the gating transition" and "Latency budgets", defines the boundary; the register
specification, sections "sourcecfg[i]" and "Interpretations" (items 3 to 5), the source modes and
the rectified input. This page is the unit's microarchitecture.

Files (``rtl/gateway/gateway.f``, paths from the repository root; the list needs the shared
package ``rtl/pkg/pkg.f`` and the common cell ``esk_sync``):

============================  ==============================================================
file                          contents
============================  ==============================================================
``esk_gateway.sv``            top: the four synchronizer banks, the two slices, source 0
``esk_gateway_fab.sv``        fabric slice: mode decode, rectification, edge detection, hold,
                              take and resume state machine
``esk_gateway_aon.sv``        always-on slice: arming state machine, transition counts, last
                              sample, activity
============================  ==============================================================

.. contents::
   :local:
   :depth: 1


Overview
--------

::

                      fabric clock                              always-on clock
   irq_i ──┬──> i_fab_sync_irq ──> esk_gateway_fab            i_aon_sync_irq <──┐
           │    (2 flops)          mode decode, rectify,      (2 flops)         │
           │                       ref_q, rise, hold/take ──> rect_level_o      │
           │                       ^          │               rect_rise_o       │
           │  i_fab_sync_aon ──────┘          │ held, active, sample            │
           │  (2 flops)    ^                  v                                 │
           │               │           i_aon_sync_fab (2 flops)                 │
           │               │                  │                                 │
           │               │                  v                                 │
           │               └──── esk_gateway_aon <──────────────────────────────┘
           │                     two-or-more flags, last sample, armed, frozen
           └─────────────────────────────────────────────────> aon_activity_o

Each slice runs only on its own clock. The only signals between them are flops of one slice read
by the other through ``esk_sync``; each is static (quasi-static in the terms of the common cells)
whenever the reading slice uses it, as the handover protocol below ensures.


Parameters
----------

=========  =======================  ==============================================================
parameter  default                  meaning
=========  =======================  ==============================================================
``Cfg``    ``EskCfgTensorArray``    configuration; checked with ``esk_pkg::cfg_error``; the unit
                                    uses ``NumSources`` only
=========  =======================  ==============================================================

There are no type parameters. Per source, bit j of every fabric-slice and always-on-slice
vector is source j + 1; the top's per-source outputs run ``[NumSources:0]`` with bit 0 zero.


Ports
-----

=======================  ====  ================================================================
port                     dir   meaning
=======================  ====  ================================================================
``clk_i``, ``rst_ni``    in    fabric clock and reset (asynchronous assertion, released by
                               ``esk_rst_sync`` at the top level)
``clk_aon_i``,           in    always-on clock and reset
``rst_aon_ni``
``irq_i``                in    ``[NumSources-1:0]``, asynchronous: bit k is source k + 1
``src_mode_i``           in    unpacked ``[NumSources:0]`` of ``esk_pkg::esk_sm_e``: the owner
                               domain's SM of each source, from the APLIC's registers
``src_mode_chg_i``       in    ``[NumSources:0]``: first cycle of a new SM or owner (APLIC)
``rect_level_o``         out   ``[NumSources:0]``: rectified input; combinational from flops
                               of the unit (no input port reaches it without a flop)
``rect_rise_o``          out   ``[NumSources:0]``: one-cycle pulse per rising rectified edge
                               (or per take, see below); combinational from flops of the unit
``aon_arm_i``            in    always-on domain, power controller: record while armed
``aon_freeze_i``         in    always-on domain, power controller: stop recording and hold
``aon_activity_o``       out   always-on domain, registered: a transition of a source in an
                               edge or level mode was seen while armed
``aon_activity_next_o``  out   always-on domain, combinational from the always-on slice's flops
                               and synchronizers only (not from ``aon_arm_i`` or
                               ``aon_freeze_i``): the next value of ``aon_activity_o`` (the
                               power controller's QACTIVE flop takes it, see below)
``aon_recording_o``      out   always-on domain, from the state flop: the always-on slice
                               records (StStart or StRecord)
``fab_resume_i``         in    fabric domain, power controller: one-cycle pulse, take the
                               recorded events and resume
``fab_resume_done_o``    out   fabric domain: one-cycle pulse, the recorded events are taken
``fab_wait_resume_o``    out   fabric domain, from the state flop: the fabric detector is held
                               and has not taken a resume yet (StHeld)
=======================  ====  ================================================================

At the top level ``esk_aia_top`` the power and quiesce controller drives ``aon_arm_i``,
``aon_freeze_i`` and ``fab_resume_i`` by the handshake below and reads
``aon_activity_next_o``, ``aon_recording_o``, ``fab_wait_resume_o`` and ``fab_resume_done_o``;
``aon_activity_o`` is open there (the unit's own testbench reads it).


Source modes and rectification
------------------------------

The mode decode uses the SM encoding of ``esk_pkg::esk_sm_e``: bit 2 set for the four modes that
rectify, bit 1 for the level modes, bit 0 for the inverted modes.

=================  =========  ===================  ===============================================
SM                 encoding   rectified input      rising rectified edge (``rect_rise_o``)
=================  =========  ===================  ===============================================
Inactive           0          0                    never
Detached           1          0                    never
reserved           2, 3       0                    never (the APLIC stores them as Inactive)
Edge1              4          input                input 0 to 1
Edge0              5          inverted input       input 1 to 0
Level1             6          input                input 0 to 1
Level0             7          inverted input       input 1 to 0
=================  =========  ===================  ===============================================

``rect_level_o`` is also what in_clrip reads (the APLIC masks it by ownership). The APLIC uses
``rect_rise_o`` for the edge modes (set pending) and for the level modes in MSI delivery mode
(set pending on a rise; pending falls with the level), and ``rect_level_o`` for the level modes.

Edge detection compares the synchronized raw input with the raw reference ``ref_q`` (the
previous sample): ``rise = rectified(now) & (now != ref_q)``. Both sides are rectified with the
same mode, so a mode change alone never makes an edge. The fabric slice rectifies with its own
register of the APLIC's mode (``mode_q``, loaded every cycle from ``src_mode_i``), so that no
path runs from the ``src_mode_i`` port to ``rect_level_o`` or ``rect_rise_o`` (the unit-boundary
rule of the integration guide, section "Layout"). In the cycle in which ``src_mode_chg_i`` is
high the outputs of that source are therefore still rectified with the old mode (the APLIC
ignores them in that cycle), and ``ref_q`` is loaded with the current sample; from the next
cycle on the source is rectified with the new mode and detects against that sample, so
detection in the new mode starts from the input as it was at the change. No cycle is added to
the path from the input to the APLIC.


Fabric pipeline
---------------

==========  ===============================================================================
cycle       what happens (fabric clock running, detector not held)
==========  ===============================================================================
F1          first synchronizer flop captures the input change
F2          second flop; ``irq_sync`` shows the new level
F2 to F3    ``rect_level_o`` and ``rect_rise_o`` (combinational from the registered mode,
            the synchronizer and ``ref_q``: XOR, AND)
F3          the APLIC's pending register takes the rise; ``ref_q`` takes the new sample
==========  ===============================================================================

This is the F1 to F3 part of the architecture's 14-cycle budget (wired edge to IMSIC pending).
A level held for two fabric cycles is sampled at least once and is seen. Everything between the
synchronizer and the APLIC's pending flop is a few gate levels plus the fan-out of the hold
signal (one bit to all sources); in a unit laid out alone (make pnr) the gateway's share is the
path from its flops to the ``rect_level_o`` and ``rect_rise_o`` ports, within half the fabric
period.


Always-on pipeline
------------------

==========  ===============================================================================
cycle       what happens (armed and recording, fabric clock stopped or running)
==========  ===============================================================================
A1          first always-on synchronizer flop captures the input change
A2          second flop; ``irq_sync`` differs from the previous sample ``prev_q``
A2 to A3    transition of that source: counts updated, OR over the active sources
A3          ``aon_activity_o`` (registered) rises; ``prev_q`` takes the sample
==========  ===============================================================================

This is the architecture's "deep idle to QACTIVE on a wired edge" of three always-on cycles. The
power controller's QACTIVE flop takes ``aon_activity_next_o``, the D input of the activity flop,
as one term of its own D input, so QACTIVE rises at the same edge A3 as ``aon_activity_o``: the
two flops are one stage, duplicated so that the gateway's output keeps its meaning without the
power controller's other terms. ``aon_activity_next_o`` is computed from the always-on slice's
state flop, sample flop, flags and synchronizers only, not from ``aon_arm_i``: in a unit laid out
alone (make pnr) it leaves the unit within half the always-on period (the OR over the sources,
NumSources inputs, 512 at tensor-array), and the power controller's OR of a few more terms takes
the other half. Activity counts any transition, rising or falling, of a source whose mode is an
edge or level mode (the fabric's registered mode bit, static while the fabric clock is
stopped). Sources in Inactive, Detached or a reserved mode raise no activity. Activity, once
raised, stays high until the slice is disarmed, and falls one always-on cycle after the disarm
(the cycle in which the state flop leaves StFrozen).

The slice keeps per source the last sample ``prev_q`` and one flag, ``cnt_two``: two or more
transitions in the sequence "fabric frozen sample, own samples" (the first recording cycle,
StStart, compares the fabric's frozen sample with the first own sample). One or more
transitions is not stored: since an odd count changes the value and an even one keeps it, it is
"last sample differs from the frozen sample, or two or more". The fabric slice forms it the same
way at the take, from the always-on last sample and its own frozen ``ref_q``.


Crossings
---------

=====================  ===========  ======================================================
instance               width        signals, and when they are static
=====================  ===========  ======================================================
``i_fab_sync_irq``     N            ``irq_i`` into the fabric clock (asynchronous)
``i_aon_sync_irq``     N            ``irq_i`` into the always-on clock (asynchronous)
``i_aon_sync_fab``     2N + 1       fabric ``ref_q``, registered active-mode bits, held flag,
                                    into the always-on clock. ``ref_q`` stops changing one
                                    fabric cycle before the held flag rises and stays until
                                    the take (outside sources whose mode changed while held);
                                    the always-on slice reads it from the cycle after the
                                    flag arrived. While the fabric clock is stopped all of
                                    them are constant.
``i_fab_sync_aon``     2N + 2       always-on two-or-more flags, last sample, armed and
                                    frozen flags, into the fabric clock. The flags and last
                                    sample change last at the edge where the frozen flag
                                    rises; the fabric reads them only after it has seen the
                                    frozen flag in two cycles.
=====================  ===========  ======================================================

N is NumSources. Each crossing is a bank of independent two-flop synchronizers, so bits of one
bank may arrive one cycle apart; the protocol never uses a multi-bit value in the first cycle
after the flag that makes it valid. Constraints: ``irq_i`` into both synchronizers is a false
path; the flop-to-flop paths into the first stage of ``i_aon_sync_fab`` and ``i_fab_sync_aon``
need a datapath-only maximum delay of one period of the receiving clock, so that the skew
within a bank stays below one receiving cycle.


Handover state machines
-----------------------

Fabric slice (``esk_gateway_fab``):

=============  ==============================================================================
state          meaning
=============  ==============================================================================
StRun          detecting; leaves for StHeld when the synchronized armed flag is seen (the
               cycle in which it is first seen already holds)
StHeld         held: no rises (except sources whose mode changed while held), ``ref_q``
               frozen and exported; records a ``fab_resume_i`` pulse; goes to StTake in the
               first cycle in which a resume was asked for and the frozen flag has been seen
               in this and the previous cycle; back to StRun if disarmed without a take
StTake         one cycle: the recorded rises drive ``rect_rise_o``; ``ref_q`` takes the
               always-on last sample for every source with a recorded transition
StResumed      detecting; stays until the synchronized armed flag falls, then StRun
=============  ==============================================================================

The held flag exported to the always-on slice is high in every state but StRun, so the
always-on slice cannot start a new recording before the fabric has seen the previous disarm.

Always-on slice (``esk_gateway_aon``):

=============  ==============================================================================
state          meaning
=============  ==============================================================================
StIdle         disarmed, ``cnt_two`` zero, ``prev_q`` follows the fabric's sample; leaves for
               StWait when armed and the fabric's held flag is low
StWait         armed, waiting for the held flag; ``cnt_two`` zero; ``prev_q`` follows the
               fabric's sample, and takes the first own sample in the cycle the flag arrives
               (the fabric's sample when ``aon_freeze_i`` is high in that cycle)
StStart        first recording cycle: the fabric-to-own and own-to-own differences
StRecord       recording: own transitions; the cycle in which ``aon_freeze_i`` is first seen
               still counts
StFrozen       ``cnt_two`` and last sample held for the fabric; back to StIdle when disarmed
=============  ==============================================================================

A freeze before recording started (StWait) waits for the held flag and then goes to StFrozen
with no transition recorded and the fabric's frozen sample as the last sample (the held flag and
the sample cross in one synchronizer bank, so the sample seen with the flag is the frozen one);
the take then changes nothing and the fabric resumes from its own frozen reference. Waiting for
the flag matters because the fabric forms "one or more transitions" from the last sample and its
own ``ref_q``: a last sample from before the hold would read as a transition.

The take, per source in an edge or level mode whose mode did not change while held:

One or more transitions is "the always-on last sample differs from ``ref_q``, or two or more";
``ref_q`` is the frozen sample the always-on slice counted from (a source whose mode changed
while held, whose ``ref_q`` moved, is left alone).

* edge mode: a rise if two or more transitions were counted, or one ending at a rectified 1;
* level mode: a rise if at least one transition was counted, the last always-on sample is a
  rectified 1 and the current fabric sample is a rectified 1. This is the architecture's rule
  (final rectified value 1 and either the frozen value 0 or two or more transitions): with a
  final 1, a frozen 0 means an odd count and a frozen 1 an even count of at least two. A level
  that has already fallen again is not reported, as the APLIC would clear it at once.

All rising edges of one source between the hold and the take are delivered as at most one rise,
in StTake. The APLIC's pending state is one bit per source, so edges that arrive before the
first of them has been serviced merge into one pending bit in any case; no edge is lost in the
sense of the pending rules, and none is reported twice.


Handover protocol, cycle by cycle
---------------------------------

Always-on edges are A0, A1, ... (100 MHz at the reference clocks), fabric edges f0, f1, ...
(500 MHz). "Seen at" is the earliest edge; a synchronizer whose first flop resolves late adds
one cycle of its clock.

Entry (the power controller drives ``aon_arm_i`` from an always-on flop):

=============  ==============================================================================
edge           what happens
=============  ==============================================================================
A0             ``aon_arm_i`` rises
A1             StIdle to StWait; armed flag high
f1, f2         fabric synchronizer; in the cycle after f2 the fabric holds (no rises, no
               ``ref_q`` update); ``ref_q`` last changed at f2 with the input as sampled at f0
f3             StRun to StHeld; held flag high (within four fabric cycles of A1)
A2, A3         always-on synchronizer of the held flag
A4             StWait to StStart; ``prev_q`` takes the input as sampled at A2
A5             StStart counts (frozen sample versus the A2 sample, A2 versus A3); StRecord
=============  ==============================================================================

From A3 (three always-on cycles after A0) the fabric clock may be stopped: the fabric slice is
held and its exported flops are constant. Any later moment will do as well, or none (an entry
that the power controller abandons ends with the exit sequence below). An input change between
the fabric's last sample (about A1) and the first own sample (A2, or A3 with a late synchronizer)
is counted by the always-on slice as one difference between the two samples: it is counted once,
by one side only.

Exit:

=============  ==============================================================================
edge           what happens
=============  ==============================================================================
(fabric)       the fabric clock runs again; the detector is still held
(fabric)       one ``fab_resume_i`` pulse; StHeld records it
Z0             ``aon_freeze_i`` rises (after the resume pulse)
Z1             StRecord counts once more (the input as sampled at Z-1) and goes to StFrozen;
               frozen flag high; counts and ``prev_q`` never change again until the disarm
g1, g2         fabric synchronizer of the frozen flag (g1 the first fabric edge after Z1)
g3             the fabric's own copy of the flag; the take condition holds in the next cycle
g4             StHeld to StTake
g4 to g5       StTake: recorded rises on ``rect_rise_o``; ``ref_q`` loaded at g5
g5 to g6       StResumed: detection again, against the loaded sample, from the input as
               sampled at g4; ``fab_resume_done_o`` high
(always-on)    ``aon_freeze_i`` and ``aon_arm_i`` fall (after the done pulse)
next edge      StFrozen to StIdle; armed and frozen flags low
(fabric)       StResumed to StRun once the armed flag is seen low; held flag low
=============  ==============================================================================

An input change before the always-on slice's last sample (Z-1) is in the counts; one after it
makes the fabric's sample differ from the loaded reference and is seen by the fabric. Each change
is seen by one side only.


Power controller handshake
--------------------------

The rules the power and quiesce controller must follow, in its always-on and fabric halves:

#. Raise ``aon_arm_i`` (always-on domain) only while the fabric clock runs and at least four
   always-on cycles after it last fell. Keep it high until rule 6.
#. Keep the fabric clock running for at least three always-on cycles after raising
   ``aon_arm_i``. The fabric holds within four fabric cycles of the first always-on edge that
   sees the arm; at the reference clocks three always-on cycles are fifteen fabric cycles.
#. From then on the fabric clock may be stopped, for any time. While armed,
   ``aon_activity_o`` is the gateway's term of QACTIVE and of the wake logic.
#. To leave, restart the fabric clock (if stopped), then pulse ``fab_resume_i`` for one fabric
   cycle, once per arming, no earlier than three always-on cycles after the arm.
#. After the resume pulse (the always-on half learns of it through its own synchronizer), raise
   ``aon_freeze_i`` (always-on domain) and keep it high until rule 6. ``aon_freeze_i`` is high
   only while ``aon_arm_i`` is.
#. Wait for the ``fab_resume_done_o`` pulse (fabric domain; about five fabric cycles after the
   always-on edge that raises the frozen flag, one more with a late synchronizer), then lower
   ``aon_freeze_i`` and ``aon_arm_i`` together.

7. A fabric reset ends an arming outside Q_STOPPED: the power controller lowers ``aon_arm_i``
   and ``aon_freeze_i`` together without the resume and the done pulse, within a few always-on
   cycles of the reset's assertion (power controller unit page, section "Fabric reset during a
   handshake"). The always-on slice drops its counts (StIdle). The fabric slice, reset to StRun,
   may hold again on the arming it still sees through its synchronizer (with the frozen flag
   already high) until the disarm arrives, and then returns to StRun and detects from its
   current samples. In Q_STOPPED the arming stays; the fabric slice, reset, holds again on it
   and the exit runs rules 4 to 6. Either way the recorded events reach nothing: the fabric reset
   has cleared every source mode and pending bit that they would have reached (the take passes
   over Inactive sources), so the sources are re-sampled when software configures them again.

An entry that is abandoned before the clock stops (a denied quiesce request, a racing wake)
follows rules 4 to 6 without the restart. Lowering ``aon_arm_i`` without the resume and the done
pulse is not part of the protocol: the fabric then resumes from its frozen reference, and a pulse
that came and went during the hold is lost.

The rules that use a count of always-on cycles assume the reference ratio of fabric to always-on
clock (five); they hold for any ratio above about two.


Stated limits
-------------

* While the block enters, stays in or leaves deep idle, an edge-sensitive input must hold each
  level for at least four always-on periods (40 ns at 100 MHz), the limit of the architecture
  specification. The windows in which only the difference of two samples is seen are shorter:
  entry, the fabric's last sample to the first always-on sample, at most about two always-on
  periods; exit, the always-on last sample to the fabric's first sample after the take, two
  always-on periods plus about five fabric cycles (30 ns at the reference clocks); in between,
  the always-on sampling period. A pulse shorter than four always-on periods in that time may be
  missed; a longer one is seen.
* While the fabric clock runs and the detector is not held, a level held for two fabric cycles
  is seen.
* Between the hold and the take, the rising edges of one source are reported as one rise, at the
  take (section "Handover state machines").
* A mode change between the hold and the take (a sourcecfg write while the fabric clock runs in
  that time) restarts the source in the fabric at once: it detects again from the current input,
  and the take leaves it alone. If the fabric clock then stops before the take, a pulse of that
  source during the stop is seen only as a difference of levels. The power controller quiesces
  the register path before it arms, so this is not expected to happen.


Timing and area
---------------

Fabric slice: the detection path (synchronizer flop, XOR, AND with the hold term, then the
APLIC's pending logic) is a few gate levels plus a fan-out tree of the hold term over all
sources. The take adds one AND-OR level. Flops per source: two synchronizer, ``ref_q``, three of
the registered mode (its active bit is the one exported), the changed-while-held bit and four
synchronizer flops of the always-on values (11 per source, 5,632 at tensor-array). Always-on
slice: two synchronizer flops, ``prev_q``, ``cnt_two`` and four synchronizer flops of the fabric
values per source (8 per source, 4,096 at tensor-array), and a NumSources-input OR tree into the
activity flop at 100 MHz.

No port-to-port path: every output is a flop or logic on the unit's flops (the registered mode,
``ref_q``, the synchronizers, the state flops). The mode register costs three flops per source
and removes the separate registered active bit; the always-on count of one or more transitions
and its two synchronizer flops, which the fabric now forms from the last sample and ``ref_q``,
are gone (three flops per source), so the unit has one flop per source fewer than before.

The crossings between the slices are still banks of two-flop synchronizers (``esk_sync``) on
values that the protocol holds static while they are read: 8 flops per source at tensor-array
(4,096). A crossing of a held payload with a synchronized flag and one capture flop per bit
would halve that; the common cells have no such cell yet (section "Crossings").

The unit's area at tensor-array is reported per unit by ``make synth CONFIG=tensor``.


Assertions
----------

``esk_gateway`` (fabric clock unless stated): source 0 has mode Inactive and no change pulse;
its outputs are zero; a rise only for an edge mode or a level mode with a high level (outside
the cycle of a mode change, in which the outputs follow the old mode); known outputs after reset
in both domains.

``esk_gateway_fab``: a rise only for an edge mode or a level mode with a high level; no rise
while held outside sources whose mode changed; the take only from a frozen always-on slice, after
StHeld, and for one cycle; ``fab_resume_i`` only while held and once; the resume asked for no
later than the first cycle in which the frozen flag is seen (from the first disarm seen after a
fabric reset on, rule 7); the done flag a single-cycle pulse;
the held flag equals "state is not StRun"; the changed-while-held bits clear outside the hold;
known outputs after reset.

``esk_gateway_aon`` (always-on clock): ``cnt_two`` zero before recording; ``cnt_two`` and last
sample constant while frozen; activity only after a recording cycle, and held while recording or
frozen; flags follow the state; ``aon_freeze_i`` only while
``aon_arm_i``; the fabric detector holds within eight always-on cycles of the arming (the fabric
clock ran, as rule 2 asks); known outputs after reset, and a known last sample while armed.


Verification status
-------------------

The top-level tests ``src_modes`` and ``random`` drive the wires with the fabric clock running
and ``qreqn_i`` high, so the power controller never arms the gateway there: they reach the fabric
path only (rectification, edge detection and the pending rules behind it). The hand-over from
the power controller is driven by ``tb_esk_power`` (the power controller with this gateway) and
at the top level by the power tests with wired edges in deep idle (``pwr_edge``,
``pwr_deep_wired``, ``pwr_burst_wake``). The gateway's own testbench drives the arm, freeze and
resume inputs directly. The assertions above are part of every simulation that includes the
unit.

``tb_esk_gateway`` checks ``rect_level_o`` in the cycle in which ``src_mode_chg_i`` is high
against the old mode (section "Source modes and rectification"), and from the next cycle
against the new one; a rise in the change cycle is ignored, as the APLIC ignores it, unless the
old mode is Inactive, Detached or reserved.
