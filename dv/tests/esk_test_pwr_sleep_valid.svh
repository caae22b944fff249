// esk_test_pwr_sleep_valid: a CSR request valid held at the hart port of a cluster that is asleep,
// and of a cluster held in reset, against QACTIVE and the Q-channel, on both configurations.
//
// Rule under test (architecture specification, "Power and quiesce interfaces",
// hart_req_active): the power controller reads a hart's request valid only while its port is
// open; while the port is closed (cluster asleep) and while the cluster's reset is asserted it is
// low, so a hart that keeps its request valid high on a closed port neither holds QACTIVE high nor
// makes the block deny a quiesce request with cause Csr.
// Stimulus, for the first and the last cluster, on the cluster's first hart, each case held for
// the whole step:
//   asleep    SLEEP = 1, ASLEEP awaited, the hart clock left running and the cluster's reset
//             released (a port that is not isolated), then the hart raises a topei read and
//             holds its request valid high;
//   in reset  the cluster's reset (rst_hart_ni) asserted with the hart clock running, then the
//             request valid raised and held high;
// then the block is left idle, QACTIVE must fall within QactiveAon always-on cycles, and a
// quiesce request must be accepted within the idle bound of esk_test_pwr_base; the fabric clock is
// stopped in Q_STOPPED for a few always-on cycles and the channel left. Asleep: the request
// is kept until the woken cluster's port takes it (SLEEP = 0); in reset: the valid is dropped
// before the reset is released. An MSI and its claim on the hart then show that the port works
// again (scoreboard).
// Checks: QACTIVE low, the accept and its bound, the return to Q_RUN (esk_test_pwr_base); the
// request held at the sleeping cluster's closed port is not taken before the wake, and is taken
// and answered (scoreboard) after it.
class esk_test_pwr_sleep_valid extends esk_test_pwr_base;

  localparam int unsigned QactiveAon = 40;  // QACTIVE terms: 2 A synchronizer, flop, margin

  int unsigned n_cases;

  function new(esk_env env_in);
    super.new(env_in, "pwr_sleep_valid");
    claim(ChkAxiB);
    claim(ChkCsr);
    n_cases = 0;
  endfunction

  // Raises the request valid of hart h on its port while its cluster is in reset (the monitor
  // checks nothing in reset, so the valid may drop there again).
  task hold_valid(int unsigned h);
    esk_csr_item it;
    it = new(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
    @(posedge env.csr_vifs[h].clk_i);
    env.csr_vifs[h].req       <= it.req;
    env.csr_vifs[h].req_valid <= 1'b1;
  endtask

  task drop_valid(int unsigned h);
    @(posedge env.csr_vifs[h].clk_i);
    env.csr_vifs[h].req_valid <= 1'b0;
  endtask

  // The idle block with the held valid: QACTIVE low, a request accepted, deep idle, exit.
  task judge(int unsigned c, string what);
    bit          accepted;
    int unsigned n;
    for (n = 0; n < QactiveAon && env.qch_vif.qactive !== 1'b0; n++) wait_aon(1);
    check(env.qch_vif.qactive === 1'b0, $sformatf(
          "cluster %0d %s with a request valid held at its hart port: QACTIVE high after %0d %s",
          c,
          what,
          QactiveAon,
          "A"
          ));
    request(accepted, 1'b1);
    $display("TEST pwr_sleep_valid: cluster %0d %s: QACTIVE low after %0d A, request %s", c, what,
             n, accepted ? "accepted" : "denied");
    if (accepted) begin
      stop_fabric();
      wait_aon(4 + rnd(8));
    end
    leave();
    n_cases++;
  endtask

  // The request is made by the CSR driver, which holds it until the port takes it: after the
  // wake the access completes and its answer is checked by the scoreboard.
  task asleep_case(int unsigned c);
    int unsigned h;
    esk_csr_item it;
    h = c * cfg.HartsPerCluster;
    env.wait_quiet();
    sleep(c);
    it = new(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
    fork
      env.csr[h].access(it);
    join_none
    while (env.csr_vifs[h].req_valid !== 1'b1) @(posedge env.csr_vifs[h].clk_i);
    wait_aon(4);
    judge(c, "asleep");
    check(it.req_time == 0, $sformatf("hart %0d: a request was taken at a closed port", h));
    wake_up(c);
    while (!it.done) env.wait_fabric(1);
    msi_and_claim(h, esk_pkg::FileM);
  endtask

  task reset_case(int unsigned c);
    int unsigned h;
    h = c * cfg.HartsPerCluster;
    env.wait_quiet();
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[c*cfg.HartsPerCluster+j] = 1'b1;
    end
    #(1 + rnd(int'(env.hart_ps)));
    env.rst_vif.hart_n[c] = 1'b0;
    repeat (4) @(posedge env.csr_vifs[h].clk_i);
    hold_valid(h);
    wait_aon(4);
    judge(c, "in reset");
    drop_valid(h);
    #(1 + rnd(int'(env.hart_ps)));
    env.rst_vif.hart_n[c] = 1'b1;
    while (env.csr_vifs[h].rst_ni !== 1'b1) @(posedge env.csr_vifs[h].clk_i);
    env.wait_fabric(16);
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.release_lines(c * cfg.HartsPerCluster + j, env.sb.csr_bound());
    end
    msi_and_claim(h, esk_pkg::FileM);
  endtask

  virtual task body();
    int unsigned last;
    last = cfg.NumClusters - 1;
    open_file(0, esk_pkg::FileM, 1);
    enable_all_ids(0, esk_pkg::FileM);
    if (last != 0) begin
      open_file(last * cfg.HartsPerCluster, esk_pkg::FileM, 1);
      enable_all_ids(last * cfg.HartsPerCluster, esk_pkg::FileM);
    end
    env.wait_quiet();
    asleep_case(0);
    reset_case(0);
    if (last != 0) begin
      asleep_case(last);
      reset_case(last);
    end
    check(n_cases == ((last != 0) ? 4 : 2), "not every case ran");
  endtask

endclass
