Hart CSR channel
================

``rtl/csr_channel/``, top module ``esk_csr_channel``, file list ``rtl/csr_channel/csr_channel.f``
(paths from the repository root; the list needs the shared package ``rtl/pkg/pkg.f`` and the
common cells ``esk_sync``, ``esk_rst_sync``, ``esk_rst_req_sync``, ``esk_first_set``,
``esk_rr_arb`` and ``esk_cdc_req_rsp`` with its two halves).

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
``esk_csr_channel``    top: per-cluster reset synchronizers of both crossing halves, hart-port
                       enable, crossing-up flag and quiesce sequence; per hart the crossing,
                       the engine, the line synchronizers, the hart-idle flop, the
                       request-active flop, the answer-taken toggles and sgeip;
                       one CSR row port per bank, the claim port, the interrupt-register port,
                       the response registers, ``cluster_idle_o``, the cluster clock requests;
                       interface assertions
``esk_csr_engine``     one hart's fabric-side engine: request register, decode register, state
                       machine, claim, row and interrupt-register operations, hgeie, sgeip,
                       response data
``esk_csr_decode``     combinational decode of one access: class, file, row operation with its
                       bank function and data; the engine registers its result
``esk_csr_arb_port``   round-robin arbitration of the engines onto one registered valid/ready
                       port with a "new request" flag (used for each bank's row port and, with
                       ready tied high, the interrupt-register port)
``esk_csr_claim_port`` round-robin over the engines' claims whose bank is ready, capture by the
                       claim's bank (one per cycle), the registered claim notice; the stated
                       wait bound as an assertion
``esk_csr_quiesce``    one cluster's quiesce sequence: hold, drain, crossing reset, rollbacks,
                       acknowledge, release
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
``claim_req_t``      type                   ``logic``                     ``esk_claim_req_t``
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
``clk_i``, ``rst_ni``       in    ``logic``                             free-running fabric clock,
                                                                        fabric reset (released in
                                                                        clk_i)
``clk_cluster_i``           in    ``logic [NumClusters-1:0]``           gated fabric clock of the
                                                                        cluster's engines
``cluster_clk_req_o``       out   ``logic [NumClusters-1:0]``           the cluster needs that
                                                                        clock (a flop of clk_i)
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
``bank_req_o``              out   ``bank_csr_req_t [NumBanks]``         CSR row operation per
``bank_valid_o``            out   ``logic [NumBanks-1:0]``              bank, valid/ready,
``bank_ready_i``            in    ``logic [NumBanks-1:0]``              registered
``claim_req_o``             out   ``claim_req_t``                       claim ``{hart, file, id}``,
``claim_req_valid_o``       out   ``logic``                             one per cycle, only to a
``claim_ready_i``           in    ``logic [NumBanks-1:0]``              ready bank
``claim_done_i``            in    ``logic [NumHarts-1:0]``              the hart's claim wrote its
                                                                        row
``bank_rsp_i``              in    ``bank_csr_rsp_t``                    row before the operation,
``bank_rsp_valid_i``        in    ``logic``                             valid only, routed by hart
``ireg_req_o``              out   ``ireg_req_t``                        eidelivery/eithreshold,
``ireg_valid_o``            out   ``logic``                             valid only, registered
``ireg_rsp_i``              in    ``ireg_rsp_t``                        old value, one cycle after
``ireg_rsp_valid_i``        in    ``logic``                             the request
``claim_valid_o``           out   ``logic``                             claim notice (registered),
``claim_hart_o``            out   ``logic [HartW-1:0]``                 the cycle after the claim's
``claim_file_o``            out   ``logic [FileW-1:0]``                 capture
``top_id_i``                in    ``logic [FilesPerHart-1:0][IdW-1:0]`` threshold-filtered top
                                  ``[NumHarts]`` (unpacked)             (registered at source)
``top_busy_i``              in    ``logic [FilesPerHart-1:0]``          top_id not to be used
                                  ``[NumHarts]`` (unpacked)
``meip_i``, ``seip_i``      in    ``logic [NumHarts-1:0]``              lines, fabric, registered
``geip_i``                  in    ``logic [NumGuests-1:0]``             guest lines, bit g-1:
                                  ``[NumHarts]`` (unpacked)             guest g
``fab_sgeip_o``             out   ``logic [NumHarts-1:0]``              ``|(hgeip & hgeie)``, fabric
                                                                        clock, registered
``cluster_idle_o``          out   ``logic [NumClusters-1:0]``           no access of the cluster
                                                                        in flight, no answer
                                                                        owed, quiesce handshake
                                                                        at rest (a flop of clk_i)
``cluster_quiesce_req_i``   in    ``logic [NumClusters-1:0]``           cluster quiesce, four-phase
``cluster_quiesce_ack_o``   out   ``logic [NumClusters-1:0]``           (ack registered)
``hart_req_active_o``       out   ``logic [NumHarts-1:0]``              request valid with the
                                                                        port open (a flop in the
                                                                        hart clock of h's
                                                                        cluster)
=========================== ===== ===================================== ===========================

Hart h belongs to cluster ``h / HartsPerCluster``; the RTL builds hart h as
``gen_cluster[c].gen_hart[j]`` with ``h = c * HartsPerCluster + j``, so no divide is needed.

Clocks, resets, quiesce and rollback
------------------------------------

Reset domains. Per cluster c the asynchronous request ``rst_fabric_ni && rst_hart_ni[c]`` (the
two reset inputs before synchronization) and the quiesce sequence's reset flop reset the two
halves of the cluster's crossings, in an order that keeps every signal that the engines read
synchronous to ``clk_i``:

* Fabric halves (``rst_xing_n``): the request goes to an ``esk_rst_req_sync`` in ``clk_i``
  (common cells page), which catches it (asserted at once, a level of at least three edges for a
  pulse of any length) and passes it through a two-flop synchronizer, so the fabric halves'
  reset asserts two or three fabric edges after the request falls and releases on a fabric edge;
  the quiesce's reset flop passes an ``esk_rst_sync`` in ``clk_i`` (it is a fabric flop, so that
  reset also changes only at fabric edges). ``rst_xing_n`` is the AND of the two outputs. The
  fabric reset ``rst_ni`` asserts it at once, as it does every fabric flop. It resets the fabric
  halves, the synchronizers of the hart-idle levels, of the taken toggles and of the port enable,
  the sent toggles and the crossing-up flag. Everything the engines and ``cluster_idle_o`` read
  from the crossings (request valid, response ready, idle, the taken confirmation, the crossing-up
  flag) therefore changes only at fabric clock edges; ``xing_down`` is the inverse of the
  crossing-up flag and needs no synchronizer.
* Hart halves (``rst_hart_n``): the AND of two ``esk_rst_sync`` outputs in ``clk_hart_i[c]``, one
  fed by the request itself and one by the caught request ANDed with ``rst_xing_n``. The hart
  halves are therefore reset at once with the request and stay in reset until the fabric halves
  have been reset and released, also for a request pulse shorter than a fabric period (the caught
  level rises only while ``rst_xing_n`` is low, so the AND has no gap). A hart half never leaves
  reset while its fabric half still holds a response toggle from before the reset, which it would
  take for a new answer. The quiesce reset reaches the hart halves through ``rst_xing_n`` at the
  fabric edge at which it asserts the fabric halves. ``rst_hart_n`` resets the hart halves, the
  hart-port enable, the hart-idle flops and the answer-taken toggles.
* The cluster's own reset in the hart clock (``rst_hart_own_n``, an ``esk_rst_sync`` of
  ``rst_hart_ni[c]`` alone) resets the line synchronizers, the stop's synchronizer and the
  request-active flops: neither the fabric reset nor the quiesce resets them, so the lines keep
  their synchronized values at the core and a fabric reset clears them at their fabric source.

Skew and why it is harmless. The fabric halves are reset two or three fabric cycles after the
hart halves. What the hart half's reset changes reaches the fabric through two-flop synchronizers
from the same instant, so it is seen at most one cycle before the fabric halves' reset: a request
toggle that the reset clears looks like a request at most one cycle before the reset, so an
engine can take it at the edge at which the reset asserts, and then abandons it in its decode
cycle (``rsp_ready_i`` is low); a taken toggle that the reset clears can match the sent toggle in
at most one cycle with the crossing up, and the confirmation needs two. This is the crossing's
reset rule with the assertion skew bounded by the synchronizers, not by the reset tree.

The engines, hgeie, the owed-claim and rollback state, the shared ports, the clock requests and
``cluster_idle_o`` are reset by ``rst_ni`` only: hgeie keeps its value while a cluster is reset
or powered down, as the architecture specification's interpretation of hgeie requires for wake
decisions. The reset-domain check of the whole block is in the integration guide, section
"Reset-domain crossings".

The hart-port enable (``port_en_q``, one flop per cluster in the hart clock) closes the ports
while the cluster's stop level (below) is seen through a two-flop ``esk_sync`` in the hart clock
(reset value "stopped"), and is low in reset. It falls only at a hart edge at which no answer is
offered at a port of the cluster without being taken (``rsp_held``): a valid answer is held
until taken, as the port's handshake rule states, and the ports close between answers. It opens
at the first hart edge after the hart halves leave reset with the stop low. ``hart_req_ready_o``,
the request into the crossing and ``hart_rsp_valid_o`` are gated with it, and so is the response
ready into the crossing, so a hart that keeps running during a fabric reset or a quiesce never
sees a handshake that the reset would lose, and takes no answer while the port is closed.

Request active (``hart_req_active_o[h]``, for the power controller's QACTIVE and deny cause): a
flop in the hart clock, reset by the cluster's own reset, loaded with hart h's request valid while
the port is open or waits to open after a reset (stop low): a core that issues an access while
its port waits for the fabric halves' reset, with the fabric clock stopped, raises QACTIVE so
that the fabric clock is restarted. It is low while the quiesce's stop is seen with the port
closed (quiesce, sleep) and while the cluster's reset is asserted, so a port held closed with an
unisolated valid neither keeps QACTIVE high nor denies a request. One hart cycle after the valid.

Clocks: the engines of cluster c run on ``clk_cluster_i[c]``, except their accept stage: the
request register and the decode flag of each engine are on the free-running ``clk_i``, so a
request is taken at the same edge whether the cluster's clock is gated or not, and the accept
raises the cluster's clock request for the decode cycle that follows. The fabric half of each
crossing holds the request-toggle synchronizer and stays on ``clk_i`` as well (the common cell
has one clock per half). Everything shared (the ports, the claim port, the quiesce sequences, the
taken toggles, sgeip) runs on ``clk_i`` too. The engines and the logic on ``clk_i`` share one
clock root, so their signals need no crossing. ``cluster_clk_req_o[c]`` is a flop of ``clk_i``,
reset by ``rst_ni`` only, loaded with: an engine of the cluster takes an access, is not idle, or
owes a claim's answer, or the quiesce request or acknowledge is high. So the gate's enable comes
from a flop of its own domain, and it is high in every cycle in which a gated flop of an engine
can change (the decode after an accept; every cycle of an access, a rollback or an owed answer)
and one cycle after. A cluster whose hart never takes a claim's answer keeps its clock request
until the answer is taken or rolled back.

Owed answers and rollback (per hart). A claim's answer enters the crossing in the capture cycle;
the engine marks it owed. The hart half flips a toggle at each response handshake at the hart
port; the fabric synchronizes it (``esk_sync``) and compares it with a toggle flipped at each
response the engine sends; equal in two consecutive cycles with the crossing up means the hart
has taken every answer, and clears owed (so does the hart's next access). Both toggles, the
synchronizer and the crossing-up flag are cleared by the crossing reset at once, and the
two-cycle confirmation needs the flag in its second cycle, so the cycle in which a reset clears
the toggles cannot confirm an answer that was not taken. The crossing reset also reaches the
engines as the inverse of the flag (``xing_down``), which changes only at fabric edges; owed and
``xing_down`` make the rollback due (one flop decides it, from inputs of the fabric domain). A claim captured
while the crossing was already reset (its answer could not be sent) makes the rollback due at
once. The rollback, a Set of the claimed eip bit on the bank's CSR row port, goes before the
engine takes any new access; it produces a row event like any CSR row operation and no answer.
For a reset without the quiesce, an answer taken within the confirmation delay (the synchronizer
plus two cycles) before the crossing reset is rolled back as well; the identity is then pending
again though the hart took it. Stated limit of an asynchronous hart or fabric reset only: the
hart is being reset at that moment and cannot have serviced the identity, so the second delivery
is the only one its software sees. The quiesce closes this window (below).

Cluster quiesce (``esk_csr_quiesce``), state by state:

=============  ===================================================================================
state          behaviour
=============  ===================================================================================
QsRun          accesses flow. ``cluster_quiesce_req_i[c]``: QsDrain
QsDrain        the engines take no new access (requests waiting in the crossings stay there); every
               engine of the cluster idle (no access, no rollback): QsStop
QsStop         the stop level (a fabric flop) is high: the hart half closes its ports at the first
               hart edge that sees it through its synchronizer with no answer offered and not
               taken (no answer can be taken from that edge on). The port enable, synchronized
               back into ``clk_i`` (``port_up``), is the acknowledge: ``port_up`` low, or
               ``StopTimeout`` cycles in QsStop: QsSettle
QsSettle       ``SettleCycles`` cycles: the taken toggle's synchronizer may show the last take one
               cycle after the acknowledge, the confirmation takes two cycles and the engine's
               owed flag one more, so the owed state is final when this state ends: QsReset
QsReset        the crossing reset is asserted from its flop; when the reset is seen (``xing_down``)
               and every engine is idle again with nothing owed (owed claims rolled back): QsAck
QsAck          ``cluster_quiesce_ack_o[c]`` high (a flop of its own, loaded with the state: no
               decode of the state bits reaches the power controller's always-on synchronizer);
               the request falls: QsRelease
QsRelease      the reset and the stop are released in one edge; the acknowledge stays high until
               the fabric halves (crossing-up flag) and the hart halves (``port_up``, which needs
               the hart clock) have left reset: QsRun
=============  ===================================================================================

Constants (parameters of ``esk_csr_quiesce``, set by ``esk_csr_channel`` from its
``QuiesceStopTimeout`` and ``QuiesceSettleCycles``; part of this specification): ``StopTimeout``
128 fabric cycles, ``SettleCycles`` 4.

No duplicate on the quiesce path: the take toggle changes last at the hart edge where the port
closes, so when QsSettle ends, owed is low exactly when the hart has taken the answer, and the
rollback re-pends exactly the claims whose answer the hart never took. A request still waiting in
a crossing is discarded by the reset without effect. An answer on a port is never withdrawn by
the close: the ports close only at an edge with every offered answer taken or none offered, and
an answer that reaches the hart half after the close is not offered and, for a claim, is rolled
back. The cluster is being powered down, and the integration rule asks the harts to have stopped
issuing accesses first, so an access left without an answer waits for no one.

Bound and the stopped hart clock: with the hart clock running and every offered answer taken,
the acknowledge comes within 4 hart cycles and 3 fabric cycles of QsStop, plus the cycles the
core takes to take an answer on its port (``StopTimeout`` covers a hart clock down to about 1/30
of the fabric clock). The wait for the ports has one exit besides their closing: a stopped hart
clock cannot close them, and the sequence goes on after ``StopTimeout`` cycles; that is still
exact as long as the hart clock stays stopped until the crossing reset is asserted (no answer can
be taken without a hart edge, and the reset closes the hart half asynchronously). The same
time-out ends the wait for a core that does not take an offered answer within ``StopTimeout``
fabric cycles: the crossing reset then withdraws that answer, as any reset of the crossing does
(the port rule of the integration guide, section "Reset-domain crossings"). A hart clock that
restarts, or a core that takes an answer, in the ``SettleCycles`` window after the time-out may
take an answer that is then rolled back (the duplicate of the asynchronous-reset limit). The
drain itself is bounded by the engines' longest access (a claim's bank operation or an
interrupt-register Set/Clear, including its wait for top_busy). The release needs the hart clock.

A reset without the quiesce (``rst_hart_ni[c]`` at any moment; the fabric halves need the
fabric clock to enter their reset, and the hart halves stay in reset until then): an engine that
had started an operation finishes it (a claim's bank operation, a row operation, an interrupt-register access,
including its wait for top_busy), sees that the fabric half no longer owes a response
(``rsp_ready_i`` low) and drops the answer; an access still in its decode or execute cycle, and a
row or interrupt-register operation not yet taken by its port (the engine withdraws it, since the
crossing's held payload, which it reads, may change from then on), is abandoned without effect;
an owed claim is rolled back. No claim is lost and no access is
half-applied. The rule for the power controller is in the architecture specification, "Power and
quiesce interfaces"; the directed tests of these resets belong to the power controller's tests
and are not in the test list yet.

The crossing and the claim latency
----------------------------------

One ``esk_cdc_req_rsp`` per hart, ``SyncStages`` 2, source in ``clk_hart_i[c]``, destination in
``clk_i``. Its timing constraints (datapath-only max delays on the held payloads and the toggles)
are those of the cell. The engine keeps no copy of the request: the source half holds the payload
from its request toggle until the hart takes the answer and issues its next access, so the
payload is stable from the engine's accept until the engine sends the answer, or until a crossing
reset, which lowers ``rsp_ready_i`` at the same fabric edge (the hart half stays in reset until the
fabric half has been reset and released, so the payload cannot change before that edge). The
engine reads the payload in the decode cycle (decode register) and, for the operand of a row
write, an interrupt-register write or hgeie, until the operation is taken by its port or answered,
and withdraws a row or interrupt-register operation that no port has taken when ``rsp_ready_i``
falls. The decode and the operand multiplexers therefore sit on the asynchronous data path, timed
by the cell's data-path-only maximum delay of one fabric period; the payload has been stable for
the request toggle's synchronizer latency before any of it is loaded.

Pipeline of one access in the fabric clock (A is the engine's accept cycle):

=========== =================================================================== ================
cycle       logic in the cycle                                                  registered at
                                                                                its end
=========== =================================================================== ================
A           request valid from the crossing, engine idle: handshake (on the     decode flag
            free-running clock; the cluster's clock request rises for A + 1)
A + 1       decode of the crossing's held payload (``esk_csr_decode``): isel    decode register
            and vgein compares, class priority, file; bank function; the data   (class, file,
            is wiring of wdata                                                  row, half, op),
                                                                                state
A + 2       execute: 1-of-FilesPerHart multiplexer of ``top_id_i`` and          crossing's
            ``top_busy_i`` by the registered file, nonzero test, answer         response
            multiplexer; errors, registers without identities, hgeip, hgeie     register and
            and topei reads answer; a claim loads the claimed identity          toggle,
                                                                                ``claim_id_q``,
                                                                                hgeie
A + 3       claim port: each claim's bank ready (8:1 multiplexer of registers)  bank's claim
            qualifies its request, ``esk_rr_arb`` over the harts, one-hot AND-OR register,
            multiplexer; captured by the bank; the answer (from ``claim_id_q``)  crossing's
            is loaded into the crossing in the same cycle                        response
                                                                                register
A + 4       claim notice (registered)
A + 5       the claim at bank S1 (armed); A + 7 its row event and claim done
=========== =================================================================== ================

A row access goes from the decode register to its bank's port (offered in A + 2, on
``bank_req_o[b]`` from A + 3); an interrupt-register access likewise (``ireg_req_o`` in A + 3).

Claim response, subsystem idle (H hart cycles, F fabric cycles):

==================== ============================================================================
cycle                what happens
==================== ============================================================================
H0                   request valid at the hart port, handshake at the end of H0; request toggle
                     flips
2 to 3 F             request toggle synchronized; request valid at the engine in cycle A
A, A + 1, A + 2      accept, decode, execute
A + 3                capture by the bank; the answer is loaded into the crossing's response
                     register at the end of A + 3 and the response toggle flips
2 to 3 H             response toggle synchronized; response valid at the hart port
==================== ============================================================================

Designed count at the reference clocks (fabric 2.0 ns, hart 2.22 ns): 7 hart cycles from the
request-valid cycle H0 to the first cycle with response valid, 8 when a synchronizer resolves
late; the target is 8. The capture costs one fabric cycle against an answer from the execute
cycle. With a hart clock faster than the fabric clock the fabric part counts for more hart
cycles. The figure measured by ``make test`` (``PERF claim_response``) is in the README.

Next top after a claim, counted from the answer X = A + 3 (bank and top-identity engine idle):
the notice in X + 1, the claim at S1 in X + 2, its row event in X + 4; the next top with
``top_busy`` low is there in X + 6 when the top's row is still nonempty or nothing is left, and in
X + 10 when it needs one rescan read (the top-identity engine page: notice to next top 5 or 9).
Each reserved write slot that the claim or the rescan read meets adds one cycle.

Other latencies: topei reads, hgeip, hgeie and errors answer in A + 2. A row operation is
on ``bank_req_o`` from A + 3 and answers in the cycle after its bank response (the response is
registered): with the file bank's CSR response three cycles after acceptance, in A + 7 when the
bank takes the request at once. An eidelivery or eithreshold access is on ``ireg_req_o`` in A + 3,
its response arrives in A + 4 and is answered in A + 5 (Read, Write); a Set or Clear (read, then
write) answers in A + 9. The lines: ``meip_i``, ``seip_i`` and ``geip_i`` are registered at their
source and go straight into a two-flop ``esk_sync`` (2 to 3 H); sgeip has one more fabric register
(``|(geip & hgeie)``).

Resets, quiesce and power outputs (F fabric, H hart cycles; none of them is on the claim path,
whose count above is that of an engine on a gated cluster clock too, the accept being on the
free-running clock):

* Cluster reset input to the fabric halves' reset: 2 to 3 F (the fabric clock must run); its
  release 6 F after the input rises (the catch's 4 edges and the synchronizer's 2, one fewer or
  more at a metastable edge). The hart halves are in reset from the input at once and leave it 2
  H after the fabric halves; the ports open 1 H later.
* Quiesce: the crossing reset flop asserts both halves in the cycle after it is set, and the
  engines and the quiesce see it (``xing_down``) in that cycle; at the release the fabric halves
  leave reset 2 F after the reset flop falls and the hart halves 2 H after that.
* The ports close at the first hart edge with the stop seen and no answer offered without being
  taken: an answer waiting at a port adds the cycles until the core takes it, bounded by
  ``StopTimeout``.
* ``cluster_clk_req_o``: high in the cycle after an accept (the decode cycle) and after every
  cycle with an engine busy, an answer owed or a quiesce step, so it stays high one cycle after
  the work. ``cluster_idle_o``: one cycle after its terms. ``hart_req_active_o``: one hart cycle
  after the request valid, and low one hart cycle after the port closes; the power controller's
  synchronizer adds its own stages.

The per-hart engine
-------------------

================ =================================================================================
state            meaning and exit
================ =================================================================================
``StIdle``       unless a rollback is due, an access is being decoded or the cluster is quiesced,
                 request ready; a request handshake sets the decode flag (on the free-running
                 clock). With the flag set (the cycle after the handshake, the decode cycle):
                 decode the crossing's held payload into the decode register; a row access goes
                 to ``StBankReq``, an eidelivery or eithreshold
                 access to ``StIregReq``, every other class to ``StExec``; if the crossing was
                 reset since the handshake (``rsp_ready_i`` low) the access is abandoned (stays
                 in ``StIdle``). Else a due rollback goes to ``StBankReq``.
``StExec``       answer from the decode register: errors, registers without identities, hgeip,
                 hgeie, topei reads and claims with top 0 answer and go to ``StIdle``; a claim with
                 top t not 0 loads t and goes to ``StClaimReq``. A topei access waits here while
                 top_busy of its file is high. Abandoned, as above, when ``rsp_ready_i`` is low.
``StClaimReq``   the claim offered to the claim port; in the cycle its bank captures it the
                 answer ``{t, 5'b0, t}`` is released and the answer marked owed; then
                 ``StClaimRsp``
``StClaimRsp``   waiting for the claim's done (its row written), then ``StBankDone``
``StBankReq``    row operation or a rollback's Set offered to its bank's port until taken, then
                 ``StBankRsp``; a row operation (not a rollback) is withdrawn and the access
                 abandoned (``StIdle``) if ``rsp_ready_i`` falls before it is taken
``StBankRsp``    waiting for the bank response of this hart; a row access answers with it (a
                 rollback does not). Then ``StBankDone`` after a rollback or a write, else
                 ``StIdle``
``StBankDone``   waiting for top_busy of the file to be low, then ``StIdle``
``StIregReq``    interrupt-register access offered to the ireg port until taken, then
                 ``StIregRsp``; withdrawn and abandoned (``StIdle``) if ``rsp_ready_i`` falls
                 before it is taken (a first read of a Set or Clear has no effect)
``StIregRsp``    waiting for the ireg response; Read and Write answer with it (old value); the
                 first access of a Set or Clear stores the old value and goes back to
                 ``StIregReq`` for the write of ``old | wdata`` or ``old & ~wdata``, whose
                 response ends the access with the stored old value
================ =================================================================================

Registers: state, the decode flag, the class bits of the decode register, the rollback flag, the
owed and rollback-due flags, the phase of a Set/Clear interrupt-register access and hgeie are
control state with reset; the decode flag is on the free-running clock, everything else on the gated
cluster clock; the operands of the decode register (file, interrupt register, row, eie, half,
identity-0 flag, bank function, op), the claimed identity and the stored old value are datapath
registers loaded by their enables only. The bank data is the decode's wiring of the held payload's
wdata; the half enables follow from the registered half (both at HartXlen 64). The stored old value
of a Set or Clear of eidelivery or eithreshold keeps only the bits that those registers can read as
nonzero (bit 30, the 0x40000000 of eidelivery, and bits IdW-1:0; register specification, section
"Hart CSR port"), IdW + 1 flops instead of 32, and the write value and the answer are formed from
them (``a_ireg_old_bits`` checks every old value read). The response data is a multiplexer by state
into the crossing's response register; the bank and ireg requests are formed from registers and
registered again in the shared ports.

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

The request (``esk_bank_csr_req_t``) carries the register's XLEN bits and one enable per 32-bit
half of the row (``half_en``); the file bank repeats a 32-bit operand over both halves and forms
the row mask from the two enables (the file bank's two consumer lines), so neither a 64-bit mask
nor, at HartXlen 32, a 64-bit operand is carried or registered per hart and per bank port.

============== ====================================== =======================================
HartXlen       data (XLEN bits)                       ``half_en``
============== ====================================== =======================================
64 (k even)    ``wdata[63:0]``                        ``2'b11`` (the whole row)
32, k even     ``wdata[31:0]``                        ``2'b01`` (low half)
32, k odd      ``wdata[31:0]``                        ``2'b10`` (high half)
============== ====================================== =======================================

In row 0 the operand bit of identity 0 is cleared (with it at zero, Write, Set and Clear leave that
bit at zero; the file bank also never sets it) and the answer's bit of identity 0 is forced to zero,
so that bit is read-only zero whatever the bank holds. A rollback's Set carries the claimed bit
within its half: at HartXlen 32 ``1 << id[4:0]`` with the half of ``id[5]``. The answer is the row
(HartXlen 64) or the addressed half (HartXlen 32) of the bank's old value, upper 32 bits zero at
HartXlen 32.

Claim sequence and atomicity
----------------------------

A topei access with op Write, Set or Clear in ``StExec``:

#. It waits while ``top_busy_i`` of the file is high. With top_id 0 it answers 0 and changes
   nothing (no claim, no notice).
#. With top_id t not 0 it loads t and, from the next cycle, offers the read-and-clear of t to the
   claim port (``StClaimReq``). While the claim waits there, ``claim_id_q`` is reloaded from the
   file's top_id every cycle (the top stays settled and nonzero: only sets reach the file
   meanwhile), so the identity claimed is the top of the cycle before the capture, and an
   identity of higher priority that arrived during the wait is the one claimed; the claim's bank
   follows it. No cycle is added.
#. The claim port grants one hart per cycle (round robin) among the harts whose claim's bank is
   ready, and sends its claim; the bank captures it in that cycle, and the engine releases the answer
   ``{t, 5'b0, t}`` (identity in bits 26:16, priority in bits 10:0) into the crossing in the same
   cycle (``a_claim_answer_at_capture``).
#. In the next cycle the channel raises ``claim_valid_o`` with the claim's hart and file (one per
   cycle). The bank arms the claim one cycle after the capture, so the notice comes at least three
   cycles before the claim's row event; the top-identity engine raises top_busy of the file from
   the cycle after the notice until that event and any rescan it starts are done.
#. The engine waits for the claim's done and then for top_busy low; only then is the hart's next
   access accepted from the crossing.

Atomicity: the claim is one bank operation. Its place among the sets of its row is fixed at the
capture, since the bank issues no set between the capture and the claim, and the answer leaves
only then. The identity t is still pending and enabled when the bank applies the claim: only this
hart's engine clears eip or eie bits or changes the threshold, and it does nothing else meanwhile
(checked by ``a_claim_bit_pending`` in the bank). A set of t applied before the capture merges
with the pending bit and the claim consumes both; a set of t that reaches the bank after the
capture, which includes every set whose aperture write is accepted after the hart received the
answer, leaves t pending. The port-level contract is in the architecture specification, section
"Hart CSR channel and claims".

The same wait for top_busy applies after a row write (op Write, Set or Clear on eip or eie): the
bank's CSR response comes in the cycle of the operation's row event or later, and the
top-identity engine shows a row event in top_busy two cycles after it; the registered response and
``StBankDone`` check top_busy exactly then, so a search started by an eip or eie clear finishes
before the next access.

Isolation bound: a request competes only in cycles in which its bank is ready, so no cycle is
spent on a hart whose bank is busy: every cycle with a competing request captures a claim
(``a_capture_when_ready``), and claims to different banks pass each other. A claim waits for
at most NumHarts - 1 captures of other harts' claims and, per capture, at most 10 cycles for
its bank to be ready (the held claim issues within four cycles; a starvation guard owed in the
bank lasts at most that claim, eviction slots and the guarded slot): at most
``(NumHarts - 1) * 11 + 10`` cycles, 351 at tensor-array and 21 at bring-up
(``a_claim_wait_bounded`` of ``esk_csr_claim_port``, the same bound as before the
qualification, kept as the checked limit). With 32 harts claiming at once over banks that are
ready, the claims leave one per cycle. Row
operations of other harts never delay a claim, and a busy bank holds only the row operations
addressed to it.

Every hart claiming in the same cycle: the claims leave the claim port one per fabric cycle (one
port for all banks), while each bank takes one claim per two cycles (its claim holding register is
free again the cycle after the claim issues), so with eight banks the port is the bottleneck: the
32 claims of tensor-array take 32 fabric cycles, and the last hart's answer comes about 29 hart
cycles (at 2.0 / 2.22 ns) after the first one's 7: the 34 to 35 hart cycles that the perf scenario
``perf_claim_all`` measures, against the requirements' 8. One claim port per bank would leave the
bank's rate: a broadcast identity's rows of the 32 machine files fall 4 to a bank, 8 fabric cycles,
about 7 hart cycles on top of one claim response, still past 8. Meeting 8 hart cycles with 32
simultaneous claims needs a bank that captures several claims in one cycle (a claim queue per
bank that keeps each claim's place among the sets of its row) and one claim port per bank: a
change of the file bank's claim interface, not made here.

hgeie and sgeip
---------------

hgeie is a flop in each engine, bits 1..HgeW with HgeW = min(NumGuests, HartXlen - 1), reset 0 by
``rst_ni`` only. Write stores ``wdata[HgeW:1]``, Set ORs it in, Clear clears those bits, Read leaves
it; bit 0 and bits above HgeW read zero. hgeip reads ``{geip_i[h][HgeW-1:0], 1'b0}`` in the execute
cycle. ``sgeip = |(geip & hgeie)`` is registered in the channel on the free-running ``clk_i`` (so
the wake rule can read it, as ``fab_sgeip_o``, while the cluster's clock is gated) and synchronized
like the other lines. priv and vgein are not used for hgeip and hgeie.

Error cases
-----------

Errors are decided by the decode alone (list above): no bank or interrupt-register access, no
claim notice, no change of hgeie; the answer in ``A + 2`` is ``error`` 1 and ``rdata`` 0.

Arbitration
-----------

* Bank row ports: one ``esk_csr_arb_port`` per bank, ``esk_rr_arb`` over the harts whose
  operation names a row of that bank (the bank is an XOR of register bits), one-hot AND-OR
  multiplexer into the output register; the register is loaded when empty or when its request
  leaves. One operation per cycle and bank; a waiting engine is taken within NumHarts loads of its
  bank's port.
* Claim port: ``esk_csr_claim_port``, ``esk_rr_arb`` over the harts whose claim's bank is ready
  (each request ANDed with its bank's ``claim_ready_i``, registers); the pointer moves on every
  capture, and every grant is captured. A hart whose bank is busy is skipped in that cycle and
  competes again when the bank is ready; the harts of one bank meet in the same cycles, so the
  round robin is fair among them.
* Interrupt-register port: the same module with ready tied high (the port is valid only). Its
  response, one cycle after ``ireg_valid_o``, is registered and routed by its hart field.
* Bank responses are registered at the input and routed by their hart field; each engine has at
  most one operation outstanding, so the hart field identifies it.

Timing
------

Stages at the 2 ns fabric period (ASAP7 slow corner, about one adder or comparator tree level per
stage):

* Decode (A + 1): the 12-bit isel compares and the vgein range compare, the class priority, the
  3-bit file add; the data is wiring and one gate level. One comparator level.
* Execute (A + 2): a 1-of-FilesPerHart multiplexer (three levels at six files) of the registered
  ``top_id_i`` and ``top_busy_i``, the nonzero test of IdW bits, the answer multiplexer and the
  crossing's response-register enable and toggle. Nothing here depends on other harts: the claim
  notice is no longer arbitrated in this cycle.
* Bank and ireg ports: one ``esk_rr_arb`` (two ``esk_first_set`` trees over NumHarts) and one
  AND-OR multiplexer per stage.
* Claim port (A + 3): per hart the NumBanks:1 multiplexer of the registered bank readies and an
  AND in front of one ``esk_rr_arb`` over NumHarts, the AND-OR multiplexer of the claim's file
  and identity, then the bank's routing decode
  into its claim register and, for the granted hart, the crossing's response-register enable.
  This is the longest new path of the channel: arbiter, a 32-input OR, fan-out to the response
  register; no synthesis of it has been run.
* Claim notice: registered at the claim port; the top-identity engine's decode of
  ``claim_hart_o`` and ``claim_file_o`` starts from flops.

These are structural counts; no layout or timing report of this unit is part of the project's
results yet (make synth).

Area
----

Per hart the channel keeps the crossing (the hart half's held request, the fabric half's held
answer), the line synchronizers and one engine; per bank one row port. The engine holds no copy of
the request (section "The crossing and the claim latency"): its decode register (class, file, row,
half, op, bank function), the claimed identity, hgeie and the IdW + 1 bits of a Set or Clear's old
value. The row request carries the register's XLEN bits and two half enables instead of a 64-bit
operand and a 64-bit mask, so each bank port multiplexes and registers HartW + FileW + RowW + 5 +
HartXlen bits (80 at tensor-array) instead of HartW + FileW + RowW + 131 (142).

One engine per hart is kept: an engine shared by the harts of a cluster would serialize their
accesses, and with every hart of a cluster claiming at once the later claims would wait for the
earlier ones' execute and capture cycles on top of the 7 to 8 hart cycles of one claim response,
against the requirements' 8.

Unit-alone synthesis at tensor-array: the OpenROAD flow's synthesis step on ASAP7 with this
repository's ``syn/config.mk`` (``make -C $FLOW_HOME DESIGN_CONFIG=syn/config.mk
ESK_CFG=esk_pkg::EskCfgTensorArray ESK_CONFIG=tensor ESK_TOP=<wrapper> ESK_EXTRA_FILES=<wrapper
file> NUM_CORES=2 synth``, the wrapper a module with the channel's ports that instantiates
``esk_csr_channel`` with the structs of ``ESK_TYPEDEF_ALL``; not part of the repository), figures
from the flow's ``synth_stat.txt``; no timing was run on these netlists.

=========================================================== =========== ======== ========
design                                                      area (um2)  cells    flops
=========================================================== =========== ======== ========
before: 64-bit operand and mask, a request copy per engine  13,197.7    96,957   12,950
after: XLEN data and half enables, no request copy          8,838.1     64,359   8,958
=========================================================== =========== ======== ========

Yosys before mapping counts 3,984 fewer flop bits, per source file: 3,488 in the engines
(the request copy, the 64-bit mask, the unused bits of the old value; 159 to 50 bits per hart) and
496 in the bank ports (62 bits per port's output register). What remains per hart is mostly the
crossing's held request and answer (about 90 and 65 bits) and the line synchronizers.

Unit-boundary paths
-------------------

OpenSTA's unconstrained search from every input port to every output port of the unit-alone netlist
(``find_timing_paths -from [all_inputs] -to [all_outputs] -unconstrained``) finds 18 paths, all from
``claim_ready_i`` to ``claim_req_valid_o`` and ``claim_req_o``, in both netlists of the table above:
the claim port's round robin over the harts whose bank is ready. No other input reaches an output
(``cluster_clk_req_o`` is a flop of ``clk_i``). The path stays (the unit layout of an earlier design
by ``make pnr``, half-period delays on every port, failed on it by 168.1 ps at the slow corner): the
claim port's contract with the file bank is that a claim is sent only to a bank whose
``claim_ready_i`` is high and is captured in its cycle, and the bank's claim ready can fall without
a claim (a starvation guard that fires), so the channel cannot choose a claim from its own flops
alone. Removing the path needs one change in the file bank: a claim ready that falls only by a
capture (the holding register's busy flag; a fired guard then orders the guarded operation before
the held claim instead of refusing the capture). The channel would then register the bank readies
and send a claim only to a bank that was ready in the previous cycle and was not captured in it,
which is ready now; an isolated claim keeps its latency (its bank's ready has long been registered)
and a bank takes one claim per three cycles instead of two, which the one-claim-per-cycle port does
not notice with eight banks.

Assertions
----------

``esk_csr_channel`` (fabric clock, ``disable iff (!rst_ni)``): bank response hart below NumHarts;
ireg response only one cycle after a request and for its hart; one-hot claim and ireg takes; each
hart's row operation offered to one bank port; a claim's done only for a claim in flight, one claim
in flight per hart; a claim notice only while top_busy of the file is low and top_id is not 0; a
quiesce acknowledge only with the crossings in reset, every engine idle and nothing owed; the
cluster clock request high while an engine is busy or owes an answer, and in the cycle after an
accept; ``cluster_idle_o`` low after a cycle with an answer owed or the quiesce handshake not at
rest; known outputs after reset. Reset domains (``a_fabric_outputs_on_edge``, immediate):
``cluster_clk_req_o``, ``cluster_idle_o`` and the fabric halves' reset change only in the time
step of a rising edge of ``clk_i`` while ``rst_ni`` is high, so each is a flop (or an AND of
flops) of the fabric clock and no asynchronous reset edge of another domain reaches it. Per
hart, in its cluster's hart clock (disabled while the hart half is in reset): request held and
stable until ready; response held and stable until ready, with no exemption for the quiesce (the
ports close only between answers, ``a_port_close_between_answers``); no answer offered while the
port is closed; one access outstanding (no ready and no second request while one is
outstanding, no response without one); the request-active flop low after a cycle with the port
closed by the quiesce (disabled only in the cluster's own reset); known outputs after reset.

``esk_csr_engine``: bank, claim and ireg requests held until taken (a row or interrupt-register
operation may instead be withdrawn when ``rsp_ready_i`` falls, a rollback never); the stored old
value of a Set or Clear has no bit outside bit 30 and bits IdW-1:0; one bank and one ireg
operation outstanding, no response without one, no request accepted while one is owed; takes
only with requests; the decode names exactly one class and an existing file; a claim only while
top_busy is low and top_id is not 0, naming the identity read; a claim's answer only in its
capture cycle; an owed answer and a crossing reset make the rollback due; no new access while a
rollback is due; the rollback's Set is one eip bit; no operation can change the bit of identity
0; the answer only while the crossing expects it; an error answers zero data; at HartXlen 32 the
upper 32 answer bits are zero; the decode flag only in ``StIdle`` and never with an accept;
known outputs after reset. Reset domains (``a_inputs_on_edge``, immediate): the request valid,
the response ready, the taken confirmation, ``xing_down_i`` and ``hold_i`` change only in the
time step of a rising edge of the free-running fabric clock while ``rst_ni`` is high: the
engine's state changes only on inputs of its own clock and reset domain.

``esk_csr_claim_port``: one-hot takes for requesters only; a claim sent only to a ready bank;
each hart's wait within the stated bound; requests held; the notice the cycle after the
capture; known outputs.

``esk_csr_quiesce``: the request falls only after the acknowledge; the acknowledge only with
the request; acknowledged only with the reset asserted and seen and every engine idle.

``esk_csr_arb_port``: output valid and payload held until ready; ``out_new_o`` only with valid
and never in a cycle after a stalled one; taken signals one-hot and only for requesters; each
known outputs after reset. A requester may withdraw a request that has not been taken (the
grant is formed from the cycle's requests); each requester's hold rule is checked by the
requester (the engine).

``esk_csr_decode`` (deferred immediate assertions, the module has no clock): exactly one class per
access; the file index names an existing file; a row operation names an existing row; the operand
bit of identity 0 is zero in the register that holds it.

The payload stability checks use explicit previous-value registers instead of ``$stable``, which
Verilator 5.052 evaluates wrongly in generate loops after the first iteration.

Verification
------------

The channel has a testbench of its own, ``dv/unit/csr_channel`` (the ``tb_esk_csr_channel_*``
lines of the test list): every select at XLEN 32 and 64 against a register model, errors, claims
and the line synchronizers at five unrelated hart/fabric clock ratios. The testbench models one
CSR row port on which a claim appears as a Clear with the notice; its hookup presents the
design's per-bank ports and captured claims on that one port in turn and turns the response to a
claim into the claim's done, and checks the design's own notice against the capture. It also
drives the cluster quiesce against claims in flight (test plan, section "Unit testbenches"). At
the top level, the power test ``pwr_claim_sleep`` puts a cluster to sleep through the control and
status page at swept offsets of a claim's crossing, with the hart clock running (test plan,
the table of power tests). It prints the claim response at the reference clocks (``PERF
claim_response``, ``make test``); the other figures on this page are design counts.
