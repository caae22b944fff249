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
``esk_idc.sv``               top: register-port decode, ready, response, claim pulse; one
                             ``esk_idc_dom`` per direct-mode domain; line OR and registers; idle
``esk_idc_dom.sv``           one domain: rises and dirty words, rescan walk, three-stage
                             min-tree pipeline, cached tops, IDC registers, topi, stable line
``esk_idc_min8.sv``          combinational (IPRIO, position) minimum over eight candidates
``esk_idc_snap.sv``          drain snapshot of a domain's outstanding merge work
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
* A change of ``idc_hart_i`` or ``idc_prio_i`` of a source is visible no later than the cycle of
  its ``src_cfg_wr`` pulse (the registers are written with the target RAM, the pulse marks it).
  A change of delivery mode or of a domain's configuration comes with ``dom_cfg_wr_i``.
* The claimed source leaves ``idc_pend_i`` in the cycle after ``claim_valid_o`` (or stays, for a
  level source whose rectified input is high).
* Requests address only an IDC that exists (assertion ``a_req_to_idc``); valid and payload hold
  until ready (``a_req_stable``).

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
three-stage pipeline whose result is merged into every cache of the domain by a minimum.

============  ==================================================================  ================
stage         logic                                                               register
============  ==================================================================  ================
issue (I)     choose the word: the rescan walk's pointer, else the dirty words    s1: leaves per
              in round-robin order (``esk_rr_arb``); word multiplexer of the      IDC (64 bits),
              live ``idc_pend``, ``idc_hart``, ``idc_prio``; per leaf and IDC     IPRIO (64 x
              ``pend && hart == k``                                               IprioBits), word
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
of this unit exists in the project yet.

Incremental update. The domain keeps ``prev_q``, its ``idc_pend`` of the previous cycle;
``rise = idc_pend & ~prev_q`` marks sources that became eligible (an edge, a setip or setie
write, a level input rising, a domain's DM written to 0). A word with a rise is dirty until it is
issued; its issue reads the live inputs, so every source eligible then reaches the caches, and a
rise in the issued word in the issue cycle itself is covered. A source that stops being eligible
needs nothing unless it is a cache's source (below): the minimum of the others is unchanged or
higher, and the cache keeps a lower bound that is still right.

Rescan triggers, per IDC k, in cycle T:

* a claimi read of k with topi != 0 (``claim_valid_o`` in T): the claimed source leaves
  ``idc_pend`` in T+1;
* the cached source is no longer eligible (``lost``: a multiplexer of the live ``idc_pend`` at the
  cache's source number), for example after clripnum, clrie, a level input falling, or a
  delegation change;
* ``src_cfg_wr`` (every IDC of every direct-mode domain: the pulse's source may have changed its
  owner, target hart or IPRIO) and ``dom_cfg_wr[d]`` (every IDC of d).

A trigger empties k's cache, adds k to the rescan set and restarts the walk at word 0 in T+1;
every entry in flight loses its accept bit for k (it was read before the trigger), and the walk's
last-word flag is cleared in flight. The walk issues words 0..NumWords-1 in consecutive cycles
(dirty words wait; a walked word is clean), and when the last word's entry has merged with no new
trigger, the rescan set is cleared: its caches are exact. A trigger during a walk restarts it;
the IDCs already in the set stay in it. Results of a walk also merge into the caches of IDCs not
in the set, harmlessly (their sources are eligible).


Register access and ready
-------------------------

``word`` selects idelivery (0), iforce (1), ithreshold (2), topi (6) or claimi (7); other words
read zero and ignore writes. idelivery and iforce hold bit 0, ithreshold the low IprioBits bits
(higher written bits are dropped); topi and claimi ignore writes. The response is registered:
``rsp_valid_o`` exactly one cycle after the accepted request, with the value before the access
(for a write, the old value).

A topi or claimi read waits (``req_ready_o`` low) while

* the addressed IDC is in its domain's rescan set, or a trigger for it is present this cycle;
* merge work of its domain that was outstanding in the request's first cycle has not yet merged:
  in that cycle ``esk_idc_snap`` takes a snapshot of the dirty words (including rises of the
  cycle) and of the pipeline's entries, and keeps ready low until each snapshot word has been
  issued and each marked entry has left S3. Rises after the first cycle do not hold the request.

So a read reflects every eligibility change, configuration pulse and claim visible at the unit's
inputs up to the cycle it was first presented (in particular every earlier register operation of
the same software, which the APLIC applies in order), and may or may not reflect later ones; it
never answers a source that is not eligible in its acceptance cycle (a lost cache is a trigger),
and never misses a source that has been eligible since it was first presented. Other accesses are
always ready.

Bound of the wait, counted from the request's first cycle: the snapshot drains within NumWords
issue cycles and three stages (13 cycles at tensor-array, 5 at bring-up) when no rescan of the
domain restarts meanwhile; a rescan of the IDC ends NumWords + 4 cycles after its last trigger.
A trigger for the addressed IDC while it waits (a configuration pulse, or the loss of its cached
source) extends the wait by one rescan; the wait has no bound only if such triggers never stop
(a listed weakness).

Timing of ready. ``req_ready_o`` is combinational from the unit's registers and inputs: the
check of the cached source against the live ``idc_pend`` (a (NumWords x 64):1 multiplexer), the
rise detection of the request's domain (a 64-bit OR per word, then an OR over the words), the
configuration pulses and the select of the addressed IDC, about a dozen logic levels. The APLIC's
register pipeline should present the request from a register.

claimi. An accepted claimi read returns topi. If topi is not 0, ``claim_valid_o`` rises in the
response cycle with that source, the APLIC clears its pending bit by the direct-mode rules, and
the claim is a trigger for the IDC (its next topi comes from a rescan). If topi is 0, the read
clears iforce.


Line
----

``line = IE && !DM && idelivery && (iforce || deliv)``, where IE and DM are the domain's
domaincfg bits (a domain in MSI mode signals nothing through its IDCs, iforce included) and
``deliv`` is the stable form of "topi != 0":

* ``deliv`` rises, or stays high, when topi != 0 and no trigger is present (the cached source is
  eligible now, so the line never rises for a source that is gone);
* it holds while the IDC is rescanned or a trigger is present;
* when topi becomes 0 outside a rescan, ``deliv`` falls only after the merge work outstanding in
  that cycle has drained (a second ``esk_idc_snap`` per IDC), and stays up if topi becomes non-zero
  meanwhile.

So the line never falls while a deliverable source that was already eligible when the fall began
exists, and never rises without one; it falls late by at most one rescan (NumWords + 4 cycles
after the last trigger) plus one snapshot drain (NumWords + 4 cycles at most without restarts).
An IDC line is combined with the others of its hart and privilege level in the top and
registered there (``idc_meip_o``, ``idc_seip_o``). After a claim of the last pending source the
line therefore stays high until the rescan has shown that nothing is left (13 cycles at
tensor-array); a hart that takes the interrupt again reads claimi 0, which also clears iforce.


Latency
-------

Design values (by construction; no make target measures them yet, since the top level does not
instantiate the unit):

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
configuration pulse to exact caches                  NumWords + 4
ithreshold, idelivery, iforce write to topi, line    1 (topi), 2 (line output)
register request to response                         1
==================================================== =================================

Throughput: one register access per cycle; one word per cycle per domain through the pipeline
(domains run in parallel); every input pulse is taken in the cycle it comes.


State and size
--------------

Per direct-mode domain: ``prev_q`` (NumSources + 1 flops), dirty words, the walk (active, pointer)
and rescan set, the round-robin pointer, the pipeline (valid, accept, last per stage; datapath:
64 leaves per IDC and 64 IPRIOs in S1, eight group minima per IDC in S2, one per IDC in S3), the
register-port drain snapshot (NumWords + 3 bits), and per IDC the cache, idelivery, iforce,
ithreshold, ``deliv`` and its fall snapshot (NumWords + 4 bits). At tensor-array that is about
1,300 flops per domain, 2,600 in all (structural count). All control state and the IDC
registers are reset; the pipeline's datapath registers are loaded only with a valid entry.
Comparators: per IDC 63 nodes of the min-tree (4-bit compares at tensor-array) and the merge
compare. The widest multiplexers are the issue stage's word select (NumWords:1 over 64 x (1 +
idc_hart_w + IprioBits) bits per domain) and the per-IDC check of the cached source's
eligibility (a (NumWords x 64):1 multiplexer).


Assertions
----------

All under ``default disable iff (!rst_ni)``, at the end of each module, inside ``ifndef
SYNTHESIS``.

``esk_idc``
   ``a_req_stable`` (valid and payload held until ready), ``a_rsp_one_cycle`` (response exactly
   one cycle after acceptance), ``a_req_dom_onehot`` (one-hot domain and IDC selects),
   ``a_req_to_idc`` (only existing IDCs addressed), ``a_claim_nonzero``,
   ``a_claim_onehot``, ``a_claim_is_answer`` (the claim pulse names the answered source),
   ``a_known_after_reset``, ``a_rsp_known``, ``a_claim_known``.
``esk_idc_dom``
   Rescan handshake: ``a_issue_onehot0``, ``a_issue_in_range``, ``a_rr_onehot0``, ``a_scan_walk``
   (the walk advances one word per cycle), ``a_scan_restart`` (a trigger restarts it),
   ``a_scan_set_served`` (a rescan set always has its walk or its last word in flight),
   ``a_one_last_in_flight``; caches: ``a_cache_in_range``, ``a_cache_src``. Against a reference
   minimum computed by a loop over all sources in simulation only: ``a_cache_exact`` (with no
   rescan, trigger or merge work the cache is the exact minimum), and the line rule:
   ``a_deliv_rise_real`` (``deliv`` rises only when a source passes), ``a_deliv_no_drop_quiet``
   and ``a_deliv_exact_quiet`` (with no work outstanding ``deliv`` is exactly "a source passes
   ithreshold"); ``a_known_after_reset``.
``esk_idc_snap``
   ``a_issue_onehot0``, ``a_issue_valid``, ``a_mark_on_entry``, ``a_known_after_reset``.
``esk_idc_min8``
   immediate assertions: the winner is a valid input and no valid input beats it.


Interpretations
---------------

#. ithreshold holds IprioBits bits (the implemented IPRIO width); higher written bits are
   dropped. iforce and idelivery hold bit 0.
#. The cache is independent of ithreshold; a threshold change starts no rescan.
#. A read linearizes at its first presentation for the changes before it (section "Register
   access and ready"); changes while it waits may or may not be reflected.
#. A source's configuration pulse rescans every direct-mode domain, since the pulse does not say
   which domain owned the source before the write.
#. The line may stay high after the last deliverable source is claimed or lost, until the rescan
   and the drain have ended (section "Line").
