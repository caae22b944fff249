// esk_test_pwr_fab_reset: the fabric reset alone (rst_fabric_ni, the always-on reset and the
// cluster resets left high) in each state of a quiesce handshake, on both configurations.
//
// Rule under test: a fabric reset at any point of a quiesce handshake leaves the Q-channel able
// to complete the handshake and return to Q_RUN, and no interrupt is lost.
// Stimulus, per step (the block set up again after each reset: source 1 in Edge1, MSI delivery
// mode, aimed at hart 0's machine file; every identity of that file enabled): an MSI and an edge
// of source 1 delivered and claimed; then a quiesce request and the fabric reset, asserted at a
// time not aligned to any clock, held FabResetHoldPs and released:
//   Q_REQUEST  before the decision: an MSI write whose B the manager holds back keeps the fabric
//              deciding (it cannot accept, and the quiesce timeout is far), and the reset comes
//              EngageAon always-on cycles after QREQn fell;
//   Q_STOPPED  after an accept, with the fabric clock stopped (asserted and released while it is
//              stopped), then QREQn raised;
//   Q_EXIT     after an accept with the clock running, k always-on cycles and a random part of
//              one after QREQn rose, for k = 0, 1, ... up to ExitSweep - 1 or until the exit
//              sequence has ended before the reset (that step then has no reset and the sweep
//              stops), so that the reset meets each stage of the exit sequence.
// After the reset the request is answered and left (the clock controller's usual sequence);
// then an MSI and an edge of source 1 are delivered and claimed, and a new idle request is
// accepted and left within the bounds of an idle block.
// Checks: the request is answered within the bound below of the reset's release, and the
// Q-channel is back in Q_RUN within that bound of the release (or of QREQn rising, whichever
// is later); every transition legal (Q-channel monitor, bound checker); every B, R, CSR response
// and line against the reference model, which is reset with the fabric (every file and domain
// of the block is in the fabric's reset domain; the wired inputs keep their levels), so the
// interrupts before the reset are claimed before it and those after it are delivered and
// claimed. The bound: the quiesce timeout (QuiesceTimeout fabric cycles, power controller unit
// page, "Fixed constants"), plus the idle block's accept and exit bounds of esk_test_pwr_base.
// A step whose handshake does not complete is reported as a mismatch and the whole block is
// then reset (every reset input, QREQn high while the always-on reset is asserted) so that the
// next step runs.
class esk_test_pwr_fab_reset extends esk_test_pwr_base;

  localparam int unsigned QuiesceTimeoutF = 1024;
  localparam int unsigned EngageAon = 20;  // as in pwr_status: the request engaged and held
  localparam int unsigned FabResetHoldPs = 20000;
  localparam int unsigned ExitSweep = 12;  // always-on cycles; the exit takes about 8

  typedef enum int unsigned {
    StepRequest = 0,
    StepStopped = 1,
    StepExit    = 2
  } step_e;

  longint unsigned bound_ps;
  int unsigned     id;
  int unsigned     hung;
  int unsigned     exit_resets;  // resets that met Q_EXIT
  bit              exit_ended;  // the exit had ended before the reset of the last Q_EXIT step

  function new(esk_env env_in);
    super.new(env_in, "pwr_fab_reset");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    hung        = 0;
    exit_resets = 0;
    exit_ended  = 1'b0;
  endfunction

  static function string step_name(step_e s);
    case (s)
      StepRequest: return "Q_REQUEST";
      StepStopped: return "Q_STOPPED";
      default:     return "Q_EXIT";
    endcase
  endfunction

  task setup();
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, 1, esk_pkg::SmEdge1, 0, 0, id);
    open_file(0, esk_pkg::FileM, id);
    enable_all_ids(0, esk_pkg::FileM);
    env.wait_quiet();
    env.check_lines();
  endtask

  // An MSI and an edge of source 1, each delivered to hart 0's machine file and claimed.
  task interrupts();
    int unsigned got;
    msi_and_claim(0, esk_pkg::FileM);
    env.wire_set(1, 1'b1, 1'b1);
    env.wait_quiet();
    env.check_lines();
    env.topei(0, esk_pkg::FileM, 1'b1, got);
    check(got == id, $sformatf("the edge of source 1 claimed as identity %0d, expected %0d", got, id
          ));
    env.wire_set(1, 1'b0, 1'b1);
    wait_aon(6);
    env.wait_quiet();
    env.check_lines();
  endtask

  // The fabric reset alone; returns the time of its release. The ports' transactions are dropped
  // and the model is reset with the fabric.
  task fabric_reset(output longint unsigned t_release);
    #($urandom_range(1999) + 1);
    env.rst_vif.fabric_n = 1'b0;
    $display("[%0t ps] fabric reset asserted in %s", $time, esk_qch_monitor::state_name(qstate()));
    env.sb.lines_armed = 1'b0;
    env.wait_fabric(2);
    env.imsic.drv.flush();
    env.aplic.drv.flush();
    env.imsic.drv.bready_pct = 75;
    env.sb.reset(1'b1);
    for (int unsigned s = 1; s <= cfg.NumSources; s++) env.sb.model.wire_set(s, env.wires.level(s));
    hold_lines();
    #(FabResetHoldPs);
    env.rst_vif.fabric_n = 1'b1;
    t_release            = longint'($time);
    env.sb.lines_armed   = 1'b1;
  endtask

  function bit answered();
    return env.qch_vif.qacceptn === 1'b0 || env.qch_vif.qdeny === 1'b1;
  endfunction

  // The whole block reset after a handshake that did not complete.
  task recover(string what);
    int unsigned n;
    hung++;
    $display("[%0t ps] %s: the handshake did not complete; the whole block is reset", $time, what);
    fork
      env.reset_block(n);
      begin
        wait (env.rst_vif.aon_n === 1'b0);
        #1;
        env.qch_vif.qreqn = 1'b1;
        env.clk.start_fabric();
        env.pwr_cov.fabric_stopped = 1'b0;
        env.qch.drv.busy           = 1'b0;
      end
    join
  endtask

  // Q_RUN within the bound of t_ref; returns whether it came.
  task await_run(longint unsigned t_ref, string what, output bit ok);
    longint unsigned limit;
    limit = t_ref + bound_ps;
    while (!env.qch.drv.in_run() && longint'($time) <= limit) wait_aon(1);
    ok = env.qch.drv.in_run();
    check(ok, $sformatf(
          "%s: no return to Q_RUN within %0d ps of the fabric reset's release", what, bound_ps));
  endtask

  task step(step_e s, int unsigned k = 0);
    esk_axi_item     it;
    bit              accepted;
    bit              ok;
    longint unsigned t_rel;
    longint unsigned t_ref;
    string           what;
    what = (s == StepExit) ? $sformatf("fabric reset in Q_EXIT, %0d always-on cycles in", k) :
        $sformatf("fabric reset in %s", step_name(s));
    interrupts();
    env.wait_quiet();
    wait_qactive_low();
    hold_lines();
    t_rel = 0;
    ok    = 1'b1;
    case (s)
      StepRequest: begin
        hold_b(it);
        fork
          env.qch.drv.request(accepted);
          begin
            wait_aon(EngageAon);
            check(qstate() == esk_pkg::QRequest, $sformatf(
                  "%s: the request was answered before the reset (state %s)",
                  what,
                  esk_qch_monitor::state_name(
                      qstate()
                  )
                  ));
            fabric_reset(t_rel);
          end
        join
        ok = answered() && longint'($time) <= t_rel + bound_ps + env.aon_ps;
        check(ok, $sformatf(
              "%s: no answer within %0d ps of the fabric reset's release", what, bound_ps));
        if (ok) begin
          if (!env.clk.fabric_running()) env.clk.start_fabric();
          t_ref = longint'($time);
          env.qch.drv.leave();
          await_run(t_ref > t_rel ? t_ref : t_rel, what, ok);
        end
      end
      StepStopped: begin
        request(accepted, 1'b1);
        stop_fabric();
        wait_aon(2 + rnd(8));
        fabric_reset(t_rel);
        wait_aon(2 + rnd(8));
        t_ref = longint'($time);
        env.qch.drv.leave();
        env.pwr_cov.fabric_stopped = 1'b0;
        await_run(t_ref, what, ok);
      end
      default: begin
        request(accepted, 1'b1);
        fork
          env.qch.drv.leave();
          begin
            wait (env.qch_vif.qreqn === 1'b1);
            #(longint'(k) * env.aon_ps + 1 + rnd(int'(env.aon_ps) - 2));
            exit_ended = (qstate() != esk_pkg::QExit);
            if (!exit_ended) begin
              exit_resets++;
              fabric_reset(t_rel);
            end
          end
        join
        if (!exit_ended) await_run(t_rel, what, ok);
      end
    endcase
    if (!ok) begin
      recover(what);
    end
    $display("[%0t ps] %s: %s", $time, what, ok ? "handshake completed" : "handshake hung");
    release_lines();
    setup();
    interrupts();
    // The Q-channel works as before: an idle request accepted and left within its bounds.
    wait_qactive_low();
    request(accepted, 1'b1);
    leave();
    env.wait_quiet();
  endtask

  virtual task body();
    bound_ps = longint'(QuiesceTimeoutF) * env.fabric_ps +
        longint'(AcceptBound + LeaveBound) * env.aon_ps;
    // The driver's own limits beyond the bound, so that a hang is reported here first.
    env.qch.drv.answer_limit = int'(bound_ps / env.aon_ps) + EngageAon + 40;
    env.qch.drv.leave_limit = int'(bound_ps / env.aon_ps) + 40;
    id = rand_id();
    setup();
    step(StepRequest);
    step(StepStopped);
    for (int unsigned k = 0; k < ExitSweep && !exit_ended; k++) step(StepExit, k);
    $display("[%0t ps] %0d of %0d handshakes hung after a fabric reset (%0d in Q_EXIT)", $time,
             hung, 2 + exit_resets, exit_resets);
    check(exit_resets != 0, "no fabric reset met Q_EXIT");
  endtask

endclass
