Interrupt delivery controllers (IDC)
====================================

The IDC unit delivers the interrupts of the APLIC's direct-mode domains to the harts. For every
domain that can run in direct mode it holds one interrupt delivery controller (IDC) per IDC hart
of the domain's hart set, with the registers idelivery, iforce, ithreshold, topi and claimi of
"The RISC-V Advanced Interrupt Architecture" (chapter "Advanced Platform-Level Interrupt
Controller (APLIC)", section on interrupt delivery directly by the APLIC), and drives one line
per hart and privilege level to the top-identity engine, which hands it to meip or seip when the
hart's machine or supervisor interrupt file has eidelivery 0x40000000. The architecture
specification, sections "Interfaces" ("IDC interfaces") and "Latency budgets", defines the
boundary; the register specification, section "Interrupt delivery controllers (IDC)", the
registers. This page is the unit's microarchitecture.

Files (``rtl/idc/idc.f``, paths from the repository root; the list needs the shared package
``rtl/pkg/pkg.f`` and the common cells ``esk_first_set`` and ``esk_rr_arb``):

============================ ==================================================================
file                         contents
============================ ==================================================================
``esk_idc.sv``               top: register-port decode, ready, response, claim pulse; the
                             eligibility of the previous cycle; one ``esk_idc_dom`` per
                             direct-mode domain; line OR and registers; idle
``esk_idc_dom.sv``           one domain: rises and dirty words, circular rescan walk with a
                             count per IDC, held triggers of a waiting read, read readiness,
                             issue stage, cached tops, IDC registers, topi, stable line
``esk_idc_tree.sv``          one domain's three-stage min-tree pipeline (stages S1 to S3)
``esk_idc_min8.sv``          combinational (IPRIO, position) minimum over eight candidates
``esk_idc_snap.sv``          drain snapshot of a domain's outstanding merge work
``esk_idc_any.sv``           per IDC "some source is eligible", two registered OR stages
============================ ==================================================================

.. contents::
   :local:
   :depth: 1


Direct-mode domains
-------------------

A domain can run in direct mode when its hart set contains at least one IDC hart (harts
0..NumIdcHarts-1); it then has one IDC per IDC hart in its hart set (architecture, "IDC
interfaces"). The unit instantiates ``esk_idc_dom`` for exactly those domains; for every other
domain its inputs are unused and its outputs are zero.

====================  =====================================  ==================================
configuration         direct-mode domains                    IDCs
====================  =====================================  ==================================
tensor-array          root (machine level, harts 0..31) and  harts 0..3 in each: 8 IDCs
                      S1 (supervisor level, harts 0..15)
bring-up              root (machine level) and S1            hart 0 in each: 2 IDCs
                      (supervisor level)
====================  =====================================  ==================================

S2 and S3 at tensor-array (harts 16..31) hold no IDC hart: their domaincfg.DM is read-only 1.

Line sharing. ``idc_meip_o[h]`` is the OR of the lines of hart h's IDCs in every machine-level
direct-mode domain, ``idc_seip_o[h]`` the OR over the supervisor-level ones; the OR is taken
before the output register, so the output is one flop and cannot glitch. Two direct-mode domains
at one privilege level with hart h in both thus share its line: the hart sees the OR and finds
the source by reading claimi of each domain's IDC. In the shipped configurations each privilege
level has one direct-mode domain (the root at machine level, S1 at supervisor level), so the OR
has one term.


Parameters
----------

================ ======================= ================================= ========================
name             type                    default                           meaning
================ ======================= ================================= ========================
``Cfg``          ``esk_pkg::esk_cfg_t``  ``esk_pkg::EskCfgTensorArray``    the configuration
``idc_req_t``    type                    ``logic``                         ``esk_idc_req_t``
``idc_rsp_t``    type                    ``logic``                         ``esk_idc_rsp_t``
================ ======================= ================================= ========================

Elaboration checks (``p_param_check``, ``$fatal``): ``esk_pkg::cfg_error(Cfg)`` is empty; the
struct widths match the configuration; the source number fits topi bits 25:16 and IPRIO bits
7:0; in ``esk_idc_dom``, the domain has an IDC hart and the word space is 64-bit words.

================================== ============== ==========
value                              tensor-array   bring-up
================================== ============== ==========
sources (``NumSources``)           512            32
64-bit source words (NumWords)     9              1
IDC harts per domain               4              1
``IprioBits`` (IPRIO, ithreshold)  4              3
================================== ============== ==========


Ports
-----

All ports are in the fabric clock domain.

============================ ===== ==================================== ===========================
port                         dir   type                                 meaning
============================ ===== ==================================== ===========================
``clk_i``, ``rst_ni``        in    ``logic``                            fabric clock, active-low
                                                                        asynchronous reset
``idc_pend_i``               in    ``[NumDomains][NumSources:0]``       sources eligible for direct
                                                                        delivery in domain d
``idc_hart_i``               in    ``[NumSources:0][idc_hart_w]``       target hart index
``idc_prio_i``               in    ``[NumSources:0][IprioBits]``        target IPRIO (never 0)
``dom_ie_i``                 in    ``[NumDomains]``                     domaincfg.IE
``src_cfg_wr_valid_i``       in    ``logic``                            a sourcecfg or target
``src_cfg_wr_src_i``         in    ``[src_w]``                          changed (pulse)
``dom_cfg_wr_i``             in    ``[NumDomains]``                     a domaincfg or msiaddrcfg
                                                                        write (pulse)
``req_i``                    in    ``idc_req_t``                        register access
                                                                        ``{dom, idc, word, we,
                                                                        wdata}``
``req_valid_i``              in    ``logic``                            valid/ready
``req_ready_o``              out   ``logic``
``rsp_o``                    out   ``idc_rsp_t``                        ``{rdata}``, exactly one
``rsp_valid_o``              out   ``logic``                            cycle after acceptance
``claim_valid_o``            out   ``logic``                            claimi read with topi != 0
``claim_src_o``              out   ``[src_w]``                          answered; its source
``idc_meip_o``               out   ``[NumIdcHarts]``                    machine-level line per IDC
                                                                        hart (registered)
``idc_seip_o``               out   ``[NumIdcHarts]``                    supervisor-level line
``idle_o``                   out   ``logic``                            no rescan, merge, trigger
                                                                        or claim outstanding
                                                                        (registered)
============================ ===== ==================================== ===========================

Input requirements (from the architecture's interface, relied on here):

* ``idc_pend_i``, ``idc_hart_i``, ``idc_prio_i`` and ``dom_ie_i`` come from registers.
  ``idc_pend_i[d][s]`` is set only for an IDC hart of domain d (the APLIC clears it otherwise).
* A source that is eligible in one domain in a cycle and in another domain in the next has a
  new owner, and its ``src_cfg_wr`` pulse comes in one of those two cycles (in the APLIC a change
  of owner clears pending, so the source is eligible nowhere for at least one cycle).
* A change of ``idc_hart_i`` or ``idc_prio_i`` of a source is visible no later than the cycle of
  its ``src_cfg_wr`` pulse (the registers are written with the target RAM, the pulse marks it).
  A change of delivery mode or of a domain's configuration comes with ``dom_cfg_wr_i``.
* The claimed source leaves ``idc_pend_i`` in the cycle after ``claim_valid_o`` (or stays, for a
  level source whose rectified input is high).
* Requests address only an IDC that exists (assertion ``a_req_to_idc``); valid and payload hold
  until ready (``a_req_stable``).
* For a read to reflect every earlier register access of the same software, the effects of those
  accesses are at the unit's inputs no later than the cycle before the read's first cycle (the
  APLIC's register pipeline gives at least four cycles).

The unit needs no clock request of its own (the power controller's clock requests cover the file
bank, the notifier and the CSR crossings); its lines and ``idle_o`` are flops and stay stable while
the fabric clock is stopped.


Cached top and topi
-------------------

Each IDC k of domain d keeps a cache ``{valid, iprio, source}``: the (IPRIO, source) minimum
over the sources s with ``idc_pend[d][s]`` and ``idc_hart[s] = k`` (lowest IPRIO first, ties to
the lowest source number), independent of ithreshold. topi applies the threshold after the cache:
``topi = cache`` if ithreshold is 0 or ``cache.iprio < ithreshold``, else 0. Because the cache is
the minimum, when it fails the threshold every eligible source fails it: a threshold write needs
no rescan and takes effect in the next cycle's topi and line.

topi and claimi read ``{6'b0, source[9:0], 8'b0, iprio[7:0]}`` (source in bits 25:16, IPRIO in
bits 7:0), 0 when topi is 0.


Word engine and pipeline
------------------------

No loop searches a RAM and no stage compares more than eight candidates: the 513 source bits of
a domain are cut into NumWords 64-bit words (word w holds sources 64w..64w+63; bit 0 of word 0,
source 0, and the padding above NumSources are never eligible), and one word per cycle passes a
three-stage pipeline (``esk_idc_tree``; the issue stage and the merge are in ``esk_idc_dom``)
whose result is merged into every cache of the domain by a minimum.

============  ==================================================================  ================
stage         logic                                                               register
============  ==================================================================  ================
issue (I)     choose the word: the walk's pointer while any IDC of the domain     s1: leaves per
              has rescan words left, else the dirty words in round-robin order    IDC (64 bits),
              (``esk_rr_arb``); word multiplexer of the live ``idc_pend``,        IPRIO (64 x
              ``idc_hart``, ``idc_prio``; per leaf and IDC ``pend && hart == k``  IprioBits), word
S1            per IDC, eight ``esk_idc_min8`` over groups of eight leaves         s2: per IDC and
              (three levels of IprioBits-bit compare and 2:1 multiplexer)         group valid,
                                                                                  IPRIO, position
S2            per IDC, one ``esk_idc_min8`` over the eight group minima (three    s3: per IDC
              levels); the position is ``{group, position in group}``             valid, IPRIO,
                                                                                  position
S3            per IDC, merge: the word's minimum replaces the cache when it is    cache
              strictly better (lower IPRIO, or same IPRIO and lower source: one
              IprioBits-bit and one source-width compare)
============  ==================================================================  ================

Within a group and between groups a node keeps its lower input unless the upper one is valid
with a strictly lower IPRIO, so ties go to the lowest position, that is the lowest source number
of the word; between words the source compare of S3 breaks ties. Stage depth at 2 ns: the issue
stage is a NumWords:1 multiplexer (four levels at nine words) and an ``idc_hart_w``-bit compare;
S1 and S2 are three node levels each; S3 one compare of about ten bits and the cache
multiplexer; topi and the line are computed from the cache registers (the threshold compare and
a few gates) into the line register in the top. These are structural counts; no timing report
of this unit alone exists in the project yet.

Incremental update. ``esk_idc`` keeps ``pend_prev_q``, the OR over the direct-mode domains of
``idc_pend`` in the previous cycle (a source is eligible in one domain at most), and each domain
takes ``rise = idc_pend[d] & ~pend_prev_q``: the sources that became eligible (an edge, a setip or
setie write, a level input rising, a domain's DM written to 0). A word with a rise is dirty until
it is issued; its issue reads the live inputs, so every source eligible then reaches the caches,
and a rise in the issued word in the issue cycle itself is covered. A source that stops being
eligible needs nothing unless it is a cache's source (below): the minimum of the others is
unchanged or higher, and the cache keeps a lower bound that is still right. A source that moves
from another domain's eligibility to d's in one cycle shows no rise in d, but its owner change
comes with a ``src_cfg_wr`` pulse in that cycle or the one before (input requirements), which
rescans every IDC: the walk reads the word after the move.

Rescan triggers of IDC k in cycle T (``raw_trig``):

* a claimi read of k with topi != 0 (``claim_valid_o`` in T): the claimed source leaves
  ``idc_pend`` in T+1;
* the cached source is no longer eligible (``lost``: a multiplexer of the live ``idc_pend`` at the
  cache's source number), for example after clripnum, clrie, a level input falling, or a
  delegation change;
* ``src_cfg_wr`` (every IDC of every direct-mode domain: the pulse's source may have changed its
  owner, target hart or IPRIO) and ``dom_cfg_wr[d]`` (every IDC of d).

A trigger that is not held (below) empties k's cache, sets k's walk count to NumWords and clears k's
accept bit and k's last-word flag in every entry in flight (they were read before the trigger); k is
in the rescan set (its cache is being rebuilt) until its walk ends. A refresh of k (a topi or claimi
read of k that cannot be answered in its first cycle, section "Register access and ready") sets k's
walk count to NumWords and clears k's last-word flags in flight, but keeps k's cache and accept
bits: every source already merged was eligible when it was read, so the walk only merges better
ones; a refresh does not put k in the rescan set. Rescan walk: the walk is one circular pointer per
domain; while any IDC of the domain has a count above zero the walk has the issue slot and issues
one word per cycle, wrapping from NumWords-1 to 0, and every IDC with a count above zero counts the
issue down. The issue that takes k's count from 1 to 0 carries k's last-word flag; when that entry
merges in S3 with no new trigger or refresh of k, k's walk ends and k leaves the rescan set: its
cache is exact. A trigger or refresh of k starts k's count again and never restarts another IDC's
walk, so with none after cycle T, k's walk ends and its cache is exact in T + NumWords + 4 whatever
the other IDCs do. Dirty words wait while the walk runs (the walk reads every word within NumWords
cycles and a walked word is clean). Results of a walk also merge into the caches of IDCs not
rescanning, harmlessly (their sources are eligible).

Held triggers. From the second cycle of a topi or claimi read of k until the cycle it is
accepted (``hold``), a trigger of k is not applied: it is recorded (``defer``) and applied in
the cycle after the acceptance, together with the read's own claim. The walk a held read waits
for is therefore never restarted and ends within NumWords + 4 cycles.


Register access and ready
-------------------------

``word`` selects idelivery (0), iforce (1), ithreshold (2), topi (6) or claimi (7); other words
read zero and ignore writes. idelivery and iforce hold bit 0, ithreshold the low IprioBits bits
(higher written bits are dropped); topi and claimi ignore writes. The response is registered:
``rsp_valid_o`` exactly one cycle after the accepted request, with the value before the access
(for a write, the old value). Every access but a topi or claimi read is ready at once.

A topi or claimi read of IDC k first presented in cycle P (the read's first cycle):

* It is accepted in P when, in P-1, the domain was quiet (no dirty word, including the rises of
  that cycle; no entry in the pipeline; no walk) and k had no rescan and no trigger, present or
  held (``defer_d``: a trigger that arrived while an earlier read of k waited, left to be applied
  in P because that read was accepted in P-1), and in P neither a claim pulse of k nor a
  configuration pulse of the domain arrives. Then k's cache in P is the exact minimum over the
  eligibility of cycle P-1. A read that finds a held trigger pending waits: the trigger is
  applied in P, the read's walk starts in P, and the wait is the one of a trigger in P, within
  the bound below.
* Otherwise it waits. In P, if k has no walk in progress, or a source of the domain has become
  eligible since k's walk started (``rise_in_walk``: the walk may have passed it), the read
  refreshes k; if no source of the domain has become eligible since k's walk in progress
  started, the read waits for that walk. From P+1 the triggers of k are held. The read is
  accepted in the cycle after k's walk ends.

Wait bound: a topi or claimi read is accepted at most ReadWaitMax = NumWords + 4 cycles after
its first cycle (13 at tensor-array, 5 at bring-up), whatever the triggers do meanwhile; its
response follows one cycle later. ``a_read_wait_bound`` in ``esk_idc`` asserts it, and
``a_ready_no_defer`` in ``esk_idc_dom`` that a read accepted in its first cycle finds no held
trigger of its IDC pending.

Commit point. The read takes effect in its acceptance cycle A: the answer is k's topi in A, and a
claimi's claim pulse is in A+1. The answer reflects every eligibility change, claim and
configuration pulse at the unit's inputs up to cycle P-1: a source eligible from P-1 until the
rescan reads its word is taken into account, a configuration written before P is applied. It
may or may not reflect changes after P-1: a rise may be merged or not, and a trigger of k after P
is applied only after the answer. So the answer may name a source whose eligibility ended in
P-3 or later (its word was read before the fall, and the loss of the cached top was held); in
the block that can only be a level source whose rectified input fell, since the APLIC's
register pipeline runs one access at a time and every earlier access has reached the unit's
inputs at least four cycles before a read's first cycle (writes and their configuration pulses
are applied at their response, claims answer before the next access starts). The claim of such
a source changes no pending bit (a level source's pending bit follows its input); the hart reads
the identity of an interrupt that has just been withdrawn, as it would if the input had fallen
in the cycle after the claim. The answer is never worse (higher IPRIO, then higher source
number) than a source that has been eligible from P-1 to A, and it never reflects a
configuration older than the one in P.

Timing of ready. ``req_ready_o`` is ``!top_read || ready[dom][idc]``: the decode of the request
(from the APLIC's registers), a multiplexer over the IDCs of the unit, and per IDC
``rdy_q && (hold_q || (!claim && !cfg_pulse))``, where ``rdy_q`` and ``hold_q`` are flops, the
claim pulse is a flop of ``esk_idc`` and the configuration pulses come from the APLIC's
registers: about six logic levels, none from ``idc_pend``. The eligibility inputs reach only
flops of the unit (``rdy_q`` through the rescan set's next state). The unit therefore has paths
from input ports to an output port, from ``req_i``, ``src_cfg_wr_valid_i`` and ``dom_cfg_wr_i`` to
``req_ready_o``: every access but a topi or claimi read is ready in its first cycle, and a read
in its first cycle reflects a configuration pulse of that cycle, both of which need those inputs
on the ready in the same cycle. The unit-boundary timing rule of the layout flow (no logic from
an input port to an output port) is not met by this unit.

claimi. An accepted claimi read returns topi. If topi is not 0, ``claim_valid_o`` rises in the
response cycle with that source, the APLIC clears its pending bit by the direct-mode rules, and
the claim is a trigger for the IDC (its next topi comes from a rescan). If topi is 0, the read
clears iforce.


Line
----

``line = IE && !DM && idelivery && (iforce || deliv)`` while the line is high, where IE and DM
are the domain's domaincfg bits (a domain in MSI mode signals nothing through its IDCs, iforce
included) and ``deliv`` is the stable form of "topi != 0"; a low line rises only on iforce or
the rise term of ``deliv`` (below):

* ``deliv`` rises, or stays high, when topi != 0 and no trigger is present or held (the cached
  source is eligible now, so the line never rises for a source that is gone);
* it holds while the IDC is rescanned or a trigger is present or held;
* when topi becomes 0 outside a rescan, ``deliv`` falls only after the merge work outstanding in
  that cycle has drained (a second ``esk_idc_snap`` per IDC), and stays up if topi becomes non-zero
  meanwhile;
* every hold ends as soon as no source at all is eligible for the IDC: ``esk_idc_any`` keeps per
  IDC the OR over the sources of ``pend && hart == k`` (a per-word OR registered, then the OR over
  the words registered; two cycles late), and ``deliv`` falls in the cycle that OR is 0.

The line rises from low only on a live deliverable source or iforce:
``line = IE && !DM && idelivery && (iforce || pass || (line_q && deliv))``, where ``pass`` is the
rise term of ``deliv`` (topi != 0 with no trigger present or held: the cached source is eligible
in this cycle and passes ithreshold) and ``line_q`` the IDC's line of the previous cycle. ``deliv``
may still be high from a source that has gone (its holds end only when the two-cycle-late summary
is 0), so it keeps a high line up but never raises a low one: an idelivery write or an IE change
that meets a stale ``deliv`` leaves the line low. ``a_line_rise_real`` asserts that
a low line rises only with iforce or a deliverable source in the live inputs, ``a_line_keeps``
that a high line stays high while IE, idelivery and ``deliv`` are.

So the line never falls while a deliverable source that was already eligible when the fall began
exists (for the summary rule: eligible two cycles before the fall), and never rises without one.
After the last eligible source of an IDC is claimed or lost, the line output is low 3 cycles after
the source left ``idc_pend`` (after a claimi accepted in A: the claim pulse in A+1, the source out
of ``idc_pend`` in A+2, the word summaries registered in A+3, the summary 0 in A+4, where ``deliv``
falls, and ``idc_meip_o``/``idc_seip_o`` low in A+5), whatever rescans or configuration pulses are
going on. When sources remain eligible but none passes ithreshold, the line falls late by at most
one rescan (NumWords + 4 cycles after the last trigger) plus one snapshot drain (NumWords + 4 cycles
at most without restarts); under triggers that never stop it stays high (a listed weakness). An IDC
line is combined with the others of its hart and privilege level in the top and registered there
(``idc_meip_o``, ``idc_seip_o``).

A line that has fallen rises again through the normal path (6 cycles) when a source becomes
eligible after the fall began: a source set pending by a register write in the cycles just before
the fall, whose rise reaches ``idc_pend`` after the summary was sampled, gives a low pulse of the
line of a few cycles. The architecture's boundary is ``idc_pend``: the APLIC takes several cycles
from a register write's acceptance to its effect there.


Latency
-------

Design values (by construction), in fabric cycles; the make target ``make test`` measures the
first rows at the block's ports (test idc_perf, "Measured results" of the README):

==================================================== =================================
path                                                 cycles
==================================================== =================================
``idc_pend`` change (cycle E) to the cache           E+5: dirty and issue E+1,
                                                     S1 E+2, S2 E+3, S3 E+4
``idc_pend`` rise to ``idc_meip_o``, ``idc_seip_o``  6
the same to meip, seip of the top-identity engine    7 (then 2 to 3 hart cycles in
                                                     the synchronizer)
claimi accepted (A) to the claim pulse               1 (with the response)
claim pulse to the next valid topi (ready high)      NumWords + 4: 13 at tensor-array,
                                                     5 at bring-up
topi or claimi read, first cycle to acceptance       0 (quiet domain), at most
                                                     NumWords + 4
last eligible source out of ``idc_pend`` to          3 (``idc_meip_o``, ``idc_seip_o``;
the line low                                         claimi accepted in A: low in A+5)
configuration pulse to exact caches                  NumWords + 4
ithreshold, idelivery, iforce write to topi, line    1 (topi), 2 (line output, with
                                                     topi != 0 and no trigger present
                                                     or held; otherwise the line rises
                                                     with the first deliverable source
                                                     in the cache)
register request to response                         1
==================================================== =================================

Throughput: one register access per cycle (a topi or claimi read waits as above); one word per
cycle per domain through the pipeline (domains run in parallel); every input pulse is taken in
the cycle it comes.


State and size
--------------

In ``esk_idc``: ``pend_prev_q`` (NumSources + 1 flops, one vector for all domains). Per
direct-mode domain: dirty words, the walk pointer, the
round-robin pointer, the pipeline (valid, and per IDC accept and last, per stage; datapath: 64
leaves per IDC and 64 IPRIOs in S1, eight group minima per IDC in S2, one per IDC in S3), the
eligibility summary (NumWords x IDCs word flops and one flop per IDC), and per IDC the cache, the
rescan set bit and count (``$clog2(NumWords + 1)`` bits), ``rise_in_walk``, ``hold``, ``defer``,
``rdy``, idelivery, iforce, ithreshold, ``deliv``, ``line_q`` and ``deliv``'s fall snapshot
(NumWords + 4 bits). At tensor-array that is about 840 flops per domain and 513 in
``esk_idc``, about 2,200 in all (structural count). All control
state and the IDC registers are reset; the pipeline's datapath registers are loaded only with a
valid entry. Comparators: per IDC 63 nodes of the min-tree (4-bit compares at tensor-array) and the
merge compare. The widest multiplexers are the issue stage's word select (NumWords:1 over 64 x (1 +
idc_hart_w + IprioBits) bits per domain) and the per-IDC check of the cached source's eligibility (a
(NumWords x 64):1 multiplexer). The eligibility summary adds per domain and IDC a hart compare and
AND per source and a (NumWords x 64)-input OR, cut by a register after the 64-input OR of each word.


Assertions
----------

All under ``default disable iff (!rst_ni)``, at the end of each module, inside ``ifndef
SYNTHESIS``.

``esk_idc``
   ``a_req_stable`` (valid and payload held until ready), ``a_rsp_one_cycle`` (response exactly
   one cycle after acceptance), ``a_req_dom_onehot`` (one-hot domain and IDC selects),
   ``a_req_to_idc`` (only existing IDCs addressed), ``a_claim_nonzero``,
   ``a_claim_onehot``, ``a_claim_is_answer`` (the claim pulse names the answered source),
   ``a_read_wait_bound`` (a waiting read has waited fewer than ReadWaitMax cycles, so it is
   accepted at most ReadWaitMax cycles after its first cycle), ``a_ready_other`` (every access
   but a topi or claimi read is ready), ``a_known_after_reset``, ``a_rsp_known``,
   ``a_claim_known``.
``esk_idc_dom``
   Rescan handshake: ``a_issue_onehot0``, ``a_issue_in_range``, ``a_rr_onehot0``,
   ``a_walk_in_range``, ``a_walk_advance`` (the walk advances one word per cycle while active,
   wrapping), per IDC ``a_rem_in_range``, ``a_trig_restarts`` (a trigger or refresh sets the count
   to NumWords and starts the IDC's walk), ``a_trig_empties`` (a trigger empties the cache and sets
   the rescan set bit), ``a_scan_in_walk`` (a rescan has its walk), ``a_refresh_keeps`` (a refresh
   keeps a valid cache), ``a_scan_set_served`` (a walk always has words left or its last word in
   flight), ``a_scan_ends`` (with no new trigger or refresh a walk ends
   NumWords + 4 cycles after it started), ``a_hold_defers`` (no trigger is applied to an IDC while a
   read of it waits), ``a_hold_ready`` (a waiting read is ready once the walk has ended),
   ``a_ready_exact`` (ready only without a walk), ``a_ready_no_defer`` (a read accepted in its
   first cycle finds no held trigger pending); caches: ``a_cache_in_range``, ``a_cache_src``.
   Against a reference computed by a loop over all sources in simulation only: ``a_cache_exact``
   (with no rescan, trigger, held trigger or merge work the cache is the exact minimum),
   ``a_any_summary`` (the eligibility summary is that loop's "some source is eligible for k" of two
   cycles before), and the line rule: ``a_deliv_rise_real`` (``deliv`` rises only when a source
   passes), ``a_line_rise_real`` (a low line rises only with iforce or a passing source),
   ``a_line_keeps`` (a high line stays high while IE, idelivery and ``deliv`` are),
   ``a_deliv_no_drop_quiet`` and ``a_deliv_exact_quiet`` (with no work outstanding
   ``deliv`` is exactly "a source passes ithreshold"); ``a_known_after_reset``.
``esk_idc_tree``
   ``a_one_last_in_flight`` (an IDC's last-word flag in one valid entry at most),
   ``a_trig_clears_acc`` (a trigger leaves no accept bit of its IDC in flight),
   ``a_known_after_reset``, ``a_res_known``.
``esk_idc_any``
   ``a_any_in_dom`` (IDCs outside the hart set never see a source), ``a_known_after_reset``.
``esk_idc_snap``
   ``a_issue_onehot0``, ``a_issue_valid``, ``a_mark_on_entry``, ``a_known_after_reset``.
``esk_idc_min8``
   immediate assertions: the winner is a valid input and no valid input beats it.


Interpretations
---------------

#. ithreshold holds IprioBits bits (the implemented IPRIO width); higher written bits are
   dropped. iforce and idelivery hold bit 0.
#. The cache is independent of ithreshold; a threshold change starts no rescan.
#. A topi or claimi read commits in its acceptance cycle and answers for the unit's inputs up to
   the cycle before its first cycle; later changes may or may not be reflected, and a trigger of
   its IDC while it waits is applied after the answer, so the wait is at most one rescan
   (section "Register access and ready"). The specification gives topi and claimi as the state
   at the read; the unit's answer is that state at the read's first cycle for every change made
   by earlier register accesses, and may name a level source whose input fell during the wait.
#. A source's configuration pulse rescans every direct-mode domain, since the pulse does not say
   which domain owned the source before the write.
#. The line falls within 3 cycles after no source is eligible for its IDC; while sources remain
   eligible but none passes ithreshold it may stay high until the rescan and the drain have
   ended (section "Line").
#. The specification asserts an IDC's interrupt while topi != 0 (with IE and idelivery) or
   iforce; the unit raises a low line only for a source eligible in that cycle or iforce, and
   after an idelivery, IE or ithreshold change that finds its IDC being rescanned it raises the
   line with the first deliverable source the rescan finds (section "Line").
