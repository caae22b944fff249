// esk_test_pwr_status: pwrstatus and its denial cause after every kind of deny, and the cluster
// status, read over the APLIC port and judged against the reference model, on both
// configurations.
//
// Stimulus: source 1 in Edge1, MSI delivery mode, aimed at hart 0's machine file, whose
// identities are all enabled. First pwrstatus after reset, with light idle enabled and disabled
// in pwrctrl, and clstatus of every cluster. Then an accept and one deny of each cause of the
// register specification ("Control and status page", pwrstatus in detail), each provoked so that
// only that cause can be recorded: Busy (an MSI write whose B the manager holds back keeps the
// ingress busy past the quiesce timeout); AxiImsic, AxiAplic and Edge (the same held B keeps the
// fabric in its decision, and an MSI, an APLIC read or a wired edge of source 1 comes once the
// request has engaged); Csr (a CSR request of hart 0 taken at its port, its cluster's clock stopped
// right after that edge, so that its request-active flop stays high); Wake (the last cluster
// asleep, an MSI to its first hart, its power controller slow to acknowledge the wake request);
// Late (a CSR request of hart 0 swept
// over the cycles around the accept, one ns a step: the always-on synchronizer may miss a
// request that the crossing takes at once, which the fabric then reports through its busy level
// after its accept; power controller unit page, "Known limits"). After each answer pwrstatus is
// read in Q_DENIED (before QREQn rises), again in Q_RUN, and after the next accept (the cause
// kept); during the wake step clstatus is read asleep, with the wake request raised, after its
// handshake and after SLEEP = 0.
// Checks: every pwrstatus and clstatus read against the model, which is given the answers seen
// at the Q-channel port and the causes the step can have provoked (the cause of a Late step is
// Csr or Late, judged as a set); every deny step ends in a deny, the idle requests in an accept;
// the Late sweep produces cause Late at least once; every B, R, CSR response and line against
// the model.
class esk_test_pwr_status extends esk_test_pwr_base;

  // Fabric cycles of the quiesce timeout (power controller unit page, "Fixed constants").
  localparam int unsigned QuiesceTimeoutF = 1024;
  // Always-on cycles after QREQn falls by which the request has engaged and the ports are held:
  // synchronizer 2 A, ArmGap 4 A, the arm 1 A, the hold 2 F (unit page, "Cycle budgets"), with
  // margin; the racing events come then, far before the quiesce timeout.
  localparam int unsigned EngageAon = 20;
  localparam int unsigned WakeLimitAon = 200;  // always-on cycles for the wake request to rise
  // The Late sweep: CSR requests from LateLeadPs before the reference accept to LateLagPs after
  // it, one step apart.
  localparam int unsigned LateLeadPs = 60000;
  localparam int unsigned LateLagPs = 10000;
  localparam int unsigned LateStepPs = 1000;
  localparam int unsigned LateOffsetPs = 3000;  // QREQn falls this long after an always-on edge

  int unsigned id;
  int unsigned n_late;
  int unsigned n_csr_in_sweep;

  function new(esk_env env_in);
    super.new(env_in, "pwr_status");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    n_late         = 0;
    n_csr_in_sweep = 0;
  endfunction

  static function logic [15:0] cause_bit(int unsigned cause);
    return 16'(1) << cause;
  endfunction

  // pwrstatus with the Q-channel in state (pwrstatus encoding); compared by the scoreboard, the
  // cause also against the model's set; returns the cause read.
  task read_status(int unsigned state, string what, output int unsigned cause);
    logic [31:0] v;
    env.sb.model.csp.pwr_state_set(state);
    csp_read(OffPwrstatus, v);
    cause = 32'(v[esk_model_pkg::MPwrCauseLsb+:4]);
    $display("[%0t ps] pwrstatus %s: 0x%08h (state %0d, light idle %0d, denied %0d, cause %0d)",
             $time, what, v, v[2:0], v[esk_model_pkg::MPwrLightIdle], v[esk_model_pkg::MPwrDenied],
             cause);
    check(env.sb.model.csp.pwr_cause_allowed(cause), $sformatf(
          "pwrstatus %s: denial cause %0d, expected one of the set 0x%04h",
          what,
          cause,
          env.sb.model.csp.pwr_causes
          ));
    env.pwr_cov.sample_status(32'(v[2:0]), v[esk_model_pkg::MPwrDenied], cause);
  endtask

  // clstatus of cluster c, settled: compared by the scoreboard (ASLEEP, WAKE, PENDING).
  task read_clstatus(int unsigned c, string what);
    logic [31:0] v;
    env.sb.model.csp.cl_settle(c);
    csp_read(OffClstatus + 8 * c, v);
    $display("[%0t ps] clstatus[%0d] %s: 0x%08h", $time, c, what, v);
    env.pwr_cov.sample_clstatus(v[esk_model_pkg::MClAsleep], v[esk_model_pkg::MClWake],
                                v[esk_model_pkg::MClPending]);
  endtask

  // After a deny: pwrstatus in Q_DENIED, QREQn raised, pwrstatus in Q_RUN.
  task after_deny(logic [15:0] causes, string what);
    int unsigned cause;
    env.sb.model.csp.pwr_answer(1'b0, causes);
    read_status(esk_model_pkg::MQDenied, {what, ", in Q_DENIED"}, cause);
    leave();
    read_status(esk_model_pkg::MQRun, {what, ", back in Q_RUN"}, cause);
  endtask

  // An idle request, accepted; pwrstatus in Q_RUN after it.
  task accept_idle(string what);
    bit          accepted;
    int unsigned cause;
    env.wait_quiet();
    wait_qactive_low();
    hold_lines();
    request(accepted, 1'b1);
    env.sb.model.csp.pwr_answer(1'b1);
    leave();
    release_lines();
    read_status(esk_model_pkg::MQRun, {"after an accept, ", what}, cause);
  endtask

  // Claims everything of hart 0's machine file and returns source 1 low.
  task drain();
    env.wait_quiet();
    release_lines();
    env.check_lines();
    env.claim_all(0, esk_pkg::FileM, cfg.NumIds + 1);
    if (env.wires.level(1)) begin
      env.wire_set(1, 1'b0, 1'b1);
      wait_aon(6);
    end
    env.wait_quiet();
    env.check_lines();
    wait_qactive_low();
  endtask

  task deny_busy();
    esk_axi_item     it;
    bit              accepted;
    longint unsigned t0;
    hold_lines();
    hold_b(it);
    t0 = aon_now();
    request(accepted);
    check(!accepted, "a block with a B outstanding accepted the quiesce request");
    check(
        (aon_now() - t0) * env.aon_ps >= QuiesceTimeoutF * env.fabric_ps, $sformatf(
        "the deny came %0d always-on cycles after QREQn, before the quiesce timeout", aon_now() - t0
        ));
    release_b(it);
    after_deny(cause_bit(esk_model_pkg::MDenyBusy), "cause Busy");
    drain();
  endtask

  typedef enum int unsigned {
    RaceImsic = 0,
    RaceAplic = 1,
    RaceEdge  = 2
  } race_e;

  // The fabric held in its decision by a B held back; the racing event once engaged.
  task deny_race(race_e r);
    esk_axi_item it;
    esk_axi_item it2;
    bit          accepted;
    int unsigned cause;
    string       what;
    hold_lines();
    hold_b(it);
    it2 = null;
    fork
      request(accepted);
      begin
        wait_aon(EngageAon);
        case (r)
          RaceImsic: begin
            it2 = esk_axi_item::new_write1(
                env.rand_id(),
                env.file_addr(
                    0, esk_pkg::FileM
                ),
                3'd2,
                {
                  32'd0, 32'(rand_id())
                },
                8'h0F
            );
            env.axi_send(PortImsic, it2);
          end
          RaceAplic: begin
            it2 = esk_axi_item::new_read(env.rand_id(), env.aplic_addr(0, OffDomaincfg), 8'd0, 3'd2,
                                         esk_pkg::AxiBurstIncr);
            env.axi_send(PortAplic, it2);
          end
          default: env.wire_set(1, 1'b1, 1'b1);
        endcase
      end
    join
    case (r)
      RaceImsic: begin
        cause = esk_model_pkg::MDenyAxiImsic;
        what  = "cause AxiImsic";
      end
      RaceAplic: begin
        cause = esk_model_pkg::MDenyAxiAplic;
        what  = "cause AxiAplic";
      end
      default: begin
        cause = esk_model_pkg::MDenyEdge;
        what  = "cause Edge";
      end
    endcase
    check(!accepted, $sformatf("a request raced by the event of %s was accepted", what));
    if (accepted) begin
      env.sb.model.csp.pwr_answer(1'b1);
      leave();
      release_b(it);
    end else begin
      after_deny(cause_bit(cause), what);
      release_b(it);
    end
    if (it2 != null) begin
      while (!it2.done) env.wait_fabric(1);
    end
    drain();
  endtask

  // A CSR request of hart 0 held at the port: its cluster's clock stops right after the
  // request rose, before the crossing can take it.
  task deny_csr();
    bit                 accepted;
    int unsigned        c;
    int unsigned        cause;
    logic        [63:0] v;
    c = 0;  // hart 0's cluster
    hold_lines();
    fork
      env.ireg_read(0, esk_pkg::FileM, esk_pkg::IselEithreshold, v);
      begin
        // The request rises at a hart clock edge (nonblocking); the power controller sees it
        // through the CSR channel's request-active flop, loaded at the next hart edge
        // (architecture specification, "Power and quiesce interfaces", hart_req_active), which
        // is the request's handshake; the clock stops before the edge after that, so the
        // request-active flop stays high and the answer waits in the crossing.
        do begin
          @(posedge env.csr_vifs[0].clk_i);
          #1;
        end while (env.csr_vifs[0].req_valid !== 1'b1);
        @(posedge env.csr_vifs[0].clk_i);
        #1;
        env.clk.stop_hart(c);
        wait_aon(4);
        request(accepted);
        check(!accepted, "a request with a CSR request waiting at a hart port was accepted");
        if (accepted) begin
          env.sb.model.csp.pwr_answer(1'b1);
        end else begin
          env.sb.model.csp.pwr_answer(1'b0, cause_bit(esk_model_pkg::MDenyCsr));
          read_status(esk_model_pkg::MQDenied, "cause Csr, in Q_DENIED", cause);
        end
        env.clk.start_hart(c);
      end
    join
    leave();
    read_status(esk_model_pkg::MQRun, "cause Csr, back in Q_RUN", cause);
    drain();
  endtask

  // The last cluster asleep with a wake request that its power controller does not acknowledge.
  task deny_wake();
    int unsigned c;
    int unsigned h;
    int unsigned w0;
    int unsigned wid;
    bit          accepted;
    c   = cfg.NumClusters - 1;
    h   = c * cfg.HartsPerCluster;
    wid = rand_id();
    open_file(h, esk_pkg::FileM, wid);
    env.wait_quiet();
    env.check_lines();
    read_clstatus(c, "awake, nothing pending");
    sleep(c);
    read_clstatus(c, "asleep, nothing pending");
    env.wake.hold_ack[c] = 1'b1;
    w0                   = env.wake.wakes[c];
    env.imsic_msi(h, esk_pkg::FileM, wid);
    for (int unsigned n = 0; n < WakeLimitAon && env.wake_vif.wake_req[c] !== 1'b1; n++) begin
      wait_aon(1);
    end
    check(env.wake_vif.wake_req[c] === 1'b1, $sformatf(
          "cluster %0d: no wake request for an MSI while asleep", c));
    env.wait_fabric(16);
    read_clstatus(c, "asleep, wake request raised and not acknowledged");
    hold_lines();
    request(accepted);
    check(!accepted, "a request with a cluster wake in progress was accepted");
    if (accepted) begin
      env.sb.model.csp.pwr_answer(1'b1);
      leave();
    end else begin
      after_deny(cause_bit(esk_model_pkg::MDenyWake), "cause Wake");
    end
    env.wake.hold_ack[c] = 1'b0;
    for (int unsigned n = 0; n < WakeLimitAon && env.wake.wakes[c] == w0; n++) wait_aon(1);
    check(env.wake.wakes[c] != w0, $sformatf("cluster %0d: the wake handshake did not end", c));
    env.sb.model.csp.cl_wake_acked(c);
    env.wait_fabric(16);
    read_clstatus(c, "asleep after the wake handshake");
    wake_up(c);
    read_clstatus(c, "awake, interrupt pending");
    release_lines();
    env.check_lines();
    env.claim_all(h, esk_pkg::FileM, cfg.NumIds + 1);
    env.wait_quiet();
    env.check_lines();
    read_clstatus(c, "awake, claimed");
    wait_qactive_low();
  endtask

  // The CSR request swept over the accept; returns when a Late was seen or the sweep ended.
  task late_sweep();
    bit                     accepted;
    longint unsigned        t_q;
    longint unsigned        t_acc;
    longint unsigned        lead;
    int unsigned            think;
    int unsigned            cause;
    int unsigned            steps;
    logic            [63:0] v;
    // Reference: an idle request at a fixed phase of the always-on clock, and its accept time.
    env.wait_quiet();
    wait_qactive_low();
    wait_aon(10);
    hold_lines();
    fork
      env.qch.drv.request_at(LateOffsetPs, accepted);
      begin
        @(negedge env.qch_vif.qreqn);
        t_q = longint'($time);
        wait (env.qch_vif.qacceptn === 1'b0 || env.qch_vif.qdeny === 1'b1);
        t_acc = longint'($time);
      end
    join
    check(accepted, "the idle reference request of the Late sweep was denied");
    lead = t_acc - t_q;
    env.sb.model.csp.pwr_answer(1'b1);
    leave();
    release_lines();
    $display("[%0t ps] Late sweep: the idle accept comes %0d ps after QREQn", $time, lead);
    think                    = env.csr[0].drv.think_max;
    env.csr[0].drv.think_max = 0;
    steps                    = (LateLeadPs + LateLagPs) / LateStepPs;
    for (int unsigned k = 0; k <= steps && n_late == 0; k++) begin
      longint unsigned off;
      off = (lead > 64'(LateLeadPs) ? lead - 64'(LateLeadPs) : 0) + longint'(k) * LateStepPs;
      env.wait_quiet();
      wait_qactive_low();
      wait_aon(10);
      hold_lines();
      fork
        env.qch.drv.request_at(LateOffsetPs, accepted);
        begin
          @(negedge env.qch_vif.qreqn);
          #(off);
          env.ireg_read(0, esk_pkg::FileM, esk_pkg::IselEithreshold, v);
        end
      join
      if (accepted) begin
        env.sb.model.csp.pwr_answer(1'b1);
        leave();
      end else begin
        env.sb.model.csp.pwr_answer(1'b0, cause_bit(esk_model_pkg::MDenyCsr) | cause_bit(
                                    esk_model_pkg::MDenyLate));
        read_status(esk_model_pkg::MQDenied, $sformatf(
                    "CSR request %0d ps after QREQn, in Q_DENIED", off), cause);
        if (cause == esk_model_pkg::MDenyLate) n_late++;
        else n_csr_in_sweep++;
        leave();
        read_status(esk_model_pkg::MQRun, "Late sweep, back in Q_RUN", cause);
      end
      release_lines();
    end
    env.csr[0].drv.think_max = think;
    $display("[%0t ps] Late sweep: %0d denies with cause Late, %0d with cause Csr", $time, n_late,
             n_csr_in_sweep);
    check(n_late != 0, "no CSR request racing the accept was denied with cause Late");
  endtask

  virtual task body();
    int unsigned cause;
    id                           = rand_id();
    env.sb.model.csp.pwr_checked = 1'b1;
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, 1, esk_pkg::SmEdge1, 0, 0, id);
    open_file(0, esk_pkg::FileM, id);
    enable_all_ids(0, esk_pkg::FileM);
    env.wait_quiet();
    wait_qactive_low();

    // After reset: Q_RUN, nothing denied, cause None; light idle active while enabled and idle.
    env.sb.model.csp.pwr_idle_known = 1'b1;
    read_status(esk_model_pkg::MQRun, "after reset, light idle enabled", cause);
    csp_write(esk_model_pkg::MCspPwrctrl, 32'd0);
    env.wait_fabric(8);
    read_status(esk_model_pkg::MQRun, "after reset, light idle disabled", cause);
    csp_write(esk_model_pkg::MCspPwrctrl, 32'd1);
    env.wait_fabric(8);
    env.sb.model.csp.pwr_idle_known = 1'b1;
    read_status(esk_model_pkg::MQRun, "after reset, light idle enabled again", cause);
    env.sb.model.csp.pwr_idle_known = 1'b0;
    for (int unsigned c = 0; c < cfg.NumClusters; c++) read_clstatus(c, "after reset");

    accept_idle("before any deny");
    deny_busy();
    accept_idle("after the deny Busy (the cause kept)");
    deny_race(RaceImsic);
    accept_idle("after the deny AxiImsic");
    deny_race(RaceAplic);
    accept_idle("after the deny AxiAplic");
    deny_race(RaceEdge);
    accept_idle("after the deny Edge");
    deny_csr();
    accept_idle("after the deny Csr");
    deny_wake();
    accept_idle("after the deny Wake");
    late_sweep();
    drain();
    accept_idle("at the end");
    msi_and_claim(0, esk_pkg::FileM);
    env.wait_quiet();
  endtask

endclass
