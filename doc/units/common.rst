Common cells
============

The common cells in ``rtl/common/`` are the only place where the design instantiates memories,
clock gates and synchronizers, and the only way a signal crosses between clock or reset domains.
Every other unit builds on them. The file list is ``rtl/common/common.f``.

All cells use active-low asynchronous reset (``rst_ni``) where they have control state, hold
datapath registers without reset, check their parameters at elaboration and end with concurrent
assertions. Assertions are inside ``ifndef SYNTHESIS``. For the three cells proved formally
(``esk_fifo``, ``esk_rr_arb``, ``esk_credit_cnt``) each property is written twice: as concurrent
SVA for simulation, and, inside ``ifdef ESK_FORMAL``, as a clocked ``assert property`` of one
boolean expression, which is the form the formal flow reads. The formal flow reads the sources
with ``ESK_FORMAL`` defined and ``SYNTHESIS`` undefined.

.. contents::
   :local:
   :depth: 1


esk_ram_sp: single-port RAM wrapper
-----------------------------------

Function
   Synchronous single-port RAM, one access per cycle: a write stores ``wdata_i`` at ``addr_i``,
   a read fetches the word at ``addr_i``. No write mask, no reset, no read and write in one cycle.
   Contents are undefined until written.

Parameters
   ============ ============ ======= ==========================================================
   Name         Type         Default Meaning
   ============ ============ ======= ==========================================================
   ``Depth``    int unsigned 256     Number of words, at least 1.
   ``Width``    int unsigned 64      Bits per word, at least 1.
   ``AddrW``    localparam           ``$clog2(Depth)``, at least 1. Derived; do not override.
   ============ ============ ======= ==========================================================

Ports
   ============ ===== ============= ===============================================
   Port         Dir   Width         Meaning
   ============ ===== ============= ===============================================
   ``clk_i``    in    1             Clock.
   ``req_i``    in    1             Access this cycle.
   ``we_i``     in    1             1: write, 0: read. Only meaningful with ``req_i``.
   ``addr_i``   in    ``AddrW``     Word address, below ``Depth``.
   ``wdata_i``  in    ``Width``     Write data.
   ``rdata_o``  out   ``Width``     Read data, valid in the cycle after a read.
   ============ ===== ============= ===============================================

Latency and handshake
   The RAM takes an access every cycle; there is no backpressure. Read data is on ``rdata_o``
   in the cycle directly after the read request and in no other cycle. The behavioural model
   drives all-X on ``rdata_o`` in every other cycle (random values under Verilator with
   ``--x-assign unique``), so a client that relies on the data being held fails in simulation.
   A client that needs the word for longer registers it.

Implementation
   By default a behavioural model (an array written on a write, a read register loaded on a
   read). With ``ESK_ASAP7_MACROS`` defined (``make synth`` defines it) an array over 4,096 bits
   maps onto the ASAP7 platform's one-port SRAM macros, which the layout flow needs: the
   256 x 32 macro for words up to 32 bits, the 128 x 64 macro up to 128 rows, otherwise the
   256 x 64 macro, tiled by width (unused bits written as zero) and by depth (a registered row
   select picks the read data). An array of 4,096 bits or fewer stays in flops. No test of the
   project's list simulates the macro branch.

CDC constraints
   None; single clock.

Assertions
   ``a_req_known`` (``req_i`` is never unknown: there is no reset, so clients drive it from
   reset flops), ``a_we_known`` (``we_i`` known with a request), ``a_addr_in_range``
   (``addr_i < Depth`` with a request).


esk_clk_gate: clock gate wrapper
--------------------------------

Function
   Behavioural integrated clock gate: ``clk_o = clk_i & en_latched``, where ``en_latched`` is
   ``en_i | test_en_i`` captured by a latch that is transparent while ``clk_i`` is low. A change
   of the enable while ``clk_i`` is high cannot cut or stretch a pulse. This latch is the only
   intended latch in the design; a latch anywhere else is a defect. With ``ESK_ASAP7_MACROS``
   defined (the layout flow's define, as for the RAM wrapper) the wrapper instantiates the ASAP7
   platform's integrated clock-gate cell ``ICGx2_ASAP7_75t_R`` (``CLK``, ``ENA`` from ``en_i``,
   ``SE`` from ``test_en_i``, ``GCLK``), which has the same function, so that clock-tree
   synthesis and the timer see a clock gate with its clock-gating check. Simulation uses the
   behavioural latch; no test of the project's list simulates the cell branch. ``make synth
   CONFIG=bringup`` shows the three cells of the bring-up configuration in its netlist.

Parameters
   None.

Ports
   ============== ===== ==================================================
   Port           Dir   Meaning
   ============== ===== ==================================================
   ``clk_i``      in    Free-running clock.
   ``en_i``       in    Functional enable, from the ``clk_i`` domain.
   ``test_en_i``  in    Scan test enable; forces the clock on. Tie to 0 outside test.
   ``clk_o``      out   Gated clock.
   ============== ===== ==================================================

Latency
   An enable set up before a rising edge of ``clk_i`` gates that edge. No cycle of delay.

Timing constraints
   ``en_i`` and ``test_en_i`` are timed like flop inputs to the rising edge of ``clk_i``, where the
   latch closes (the clock-gating setup and hold check of an ICG cell).

Assertions
   ``a_enable_known``: the enable is known at every rising edge of ``clk_i``.


esk_sync: multi-flop synchronizer
---------------------------------

Function
   ``d_i`` is sampled by a chain of ``Stages`` flops in the ``clk_i`` domain; ``q_o`` is the last
   flop. Reset loads ``ResetValue`` into all stages.

   With ``Width`` above 1 every bit is synchronized on its own and bits may arrive one cycle
   apart, so multi-bit use is only for independent bits or for quasi-static values that are
   stable for more than ``Stages + 1`` cycles before they are used. Counters and other coded
   values cross with ``esk_cdc_req_rsp`` or a Gray code.

Parameters
   ============== ===================== ======= ===================================
   Name           Type                  Default Meaning
   ============== ===================== ======= ===================================
   ``Width``      int unsigned          1       Bits, at least 1.
   ``Stages``     int unsigned          2       Flops in the chain, at least 2.
   ``ResetValue`` logic [Width-1:0]     '0      Value of every stage in reset.
   ============== ===================== ======= ===================================

Ports
   ``clk_i``, ``rst_ni`` (receiving domain), ``d_i`` (asynchronous input), ``q_o``.

Latency
   A change of ``d_i`` appears on ``q_o`` after ``Stages`` rising edges of ``clk_i``; one more when
   the first flop misses the change or resolves late.

CDC constraints
   The path into the first stage (``sync_q[0]``) is asynchronous: a false path, or a max delay of
   one ``clk_i`` period where the source is a flop and the latency figure above must hold.

Assertions
   ``a_reset_value``: while ``rst_ni`` stays low, ``q_o`` is ``ResetValue``. The check starts one
   edge after reset is seen low, so a reset held low from time zero, which has no falling edge
   in a two-state simulator, is only checked once the first clock edge has applied it.


esk_rst_sync: reset synchronizer
--------------------------------

Function
   Asynchronous assertion, synchronous release. ``rst_no`` goes low as soon as ``rst_ni`` goes
   low, without a clock; after ``rst_ni`` rises, ``rst_no`` rises on a clock edge after
   ``Stages`` rising edges. Built from ``esk_sync`` with a constant one as input.

Parameters
   ``Stages`` (int unsigned, default 2, at least 2).

Ports
   ``clk_i`` (domain being reset), ``rst_ni`` (asynchronous reset request), ``rst_no``
   (synchronized reset for every flop of the ``clk_i`` domain).

Latency
   Assertion: immediate through the flops' asynchronous reset. Release: ``Stages`` rising edges
   of ``clk_i`` after ``rst_ni`` rises; one edge fewer or more when ``rst_ni`` rises at an edge,
   where the first flop may go metastable.

Timing constraints
   ``rst_ni`` to the reset pins of the chain is a false path. ``rst_no`` is timed as
   recovery/removal to every flop it resets.

Assertions
   ``a_reset_held`` (while ``rst_ni`` stays low, ``rst_no`` is low) and ``a_release_delay``
   (after ``rst_ni`` is sampled high, ``rst_no`` stays low for at least ``Stages - 1`` more edges).
   That ``rst_no`` then rises is checked by the unit testbench, not by an assertion: a short
   ``rst_ni`` pulse between two edges restarts the delay without being sampled.


esk_rst_req_sync: reset-request synchronizer
--------------------------------------------

Function
   Resets flops of the ``clk_i`` domain on behalf of an asynchronous reset request of another
   reset domain (``req_rst_ni``), with both the assertion and the release on rising edges of
   ``clk_i``: logic of the ``clk_i`` domain that reads the flops it resets never sees them change
   between two edges, so no asynchronous reset edge of another domain reaches that logic. The
   request is caught by an ``esk_rst_sync`` of ``CatchStages`` flops (asserted at once, released
   after ``CatchStages`` edges), which turns a request pulse of any length, also one shorter than
   a period, into a level of at least ``CatchStages - 1`` edges; that level passes an ``esk_sync``
   of ``Stages`` flops (reset value 0) and, ANDed with ``rst_ni``, into ``rst_no``. The domain's
   own reset ``rst_ni`` asserts ``rst_no`` at once, as it asserts every flop of the domain (the
   AND of two flops of ``clk_i`` is glitch-free: ``rst_ni`` rises on an edge, before the
   synchronizer can). The caught level is an output too
   (``caught_no``): a level of the requesting domain, for synchronizers and reset synchronizers
   only. The cell needs the ``clk_i`` clock to run for a request to take effect.

Parameters
   ``Stages`` (int unsigned, default 2, at least 2); ``CatchStages`` (int unsigned, default 4,
   at least ``Stages + 2``, so that ``rst_no`` is asserted while ``caught_no`` is still low).

Ports
   ``clk_i``, ``rst_ni`` (the domain's own reset, released in ``clk_i``), ``req_rst_ni`` (the
   other domain's reset request, asynchronous, active low), ``caught_no`` (the caught request),
   ``rst_no`` (the reset of the flops it serves).

Latency
   Assertion: ``Stages`` rising edges of ``clk_i`` after ``req_rst_ni`` falls, one more when the
   first synchronizer flop resolves late; the same for a pulse shorter than a period. Release:
   ``CatchStages + Stages`` edges after ``req_rst_ni`` rises, one fewer or more at a metastable
   edge. ``caught_no`` rises only while ``rst_no`` is low.

Timing constraints
   ``req_rst_ni`` to the reset pins of the catch chain is a false path; ``caught_no`` into the
   first synchronizer flop is an asynchronous path (a false path, or one ``clk_i`` period);
   ``rst_no`` is an AND of two flops of ``clk_i`` and is timed as recovery/removal to every flop it
   resets.

Assertions
   ``a_rst_on_edge`` (immediate: ``rst_no`` changes only in the time step of a rising edge of
   ``clk_i`` while ``rst_ni`` is high), ``a_request_asserts`` (a caught level low at two edges
   asserts ``rst_no`` within ``Stages - 1`` more edges), ``a_caught_covers_reset`` (``caught_no``
   rises only with ``rst_no`` low).

User
   ``esk_csr_channel``: the reset of each cluster's fabric halves of the CSR crossings from the
   cluster's reset request (unit page, section "Clocks, resets, quiesce and rollback").

Unit test
   ``tb_esk_rst_req_sync``: two instances (Stages 2 and 3) against a cycle model of the two
   chains, with request pulses at random times, a third of them shorter than a clock period, and
   pulses of the own reset; ``rst_no`` and ``caught_no`` are compared after every rising edge,
   ``rst_no`` is checked not to change between edges, and every request pulse must assert it.


esk_cdc_req_rsp: asynchronous request/response crossing
-------------------------------------------------------

Function
   Carries one request from the requester's clock (``src_clk_i``) to the responder's clock
   (``dst_clk_i``) and its response back, one transaction outstanding at a time. It is built
   from two halves that meet only through four asynchronous signals:

   * ``esk_cdc_req_rsp_src`` (``src_clk_i``): on a request handshake it loads the payload into
     a held register (``async_req_data``) and flips the request toggle (``async_req_toggle``).
     It synchronizes the response toggle with ``esk_sync``; a change presents the held response
     payload (``async_rsp_data``) as ``src_rsp_o``.
   * ``esk_cdc_req_rsp_dst`` (``dst_clk_i``): it synchronizes the request toggle with
     ``esk_sync``; a change presents ``async_req_data`` as ``dst_req_o``. After the request
     handshake it takes the response on the response handshake into its own held register and
     flips the response toggle.
   * ``esk_cdc_req_rsp`` instantiates both halves. Units that place the halves in different
     clock or power regions instantiate the halves directly and connect the four signals.

   This is a two-phase (toggle) handshake: one toggle transition per request and one per
   response. Only the toggles are synchronized; the payloads are stable while their toggle is
   in flight and until the transaction completes.

Parameters
   ============== ============ ======= ==============================================
   Name           Type         Default Meaning
   ============== ============ ======= ==============================================
   ``req_t``      type         logic   Request payload.
   ``rsp_t``      type         logic   Response payload.
   ``SyncStages`` int unsigned 2       Flops per toggle synchronizer, at least 2.
   ============== ============ ======= ==============================================

Ports (wrapper)
   ==================== ===== ========= ===================================================
   Port                 Dir   Type      Meaning
   ==================== ===== ========= ===================================================
   ``src_clk_i``        in    logic     Requester clock.
   ``src_rst_ni``       in    logic     Requester-side reset (from an ``esk_rst_sync``).
   ``src_req_i``        in    req_t     Request payload.
   ``src_req_valid_i``  in    logic     Request valid.
   ``src_req_ready_o``  out   logic     Request ready; equals ``src_idle_o``.
   ``src_rsp_o``        out   rsp_t     Response payload.
   ``src_rsp_valid_o``  out   logic     Response valid.
   ``src_rsp_ready_i``  in    logic     Response ready.
   ``src_idle_o``       out   logic     No transaction outstanding on the requester side.
   ``dst_clk_i``        in    logic     Responder clock.
   ``dst_rst_ni``       in    logic     Responder-side reset (from an ``esk_rst_sync``).
   ``dst_req_o``        out   req_t     Request payload; held from valid to the response.
   ``dst_req_valid_o``  out   logic     Request valid.
   ``dst_req_ready_i``  in    logic     Request ready.
   ``dst_rsp_i``        in    rsp_t     Response payload.
   ``dst_rsp_valid_i``  in    logic     Response valid.
   ``dst_rsp_ready_o``  out   logic     Response ready: high from the request handshake to the
                                        response handshake.
   ``dst_idle_o``       out   logic     No request pending and no response owed.
   ==================== ===== ========= ===================================================

   The halves have the same ports for their side plus ``async_req_toggle_o``,
   ``async_req_data_o``, ``async_rsp_toggle_i``, ``async_rsp_data_i`` (source half) and
   ``async_req_toggle_i``, ``async_req_data_i``, ``async_rsp_toggle_o``, ``async_rsp_data_o``
   (destination half).

Latency
   * Request: ``dst_req_valid_o`` rises at the ``SyncStages``-th rising edge of ``dst_clk_i``
     after the ``src_clk_i`` edge that accepted the request, that is more than
     ``SyncStages - 1`` and at most ``SyncStages`` destination periods later; one destination
     period more when the first synchronizer flop resolves late.
   * Response: ``src_rsp_valid_o`` rises at the ``SyncStages``-th rising edge of ``src_clk_i``
     after the ``dst_clk_i`` edge that accepted the response, with the same bounds in source
     periods.
   * The round trip is the two latencies plus the responder's own delay; a new request can be
     accepted in the cycle after the response handshake at the source.

Handshake rules
   * All four channels are valid/ready: a transfer happens at a rising edge with valid and ready
     both high. The side that drives valid keeps valid and the payload stable until the
     transfer. The crossing does so for ``src_rsp_o`` and ``dst_req_o``; it expects it of
     ``src_req_i`` and ``dst_rsp_i``.
   * ``src_req_ready_o`` is high only while idle, so there is at most one transaction in flight.
   * ``dst_req_o`` is the source's held register seen through an unsynchronized path. It holds
     from the toggle edge until the source has taken the response (or both halves were reset):
     flops may load it, through logic, from the request handshake until the destination's
     response handshake, and never after ``dst_rsp_ready_o`` has fallen without one (a reset of
     the destination half) until the next request; a flop that loads it in other cycles can go
     metastable while a new request is launched. The CSR channel's engine reads it in this way
     and keeps no copy.

Reset rule
   The two halves are reset together. The power controller (or whatever drives the resets)
   asserts ``src_rst_ni`` and ``dst_rst_ni`` from one source, with an assertion skew below
   ``SyncStages - 1`` periods of the faster clock, and releases each through its own
   ``esk_rst_sync`` in any order. A transaction in flight at that moment is lost on both sides;
   after both sides are out of reset all toggles and synchronizers are at their reset value, so
   no request or response appears that was not issued after the reset. A request accepted by a
   source that leaves reset first is delivered once the destination leaves reset.

   To keep a transaction, drain first: wait until ``src_idle_o`` and ``dst_idle_o`` are both high
   with no request pending at the source, then reset both sides.

   Resetting one side alone is not supported, even when both sides are idle: the toggles are only
   equal on both sides after an even number of transactions, so a one-sided reset can present a
   request or response that was never issued. The halves assert the toggle protocol
   (``a_req_toggle_protocol``, ``a_rsp_toggle_protocol``, ``a_one_outstanding``), which catches a
   one-sided reset while a transaction is in flight; a one-sided reset of an idle crossing is not
   detectable inside either half.

CDC constraints
   * ``async_req_data`` (from the source half's held register) to every ``dst_clk_i`` flop it
     reaches through ``dst_req_o``: datapath-only max delay of one ``dst_clk_i`` period. The data
     is launched at the same edge as the toggle and is not used before ``SyncStages`` destination
     edges have passed, so one period leaves margin for the toggle path and the synchronizer.
   * ``async_rsp_data`` (from the destination half's held register) to every ``src_clk_i`` flop
     it reaches through ``src_rsp_o``: datapath-only max delay of one ``src_clk_i`` period, for
     the same reason.
   * ``async_req_toggle`` into the destination synchronizer's first flop and
     ``async_rsp_toggle`` into the source synchronizer's first flop: asynchronous; a
     datapath-only max delay of one receiving-clock period keeps the latency figures above.
   * No other path crosses. Both payloads must not be timed as ordinary synchronous paths
     between the two clocks (the clocks are unrelated).

Assertions
   Source half: ``a_req_valid_held``, ``a_req_data_held`` (requester keeps the request stable),
   ``a_rsp_valid_held``, ``a_rsp_data_held`` (the crossing keeps the response stable),
   ``a_rsp_only_when_outstanding``, ``a_rsp_toggle_protocol`` (the synchronized response toggle
   changes only while a request is outstanding and unanswered), ``a_known_after_reset``.
   Destination half: ``a_req_valid_held``, ``a_req_data_held``, ``a_rsp_valid_held``,
   ``a_rsp_data_held``, ``a_one_outstanding`` (no request while a response is owed),
   ``a_req_toggle_protocol`` (the synchronized request toggle changes only while idle),
   ``a_known_after_reset``.

Verification
   The unit testbench ``tb_esk_cdc_req_rsp`` runs clock pairs of 2.0 ns and 2.22 ns, 2.22 ns and
   2.0 ns, 2.0 ns and 7.0 ns, and 7.0 ns and 2.0 ns with random phase, random valid and ready on
   all four channels and resets under traffic by the rule above. It checks that every request
   arrives once and in order, that every response belongs to its request, that no transaction
   appears after a reset, the latency bounds above and both idle outputs. It runs with
   ``SyncStages`` 2 and 3.


esk_fifo: synchronous FIFO
--------------------------

Function
   ``Depth`` entries of ``data_t`` in a circular buffer with a count register. The storage has no
   reset and is written only on an accepted push.

   * ``FallThrough = 0``: ``pop_valid_o`` and ``pop_data_o`` come from registers (the count and
     the storage through the read multiplexer); there is no combinational path from the push
     side to the pop side.
   * ``FallThrough = 1``: while the FIFO is empty, ``push_valid_i`` and ``push_data_i`` pass
     combinationally to ``pop_valid_o`` and ``pop_data_o``; an entry popped in the cycle it is
     pushed is never stored.

Parameters
   =============== ============ ======= ====================================================
   Name            Type         Default Meaning
   =============== ============ ======= ====================================================
   ``Depth``       int unsigned 4       Entries, at least 1 (any value, not only powers of 2).
   ``data_t``      type         logic   Entry type.
   ``FallThrough`` bit          0       See above.
   ``CntW``        localparam           ``$clog2(Depth + 1)``. Derived; do not override.
   =============== ============ ======= ====================================================

Ports
   ``clk_i``, ``rst_ni``; ``flush_i``; push side ``push_valid_i``, ``push_ready_o``,
   ``push_data_i``; pop side ``pop_valid_o``, ``pop_ready_i``, ``pop_data_o``; ``count_o``
   (``CntW`` bits, entries stored).

Latency and throughput
   One cycle from push to pop (zero with ``FallThrough = 1`` while empty). One push and one pop
   per cycle, also while full: ``push_ready_o`` is "not full" and does not depend on
   ``pop_ready_i``, so there is no combinational path from the pop side to the push side.

Handshake rules
   * Push at a rising edge with ``push_valid_i`` and ``push_ready_o`` high. The FIFO does not
     require the producer to hold valid.
   * Pop at a rising edge with ``pop_valid_o`` and ``pop_ready_i`` high. While ``pop_valid_o`` is
     high and ``pop_ready_i`` low, ``pop_valid_o`` and ``pop_data_o`` hold, unless flushed.
   * ``flush_i`` empties the FIFO at the end of its cycle. It discards the stored entries and a
     push accepted in the same cycle; a pop in the flush cycle still delivers its data.

Assertions
   ``a_no_push_when_full``, ``a_no_pop_when_empty`` (with ``FallThrough`` a pop from an empty
   FIFO is the pass-through of a valid push), ``a_count_in_range`` (0 to ``Depth``),
   ``a_pop_stable`` (pop valid and data hold while not ready, without flush),
   ``a_pointers_consistent`` (write pointer equals read pointer plus count, modulo ``Depth``),
   ``a_known_after_reset``. Formal forms: ``a_fv_*``, proved with abc pdr for ``Depth`` 1, 3 and 4
   in both modes (``dv/formal/esk_fifo.sby``, harness ``esk_fifo_fv``, reset assumed in the first
   cycle, no other assumption). For some parameterizations the formal front end folds a property
   that holds by construction (for example ``a_fv_no_push_when_full``, since ``push_ready_o`` is
   "not full") to a constant, so the proof has fewer properties than the source.


esk_rr_arb: round-robin arbiter
-------------------------------

Function
   Grants the first requester at or above the priority pointer, wrapping around to the lowest
   requester when there is none above it. The pointer is held as a thermometer mask of the
   requesters above the last acknowledged grant. Two ``esk_first_set`` trees, one on the masked
   requests and one on all requests, pick the grant: the masked result wins when it is valid.
   The depth grows with log2(N); N up to 256 elaborates.

Parameters
   ``N`` (int unsigned, default 4, at least 1); ``IdxW`` (localparam, ``$clog2(N)``, at least 1).

Ports
   ``clk_i``, ``rst_ni``; ``req_i[N-1:0]``; ``ack_i`` (the granted request was taken this cycle);
   ``gnt_o[N-1:0]`` (one-hot or zero); ``gnt_idx_o[IdxW-1:0]``; ``gnt_valid_o``.

Latency and handshake rules
   ``gnt_o``, ``gnt_idx_o`` and ``gnt_valid_o`` are combinational from ``req_i`` and the pointer;
   ``gnt_valid_o`` is ``|req_i``. ``ack_i`` is only allowed while ``gnt_valid_o`` is high. The
   pointer moves past the granted requester at the edge of a cycle with ``ack_i``; without
   ``ack_i`` it stays, and the grant may change if ``req_i`` changes. After reset requester 0 has
   priority.

Fairness
   A request held high is granted before ``N - 1`` acknowledges to other requesters have passed,
   that is within ``N`` acknowledges including its own.

Assertions
   ``a_gnt_onehot0``, ``a_gnt_to_requester``, ``a_gnt_valid``, ``a_gnt_idx`` (``gnt_o`` has the
   bit ``gnt_idx_o`` set), ``a_ack_needs_gnt`` (interface rule), ``a_known_after_reset`` and,
   per requester, ``a_no_starvation``: a checker counter (simulation and formal only) counts the
   acknowledges to others while the request is held and not acknowledged; the count stays below
   ``N``. Formal forms: ``a_fv_*``, proved with abc pdr for N = 1, 3, 4 and 5
   (``dv/formal/esk_rr_arb.sby``, harness ``esk_rr_arb_fv``, which assumes reset in the first
   cycle and ``ack_i`` only with a grant). The proof includes the ``esk_first_set`` checks of
   both trees.


esk_credit_cnt: credit counter
------------------------------

Function
   Counts the credits held by a sender, from ``InitCredits`` after reset. ``take_i`` spends one,
   ``give_i`` returns one; both in one cycle cancel.

Parameters
   ``MaxCredits`` (int unsigned, default 4, at least 1); ``InitCredits`` (int unsigned, default
   ``MaxCredits``, at most ``MaxCredits``); ``CntW`` (localparam, ``$clog2(MaxCredits + 1)``).

Ports
   ``clk_i``, ``rst_ni``; ``take_i``, ``give_i``; ``avail_o`` (at least one credit), ``full_o``
   (all credits home), ``count_o`` (``CntW`` bits).

Latency and handshake rules
   The outputs are registered and change in the cycle after a take or give. ``take_i`` only while
   ``avail_o`` is high, ``give_i`` only while ``full_o`` is low; there is no same-cycle bypass, so
   a give does not make a take legal in the same cycle, nor the reverse.

Assertions
   ``a_take_needs_credit`` and ``a_give_needs_room`` (interface rules), ``a_count_in_range``,
   ``a_count_step`` (the count moves by give minus take), ``a_known_after_reset``. Formal forms:
   ``a_fv_*``, proved with abc pdr for (MaxCredits, InitCredits) = (1, 1), (4, 4), (5, 2) and
   (8, 0) (``dv/formal/esk_credit_cnt.sby``, harness ``esk_credit_cnt_fv``, which assumes reset
   in the first cycle and the two interface rules).


esk_first_set: lowest-set-bit finder
------------------------------------

Function
   Combinational. ``valid_o`` is high when any bit of ``in_i`` is set; ``idx_o`` is the index of
   the lowest set bit and ``onehot_o`` has only that bit set. With no bit set, ``idx_o`` and
   ``onehot_o`` are zero.

Structure
   The input is padded with zeros to a power of two and reduced by a balanced tree of two-input
   nodes. A node keeps the lower child's index (with a leading zero) when the lower child has a
   set bit, and the upper child's index with a leading one otherwise. ``onehot_o`` is decoded
   from the index. Depth: one 2:1 multiplexer level per tree level, log2(Width) levels, plus the
   decoder. Any ``Width`` of at least 1.

Parameters
   ``Width`` (int unsigned, default 64, at least 1); ``IdxW`` (localparam, ``$clog2(Width)``, at
   least 1).

Ports
   ``in_i[Width-1:0]``; ``valid_o``; ``idx_o[IdxW-1:0]``; ``onehot_o[Width-1:0]``.

Assertions
   Immediate (final deferred) assertions on the outputs: one-hot or zero, ``valid_o`` equals
   "any bit set", the one-hot bit is set in the input, no lower input bit is set, and ``idx_o``
   points at the one-hot bit. A formal form of each (without ``$onehot0`` and ``$isunknown``,
   which the formal front end does not support) is included in the arbiter proof.


esk_axi_handshake_chk: AXI4 handshake checker
---------------------------------------------

Function
   Concurrent assertions only; no logic, every port an input. On each selected AXI4 channel, a
   valid that is high while its ready is low is still high at the next rising edge of ``clk_i``,
   and the channel payload is unchanged: the handshake rule of "AMBA AXI and ACE Protocol
   Specification". A unit instantiates it at the end of its assertions, inside
   ``ifndef SYNTHESIS``, on its AXI4 port, to check the channels it drives and, where its logic
   relies on the rule, the channels the other side drives.

Parameters
   ==================== ============ ======================= ====================================
   Name                 Type         Default                 Meaning
   ==================== ============ ======================= ====================================
   ``axi_req_t``        type         ``esk_pkg::axi_req_t``  Request struct (AW, W, AR, B and R
                                                             readys).
   ``axi_rsp_t``        type         ``esk_pkg::axi_rsp_t``  Response struct (AW, W and AR
                                                             readys, B, R).
   ``CheckManager``     bit          1                       Check AW, W and AR (driven by the
                                                             manager).
   ``CheckSubordinate`` bit          1                       Check B and R (driven by the
                                                             subordinate).
   ``ReadChannels``     bit          1                       0 leaves AR and R out, for a
                                                             write-only manager whose read
                                                             channels are tied off.
   ==================== ============ ======================= ====================================

   At least one of ``CheckManager`` and ``CheckSubordinate`` is set (checked at elaboration).

Ports
   ``clk_i``, ``rst_ni`` (no check while low); ``axi_req_i``, ``axi_rsp_i`` (the interface under
   check, connected to the unit's request and response ports whichever way they point). The
   fields of channels that the parameters leave out are not read; their Verilator
   ``UNUSEDSIGNAL`` warning is waived at the ports for that reason.

Assertions
   ``gen_manager.a_aw_stable``, ``gen_manager.a_w_stable``, ``gen_manager.gen_read.a_ar_stable``,
   ``gen_subordinate.a_b_stable``, ``gen_subordinate.gen_read.a_r_stable``, each under
   ``disable iff (!rst_ni)``.

Users
   ``esk_aplic`` and ``esk_msi_ingress`` (subordinates: all five channels), ``esk_axi_master``
   (manager: AW and W, with ``CheckSubordinate`` and ``ReadChannels`` 0).


esk_axi_slice_chan and esk_axi_slice: AXI4 register slice
---------------------------------------------------------

Function
   ``esk_axi_slice_chan`` is a register slice of one valid/ready channel: a two-entry skid
   buffer. A transfer taken at the input is offered at the output from the output register
   (main); when the output stalls, the next transfer waits in the skid register and moves to
   main when main is taken. ``esk_axi_slice`` puts one channel slice on each of the five AXI4
   channels (AW, W and AR towards the subordinate, B and R towards the manager). The top level
   places one at the boundary of each of its three AXI ports, so that no path runs through logic
   from a port input to a port output and every port output comes from a flop. The slice never
   reorders, merges or drops a transfer.

Parameters
   ================ ====== ========================== ==========================================
   Name             Type   Default                    Meaning
   ================ ====== ========================== ==========================================
   ``data_t``       type   ``logic``                  Channel payload (``esk_axi_slice_chan``).
   ``axi_req_t``    type   ``esk_pkg::axi_req_t``     Request struct (``esk_axi_slice``).
   ``axi_rsp_t``    type   ``esk_pkg::axi_rsp_t``     Response struct.
   ``aw_chan_t``,   type   the ``esk_pkg`` channel    Channel payloads; their widths are
   ``w_chan_t``,           structs                    checked against the request and response
   ``b_chan_t``,                                      structs at elaboration.
   ``ar_chan_t``,
   ``r_chan_t``
   ``ReadChannels`` bit    1                          0: AR and R are constant ties (a
                                                      write-only manager port): ``ar_valid`` 0
                                                      and ``r_ready`` 1 on the manager side,
                                                      ``ar_ready`` 0 and ``r_valid`` 0 on the
                                                      subordinate side.
   ================ ====== ========================== ==========================================

Ports of ``esk_axi_slice``
   ================== ===== ===============================================================
   Port               Dir   Meaning
   ================== ===== ===============================================================
   ``clk_i``          in    Clock.
   ``rst_ni``         in    Asynchronous reset, active low: both registers of every channel
                            empty, every ready low.
   ``slv_req_i``      in    Request from the manager (the port side at a subordinate port).
   ``slv_rsp_o``      out   Response to the manager, every field from a flop.
   ``mst_req_o``      out   Request to the subordinate, every field from a flop.
   ``mst_rsp_i``      in    Response from the subordinate.
   ``hold_i``         in    Power controller: while high, no new AW or AR is taken from the
                            next cycle on. W, B and R are not held, so the W beats of a write
                            already taken and the B and R of accesses already taken still pass.
   ``req_pending_o``  out   Registered: in the previous cycle, with the hold in effect (high
                            in that cycle and the one before), an AW or AR was valid at the
                            subordinate side.
   ``idle_o``         out   No transfer held in any channel's registers.
   ================== ===== ===============================================================

   ``esk_axi_slice_chan`` has ``clk_i``, ``rst_ni``, ``hold_i``, ``in_valid_i``, ``in_ready_o``,
   ``in_data_i``, ``out_valid_o``, ``out_ready_i``, ``out_data_o`` and ``idle_o`` (main register
   empty) with the same meanings for one channel.

Latency and handshake
   One cycle from an input handshake to valid at the output, in each direction: an AXI4 access
   through a slice at a subordinate port takes one cycle more for its request channels (AW, W,
   AR) and one more for its response channels (B, R). Throughput: one transfer per cycle per
   channel, in and out at once. ``in_ready_o`` is a flop: it is low only while the skid register
   is full (the output stalled with two transfers held) or when ``hold_i`` was high in the
   previous cycle; it does not depend on ``out_ready_i`` in the same cycle, which is what the
   second entry pays for. ``out_valid_o`` never waits for ``out_ready_i`` and ``out_data_o``
   holds while valid and not ready (the handshake rule of "AMBA AXI and ACE Protocol
   Specification", section "Channel handshake").

   Hold: an AW or AR handshake can still happen in the cycle in which ``hold_i`` first rises;
   from the next cycle no AW or AR is taken until the cycle after ``hold_i`` falls. A transfer
   taken before the hold is still in the slice while the unit behind it reads as idle for up to
   two cycles; a quiesce decision reads ``idle_o`` of the slice as well as the unit's own idle.

Implementation
   Control flops (main valid, skid valid, ready) are reset; the two payload registers are not
   and are loaded only by their enables. The main register loads from the skid register when the
   skid is full and main is taken, else from the input when main is empty or being taken; the
   skid register loads from the input when main is full and stays. The input reaches the payload
   flops through one 2:1 multiplexer, and ``in_valid_i`` and ``out_ready_i`` reach only the load
   enables and the next-state logic of the control flops. Area per channel: two payload
   registers and three control flops.

CDC constraints
   None; single clock.

Assertions
   ``esk_axi_slice_chan``: ``a_out_stable`` (output handshake rule), ``a_skid_behind_main``,
   ``a_ready_rule`` (ready equals "skid empty and no hold in the previous cycle"),
   ``a_fill_step`` (the fill level moves exactly by the handshakes: nothing lost or duplicated),
   ``a_skid_moves_up`` and ``a_in_to_main`` (the payload offered next is the one taken in
   order), ``a_known_after_reset``; inside ``ifdef ESK_FORMAL`` the single-expression forms
   ``a_fv_skid_behind_main``, ``a_fv_out_stable`` and ``a_fv_ready_when_room``.
   ``esk_axi_slice``: ``esk_axi_handshake_chk`` on both sides (all channels, or AW, W and B with
   ``ReadChannels`` 0), ``a_hold_blocks_aw``, ``a_hold_blocks_ar``, ``a_pending_only_held``,
   ``a_known_after_reset``.

Users
   ``esk_aia_top``: ``i_imsic_axi_slice`` and ``i_aplic_axi_slice`` at the two subordinate
   ports (``hold_i`` tied 0 until the power controller drives it), ``i_msi_axi_slice`` at the
   MSI manager port (``ReadChannels`` 0, ``hold_i`` 0).


Unit tests
----------

Each cell except the wrapper halves, the AXI4 handshake checker and the AXI4 register slice has
a self-checking Verilator testbench in ``dv/unit/common/`` (``tb_<cell>``). The register slice
has no testbench of its own yet; it runs in every top-level test at its three ports, with its
assertions on. The checker has no logic to test; its
assertions run in the top-level tests through the units that instantiate it. The expected
values come from a model in the testbench: a queue (FIFO, crossing), a word array (RAM), a loop
(first-set finder, arbiter), a counter (credit counter), a delay line (synchronizers) or a
sampled enable (clock gate). Every testbench has a cycle or step watchdog, uses ``$urandom`` on
a fixed seed (``+verilator+seed+<n>``), runs with assertions on and from random initial state,
applies a reset under traffic where the cell has a reset, and checks that its coverage goals
(full, empty, flush, bypass, take and give together, resets with a transaction in flight) were
reached. It ends with ``PASS`` or with ``FAIL:`` and a reason and a non-zero exit.
