// esk_test_pwr_wake_stopped: the cluster wake with the hart clock stopped, in the release phase
// and after a cluster that was woken goes down again, on both configurations.
//
// Rule under test (architecture specification, "Power and quiesce interfaces", cluster sleep
// state; power controller unit page, "Cluster sleep and wake"): the wake request is raised
// whenever the cluster is asleep and an interrupt is deliverable to one of its harts, in every
// phase of its sleep state (also after SLEEP = 0 while the release waits for the hart clock), and
// a new wake may rise after each acknowledge has fallen.
// Stimulus, for the first and the last cluster, on the cluster's first hart h (its machine file
// with eidelivery 1 and every identity enabled):
//   release  SLEEP = 1, ASLEEP awaited, the cluster powered down (hart clock stopped, cluster
//            reset held); SLEEP = 0 written while it is down, a few always-on cycles, then an
//            MSI to h's file. The wake must rise; the wake responder powers the cluster up, the
//            release ends (ASLEEP reads 0), and the claim returns the identity.
//   again    SLEEP = 1, ASLEEP, power-down, an MSI: the wake, power-up and acknowledge; then the
//            cluster goes down again without SLEEP = 0 (a cluster power controller that powers
//            it off once more), and a second MSI (another identity) arrives. A wake must rise
//            after that power-down; the cluster is powered up again; SLEEP = 0, ASLEEP low, and
//            both identities are claimed.
// Checks: the wake request within WakeAon always-on cycles of the MSI's B (budget 6 F + 4 A of
// the power controller unit page, "Cycle budgets", with margin), the responder's and the bound
// checker's four-phase rules, the cluster powered when it is woken, ASLEEP within PollLimit reads,
// the claims (scoreboard against the reference model, whose wake rule is the one above).
class esk_test_pwr_wake_stopped extends esk_test_pwr_base;

  localparam int unsigned WakeAon = 40;
  localparam int unsigned HandshakeAon = 400;

  int unsigned n_release;
  int unsigned n_again;

  function new(esk_env env_in);
    super.new(env_in, "pwr_wake_stopped");
    claim(ChkAxiB);
    claim(ChkCsr);
    n_release = 0;
    n_again   = 0;
  endfunction

  // Waits for a rise of cluster c's wake request after time t (ps), at most WakeAon always-on
  // cycles; returns whether it came.
  task wait_rise_after(int unsigned c, longint unsigned t, output bit rose);
    rose = 1'b0;
    for (int unsigned n = 0; n < WakeAon && !rose; n++) begin
      wait_aon(1);
      rose = env.wake.rise_time[c] > t;
    end
  endtask

  task wait_handshake(int unsigned c, int unsigned n0);
    for (int unsigned n = 0; n < HandshakeAon && env.wake.wakes[c] <= n0; n++) wait_aon(1);
    check(env.wake.wakes[c] > n0, $sformatf("cluster %0d: the wake handshake did not end", c));
  endtask

  task release_case(int unsigned c);
    int unsigned     h;
    int unsigned     id;
    int unsigned     got;
    int unsigned     w0;
    longint unsigned t;
    bit              rose;
    h  = c * cfg.HartsPerCluster;
    id = rand_id();
    sleep(c);
    env.wake.power_down(c);
    csp_write(OffClctrl + 8 * c, 32'd0);
    wait_aon(4 + rnd(8));
    w0 = env.wake.wakes[c];
    t  = longint'($time);
    env.imsic_msi(h, esk_pkg::FileM, id);
    wait_rise_after(c, t, rose);
    check(rose, $sformatf(
          {
            "cluster %0d: SLEEP = 0 written while powered down (hart clock ",
            "stopped), then an MSI to hart %0d: no wake request"
          },
          c,
          h
          ));
    $display("TEST pwr_wake_stopped: cluster %0d release phase: wake %s", c,
             rose ? "raised" : "missing");
    if (!rose) begin
      // The cluster would never come back: its power controller brings it up alone.
      env.wake.power_up(c);
    end else begin
      wait_handshake(c, w0);
    end
    check(env.wake.powered[c], $sformatf("cluster %0d: not powered up by its wake", c));
    wait_asleep(c, 1'b0);
    cluster_asleep[c] = 1'b0;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.release_lines(c * cfg.HartsPerCluster + j, env.sb.csr_bound());
    end
    env.check_lines();
    env.topei(h, esk_pkg::FileM, 1'b1, got);
    env.check_lines();
    n_release++;
  endtask

  task again_case(int unsigned c);
    int unsigned     h;
    int unsigned     id0;
    int unsigned     id1;
    int unsigned     w0;
    longint unsigned t;
    bit              rose;
    h   = c * cfg.HartsPerCluster;
    id0 = rand_id();
    do id1 = rand_id(); while (id1 == id0);
    sleep(c);
    env.wake.power_down(c);
    w0 = env.wake.wakes[c];
    t  = longint'($time);
    env.imsic_msi(h, esk_pkg::FileM, id0);
    wait_rise_after(c, t, rose);
    check(rose, $sformatf("cluster %0d: no wake request for an MSI while asleep", c));
    wait_handshake(c, w0);
    // Down again, SLEEP still 1: the next interrupt must wake it again.
    env.wake.power_down(c);
    t = longint'($time);
    wait_aon(4 + rnd(8));
    env.imsic_msi(h, esk_pkg::FileM, id1);
    wait_rise_after(c, t, rose);
    if (!rose) wait_aon(WakeAon);
    check(env.wake.rise_time[c] > t, $sformatf(
          {
            "cluster %0d: woken, acknowledged and powered down again with SLEEP = 1, then an MSI: ",
            "no wake request"
          },
          c
          ));
    $display("TEST pwr_wake_stopped: cluster %0d down again: wake %s", c,
             (env.wake.rise_time[c] > t) ? "raised" : "missing");
    if (env.wake.rise_time[c] <= t) env.wake.power_up(c);
    for (int unsigned n = 0; n < HandshakeAon && !env.wake.powered[c]; n++) wait_aon(1);
    check(env.wake.powered[c], $sformatf("cluster %0d: not powered up by its wake", c));
    wake_up(c);
    env.check_lines();
    env.claim_all(h, esk_pkg::FileM);
    env.check_lines();
    n_again++;
  endtask

  virtual task body();
    int unsigned last;
    last = cfg.NumClusters - 1;
    for (int unsigned c = 0; c <= last; c += (last == 0) ? 1 : last) begin
      open_file(c * cfg.HartsPerCluster, esk_pkg::FileM, 1);
      enable_all_ids(c * cfg.HartsPerCluster, esk_pkg::FileM);
    end
    env.wait_quiet();
    for (int unsigned c = 0; c <= last; c += (last == 0) ? 1 : last) begin
      release_case(c);
      again_case(c);
    end
    check(n_release == n_again && n_release != 0, "not every case ran");
  endtask

endclass
