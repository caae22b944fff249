// esk_test_pwr_wake: cluster sleep, power-down and wake, and the interrupt-to-wake figure, on
// both configurations.
//
// Stimulus: for the first and the last cluster, on its first hart's machine file (eidelivery 1,
// identity enabled): SLEEP = 1 in clctrl (control and status page), ASLEEP awaited in clstatus,
// the cluster powered down (hart clock stopped, cluster reset held); an MSI to that file; the
// wake responder powers the cluster up and acknowledges; SLEEP = 0, ASLEEP awaited low; the
// claim. Then the repeated wake: asleep again, an MSI wakes it, and while the interrupt stays
// deliverable and the cluster ASLEEP a new request follows the acknowledge; after SLEEP = 0 has
// released the cluster no request follows (one in progress at the release may end). Then an
// interrupt already deliverable when the cluster goes to sleep wakes it at once. Last, from deep
// idle: the cluster asleep, the block in Q_STOPPED with the fabric clock stopped, a wired edge of
// source 1 (aimed at that file): QACTIVE, the clock restarts, the wake request rises.
// Checks: the page's B and R responses (OKAY) and ASLEEP within PollLimit reads; the wake
// responder's and the bound checker's four-phase rules; a new wake after the acknowledge while
// ASLEEP and deliverable, none after the release;
// the wake raised for an interrupt pending at sleep; the claim returns the MSI's identity
// (scoreboard against the reference model); the MSI handshake to wake_req_o time, printed as
// PERF pwr_wake_msi in picoseconds against the budget 6 F + 4 A of the power controller unit
// page, "Cycle budgets".
class esk_test_pwr_wake extends esk_test_pwr_base;

  localparam int unsigned NoWakeAon = 60;

  int unsigned     worst_ps;
  longint unsigned hs_time;

  function new(esk_env env_in);
    super.new(env_in, "pwr_wake");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    worst_ps = 0;
  endfunction

  // Waits for the wake count of cluster c to reach n (the four-phase handshake done).
  task wait_wakes(int unsigned c, int unsigned n, string what);
    for (int unsigned k = 0; k < 400 && env.wake.wakes[c] < n; k++) wait_aon(1);
    check(env.wake.wakes[c] >= n, $sformatf("cluster %0d: no wake for %s", c, what));
  endtask

  // An MSI to hart h's machine file; keeps the time of its AW/W handshake (the AW handshake of a
  // single-beat write with W first or together).
  task msi_timed(int unsigned h, int unsigned id);
    esk_axi_item it;
    it = esk_axi_item::new_write1(env.rand_id(), env.file_addr(h, esk_pkg::FileM), 3'd2,
                                  {32'd0, 32'(id)}, 8'h0F);
    fork
      env.axi(PortImsic, it);
      begin
        do
        @(posedge env.imsic_vif.clk_i);
        while (!(env.imsic_vif.req.w_valid && env.imsic_vif.rsp.w_ready));
        hs_time = longint'($time);
      end
    join
  endtask

  task one_cluster(int unsigned c);
    int unsigned h;
    int unsigned id;
    int unsigned got;
    int unsigned w0;
    int unsigned dt;
    h  = c * cfg.HartsPerCluster;
    id = rand_id();
    open_file(h, esk_pkg::FileM, id);
    enable_all_ids(h, esk_pkg::FileM);
    env.wait_quiet();

    // Sleep, power down, MSI, wake.
    sleep(c);
    env.wake.power_down(c);
    w0 = env.wake.wakes[c];
    msi_timed(h, id);
    wait_wakes(c, w0 + 1, "an MSI while asleep");
    if (env.wake.rise_time[c] > hs_time) begin
      dt = int'(env.wake.rise_time[c] - hs_time);
      if (dt > worst_ps) worst_ps = dt;
    end
    wake_up(c);
    env.check_lines();
    env.topei(h, esk_pkg::FileM, 1'b1, got);
    env.check_lines();

    // A new wake after each acknowledge while the cluster is ASLEEP with an interrupt
    // deliverable; none once SLEEP = 0 has released it.
    sleep(c);
    env.wake.power_down(c);
    w0 = env.wake.wakes[c];
    env.imsic_msi(h, esk_pkg::FileM, id);
    wait_wakes(c, w0 + 1, "the first MSI of a sleep period");
    env.imsic_msi(h, esk_pkg::FileM, (id % (cfg.NumIds - 1)) + 1);
    wait_wakes(c, w0 + 2, "the interrupt still deliverable after the first acknowledge");
    wake_up(c);
    w0 = env.wake.wakes[c];
    wait_aon(NoWakeAon);
    check(env.wake.wakes[c] <= w0 + 1 && env.wake_vif.wake_req[c] !== 1'b1, $sformatf(
          "cluster %0d: wake requests after SLEEP = 0 released it", c));
    env.claim_all(h, esk_pkg::FileM);
    env.check_lines();

    // Deliverable at sleep: the wake at once.
    env.imsic_msi(h, esk_pkg::FileM, id);
    env.check_lines();
    w0 = env.wake.wakes[c];
    sleep(c);
    wait_wakes(c, w0 + 1, "an interrupt pending when the cluster went to sleep");
    wake_up(c);
    env.claim_all(h, esk_pkg::FileM);
    env.check_lines();
  endtask

  task from_deep_idle(int unsigned c);
    int unsigned h;
    int unsigned id;
    int unsigned w0;
    bit          accepted;
    h  = c * cfg.HartsPerCluster;
    id = rand_id();
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, 1, esk_pkg::SmEdge1, h, 0, id);
    open_file(h, esk_pkg::FileM, id);
    env.wait_quiet();
    sleep(c);
    env.wake.power_down(c);
    wait_qactive_low();
    w0 = env.wake.wakes[c];
    request(accepted, 1'b1);
    stop_fabric();
    wait_aon(5);
    env.wire_set(1, 1'b1, 1'b1);
    env.qch.drv.dwell(50);
    check(env.qch_vif.qactive === 1'b1, "a wired edge in deep idle raised no QACTIVE");
    leave();
    wait_wakes(c, w0 + 1, "a wired edge in deep idle");
    wake_up(c);
    env.check_lines();
    env.claim_all(h, esk_pkg::FileM);
    env.wire_set(1, 1'b0, 1'b1);
    env.wait_quiet();
  endtask

  virtual task body();
    int unsigned budget_ps;
    env.wait_quiet();
    one_cluster(0);
    if (cfg.NumClusters > 1) one_cluster(cfg.NumClusters - 1);
    from_deep_idle(0);
    budget_ps = 6 * int'(env.fabric_ps) + 4 * int'(env.aon_ps);
    $display("PERF pwr_wake_msi %0d ps target %0d", worst_ps, budget_ps);
    check(worst_ps != 0 && worst_ps <= budget_ps, $sformatf(
          "MSI handshake to wake request %0d ps (budget 6 F + 4 A, %0d ps)", worst_ps, budget_ps));
  endtask

endclass
