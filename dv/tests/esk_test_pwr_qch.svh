// esk_test_pwr_qch: each Q-channel transition, on both configurations.
//
// Stimulus: with the block idle (after opening hart 0's machine file and the last hart's
// supervisor file): a request accepted with the fabric clock left running, then one accepted
// with the clock stopped for a while, each left again (Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT); a
// request while an MSI write's B is held back by the manager (B ready low), so that the
// ingress never becomes idle: denied after the quiesce timeout (Q_DENIED, Q_CONTINUE). After
// each handshake one MSI, its line and its claim. Last, the two accepts again with light idle
// disabled in pwrctrl, so that the clock gates are open when Q_STOPPED is entered.
// Checks: the Q-channel monitor and the bound power checker on every change; an idle block
// accepts within the bound of esk_test_pwr_base and returns to Q_RUN within its bound; QACTIVE
// is low while the block is idle in Q_RUN and stays low in Q_STOPPED without activity, with the
// clock running or stopped; the busy block denies, and not before the fabric's quiesce timeout
// (1024 fabric cycles, power controller unit page); every legal transition happened; the B,
// CSR and line checks of the scoreboard against the reference model.
class esk_test_pwr_qch extends esk_test_pwr_base;

  localparam int unsigned QuiesceTimeoutF = 1024;

  function new(esk_env env_in);
    super.new(env_in, "pwr_qch");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  // In Q_STOPPED for n always-on cycles without activity: QACTIVE stays low.
  task quiet_stopped(int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      wait_aon(1);
      check(env.qch_vif.qactive === 1'b0, "QACTIVE rose in Q_STOPPED without activity");
      check(qstate() == esk_pkg::QStopped, "the device left Q_STOPPED without QREQn rising");
    end
  endtask

  virtual task body();
    bit              accepted;
    longint unsigned t0;
    esk_axi_item     it;
    int unsigned     hl;
    hl = cfg.NumHarts - 1;
    open_file(0, esk_pkg::FileM, 1);
    open_file(hl, esk_pkg::FileS, 1);
    env.wait_quiet();
    wait_qactive_low();

    // Accept, clock running.
    request(accepted, 1'b1);
    quiet_stopped(10);
    leave();
    msi_and_claim(0, esk_pkg::FileM);
    env.wait_quiet();
    wait_qactive_low();

    // Accept, clock stopped.
    request(accepted, 1'b1);
    stop_fabric();
    quiet_stopped(40 + rnd(40));
    leave();
    msi_and_claim(hl, esk_pkg::FileS);
    env.wait_quiet();
    wait_qactive_low();

    // Deny: an MSI write whose B the manager does not take keeps the ingress busy.
    env.imsic.drv.bready_pct = 0;
    it = esk_axi_item::new_write1(env.rand_id(), env.file_addr(0, esk_pkg::FileM), 3'd2,
                                  {32'd0, 32'(rand_id())}, 8'h0F);
    env.axi_send(PortImsic, it);
    while (env.imsic.drv.aw_q.size() != 0 || env.imsic.drv.w_q.size() != 0) env.wait_fabric(1);
    env.wait_fabric(16);
    t0 = aon_now();
    request(accepted);
    check(!accepted, "a block with a B outstanding accepted the quiesce request");
    check(
        (aon_now() - t0) * env.aon_ps >= QuiesceTimeoutF * env.fabric_ps, $sformatf(
        "the deny came %0d always-on cycles after QREQn, before the quiesce timeout", aon_now() - t0
        ));
    env.imsic.drv.bready_pct = 75;
    leave();
    while (!it.done) env.wait_fabric(1);
    env.check_lines();
    env.topei(0, esk_pkg::FileM, 1'b1, hl);
    env.wait_quiet();
    wait_qactive_low();

    // Accept again after the deny.
    request(accepted, 1'b1);
    stop_fabric();
    quiet_stopped(20);
    leave();
    msi_and_claim(0, esk_pkg::FileM);
    env.wait_quiet();

    // Light idle disabled (pwrctrl 0): every clock gate stays open into Q_STOPPED; accepts with
    // the clock running and stopped, then light idle enabled again.
    csp_write(32'(esk_model_pkg::MCspPwrctrl), 32'd0);
    env.wait_quiet();
    wait_qactive_low();
    request(accepted, 1'b1);
    quiet_stopped(10);
    leave();
    env.wait_quiet();
    wait_qactive_low();
    request(accepted, 1'b1);
    stop_fabric();
    quiet_stopped(20);
    leave();
    msi_and_claim(hl, esk_pkg::FileS);
    csp_write(32'(esk_model_pkg::MCspPwrctrl), 32'd1);
    env.wait_quiet();
    check_all_transitions();
  endtask

endclass
