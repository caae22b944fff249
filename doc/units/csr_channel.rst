Hart CSR channel
================

``rtl/csr_channel/``, top module ``esk_csr_channel``, file list ``rtl/csr_channel/csr_channel.f``
(paths from the repository root; the list needs the shared package ``rtl/pkg/pkg.f`` and the
common cells ``esk_sync``, ``esk_rst_sync``, ``esk_first_set``, ``esk_rr_arb`` and
``esk_cdc_req_rsp`` with its two halves).

The hart CSR channel carries each hart's CSR accesses (the indirect registers behind miselect,
siselect and vsiselect, the topei registers, hgeip and hgeie) from the hart's cluster clock into
the fabric clock and performs them against the interrupt file bank and the top-identity engine.
It also synchronizes each hart's interrupt lines into the hart clock. The architecture
specification, sections "Clocks and resets", "Interfaces", "Hart CSR channel and claims" and
"Latency budgets", defines its boundary; the register specification, section "Hart CSR port",
defines every access and its answer. This page is the unit's microarchitecture.

.. contents::
   :local:

Overview
--------

::

   hart clock of cluster c               fabric clock
                            +-----------------+   +---------------------+
   hart_req_i[h] ---------->| esk_cdc_req_rsp |-->| esk_csr_engine  (h) |--> row op, claim flag --+
   hart_rsp_o[h] <----------| one per hart    |<--| esk_csr_decode      |--> ireg op  -----------+|
                            +-----------------+   | hgeie, sgeip        |                        ||
                                                  +---------------------+                        ||
   hart_meip/seip/geip/  <-- esk_sync (hart clock) <-- meip_i, seip_i, geip_i, sgeip             vv
   sgeip_o[h]                                                              +--------------------+
                                                                           | esk_csr_arb_port x2|
   claim_valid_o, claim_hart_o, claim_file_o <---- first cycle of a claim's| bank port, ireg    |
                                                   Clear on bank_req_o     +--------------------+
                                                         bank_req_o / ireg_req_o (registered)
   bank_rsp_i, ireg_rsp_i --> response registers --> routed by the hart field to the engine

====================== ===========================================================================
module                 function
====================== ===========================================================================
``esk_csr_channel``    top: per-cluster reset synchronizers and hart-port enable; per hart the
                       crossing, the engine, the line synchronizers, the hart-idle flop and its
                       synchronizer; the two shared ports, the claim notice, the response
                       registers, ``cluster_idle_o``; interface assertions
``esk_csr_engine``     one hart's fabric-side engine: request register, decode register, state
                       machine, claim, row and interrupt-register operations, hgeie, sgeip,
                       response data
``esk_csr_decode``     combinational decode of one access: class, file, row operation with its
                       bank function, data and mask; the engine registers its result
``esk_csr_arb_port``   round-robin arbitration of the engines onto one registered valid/ready
                       port with a "new request" flag (used for the bank row port and, with ready
                       tied high, the interrupt-register port)
====================== ===========================================================================

Parameters
----------

==================== ====================== ============================= =========================
name                 type                   default                       set by the top level to
==================== ====================== ============================= =========================
``Cfg``              ``esk_pkg::esk_cfg_t`` ``EskCfgTensorArray``         the configuration
``csr_req_t``        type                   ``esk_pkg::csr_req_t``        ``esk_pkg::csr_req_t``
``csr_rsp_t``        type                   ``esk_pkg::csr_rsp_t``        ``esk_pkg::csr_rsp_t``
``bank_csr_req_t``   type                   ``logic``                     ``esk_bank_csr_req_t``
``bank_csr_rsp_t``   type                   ``logic``                     ``esk_bank_csr_rsp_t``
``ireg_req_t``       type                   ``logic``                     ``esk_ireg_req_t``
``ireg_rsp_t``       type                   ``logic``                     ``esk_ireg_rsp_t``
==================== ====================== ============================= =========================

The four inter-unit types are those of ``ESK_TYPEDEF_ALL(Cfg)``; an elaboration check compares
their widths with the configuration. Derived (not to be overridden): ``NumHarts``,
``NumClusters``, ``NumGuests``, ``FilesPerHart`` (NumGuests + 2), ``HartW``, ``FileW``, ``IdW``.
The elaboration checks also run ``esk_pkg::cfg_error``.

Ports
-----

Arrays of structs and the per-hart top-identity inputs are unpacked ``[NumHarts]`` (the top level
splits the top-identity engine's packed outputs per hart); one-bit-per-hart signals are packed
vectors.

=========================== ===== ===================================== ===========================
port                        dir   type                                  meaning
=========================== ===== ===================================== ===========================
``clk_i``, ``rst_ni``       in    ``logic``                             fabric clock, fabric reset
                                                                        (released in clk_i)
``rst_fabric_ni``           in    ``logic``                             fabric reset input before
                                                                        its synchronizer
``clk_hart_i``              in    ``logic [NumClusters-1:0]``           hart clock per cluster
``rst_hart_ni``             in    ``logic [NumClusters-1:0]``           cluster reset,
                                                                        asynchronous
``hart_req_i``              in    ``csr_req_t [NumHarts]`` (unpacked)   access, hart clock
``hart_req_valid_i``        in    ``logic [NumHarts-1:0]``              valid/ready, one access
``hart_req_ready_o``        out   ``logic [NumHarts-1:0]``              outstanding per hart
``hart_rsp_o``              out   ``csr_rsp_t [NumHarts]`` (unpacked)   answer, hart clock
``hart_rsp_valid_o``        out   ``logic [NumHarts-1:0]``              valid/ready
``hart_rsp_ready_i``        in    ``logic [NumHarts-1:0]``
``hart_meip_o``,            out   ``logic [NumHarts-1:0]``              machine and supervisor
``hart_seip_o``                                                         lines, hart clock
``hart_geip_o``             out   ``logic [NumGuests-1:0] [NumHarts]``  hgeip bits 1..NumGuests
                                  (unpacked)                            (bit g-1: guest g)
``hart_sgeip_o``            out   ``logic [NumHarts-1:0]``              ``|(hgeip & hgeie)``
``bank_req_o``              out   ``bank_csr_req_t``                    CSR row operation,
``bank_valid_o``            out   ``logic``                             valid/ready, registered
``bank_ready_i``            in    ``logic``
``bank_rsp_i``              in    ``bank_csr_rsp_t``                    row before the operation,
``bank_rsp_valid_i``        in    ``logic``                             valid only, routed by hart
``ireg_req_o``              out   ``ireg_req_t``                        eidelivery/eithreshold,
``ireg_valid_o``            out   ``logic``                             valid only, registered
``ireg_rsp_i``              in    ``ireg_rsp_t``                        old value, one cycle after
``ireg_rsp_valid_i``        in    ``logic``                             the request
``claim_valid_o``           out   ``logic``                             claim notice (registered),
``claim_hart_o``            out   ``logic [HartW-1:0]``                 first cycle of the claim's
``claim_file_o``            out   ``logic [FileW-1:0]``                 Clear on ``bank_req_o``
``top_id_i``                in    ``logic [FilesPerHart-1:0][IdW-1:0]`` threshold-filtered top
                                  ``[NumHarts]`` (unpacked)             (registered at source)
``top_busy_i``              in    ``logic [FilesPerHart-1:0]``          top_id not to be used
                                  ``[NumHarts]`` (unpacked)
``meip_i``, ``seip_i``      in    ``logic [NumHarts-1:0]``              lines, fabric, registered
``geip_i``                  in    ``logic [NumGuests-1:0]``             guest lines, bit g-1:
                                  ``[NumHarts]`` (unpacked)             guest g
``cluster_idle_o``          out   ``logic [NumClusters-1:0]``           no access of the cluster
                                                                        in flight (registered)
=========================== ===== ===================================== ===========================

Hart h belongs to cluster ``h / HartsPerCluster``; the RTL builds hart h as
``gen_cluster[c].gen_hart[j]`` with ``h = c * HartsPerCluster + j``, so no divide is needed.

Clocks, resets and the power-down rule
--------------------------------------

Per cluster c the asynchronous request ``rst_fabric_ni && rst_hart_ni[c]`` (the two reset inputs
before synchronization) goes to two ``esk_rst_sync``:
one in ``clk_hart_i[c]`` resets the hart halves of the cluster's crossings, the line
synchronizers and the hart-port enable; one in ``clk_i`` resets the fabric halves and the
synchronizers of the hart-idle levels. Both halves of a crossing are therefore asserted from one
source and released each in its own clock, which is the reset rule of ``esk_cdc_req_rsp`` (a
one-sided reset could present a request or a response that was never issued). The engines,
hgeie, the shared ports and ``cluster_idle_o`` are reset by ``rst_ni`` only: hgeie keeps its value
while a cluster is reset or powered down, as the architecture specification's interpretation of
hgeie requires for wake decisions.

The hart-port enable is a flop in the hart clock that is low in reset and in the first cycle
after it; ``hart_req_ready_o`` and the request into the crossing are gated with it, so a hart that
keeps running during a fabric reset never sees a handshake that the reset would lose.

Rule for the power controller when cluster c powers down:

#. Quiesce the cluster's harts first: the channel cannot stop a hart from issuing an access. A
   hart-port handshake shows in ``cluster_idle_o[c]`` within one hart cycle plus four fabric
   cycles (idle register, two or three synchronizer stages, output register).
#. Drain: wait for ``cluster_idle_o[c]`` high. It is high when, for every hart of the cluster,
   the hart half is idle (no access accepted whose answer the hart has not taken), the fabric half
   is idle, and the engine is idle (no bank or interrupt-register operation outstanding, no claim
   Clear outstanding, top_busy of the last written file low).
#. Reset both halves: assert ``rst_hart_ni[c]`` (asynchronous; no clock needed to assert). Then
   gate the hart clock and power the cluster down.
#. Power-up: run the hart clock, then release ``rst_hart_ni[c]``. The hart half leaves reset two
   hart edges later (the port is ready one edge after that), the fabric half two fabric edges
   later; either order is safe, since both sides start with equal toggles.

A reset without the drain loses only answers: an engine that had started an operation finishes
it (a claim's Clear, a row operation, an interrupt-register access, including its wait for
top_busy), sees that the fabric half no longer owes a response (``dst_rsp_ready_o`` low) and drops
the answer; an access still in its decode or execute cycle is abandoned without effect. The
file state stays consistent (no lost Clear, no stuck top_busy), but a claim answered and not yet
delivered is lost to the hart, which is why the power controller drains first. No test in the
project's test list exercises these resets yet.

The crossing and the claim latency
----------------------------------

One ``esk_cdc_req_rsp`` per hart, ``SyncStages`` 2, source in ``clk_hart_i[c]``, destination in
``clk_i``. Its timing constraints (datapath-only max delays on the held payloads and the toggles)
are those of the cell. The engine registers the request payload at the request handshake (the
payload is only read while the request is valid, and ``req_q`` is the only flop that loads it), so
no logic of the channel sits on the asynchronous data path.

Pipeline of one access in the fabric clock (A is the engine's accept cycle):

=========== =================================================================== ================
cycle       logic in the cycle                                                  registered at
                                                                                its end
=========== =================================================================== ================
A           request valid from the crossing, engine idle: handshake             ``req_q``
A + 1       decode of ``req_q`` (``esk_csr_decode``): isel and vgein compares,  decode register
            class priority, file; bank function, data and mask                  (class, file,
                                                                                row, mask),
                                                                                state
A + 2       execute: 1-of-FilesPerHart multiplexer of ``top_id_i`` and          crossing's
            ``top_busy_i`` by the registered file, nonzero test, answer         response
            multiplexer; errors, registers without identities, hgeip, hgeie     register and
            and topei answer; a claim answers and loads the claimed identity;   toggle,
            a row or interrupt-register access offers its request               ``claim_id_q``,
                                                                                hgeie
A + 3       the claim's Clear (or the row operation) offered to the bank port:  bank port
            ``esk_rr_arb`` over the harts, one-hot AND-OR multiplexer           output register
A + 4       ``bank_req_o`` valid; for a claim ``claim_valid_o`` in this cycle;  (bank)
            the bank takes the request when ``bank_ready_i`` is high
=========== =================================================================== ================

A row access goes from the decode register straight to the bank port (offered in A + 2, on
``bank_req_o`` from A + 3); an interrupt-register access likewise (``ireg_req_o`` in A + 3).

Claim response, subsystem idle (H hart cycles, F fabric cycles):

==================== ============================================================================
cycle                what happens
==================== ============================================================================
H0                   request valid at the hart port, handshake at the end of H0; request toggle
                     flips
2 to 3 F             request toggle synchronized; request valid at the engine in cycle A
A, A + 1, A + 2      accept, decode, execute (the answer is loaded into the crossing's response
                     register at the end of A + 2 and the response toggle flips)
2 to 3 H             response toggle synchronized; response valid at the hart port
==================== ============================================================================

Designed count at the reference clocks (fabric 2.0 ns, hart 2.22 ns): 6 or 7 hart cycles from
the request-valid cycle H0 to the first cycle with response valid; 8 when a synchronizer
resolves late; the target is 8. No make target measures the figure yet. With a hart clock
faster than the fabric clock the fabric part counts for more hart cycles.

Next top after a claim, counted from the execute cycle X = A + 2 (bank and top-identity engine
idle): the claim notice and the Clear on ``bank_req_o`` in X + 2, bank S1 in X + 3, the Clear's
row event in X + 5; the next top with ``top_busy`` low is there in X + 7 when the top's row is
still nonempty or nothing is left, and in X + 12 when it needs one rescan read. These counts were
seen in a simulation of the channel with the file bank and the top-identity engine at idle; the
top-identity engine page counts one cycle less for the rescan case. The target is 12 fabric
cycles, so the rescan case has no margin, and any wait of the Clear at the bank port or in the
bank adds to it. No make target measures the figure yet.

Other latencies: topei reads, hgeip, hgeie and errors answer in A + 2 as well. A row operation is
on ``bank_req_o`` from A + 3 and answers in the cycle after its bank response (the response is
registered): with the file bank's CSR response three cycles after acceptance, in A + 7 when the
bank takes the request at once. An eidelivery or eithreshold access is on ``ireg_req_o`` in A + 3,
its response arrives in A + 4 and is answered in A + 5 (Read, Write); a Set or Clear (read, then
write) answers in A + 9. The lines: ``meip_i``, ``seip_i`` and ``geip_i`` are registered at their
source and go straight into a two-flop ``esk_sync`` (2 to 3 H); sgeip has one more fabric register
(``|(geip & hgeie)``).

The per-hart engine
-------------------

================ =================================================================================
state            meaning and exit
================ =================================================================================
``StIdle``       request ready; on a request: load the request register, go to ``StDecode``
``StDecode``     decode the request register into the decode register. A row access goes to
                 ``StBankReq``, an eidelivery or eithreshold access to ``StIregReq``, every other
                 class to ``StExec``. If the crossing was reset since the handshake
                 (``rsp_ready_i`` low), the access is abandoned (``StIdle``).
``StExec``       answer from the decode register: errors, registers without identities, hgeip,
                 hgeie, topei reads and claims with top 0 answer and go to ``StIdle``; a claim with
                 top t not 0 answers, loads t and goes to ``StBankReq`` with the claim flag set. A
                 topei access waits here while top_busy of its file is high. Abandoned, as above,
                 when ``rsp_ready_i`` is low.
``StBankReq``    row operation or Clear offered to the bank port until taken, then ``StBankRsp``
``StBankRsp``    waiting for the bank response of this hart; a row access answers with it. Then
                 ``StBankDone`` after a claim or a write, else ``StIdle``
``StBankDone``   waiting for top_busy of the file to be low, then ``StIdle``
``StIregReq``    interrupt-register access offered to the ireg port until taken, then
                 ``StIregRsp``
``StIregRsp``    waiting for the ireg response; Read and Write answer with it (old value); the
                 first access of a Set or Clear stores the old value and goes back to
                 ``StIregReq`` for the write of ``old | wdata`` or ``old & ~wdata``, whose
                 response ends the access with the stored old value
================ =================================================================================

Registers: state, the class bits of the decode register, claim flag, the phase of a Set/Clear
interrupt-register access, hgeie and sgeip are control state with reset; the request register, the
operands of the decode register (file, interrupt register, row, eie, half, identity-0 flag, bank
function, mask), the claimed identity and the stored old value are datapath registers loaded by
their enables only. The bank data is the decode's wiring of ``req_q.wdata``. The response data is
a multiplexer by state into the crossing's response register; the bank and ireg requests are
formed from registers and registered again in the shared ports.

Only this hart's engine accesses this hart's files' eidelivery and eithreshold, so the read and
the write of a Set or Clear cannot be separated by another write.

Select decode
-------------

``esk_csr_decode`` assigns each access exactly one class (register specification, section
"Hart CSR port"). File: ``PrivM`` file 0, ``PrivS`` file 1, ``PrivVs`` file ``1 + vgein``; the
file is 0 where no file is named.

=============== ===================================== ======================================
csr             condition                             class
=============== ===================================== ======================================
Ireg, Topei     priv 3, or VS with vgein 0 or above   error
                NumGuests
Ireg            isel 0x070                            interrupt register, eidelivery
Ireg            isel 0x072                            interrupt register, eithreshold
Ireg            isel 0x080..0x0FF, HartXlen 64, odd   error
                k = isel[5:0]
Ireg            isel 0x080..0x0FF, row k/2 below      row operation (eip: 0x080..0x0BF, eie:
                rows_per_file                         0x0C0..0x0FF)
Ireg            isel 0x080..0x0FF, row k/2 at or      register without identities: reads 0,
                above rows_per_file                   ignores writes, no bank access
Ireg            any other isel (below 0x070, 0x071,   error
                0x073..0x07F, above 0x0FF)
Topei           priv valid                            topei (Read: read; any write: claim)
Hgeip           op Read                               hgeip
Hgeip           op Write, Set, Clear                  error
Hgeie           any                                   hgeie
=============== ===================================== ======================================

Row operation of register k (row ``k / 2``): the function follows the op (Read, Write, Set,
Clear map to the bank functions of the same names).

============== ====================================== =======================================
HartXlen       data                                   mask
============== ====================================== =======================================
64 (k even)    wdata                                  all ones
32, k even     ``{wdata[31:0], wdata[31:0]}``         low half
32, k odd      ``{wdata[31:0], wdata[31:0]}``         high half
============== ====================================== =======================================

In row 0 the mask bit of identity 0 is cleared and the answer's bit of identity 0 is forced to
zero, so that bit is read-only zero whatever the bank holds. The answer is the row (HartXlen 64)
or the addressed half (HartXlen 32) of the bank's old value, upper 32 bits zero at HartXlen 32.

Claim sequence and atomicity
----------------------------

A topei access with op Write, Set or Clear in ``StExec``:

#. It waits while ``top_busy_i`` of the file is high. With top_id 0 it answers 0 and changes
   nothing (no notice, no Clear).
#. With top_id t not 0 it answers ``{t, 5'b0, t}`` (identity in bits 26:16, priority in bits
   10:0) in that cycle, loads t and, from the next cycle, offers the Clear of eip bit t (row
   ``t / 64``, data and mask the one-hot bit ``t % 64``) to the bank port, marked as a claim.
#. In the first cycle the Clear is in the bank port's output register (``bank_req_o``), the
   channel raises ``claim_valid_o`` with ``claim_hart_o`` and ``claim_file_o`` taken from that
   request. The bank port carries one operation per cycle, so there is at most one notice per
   cycle and no separate claim arbiter is needed; the notice comes at least three cycles before
   the Clear's row event (the bank takes the request in that cycle at the earliest, S1 follows,
   the event two cycles later).
#. The top-identity engine raises top_busy of the file from the next cycle until the Clear's row
   event and any rescan it starts are done.
#. The engine waits for the Clear's bank response and then for top_busy low; only then is the
   hart's next access accepted from the crossing.

Atomicity, following the architecture specification's argument: the answer is computed from a
registered ``top_id`` that is not busy, and the Clear names that identity. No other access can
observe the file between the answer and the Clear: only this hart's engine accesses the file, and
it accepts no access until the Clear has answered and top_busy has dropped, so its next topei
access sees the next top. Nothing but this engine can clear the claimed bit or raise the file's
threshold, so the bit is still pending when the Clear is applied, and top_busy cannot rise
between the answer and the notice (a search starts only from a CSR operation of this hart), which
is the top-identity engine's input requirement. A message setting the same identity is serialized
with the Clear in the bank pipeline: applied before the Clear it merges with the pending bit and
the claim consumes both; applied after it makes the identity pending again, exactly once.

Stated limit: the claim is linearized at the Clear in the bank, but its answer leaves earlier
(from the execute cycle to the bank's S1: three cycles at an idle bank, longer while the bank port
or the bank's CSR slot is busy; the file bank's starvation guard bounds the wait). At an idle bank
a set of the claimed identity that is valid at set port 0 up to three cycles after the execute
cycle is applied before the Clear (the bank serves set traffic first); from four cycles on it is
applied after it. A message for the claimed identity applied to the bank in that window is
consumed by the claim, although the answer was already on its way to the hart. The hart cannot
see this through the CSR port (its next access waits for the Clear); only a message that is
caused by the hart's reaction to the answer and reaches the bank within that window could be
merged. The alternative, answering after the bank has taken the Clear, costs about three fabric
cycles more and would miss the claim-response target.

The same wait applies after a row write (op Write, Set or Clear on eip or eie): the bank's CSR
response comes in the cycle of the operation's row event or later, and the top-identity engine
shows a row event in top_busy two cycles after it; the registered response and ``StBankDone``
check top_busy exactly then, so a search started by an eip or eie clear finishes before the next
access.

hgeie and sgeip
---------------

hgeie is a flop in each engine, bits 1..HgeW with HgeW = min(NumGuests, HartXlen - 1), reset 0
by ``rst_ni``. Write stores ``wdata[HgeW:1]``, Set ORs it in, Clear clears those bits, Read leaves
it; bit 0 and bits above HgeW read zero. hgeip reads ``{geip_i[h][HgeW-1:0], 1'b0}`` in the
execute cycle. ``sgeip = |(geip & hgeie)`` is registered in the fabric clock and synchronized like
the other lines. priv and vgein are not used for hgeip and hgeie.

Error cases
-----------

Errors are decided by the decode alone (list above): no bank or interrupt-register access, no
claim notice, no change of hgeie; the answer in ``A + 2`` is ``error`` 1 and ``rdata`` 0.

Arbitration
-----------

* Bank row port: ``esk_csr_arb_port``, ``esk_rr_arb`` over the harts, one-hot AND-OR multiplexer
  into the output register; the register is loaded when empty or when its request leaves. One
  operation per cycle; a waiting engine is taken within NumHarts loads. Each entry carries the
  claim flag beside the ``bank_csr_req_t`` payload; ``out_new_o`` marks the first cycle of each
  entry, which gives the claim notice.
* Interrupt-register port: the same module with ready tied high (the port is valid only). Its
  response, one cycle after ``ireg_valid_o``, is registered and routed by its hart field.
* Bank responses are registered at the input and routed by their hart field; each engine has at
  most one operation outstanding, so the hart field identifies it.

Timing
------

Stages at the 2 ns fabric period (ASAP7 slow corner, about one adder or comparator tree level per
stage):

* Decode (A + 1): the 12-bit isel compares and the vgein range compare, the class priority, the
  3-bit file add; data and mask are one gate level. One comparator level.
* Execute (A + 2): a 1-of-FilesPerHart multiplexer (three levels at six files) of the registered
  ``top_id_i`` and ``top_busy_i``, the nonzero test of IdW bits, the answer multiplexer and the
  crossing's response-register enable and toggle. Nothing here depends on other harts: the claim
  notice is no longer arbitrated in this cycle.
* Bank and ireg ports: one ``esk_rr_arb`` (two ``esk_first_set`` trees over NumHarts) and one
  AND-OR multiplexer per stage; the claimed bit's 6-to-64 decode runs beside the arbiter.
* Claim notice: registered at the bank port output; the top-identity engine's decode of
  ``claim_hart_o`` and ``claim_file_o`` starts from flops.

These are structural counts; no layout or timing report of this unit is part of the project's
results yet (make synth).

Assertions
----------

``esk_csr_channel`` (fabric clock, ``disable iff (!rst_ni)``): bank request held until ready
(valid and payload); bank response hart below NumHarts; ireg response only one cycle after a
request and for its hart; one-hot bank and ireg takes; a claim notice only with a Clear of one eip
bit on ``bank_req_o``, only while top_busy of the file is low and top_id is not 0; known outputs
after reset. Per hart, in its cluster clock (disabled while the hart half is in reset): request
held and stable until ready, response held and stable until ready, one access outstanding (no
ready and no second request while one is outstanding, no response without one), known outputs
after reset.

``esk_csr_engine``: bank and ireg requests held until taken; one bank and one ireg operation
outstanding, no response without one, no request accepted while one is owed; takes only with
requests; the decode names exactly one class and an existing file; a claim only while top_busy is
low and top_id is not 0; the claim's Clear is one eip bit and names the identity answered; no
operation can change the bit of identity 0; the answer only while the crossing expects it; an
error answers zero data; at HartXlen 32 the upper 32 answer bits are zero; known outputs after
reset.

``esk_csr_arb_port``: output valid and payload held until ready; ``out_new_o`` only with valid
and never in a cycle after a stalled one; taken signals one-hot and only for requesters; each
requester holds its request until taken; known outputs after reset.

``esk_csr_decode`` (deferred immediate assertions, the module has no clock): exactly one class per
access; the file index names an existing file; a row operation names an existing row; the mask
never covers identity 0.

The payload stability checks use explicit previous-value registers instead of ``$stable``, which
Verilator 5.052 evaluates wrongly in generate loops after the first iteration.

Verification
------------

The channel has a testbench of its own, ``dv/unit/csr_channel`` (the ``tb_esk_csr_channel_*``
lines of the test list): every select at XLEN 32 and 64 against a register model, errors, claims
and the line synchronizers at five unrelated hart/fabric clock ratios. It prints the claim
response at the reference clocks (``PERF claim_response``, ``make test``); the other figures on
this page are design counts.
