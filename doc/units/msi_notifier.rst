MSI notifier
============

The MSI notifier turns the APLIC's eligible sources into messages for the delivery router. Per
domain it scans the sources that are pending, enabled, active in the domain and whose domain is
enabled in MSI delivery mode; it reads each chosen source's target register, forms the MSI
address from the root's msiaddrcfg fields, applies the route check, and offers the message to the
APLIC at the commit point, where the APLIC clears the pending bit of the offered source itself
and the notifier registers the same decision and sends the message one cycle later. It also
sends the genmsi messages. The architecture specification, sections "Interfaces" ("APLIC to notifier", "Notifier
to APLIC", "Notifier to router, router to external master"), "APLIC-to-file message path" and
"Latency budgets", defines the boundary, and the register specification, sections "MSI address",
"genmsi" and "Interpretations" (items 9, 10, 19 and the external write errors), the address,
route and error rules. This page describes what the RTL does.

Files (``rtl/msi_notifier/msi_notifier.f``, paths from the repository root; the list needs the
shared package ``rtl/pkg/pkg.f`` and the common cells ``esk_fifo``, ``esk_first_set`` and
``esk_rr_arb``):

==================================  ===========================================================
file                                contents
==================================  ===========================================================
``esk_msi_notifier.sv``             top: one scan per domain, the units below, configuration
                                    pulses of the previous cycle, idle, clock request, the
                                    held-set and busy-mask checkers
``esk_msi_notifier_launch.sv``      launch: round robin over the candidates and genmsi,
                                    registered launch room, target read and its lock, tag
                                    allocation
``esk_msi_notifier_queue.sv``       launch queue and response queue, the join of each launched
                                    message with its target response for the address stage
``esk_msi_notifier_gm.sv``          the genmsi holding registers, one per domain, and their
                                    round robin at the launch
``esk_msi_notifier_issue.sv``       issue stage: offer, re-check, commit, the outcome of each
                                    message, output queue, sent notice, route refusal record
``esk_msi_notifier_scan.sv``        one domain's round-robin scan: summary stage and choice stage
``esk_msi_notifier_mask.sv``        the scan mask in registers: busy, route-held, error-held and
                                    deferred sources, with their set and release rules
``esk_msi_notifier_defer.sv``       the deferred set and its round-robin release, one source per
                                    ended external entry
``esk_msi_notifier_tags.sv``        message tags: allocation, staleness flags, release, genmsi
                                    completion of internal messages
``esk_msi_notifier_ext.sv``         external entries: allocation at issue, stale flags,
                                    completion and retirement, error and timeout records,
                                    re-pend, genmsi completion of external ones
``esk_msi_notifier_form.sv``        registered msiaddrcfg copy, address stage (formula and fit
                                    check) and check stage (aperture decode, route check, message,
                                    registered one-hot selects)
``esk_msi_notifier_addr_dec.sv``    combinational decode of an address against the aperture
==================================  ===========================================================

.. contents::
   :local:
   :depth: 1


Overview
--------

::

    msi_pend_i[d] ─┐   (registered by the APLIC)
                   v
   ┌─────────────────────────────────────┐  per domain d (esk_msi_notifier_scan)
   │ A  summary: eligible & ~mask,       │  mask (registers) = busy | held | error-held |
   │                                     │  deferred
   │    per 64-bit word OR, lowest bit,  │
   │    lowest bit above the pointer     │
   ├─────────────────────────────────────┤
   │ B  round-robin choice after the     │
   │    pointer; candidate register      │
   └─────────────────────────────────────┘
                   │ cand_valid, cand_src, cand_ok   genmsi registers (per domain)
                   v                                                 │
   ┌──────────────────────────────────────────────────────────────────┴──┐
   │ L  launch: round robin over the domains' candidates and genmsi;     │──> tgt_rd_req_o
   │    needs a free tag and room in the launch queue; tag taken         │<── tgt_rd_ready_i
   └─────────────────────────────────────────────────────────────────────┘
                   │ launch queue (2, registered)      response queue (2, fall-through)
                   │ (esk_msi_notifier_queue)
                   v                                   <── tgt_rd_rsp_i
   ┌─────────────────────────────────────────────────────────────────────┐
   │ F  address: AIA formula from the registered msiaddrcfg copy, fit    │
   │    check of hart and guest index (genmsi: guest 0), registered      │
   ├─────────────────────────────────────────────────────────────────────┤
   │ C  check: aperture decode, route check, message, source eligibility │
   │    registered; this register is the issue stage                     │
   ├─────────────────────────────────────────────────────────────────────┤
   │ I  issue: offer to the APLIC, re-check, commit (send, hold, defer   │──> msi_offer_*
   │    or drop); two-entry output queue, sent notice registered         │──> msg_o, msg_valid_o
   │                                                                     │──> msi_sent_*, route_err
   └─────────────────────────────────────────────────────────────────────┘<── msg_int/ext_ready_i
                   ^                                                   <── msg_done_i (internal)
                   │ tags: in use, issued, ok; genmsi completion       ──> genmsi_done_o
                   │ external entries: src, dom, address; records      <── ext_cpl, ext_to
                   └───────────────────────────────────────────────────────> msi_err, msi_repend


Parameters
----------

==================  ==========================  ==============================================
parameter           default                     meaning
==================  ==========================  ==============================================
``Cfg``             ``EskCfgTensorArray``       configuration; checked with
                                                ``esk_pkg::cfg_error``
``tgt_rd_req_t``    ``logic``                   ``esk_tgt_rd_req_t`` of ``ESK_TYPEDEF_ALL``
``tgt_rd_rsp_t``    ``logic``                   ``esk_tgt_rd_rsp_t``
``genmsi_req_t``    ``logic``                   ``esk_genmsi_req_t``
``msg_t``           ``logic``                   ``esk_msg_t``
``msi_err_t``       ``logic``                   ``esk_msi_err_t``
``route_err_t``     ``logic``                   ``esk_route_err_t``
==================  ==========================  ==============================================

The widths of the four structs are checked at elaboration. Configuration fields used:
``NumSources``, ``NumDomains``, ``MsiInFlight``, ``AxiMstOutstanding``, ``NumHarts``,
``NumGuests``, ``NumIds``,
``DomainIsMachine``, ``DomainHarts``, ``ImsicMBase``, ``ImsicSBase``, ``HartIdxBits``,
``GroupBits``, ``GroupShift``.

================================  ==============  ==============
value                             tensor-array    bring-up
================================  ==============  ==============
64-bit summary words per domain   9 (0..512)      1 (0..32)
tags (MsiInFlight)                8               2
external entries                  8               2
launch queue, response queue      2, 2            2, 2
launch requesters                 5 (4 + genmsi)  3 (2 + genmsi)
================================  ==============  ==============


Ports
-----

==========================  ====  ============================================================
port                        dir   meaning
==========================  ====  ============================================================
``clk_i``, ``rst_ni``       in    fabric clock and reset
``msi_pend_i``              in    unpacked ``[NumDomains]`` of ``[NumSources:0]``, registered
                                  by the APLIC: eligible sources per domain
``tgt_rd_req_o``,           out   target read ``{src}``, valid/ready; valid and payload held
``tgt_rd_valid_o``                until ready
``tgt_rd_ready_i``          in
``tgt_rd_rsp_i``,           in    ``{src, target}``, valid only, in request order; always taken
``tgt_rd_rsp_valid_i``
``msi_addr_cfg_i``          in    the root's msiaddrcfg fields
``dom_ie_i``, ``dom_dm_i``  in    domaincfg.IE and DM per domain
``src_cfg_wr_valid_i``,     in    a sourcecfg or target of the source changed (one-cycle pulse)
``src_cfg_wr_src_i``
``dom_cfg_wr_i``            in    per domain: domaincfg or msiaddrcfg changed (pulse)
``genmsi_req_i``,           in    genmsi ``{dom, hart_index, eiid}``, valid/ready
``genmsi_valid_i``
``genmsi_ready_o``          out   a register: high from the second cycle of a request whose
                                  domain has no genmsi held or in the pipeline
``genmsi_done_o``           out   per domain: the genmsi message and every earlier issued
                                  message of the domain have committed (pulse)
``msi_offer_valid_o``,      out   the issue stage's offer (the commit point): a routable, not stale
``msi_offer_src_o``               source message with room; its source number and, on
                                  ``msi_offer_src_onehot_o`` (``[NumSources:0]``) and
                                  ``msi_offer_dom_onehot_o``, its one-hot source and domain are
                                  registers of stage C, its valid a flop (section "Commit point
                                  and cancel rules"). The APLIC clears the pending bit of the
                                  offered source where the commit condition holds
``msi_sent_valid_o``,       out   registered: the offer of the previous cycle committed (the
``msi_sent_src_o``                APLIC checks it against its own commit)
``msg_o``, ``msg_valid_o``  out   message to the router from the output queue's registers,
                                  valid/ready; valid and payload held until ready
``msg_int_ready_i``,        in    the router's ready of each path (registers there); the head's
``msg_ext_ready_i``               ``internal`` field selects the one that applies
``msg_done_i``              in    ``[MsiInFlight-1:0]``: bit t, the internal message tagged t
                                  committed
``ext_cpl_valid_i``,        in    the AXI master: the B of the external message tagged
``ext_cpl_tag_i``,                ``ext_cpl_tag_i`` with its response (valid only)
``ext_cpl_resp_i``
``ext_to_valid_i``,         in    the AXI master: that write's B timed out and the write is
``ext_to_tag_i``                  retired (valid only, never with ``ext_cpl_valid_i``); no
                                  ``ext_cpl`` follows for it
``ext_blocked_i``           in    ``[AxiMstOutstanding-1:0]``, registers of the AXI master: both
                                  AXI IDs of the entry's write slot are held by retired writes;
                                  the entry is not taken while its bit is set
``msi_err_valid_o``,        out   error record for the control and status page (pulse):
``msi_err_o``                     SLVERR/DECERR or timeout, source, domain, genmsi, address
``route_err_valid_o``,      out   route refusal record (pulse): source, domain, genmsi
``route_err_o``
``msi_repend_valid_o``,     out   to the APLIC (pulse): the external message of source
``msi_repend_src_o``,             ``msi_repend_src_o`` sent by domain ``msi_repend_dom_o`` ended
``msi_repend_dom_o``              undelivered, and neither was configured since its issue: set
                                  the source pending again in that domain
``clk_req_o``               out   registered: the notifier's own state needs its clock in this
                                  cycle; the block adds its inputs' registered valids (section
                                  "Clock request")
``idle_o``                  out   no candidate, no tag in use, no external entry, no genmsi
                                  waiting or completing, no message in the output register, no
                                  record pending, no eligible source in the last summaries
                                  (masked sources do not count)
==========================  ====  ============================================================


Pipeline, stage by stage
------------------------

Cycles as in the architecture's "Wired edge to IMSIC pending" budget: the APLIC registers
``msi_pend`` at the end of F3.

=====  =====================================================================================
cycle  stage and what it does
=====  =====================================================================================
F4     A (scan, per domain): eligible = ``msi_pend_i[d] & ~mask``, cut into 64-bit words;
       per word its OR and its lowest set bit, and in the pointer's word the lowest set bit
       above the pointer; all registered. Reads registers only.
F5     B (scan): the first eligible source after the pointer in cyclic order (the pointer's
       word above the pointer, else the lowest word above the pointer's word, else the
       lowest word); registered as the domain's candidate, the pointer moves to it.
F6     L (launch): ``esk_rr_arb`` over the candidates that are not stale and the genmsi
       registers (one requester: the domains' waiting genmsi, round robin among them); under the registered launch room (a tag free and room in the launch queue in
       this cycle, computed in the previous cycle from the next state of the tags and the
       queue) the winner presents its target read (``tgt_rd_valid_o``) and, when accepted,
       takes the lowest free tag and enters the launch queue. A genmsi needs no target read.
F7     target response (the APLIC answers in the cycle after the read), joined with the
       launch-queue head; F (address): hart index, guest index and EIID from the target
       (genmsi: its hart index, guest 0, its EIID); the AIA formula with the machine fields
       for a machine-level domain and the supervisor fields and guest index for a
       supervisor-level one, from the registered copy of msiaddrcfg and of the masks and
       shift amounts derived from it; the fit check; registered.
F8     C (check): aperture decode and route check, the message (internal: hart, file,
       identity; external: address, data = EIID), the source and domain one-hot, registered.
       The C register is the issue stage.
F9     I (issue): the offer to the APLIC and the re-check; commit (the APLIC clears the pending
       bit at the end of F9); the decision enters the output queue and the sent notice.
F10    ``msg_valid_o`` and ``msi_sent_valid_o`` from registers.
=====  =====================================================================================

Each stage is valid/ready: stage F holds while stage C is full and not leaving; stage C
evaluates its message whenever the output queue has room (a register: not full) and always
leaves after evaluating (sent, held, deferred or dropped), so the re-check never reaches the
stall logic of the stages before it. The two-entry output queue keeps one message per cycle
with its room from a register; a message that the router does not take at once (an internal
one without a direct-channel credit) waits in it, and stage C waits while it is full. The launch queue is registered (two
entries, so one launch per cycle when the target reads answer in the next cycle); the response
queue falls through, and a read is launched only with room in the launch queue, so responses
never overflow their queue.


Scan
----

The mask of stage A is the OR of four register sets (``esk_msi_notifier_mask``): busy (the
candidates of all domains and the sources that hold a tag; set by a scan's choice, cleared by its
drop, by the issue stage's release of the tag or by the done of the internal message), held
(route refusals), error-held (external write errors) and deferred (external messages without a
free entry), below. A source is therefore in the pipeline or holds a tag at most once. The busy
register replaces per-source comparators against every tag and candidate in front of stage A;
the assertion ``a_busy_as_specified`` compares it every cycle with those comparators.

Stage B never chooses in the cycle after a choice: the summary used then was built before the
previous choice entered the mask. Every summary it uses matches its pointer and its mask, so the
scan is an exact round robin over the sources of the domain: a source that stays eligible is
chosen before any other source of the domain is chosen twice. A domain produces at most one
candidate every two cycles; the launch arbiter takes at most one message per cycle over all
domains.

Staleness of a candidate: ``cand_ok`` is cleared by a ``src_cfg_wr`` of the candidate's source or
a ``dom_cfg_wr`` of its domain seen from the cycle of its summary on (the previous cycle's pulses
count, since that cycle's ``msi_pend_i`` predates them). Counted from a source whose
``msi_pend_i`` bit is first set in F4: a pulse in F4 (the summary cycle, the previous cycle of
the choice in F5) or in F5 makes the candidate stale before its launch in F6; a pulse in F3 does
not, since the ``msi_pend_i`` of F4 already follows it. A stale candidate that is not presented
to the target read port is dropped and its source is scanned again. A candidate presented and not
yet accepted is locked: the launch arbiter sees only that requester, so the read's valid and
payload hold until ready, as the handshake rule requires; if it turns stale meanwhile it is
launched with its tag's ok flag clear and dropped at the issue stage.


Tags
----

``MsiInFlight`` tags; a tag is taken at launch (lowest free tag) and carries the domain, the
source (none for genmsi) and an ok flag. The ok flag starts as the candidate's ``cand_ok`` less a
configuration pulse of the launch cycle, and is cleared by every later ``src_cfg_wr`` of the source
or ``dom_cfg_wr`` of the domain until the message is issued. A tag is released when the issue
stage drops its message or issues it as an external message, or, once issued as an internal
message, when ``msg_done_i`` names it. A released tag can be taken in the next cycle. So the
tags bound the messages in the pipeline and the internal messages not yet committed to
``MsiInFlight``, and they come back within the file bank's commit latency: no external target
can hold a tag.

External entries (``esk_msi_notifier_ext``): ``AxiMstOutstanding`` entries. An external message
is issued only while an entry is free and its write slot is not blocked (``room``, registered
from the next state and ``ext_blocked_i``); it takes the lowest such entry, whose index is its
tag on ``msg_o`` and its write slot in the AXI master, and keeps it until ``ext_cpl_valid_i``
or ``ext_to_valid_i`` names it (an entry ends once: completion or retirement). The entry holds
the source, the domain, the genmsi flag, the address for the error record and a stale flag:
cleared when the entry is taken (no configuration pulse can come in its issue cycle, or the
message would not be sent) and set by every later ``src_cfg_wr`` of its source or
``dom_cfg_wr`` of its domain while it is in use. The master unblocks a slot only while its
entry is free, so the registered room never names a blocked entry. An external source message
that finds no entry is deferred; an external genmsi goes back to its own domain's holding
register and launches again only when an entry is free (or after a ``dom_cfg_wr``).

genmsi holding registers (``esk_msi_notifier_gm``): one per domain. ``genmsi_ready_o`` is a
register, set for the request presented in a cycle when it is not taken in that cycle and its
domain has neither a genmsi held nor one in the pipeline after it; the request is held with a
stable payload until ready, so the ready of the next cycle belongs to it and a request is taken
in its second cycle at the earliest (one cycle more than a ready decoded from the request's
domain, which would be a path from an input to an output). The APLIC holds one request per
domain until its ``genmsi_done``, so the domain is always free for a request it presents.
The domains' waiting genmsi share one launch requester, round robin among them. Only an external
genmsi without a free entry comes back and waits for room, and it waits in its own domain's
register: an internal genmsi never waits for external room, and no domain's genmsi waits behind
another domain's. Several domains' genmsi may be in the pipeline at once, each completing by
its own domain's rule (``esk_msi_notifier_tags``, ``esk_msi_notifier_ext``).


Commit point and cancel rules
-----------------------------

In the first cycle a message is in the issue stage (stage C registered it and the output queue
has room) it is evaluated. A source message is **offered** to the APLIC (``msi_offer_*``) when
its tag's ok flag is set, it is routable and its path has room (internal: always; external: a
free external entry). The offer's source number and one-hot source and domain are stage C's
registers. Its valid is a flop, loaded in the cycle before from the next state of stage C (a
routable source message, internal or not, its tag), of the tag's ok flag, of the output queue's
room and of the external room; ``a_offer_registered`` checks it in every cycle against the
definition above evaluated in its own cycle. The offer **commits** when,
in the same cycle, the source is eligible in the offered domain (its bit of ``msi_pend_i``), the
domain's IE and DM are 1, and no ``src_cfg_wr`` of the source and no ``dom_cfg_wr`` of the domain
arrives. That cycle is the commit point. Both sides evaluate the condition from the same
signals:

* the APLIC per source, from the registered offer and its own ``msi_pend`` flops (an AND of
  registers, no tree over the sources), and clears the pending bit at the end of the cycle,
  where an edge or set of the same cycle wins over the clear as before;
* the notifier with the one-hot AND-OR over ``msi_pend_i``, whose result reaches registers only:
  the output queue, the sent notice, the tags, the external entries and the scan mask.

So no path closes from the APLIC's ``msi_pend`` registers through a tree back into its pending
registers in one cycle, and both sides agree on every commit (``a_offer_commit_agrees`` in
``esk_aplic_src`` compares the APLIC's commit with the notifier's registered notice one cycle
later). The outcome of the evaluation:

* **sent**: a committed source message, or a routable genmsi with room (a genmsi is not
  offered: it has no pending bit). It enters the output queue and ``msg_valid_o`` rises in the
  next cycle from the queue's registers, with ``msi_sent_valid_o`` (source messages only). An
  internal message keeps its tag; an external one releases it and takes the entry in the commit
  cycle. A message that the router does not take at once (an internal one waiting for a credit)
  stays at the queue's head until ready; messages leave in commit order;
* **held** if it is not stale (tag ok, no configuration pulse, eligible) but fails the route
  check: it is not offered, its tag is released, and its source enters the held set;
* **deferred** if it is not stale and routable but external and no external entry is free: it is
  not offered, its tag is released, and its source enters the deferred set until the
  round-robin release below picks it, a ``dom_cfg_wr`` of any domain, a ``src_cfg_wr`` of the
  source, or a cycle in which it is eligible in no domain;
* **dropped** otherwise (stale, an offer that does not commit, or a genmsi that fails the route
  check, which pulses ``route_err``): its tag is released; a stale source that is still
  eligible is scanned again.

A held source pulses ``route_err`` (one cycle later, registered).

Compared with a commit in the cycle the message reaches the router, the commit is one cycle
earlier relative to ``msg_valid_o``: the state of the commit cycle F9 decides, and the message
reaches the router in F10. A level source that drops in F9 or later sends the one message; one
that drops before F9 sends nothing.

Route check (register specification, section "Interpretations", items 9 and 10): a target whose
hart index has a set bit at or above LHXW + HHXW, or, for a supervisor-level domain, whose guest
index is not below 2^sLHXS, is refused whatever its address (stage F's fit check, so a guest
index never carries into the hart bits and a hart index is never truncated onto another hart);
an address outside both regions of the aperture is an external message and passes whatever its
EIID; an aperture address passes only if it maps to a file (no hole), the hart is in the domain's
hart set, the file's level matches the domain (machine file for a machine-level domain,
supervisor or guest file otherwise), the EIID is 1..NumIds, and the file is the one the target
names in the block's own layout: the decoded hart number equals the target's Hart Index (also
for a machine-level domain), and the decoded file is FileM for a machine-level domain and FileS
plus the Guest Index for a supervisor-level one. Stage F registers the Hart Index and that
expected file beside the address (a 7-bit add of a constant, in parallel with the formula);
stage C compares them with the decode, in parallel with the hart-number range compare, so the
stage keeps its depth. A domain whose msiaddrcfg differs from the block's layout (another LHXW,
an sLHXS other than the block's guest bits) can form an address of another hart's or guest's
file; the compare refuses it (held, ``route_err``) instead of delivering it there. External
messages keep the formula. Refusal was chosen over masking: the target register stores Hart
Index and Guest Index as written (WARL), and a masked index would deliver to another hart or
guest file.

Held sources stay out of the scan until a ``src_cfg_wr`` of the source, a ``dom_cfg_wr`` of a
domain in which it is eligible, or until it is eligible in no domain (then nothing could be sent
for it anyway; when it becomes eligible again it is checked again, and a route that no write
changed fails again). The held set is one register bit per source (``held_q``): the issue stage
sets the bit of the source it holds, and the release events above clear bits in the same cycle;
a hold wins over a release in the same cycle, though the two never concern one source (a
source held in this cycle is eligible and not stale, so no write of it or its domain arrives). The
source holds a tag until the end of its hold cycle and is held from the next, so the mask of
stage A covers it in every cycle and no summary registered before the hold can offer it again.

A release costs a target read per released source: each is scanned and read once more, and is
held again if its route still fails. A ``dom_cfg_wr`` (a domaincfg or msiaddrcfg write) releases
every held source eligible in the domain, so with k such sources the notifier needs at least k
launches, at most one per cycle (one candidate per domain every two cycles; the two launch-queue
entries give one launch per cycle when target reads answer in the next cycle, about two per L + 1
cycles when they answer after L cycles, less while the read port is not ready). ``idle_o`` stays
low until the last of them is held again or sent: after an msiaddrcfg write with all 512 sources
of tensor-array eligible and unroutable, that is at least 512 cycles. Releasing writes that
arrive faster than the released sources are re-checked keep the notifier re-checking, as the
specification's rule requires; a source is still never read twice with no release between
(assertion ``a_tgt_rd_not_held`` below).

Error-held sources: an external write of a source that ends undelivered, answered SLVERR or
DECERR (``ext_cpl``) or retired after a B time-out (``ext_to``), frees its entry and, one cycle
later, pulses ``msi_err`` (``esk_msi_err_t``: source, domain, genmsi, response or timeout,
address). If the entry is not stale at its end (its stale flag clear and no ``src_cfg_wr`` of
the source or ``dom_cfg_wr`` of the domain in the end cycle itself), it also pulses
``msi_repend {src, dom}`` in that cycle and the source is error-held from the cycle after the
end until a ``src_cfg_wr`` of the source or a ``dom_cfg_wr`` of any domain (the APLIC's re-pend
may come later than the hold, so a missing eligibility does not release it). A stale end only
records: the source was re-delegated, switched to direct mode or reconfigured while its write
was outstanding, so a re-pend would turn the old configuration's failure into the new
configuration's interrupt, and a hold would hide the new owner's source. The APLIC applies a
re-pend only while ``dom`` still owns the source in MSI mode, and asserts that no re-pend names a
source owned by another domain (``a_repend_owner`` in ``esk_aplic_src``). A message of the
source already in the pipeline when its end arrives is not cancelled. A genmsi end records only.

Deferred release (``esk_msi_notifier_defer``): every ended entry (completion or retirement; at
most one per cycle) owes one release, and the owed releases take the deferred sources one at a
time in round-robin order from the last one released, so a freed entry costs one target read
and launch, not one per deferred source. The picker runs over the registered deferred set in
three registered stages (per 64-bit word the lowest deferred source and the lowest one after the
pointer; the word choice; the one-hot decode and the next pointer mask), each one comparator or
first-set tree level; a release checks that the picked source is still deferred (an AND-OR over
the one-hot), clears it and moves the pointer, and the picker refills for three cycles, so
releases are at least four cycles apart. A released source that then leaves the scan without
taking the entry (it became ineligible), or a write slot that the AXI master unblocks when a
late B arrives (no entry ends then), would leave room unused while others stay deferred: after
16 cycles with an entry free, a source deferred and no release owed, one release is owed again.
The owed count is at most AxiMstOutstanding and ends when no source is deferred. The release
adds no cycle to any source's path when nothing is deferred; the wired-edge budget is unchanged.

genmsi: one genmsi per domain is in the notifier at a time (``genmsi_ready_o`` low for a
request of a domain from its request until its message is issued or refused); it is never
cancelled by configuration pulses and does not depend on IE. When its message is issued or
refused, the internal tags and the external entries of its domain issued before it are recorded
together with its own tag or entry (if issued); ``genmsi_done_o[d]`` pulses in the cycle after
the last of them has committed (the file bank's done, or the B, or the entry's retirement).


Latency and throughput
----------------------

From ``msi_pend_i`` rising in F4 to the commit in F9 and ``msg_valid_o`` and
``msi_sent_valid_o`` in F10 with the notifier idle and the target read answered in the next
cycle: seven cycles, the architecture's F4 to F10. Per domain one candidate every two cycles; over all domains one launch per cycle while tags
and queue room last. The in-flight limit counts every message from its launch to its commit.


Clock request
-------------

The power controller's light-idle gate passes ``clk_i`` in a cycle only when the notifier's
clock request is high in that cycle. The notifier needs its clock when it is not idle, when any
``msi_pend_i`` bit is set, when a held or deferred source waits for a release that the next edge
may take, for an input valid or pulse (``genmsi_valid_i``, ``src_cfg_wr_valid_i``,
``dom_cfg_wr_i``, ``msg_done_i``, ``ext_cpl_valid_i``, ``ext_to_valid_i``), and in the cycle
after a configuration pulse (the msiaddrcfg copy and the scans' staleness read it). That
condition is ``busy_d``. The request is an OR of flops only, so that its path to the gate's
latch is a few gate levels and no input of the notifier reaches an output of it in the same
cycle: the notifier's ``clk_req_o`` is ``busy_d`` registered, and the block (``esk_aia_top``)
adds the registered valids of the work that can reach the notifier while it is idle:

=================================  ============================================================
term                               why it is there, and where it comes from
=================================  ============================================================
``clk_req_o`` (``busy_q``)         ``busy_d`` registered; set by reset
``msi_pend_any`` of the APLIC      a newly eligible source: per domain a flop loaded with the
                                   OR of the next ``msi_pend`` values, so it equals the OR of
                                   the ``msi_pend`` registers in every cycle
                                   (``a_msi_pend_any`` in ``esk_aia_top``)
``genmsi_valid``                   the APLIC's genmsi register (a flop)
``src_cfg_wr_valid``               the APLIC's registered sourcecfg or target write pulse
``msg_done``, ``ext_cpl_valid``,   registers of the router and the AXI master; they come only
``ext_to_valid``                   while a tag or an external entry is in use, so ``busy_q``
                                   covers them as well
``~aplic_idle``                    the APLIC's access state registers; stands for
                                   ``dom_cfg_wr``
=================================  ============================================================

Why ``busy_q`` covers the unit's state: the notifier leaves idle, holds or defers a source, or
records a pulse only through an input or its own pipeline, so every state that needs the clock
in cycle t was there in t - 1 or was caused by an input in t - 1, when ``busy_d`` was high and the
clock ran; ``busy_q`` is then high in t. A gated cycle changes nothing. The clock runs one cycle
longer than the work. The offer, the sent notice and every other valid-only output come only
while ``busy_q`` is high.

Why ``dom_cfg_wr`` has a stand-in: it is decoded in the APLIC from its write registers and the
msiaddrcfg lock and fans out to every source's mask and every tag, too late for the gate's
enable. The unit relies on one rule of its environment, named **cfg_wr_while_aplic_busy**: a
``dom_cfg_wr_i`` pulse comes only while the APLIC's ``idle_o`` is low. The APLIC meets it: the
pulse is decoded from its register block's write registers, which are set only while that block
is in an access (its ``idle_o`` is low then), and the APLIC's ``idle_o`` is the AND of its
slave's and its register block's idle states. The assertion ``a_dom_cfg_wr_aplic_busy`` in
``esk_aia_top`` checks it. The notifier's clock thus also runs during APLIC accesses that write
no configuration.

Wake-up latency: none. A request that arrives while the gate is closed opens it in its own
cycle: an eligible source rising in F4 raises the APLIC's ``msi_pend_any`` flop in F4 as well
and is summarized in F4 as with the clock running, so the latency of section "Latency and
throughput" (F4 to F10) and the architecture's wired-edge budget hold in light idle without an
added cycle, and so does the throughput. After the last activity the clock runs one more cycle
for ``busy_q``.

Checks: ``a_clk_req_busy`` (``busy_d`` in one cycle raises ``clk_req_o`` in the next) and
``a_clk_req`` (no valid-only output, offer included, while the block's request, rebuilt in the
unit from its inputs with ``dom_cfg_wr_i`` for the APLIC's busy level, is low) run on ``clk_i``,
so they see only clocked cycles. The top level checks, on the ungated fabric clock, that no
input valid or pulse reaches the unit and the unit is never busy while its gate's enable is low
(``a_notifier_gate_open`` in ``esk_aia_top``).


Agreement with the architecture specification
---------------------------------------------

The architecture specification's section "APLIC-to-file message path" states the in-flight
count from launch, the release of held sources when they stop being eligible in every domain, and
that a genmsi message is never cancelled by a configuration write, as the RTL does.


Assertions
----------

``esk_msi_notifier``: a launch only with a free tag; ``msg_done_i`` only for tags in use; an
internal message carries a notifier tag in use (``a_int_tag_in_use``); the registered busy
mask equal to the candidates and tags (``a_busy_as_specified``); a genmsi at the issue stage
belongs to a domain whose genmsi is in the pipeline, and a refused one leaves; ``a_clk_req``;
valid held and payload stable until ready on the genmsi handshake; ``msi_sent`` with a legal
source, never for a held source; held sources never in the pipeline; the held set equal to a
checker's held set, built apart from ``held_q`` from the ports and the issue stage's route
check by the specification's hold and release rules, so a spurious or a missing release fails
(``a_held_as_specified``); no target read of a source that checker holds, so a source whose
route fails is not read twice without a release between (``a_tgt_rd_not_held``); known
outputs after reset and known payloads while valid.

``esk_msi_notifier_launch``: a launch only with a free tag and queue room, and the registered
room matches them; valid held and payload stable until ready on the target read; one-hot
launch grants and candidate takes, only of valid requesters; a locked read keeps its room;
target read sources legal; known outputs.

``esk_msi_notifier_queue``: target responses never beyond the launch queue and in launch order
(``a_rsp_room``, ``a_rsp_order``, ``a_rsp_count``); the joined output held until ready.

``esk_msi_notifier_scan``: the choice is a source of the summary and in range, not masked, never
in two consecutive cycles; a candidate stays, with its source, until taken or dropped, and a
locked one is not dropped; pointer in range; known outputs.

``esk_msi_notifier_tags``: allocation only with a free tag; issue and drop only for tags in use
and not issued, never both in one cycle; done only for issued tags; one tag per source; one
genmsi per domain until its done; known outputs.

``esk_msi_notifier_ext``: a take only with room, of a free entry that is not blocked, one-hot;
completions and retirements only for entries in use, never both in one cycle, and a retired
entry free in the next cycle, so it is never completed or retired again before it is taken
again (``a_cpl_in_use``, ``a_to_in_use``, ``a_retired_free``); every error end and retirement
gives one record; a source end not stale by a checker's flag (kept apart from the entry's stale
register) gives one re-pend with the entry's source and domain in the next cycle
(``a_err_repend``), a stale one none and no hold (``a_stale_no_repend``); no record or re-pend
without its cause; genmsi waits only on entries in use.

``esk_msi_notifier_defer``: a release names one deferred source and only while one is owed; the
owed count within the entries; a free entry and a deferred source lead to a release, or to the
set or the room emptying, within 24 cycles (``a_no_stranding``).

``esk_msi_notifier_gm``: one genmsi per domain, held or in the pipeline; a request taken only
into a free domain register, and a ready only after a request that was not taken; a launch
only of an offered domain; back and leave only for a domain in the pipeline; only a genmsi
that came back waits for room.

``esk_msi_notifier_issue``: an external message only with a free entry, and at the queue's head
never waiting for the router; the outcomes one-hot; the registered offer equal to its
definition in its own cycle (``a_offer_registered``); a commit only with an offer, and the
offer's selects one-hot; valid held and payload stable until ready; the sent notice one cycle after the
commit with its source, while its message is in the queue.

``esk_msi_notifier_mask``: a choice names a source not busy, a release a busy one, never both;
the issue stage's select one-hot when it acts; a hold or deferral always releases the tag.

``esk_msi_notifier_form``: launched domain in range; output held and stable until ready; a
routable internal message names an existing hart and file and a nonzero identity; known outputs.

``esk_msi_notifier_addr_dec`` (deferred immediate assertions): the regions are disjoint; an
external address maps to no file; hart and file in range when the address maps to a file.


Timing
------

No synthesis or timing report of this unit after these changes is part of the project's
results; the depths below are by inspection. Paths cut without an added stage:

* stage A: the mask is a register, so the summary is an AND with the mask and a 64-bit
  lowest-set-bit tree (and, for the pointer's word, a word multiplexer before the tree); the
  per-tag and per-candidate source comparators moved into the mask register's next-state logic;
* launch: the room (tag free, launch-queue room) is a register; the path to the APLIC's target
  RAM read address is the candidates' registers through the round-robin grant and a 4:1
  source multiplexer;
* stage F: the masks (LHXW, LHXW + HHXW, sLHXS), the group shift amount HHXS + 12 - LHXW and the
  PPNs are registered from msiaddrcfg, so after the RAM read there is one AND level, a 6-bit and
  a 3-bit barrel shifter in parallel, and an OR level; the fit check is an AND and a 14-input OR;
* issue stage: the re-check (a registered one-hot AND-OR over ``msi_pend_i``, a domain AND-OR
  and two gate levels) feeds registers only (the output queue, the sent notice, tags, external
  entries, scan mask); the stall of the earlier stages depends on registers.

The commit round trip is cut by the offer (section "Commit point and cancel rules"): the
notifier presents its registered one-hot source and domain with a registered valid (its next
state is a few gate levels after stage C's check logic, the tags' next state and the output
queue's count, and after the re-check through the queue's and the external entries' next
state: all into the one flop), and each APLIC source
clears itself from that offer and its own ``msi_pend`` flops, with a shared compare of the
configuration pulses; the notifier's re-check tree ends in its own registers. This added one
cycle between the commit and ``msg_valid_o`` (the wired-edge path to IMSIC pending is 13 F, within
the architecture's 14 F).

Unit boundary: no input port reaches an output port in the same cycle. ``msg_valid_o``,
``msg_o`` and ``msi_sent_*`` are registers (the output queue's head through its 2:1 read
multiplexer); the offer is stage C's registers and a flop;
``genmsi_ready_o`` and ``clk_req_o`` are registers (the block ORs the senders' registered valids
into the clock request outside the unit); ``tgt_rd_*`` come from the candidate, room and lock
registers through the launch arbiter; the records, re-pend, ``genmsi_done_o`` and ``idle_o``
are registers or ANDs of registers. The inputs ``msg_int_ready_i``, ``msg_ext_ready_i``,
``tgt_rd_ready_i`` and ``ext_blocked_i`` reach registers only.
