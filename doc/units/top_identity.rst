Top-identity engine
===================

The top-identity engine keeps, for every interrupt file, the lowest pending-and-enabled identity
(the top), applies eidelivery and eithreshold, and drives the interrupt lines meip, seip and the
guest lines in the fabric domain; meip and seip of an IDC hart come from the IDC unit while the
file's eidelivery is 0x40000000. It follows the file bank's row events incrementally and reads a
row back through the rescan port only when the top's row empties. The architecture specification,
sections "Interfaces", "Top identity", "Hart CSR channel and claims" and "Latency budgets", defines
its boundary; this page is its microarchitecture.

Files (``rtl/top_identity/top_identity.f``, paths from the repository root; the list needs the
shared package ``rtl/pkg/pkg.f`` and the common cells ``esk_first_set`` and ``esk_rr_arb``):

===================================== ==========================================================
file                                  contents
===================================== ==========================================================
``esk_top_identity.sv``               top: event, claim and interrupt-register decode, one
                                      ``esk_top_identity_file`` per file, line mapping,
                                      interrupt-register response, idle
``esk_top_identity_file.sv``          one file: summary, cached top, search and rescan request,
                                      claim busy, eidelivery, eithreshold, registered outputs
``esk_top_identity_rescan.sv``        shared rescan issue path: bank qualification, two-level
                                      round robin, issue register, rescan port
===================================== ==========================================================

.. contents::
   :local:
   :depth: 1


Overview
--------

::

   row_evt_i[b] ──> per-bank decode ──> row slots of each file ──┐
   (one per bank)   (hart, file, row one-hot)                    v
                                                 ┌────────────────────────────────┐
   claim notice ──> file decode ───────────────> │ esk_top_identity_file (x files)│──> top_id_o
   ireg_req_i   ──> file decode, write ────────> │  summary, cache, search,       │──> top_busy_o
        ^                                        │  claim busy, eidelivery,       │──> line ──> meip_o,
        └── old value (read mux) <── registers ──│  eithreshold, output registers │   seip_o, geip_o
                                                 └────────────────────────────────┘
                                                       │ request, row   ^ issue
                                                       v                │
                                                 ┌────────────────────────────────┐
                                                 │ esk_top_identity_rescan        │──> rescan_req_o,
                                                 │  per hart rr, over harts rr,   │    rescan_valid_o
                                                 │  issue register                │<── rescan_ready_i,
                                                 │                                │    rescan_free_i
                                                 └────────────────────────────────┘

Each file is an instance of ``esk_top_identity_file`` with its own state and update logic. The
only logic shared between files is the event decode in the top level, the interrupt-register read
multiplexer, the rescan issue path and the idle flag.


Parameters
----------

================ ======================= ================================= ========================
name             type                    default                           meaning
================ ======================= ================================= ========================
``Cfg``          ``esk_pkg::esk_cfg_t``  ``esk_pkg::EskCfgTensorArray``    the configuration
``row_evt_t``    type                    ``logic``                         ``esk_row_evt_t``
``rescan_req_t`` type                    ``logic``                         ``esk_rescan_req_t``
``ireg_req_t``   type                    ``logic``                         ``esk_ireg_req_t``
``ireg_rsp_t``   type                    ``logic``                         ``esk_ireg_rsp_t``
================ ======================= ================================= ========================

The four types are the structs of ``ESK_TYPEDEF_ALL(Cfg)``; the engine checks their widths at
elaboration. Derived localparams (not to be overridden): ``NumHarts``, ``NumGuests``,
``NumBanks``, ``FilesPerHart = files_per_hart(Cfg)``, ``HartW = hart_w(Cfg)``,
``FileW = file_w(Cfg)``, ``IdW = id_w(Cfg)``; inside, ``NumRows = rows_per_file(Cfg)`` and
``RowW = row_w(Cfg)``.

====================== ============== ==========
value                  tensor-array   bring-up
====================== ============== ==========
files (harts x files)  32 x 6 = 192   2 x 3 = 6
rows per file          8              1
banks                  8              2
``IdW``                9              6
====================== ============== ==========

Elaboration checks (``p_param_check``, ``$fatal``): ``esk_pkg::cfg_error(Cfg)`` is empty; the
struct widths match the configuration; an identity is ``{row, first}``, that is
``id_w = row_pad_w + 6`` (true for every legal configuration, since NumIds + 1 is a multiple of
64); eithreshold fits the 32-bit register data.


Ports
-----

All ports are in the fabric clock domain. Arrays are packed, outermost index first.

============================ ===== ====================================== =========================
port                         dir   type                                   meaning
============================ ===== ====================================== =========================
``clk_i``, ``rst_ni``        in    ``logic``                              fabric clock, active-low
                                                                          asynchronous reset
``row_evt_i``                in    ``row_evt_t [NumBanks-1:0]``           row event of each bank
``row_evt_valid_i``          in    ``logic [NumBanks-1:0]``               valid per bank
``rescan_req_o``             out   ``rescan_req_t``                       rescan read
                                                                          ``{hart, file, row}``
``rescan_valid_o``           out   ``logic``                              valid/ready
``rescan_ready_i``           in    ``logic``
``rescan_free_i``      in    ``logic [NumBanks-1:0]``               bank b's rescan holding
                                                                          register is free (the
                                                                          file bank's registers)
``idc_meip_i``               in    ``logic [NumIdcHarts-1:0]``            line of the machine-level
                                                                          direct-mode domains
``idc_seip_i``               in    ``logic [NumIdcHarts-1:0]``            supervisor-level, both
                                                                          registered in the IDC
``claim_valid_i``            in    ``logic``                              claim notice: a claim of
``claim_hart_i``             in    ``logic [HartW-1:0]``                  this file was answered
``claim_file_i``             in    ``logic [FileW-1:0]``                  this cycle
``ireg_req_i``               in    ``ireg_req_t``                         eidelivery/eithreshold
``ireg_valid_i``             in    ``logic``                              access, valid only
``ireg_rsp_o``               out   ``ireg_rsp_t``                         old value, one cycle
``ireg_rsp_valid_o``         out   ``logic``                              after the request
``top_id_o``                 out   ``logic [NumHarts-1:0]                 threshold-filtered top
                                   [FilesPerHart-1:0][IdW-1:0]``          (registered)
``top_busy_o``               out   ``logic [NumHarts-1:0]                 ``top_id_o`` not to be
                                   [FilesPerHart-1:0]``                   used (registered)
``meip_o``, ``seip_o``       out   ``logic [NumHarts-1:0]``               line of file M, file S
``geip_o``                   out   ``logic [NumHarts-1:0]                 guest g at index g - 1
                                   [NumGuests-1:0]``
``idle_o``                   out   ``logic``                              no rescan pending or in
                                                                          flight (registered)
============================ ===== ====================================== =========================

File index f within a hart: 0 machine, 1 supervisor, 1 + g guest g (``esk_pkg::FileM``,
``FileS``). ``idc_meip_i`` and ``idc_seip_i`` have one bit per IDC hart (one bit, unused, when
the configuration has no IDC hart); bit h is used by the M and S files of hart h.

Input requirements (checked by assertions where the engine can see them):

* ``row_evt_i`` comes from registers of the bank's last stage: the update stage decodes it and
  updates the caches in the cycle it arrives. Each bank's event names a row of that bank
  (``esk_pkg::row_bank`` of its key); row < rows_per_file; identity 0 is never pending (bit 0
  of row 0 stays clear in the bank).
* Every operation that can change a row's ``eip & eie`` (sets, CSR Write/Set/Clear of eip or
  eie rows) produces a row event; rescan reads produce one with ``rescan`` set; events of one row
  arrive in the order the bank applied its operations.
* A claim notice is given only for a claim that issues a Clear (topei was not 0), only while
  ``top_busy_o`` of that file is low, and the Clear carries ``csr`` set. No other CSR operation
  of that file reaches the bank between the notice and its Clear (one access outstanding per
  hart).
* ``top_id_o`` lags the bank by two cycles (event, cache, output). The CSR engine reads it for a
  topei access at least two cycles after the row event of the hart's previous CSR row operation
  and after its previous eithreshold or eidelivery write; the crossing round trip between two
  accesses of a hart is longer than that.


State per file
--------------

=================== ============ ====== ===========================================================
register            width        reset  meaning
=================== ============ ====== ===========================================================
``sum_q``           ``NumRows``  0      row r holds a pending-and-enabled identity (as of its last
                                        event)
``top_q``           ``IdW``      0      cached top ``{row, first}``, 0 = none. When nonzero, it is
                                        the exact first of its row (loaded only from that row's
                                        events) and its summary bit is set
``search_q``        1            0      the cache may not be the lowest identity of the summary
``req_q``           1            0      rescan request to the issue path (registered)
``rescan_out_q``    1            0      this file's rescan read is in the issue register or in the
                                        bank; its answer not yet seen
``claim_pend_q``    1            0      claim noticed, its Clear's event not yet seen
``del_q``           1            0      eidelivery is 1 (the file's own line)
``apl_q``           1            0      eidelivery is 0x40000000 (line from the IDC unit); only
                                        in the M and S files of IDC harts (``AplicDirect``),
                                        constant 0 elsewhere
``thr_q``           ``IdW``      0      eithreshold (low ``IdW`` bits)
``top_id_q``        ``IdW``      0      output: threshold-filtered top
``busy_q``          1            0      output: ``top_busy``
``own_line_q``      1            0      the file's own line (stable rule below), also the hold
                                        state of that rule
``line_q``          1            0      output: interrupt line, ``own_line`` or the IDC line
=================== ============ ====== ===========================================================

That is ``NumRows + 3 * IdW + 9`` flops per file (44 at tensor-array, 28 at bring-up); in a file
without ``AplicDirect``, ``apl_q`` is constant and ``line_q`` equals ``own_line_q`` (synthesis
merges them). All are
control state or architectural registers and are reset. The shared parts hold the issue register
(``rescan_req_t``, no reset, loaded with an issue), its valid (reset), two levels of round-robin
pointers, the interrupt-register response (no reset, loaded with a request) with its valid and
the idle flag (both reset).

The cache is exact when no summary bit lies below its row (empty cache: no summary bit set);
``cache_exact = (sum_q & row_below_top) == 0``, where ``row_below_top[r]`` is "cache empty or
r < cache row". Outside a search the cache is always exact (assertion
``a_exact_outside_search``).


Pipeline
--------

::

   cycle E      update stage (per file)                       register
   ───────────  ────────────────────────────────────────────  ──────────────────────────────
   row events   per bank: hart, file, row one-hot decode       sum_q, top_q, search_q, req_q,
                per file and row: slot hit = AND of three      rescan_out_q, claim_pend_q,
                candidate rows = hit & nonempty & at/below     del_q, thr_q
                  the cache's row
                lowest candidate row (esk_first_set),
                its first (AND-OR), load / clear / hold

   cycle E+1    output stage (per file)                       register
   ───────────  ────────────────────────────────────────────  ──────────────────────────────
                threshold compare top_q < thr_q (or thr 0),    top_id_q, busy_q, own_line_q,
                busy = claim | claim_pend | read out |         line_q
                  (search & !exact); stable line rule;         (top_id_o, top_busy_o, lines)
                  own line | (apl & idc line)
                in parallel, rescan issue stage (shared):      rescan_req_q, rescan_valid_q
                per hart rr over req_q of its files and the    (rescan_req_o, rescan_valid_o)
                lowest summary row of each (esk_first_set);
                rr over the harts; AND-OR select of file, row

   cycle E+2    outputs valid; rescan read offered to the bank

Stage depth at the fabric clock (2 ns, ASAP7 slow corner: about one adder or comparator tree per
stage):

* Update stage: a one-hot decode of the event key (an AND of the hart, file and row decodes, each
  a few literals), then a priority select over ``NumRows`` bits (three levels at eight rows) and
  a ``NumRows``-input AND-OR of the 6-bit first, then the load/clear/hold multiplexer. The
  minimum over several events needs no identity comparator: the events of one cycle are in
  different rows (one row lives in one bank, a bank emits one event per cycle), so the lowest
  nonempty row decides, and the compare with the cache is the mask "at or below the cache's row",
  decoded from the register in parallel with the event decode. This is the one stage that cannot
  be split without breaking the MSI budget (event at F3, line at F5).
* Output stage: one ``IdW``-bit magnitude comparator and its multiplexer (the threshold), and in
  parallel the exactness check (an ``NumRows``-bit AND-OR) and the line rule's row masks (a
  ``RowW``-bit compare of each row index with the threshold's row, decoded from registers, then
  two ``NumRows``-bit AND-ORs), then the line's AND-OR.
* Rescan issue stage: the round robin over the files of a hart (six) and over the harts (32),
  each an ``esk_rr_arb`` (two ``esk_first_set`` trees), and a 32-input AND-OR select; the rows
  of the candidates are ready earlier (lowest summary bit of registered ``sum_q``, then a six-input
  select). The requests are registers, so nothing from the update stage enters this stage.
* Interrupt-register read: an eight-level 2:1 multiplexer tree over the files (192 at
  tensor-array) into the response register.

These are structural counts; no timing report of this unit exists in the project yet.


Event combining
---------------

For each file and row r, the slot is driven by bank ``esk_pkg::row_bank(Cfg, row_key(Cfg, h, f,
r))``, fixed at elaboration; its hit is the AND of that bank's valid-qualified hart one-hot, its
file one-hot and its row one-hot. The update of one file in one cycle, with ``ne = hit &
nonempty`` and ``cand = ne & row_le_top`` (rows at or below the cache's row, every row when the
cache is empty):

* ``sum_d[r] = hit[r] ? nonempty[r] : sum_q[r]``;
* if ``cand`` has a bit, ``top_d = {lowest set row of cand, its first}`` (a set below the top, a
  change of the top's own row, or a new top of an empty cache);
* else, if an event empties the cache's row, ``top_d = 0`` and this is a rescan condition;
* else the cache holds (events on rows above the top change only the summary).

With several events in one cycle this is the same as applying them one by one in any order: the
lowest candidate row wins, and the emptied top row can only be replaced from below in that cycle
(an event above it does not know whether rows between are nonempty). The per-file logic stays one
priority select over the rows, independent of the number of banks.

The engine relies only on what the package's mapping guarantees for every legal configuration:
each row of a file is in exactly one bank. It does not rely on the tensor-array property that
each bank holds exactly one row of each file; a configuration with more rows than banks (several
rows of a file in one bank) works unchanged.


Rescan sequence
---------------

1. Cycle E: an event empties the cache's row and no candidate replaces it. ``top_d = 0``. If
   summary bits remain after the update (``sum_d != 0``), ``search_d`` and ``req_d`` are set;
   if not, the file's top is 0 and nothing is read.
2. Cycle E+1: ``req_q`` is high; the issue stage grants it (at most one file per cycle) and
   loads ``{hart, file, row}`` with the row = lowest set bit of ``sum_q``; ``rescan_out_d`` is
   set, ``req_d`` cleared. A request competes only while its row's bank can take it: the file
   bank's rescan holding register of that bank is free (``rescan_free_i``, registers) and
   the issue register does not hold a read for that bank (which the bank takes in this cycle
   and may capture). The bank of a file's request is an XOR of its registered row and
   constants. While the issue register is full and not taken, no new request is loaded.
3. Cycle E+2: ``rescan_valid_o`` high; the bank takes it when ``rescan_ready_i`` is high. Valid
   and payload hold until then. Since the loaded read's bank was free and no other read can
   fill its holding register meanwhile, the bank takes it in this cycle (checked at the top
   level, ``a_rescan_taken``): a read never waits in the issue register for a busy bank, and
   the reads of other banks pass it.
4. The answer is the file's next row event with ``rescan`` set. It is processed like any event:
   its ``first`` becomes the top if the row is at or below the cache's row or the cache is empty.
   ``rescan_out`` clears after that cycle.
5. In the cycle after the answer the registers show the result. If the cache is exact the search
   ends (and ``top_busy`` falls in the next cycle); if not (the read row had emptied meanwhile, or
   a lower row was set and emptied again), a new request is made for the new lowest summary row.

While a search runs, sets of the file update the summary and the cache with the normal rule: the
cache then holds the pending minimum of the rows whose first is known, which merges with the
rescan answer by the same minimum, so no set is lost. At most one read per file is outstanding:
``req_d`` is blocked while ``rescan_out_q`` is high, including in the answer's cycle, so the next
request always sees the answer's effect. Several files search at once; the issue path serves one
read per cycle. A request that became unnecessary in the cycle before its grant (a set made the
cache exact) still issues its read; the answer is a valid event and changes nothing.

Fairness: a file's request is granted within ``FilesPerHart`` grants to its hart, and a hart
within ``NumHarts`` grants, so within ``NumHarts * FilesPerHart`` issued reads.

A rescan read and a set of the same row
   The bank orders every operation of a row in its pipeline (forwarding from S3 to S2) and emits
   one event per operation in that order, each carrying the row's ``eip & eie`` after it.

   * Set applied before the read: the set's event arrives first and updates the summary and, by
     the normal rule, the cache; the read's answer then reports the row including the set. The
     answer can only confirm or lower the cache.
   * Set applied after the read: the answer reports the row without it; the set's event follows
     and lowers the cache if its identity is lower.

   Either way the last event of the row describes the row, and the cache and summary end where
   a rescan with no concurrent set would have left them for the final row state.


Claim handling
--------------

* Cycle C (claim notice for file f): ``claim_pend_d`` set, and ``top_busy_o`` is driven high for
  C+1 directly from the notice (``busy_d`` includes the notice).
* ``claim_pend`` clears at the first event of file f with ``csr`` set after the notice: the
  claim's Clear. From then on ``top_busy`` follows the rescan state: high while a search is not
  exact or a read is outstanding.
* ``top_busy_o`` falls in the cycle after the registers show no pending claim, no outstanding
  read and an exact cache; ``top_id_o`` is computed from the same registers, so the cycle
  ``top_busy_o`` is low ``top_id_o`` is the next top.
* While ``top_busy_o`` is high the file's line follows the stable rule of section "Threshold,
  delivery and the stable line": it does not fall while a deliverable identity remains.

``top_busy`` is also high during a search started by an eip or eie clear without a claim (the
architecture's "a claim or rescan is in progress").

Next top after a claim at idle banks, counted from the notice C (the cycle after the bank
captured the claim):

=================== ============================= ==================================
event               top's row still nonempty      top's row emptied, another row set
=================== ============================= ==================================
claim notice        C                             C
claim in S1         C                             C
claim's row event   C+2                           C+2
cache               C+3                           search from C+3, request ``req_q``
rescan read         --                            issue register, offered C+4; the
                                                  other row's bank reads it in C+4
answer event        --                            C+6
cache               --                            C+7
``top_busy_o`` low  C+4                           C+8
=================== ============================= ==================================

The claim of the last pending identity ends like the first column, with ``top_id_o = 0``. Each
eviction slot of the file bank's write-back register that the claim or the rescan read meets in
its bank adds one cycle; each meets at most one (an eviction cycle issues nothing, so the next
is free), so the rescan case ends by C+10 with no starvation guard owed in either bank. A
rescan read also waits while its bank's rescan holding register is busy, without holding up
the reads of other banks. The requirement is 12 fabric cycles.


Threshold, delivery and the stable line
---------------------------------------

``topei = top_q`` when ``thr_q = 0`` or ``top_q < thr_q``, else 0. The cache does not depend on
eithreshold, so a threshold or eidelivery write needs no rescan: written at the end of cycle W,
the output stage computes with it in W+1, and line and ``top_id_o`` change in W+2.

Line rule. Let *deliverable* mean: an identity of the file is pending and enabled (as of the
registers' view of the bank: every row event up to the previous cycle) and passes eithreshold
(``thr = 0`` or identity ``< thr``). The file's own line ``own_line`` is

* high whenever eidelivery is 1 and the engine knows a deliverable identity exists;
* held at its previous value while eidelivery is 1 and one may exist but the engine does not know
  it (a search or a claim window is in progress, see below);
* low when eidelivery is not 1, or when no deliverable identity can exist.

So the line never falls while a deliverable identity exists, rises only when one exists, and
never glitches (it is a flop). It may fall late, by at most the time the file's cache is not
exact: it is exact in every cycle in which ``top_busy_o`` is low, so it falls at the latest in
the cycle ``top_busy_o`` falls. At idle banks that is 4 cycles after a claim notice, 8 when the
claim needs one rescan read, and after an eip or eie clear that empties the top's row the
emptying event plus one rescan read (about 7 cycles); under load a search is bounded as in
section "Rescan sequence" (one read per clearing operation, each granted within ``NumHarts *
FilesPerHart`` issued reads). The rule holds in every cycle, also while ``top_busy_o`` is high;
``top_busy`` and ``topei`` for the CSR engine are unchanged (the engine waits while
``top_busy`` is high).

What the engine knows, from registers only:

* the cache ``top_q`` is the exact first of its row, so a cache that passes the threshold is a
  known deliverable identity, except in a claim window (from the claim notice to the claim's
  Clear event: the claimed identity may be the cache);
* rows whose first is not known: during a search, the summary rows below the cache's row (every
  summary row when the cache is empty); in a claim window, every summary row. Rows above a known
  cache hold only identities above it and cannot change the answer;
* of an unknown row r, with ``thr_row = thr[IdW-1:6]`` and ``thr_low = thr[5:0]``: it passes for
  certain when ``thr = 0`` or ``r < thr_row`` (every identity of the row is below the threshold);
  it may pass when ``r = thr_row`` and ``thr_low != 0``; otherwise it cannot pass.

Then ``certain = (cache passes and no claim window) or some unknown row passes for certain``,
``possible = certain or the row at thr_row is unknown and may pass``, and
``own_line_d = del && (certain || (possible && own_line_q))``. Outside a search and a claim
window there is no unknown row and this is ``del && topei != 0``.

Delivery to the hart line. ``line_d = own_line_d || (apl_q && idc_line)``: eidelivery 1 gives
the file's own line, 0x40000000 (M and S files of IDC harts only) gives the IDC unit's
``idc_meip_i[h]`` (M file) or ``idc_seip_i[h]`` (S file), 0 gives a low line. ``line_q`` is one
flop, so switching eidelivery cannot glitch the output; the IDC's lines are flops in the IDC unit
and reach ``meip_o``/``seip_o`` one cycle later.

Interrupt-register port: ``sel = IregEidelivery`` reads 1 when ``del_q``, 0x40000000 when
``apl_q``, else 0; a write of exactly 0x40000000 sets ``apl_q`` in an ``AplicDirect`` file (and
clears ``del_q``), any other written value is stored as its bit 0 (so 0x40000000 written to a
guest file, or to a file of a hart without an IDC, reads back 0). ``sel = IregEithreshold`` reads
and writes the low ``IdW`` bits (higher written bits dropped, architecture "Interpretations").
Reads and writes answer one cycle later with ``{hart, old value}`` (zero-extended). The write
takes effect at the end of the request cycle.


Latency
-------

Design values at tensor-array and bring-up (by construction; of these only the claim notice to
the next top is measured by a make target: ``make test`` runs ``perf`` and ``perf_loaded``, which
report it as ``next_top`` and ``next_top_loaded``):

=============================================== ==========================================
path                                            cycles
=============================================== ==========================================
row event to cache register                     1
row event to ``top_id_o`` and line              2 (MSI event at F3, line at F5)
claim notice to ``top_busy_o`` high             1
claim notice to next top, row still nonempty    4 (claim's row event at notice + 2)
claim notice to next top, one rescan read       8
emptying event to ``rescan_valid_o``            2
rescan handshake to answer event                2 at an idle bank (read in the handshake
                                                cycle, the bank's S1 to S3)
answer event to ``top_busy_o`` low              2
eithreshold or eidelivery write to line         2
IDC line input to ``meip_o``/``seip_o``         1
line fall after the last deliverable identity   at most until ``top_busy_o`` falls (above)
interrupt-register request to response          1
=============================================== ==========================================

Throughput: a row event per bank per cycle, always accepted; one rescan read issued per cycle
over all banks, two cycles apart for one bank (its holding register counts as busy while the
issue register offers it a read); a busy bank holds up only the reads of its own rows;
one interrupt-register access per cycle; one claim notice per cycle.

``idle_o`` is registered. It is low in the cycle after any row event with ``nonempty`` clear (the
only kind that can start a search), while any file has a search, a request or a read outstanding,
and while the issue register is full. It is never high while a rescan is pending or in flight.


Assertions
----------

All under ``default disable iff (!rst_ni)``, at the end of each module, inside ``ifndef
SYNTHESIS``.

``esk_top_identity``
   ``a_evt_in_bank`` (a valid event names an existing row of its own bank), ``a_claim_in_range``,
   ``a_claim_not_busy`` (a claim notice only while the file is not busy), ``a_ireg_in_range``,
   ``a_rescan_stable`` (valid and payload held until ready), ``a_one_rescan_per_file`` and
   ``a_answer_has_read`` (an independent per-file checker from the port handshake to the answer
   event: no second read while one is outstanding, no answer without a read), ``a_idle_no_read``
   (idle only without an outstanding read or offered request), ``a_known_after_reset`` (every
   output known), ``a_rescan_req_known``, ``a_ireg_rsp_known`` (payloads known when valid).

``esk_top_identity_file``
   ``a_top_in_summary`` (a nonzero cache is in a summary row), ``a_exact_outside_search``,
   ``a_req_in_search``, ``a_req_not_outstanding``, ``a_issue_needs_req``,
   ``a_answer_needs_read``, ``a_one_answer`` (busy and rescan consistency of the file),
   ``a_claim_raises_busy``, ``a_busy_while_claim``, ``a_busy_while_read``, ``a_not_busy_exact``,
   ``a_no_identity_zero``, ``a_known_after_reset``; ``a_del_exclusive`` and ``a_apl_implemented``
   (eidelivery 1 and 0x40000000 exclusive, the latter only where implemented). The line rule
   against a shadow of every row's ``nonempty`` and ``first`` built from the same events (so it
   knows the exact deliverable state): ``a_line_no_drop`` (the line does not fall while a
   deliverable identity exists), ``a_line_rise_real`` (it rises only when one exists) and
   ``a_line_exact_not_busy`` (in a cycle whose ``top_busy`` will be low, the line is exactly
   ``eidelivery = 1 and deliverable``).

``esk_top_identity_rescan``
   ``a_rescan_stable``, ``a_issue_onehot0``, ``a_issue_to_requester``, ``a_issue_is_load``,
   ``a_load_bank_free`` (a loaded read's bank was free), ``a_issue_bank`` (the registered bank is
   the request's), ``a_req_ok_requested`` (the qualified requests are requests),
   ``a_known_after_reset``, ``a_request_known``; the two ``esk_rr_arb`` levels carry their own
   one-hot and starvation assertions.


Interpretations
---------------

#. ``top_busy`` covers every search, not only one started by a claim, and a rescan read issued
   for a request that became unnecessary; the CSR engine waits in both cases.
#. A search that ends with no summary bit set gives top 0 without a read; one whose read row
   emptied before the read reads the next lowest summary row.
#. ``idle_o`` is conservative by one cycle after a row event with ``nonempty`` clear.
#. A claimed identity counts as deliverable until the claim's Clear has produced its row event
   (the bank's view); the line may therefore stay high from the claim answer to that event, or
   to the end of the search it starts, and falls then if nothing else is deliverable.
#. eidelivery: exactly 0x40000000 selects the IDC line in the M and S files of harts
   0..NumIdcHarts-1; every other written value is stored as its bit 0.
