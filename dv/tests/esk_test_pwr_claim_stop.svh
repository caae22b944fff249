// esk_test_pwr_claim_stop: a cluster powering down with a claim crossing while an MSI
// re-sets the claimed identity, with the hart clock stopped during the cluster quiesce, on both
// configurations.
//
// Rule under test (architecture specification, "Atomic claim" and "Power and quiesce
// interfaces"; the requirements' corner cases "a claim in the same cycle an MSI re-sets that
// identity" and "a cluster powering down with a claim crossing"): a claim whose answer its hart
// took is never re-pended, one whose answer it did not take is rolled back (the identity pending
// again), and a set of the identity around the claim is either consumed by it or left pending by
// the port-level contract of "Atomic claim", never lost and never counted twice; with the hart
// clock stopped the cluster quiesce completes on its time-out (hart CSR channel unit page,
// "Clocks, resets, quiesce and rollback").
// Stimulus, per step, on the cluster's first hart h (its machine file with eidelivery 1, every
// identity enabled, identity i the only one pending): a claim at h's port (the answer taken at
// once, or after a hold of 1..8 hart cycles); SLEEP = 1 written q fabric cycles after the claim is
// handed to the driver, the hart clock stopped s fabric cycles after that write, and an MSI of i
// sent m fabric cycles after the claim is handed to the driver (before it for m < 0), for q, s
// and m swept over QSweep, StopSweep and MsiSweep, every combination at both configurations
// (at tensor-array split over shards that run in parallel, +shards and +shard). Then ASLEEP is
// awaited, the cluster's reset asserted with the clock still stopped (power-down), the wake
// responder's power-up (the identity pending wakes the cluster), SLEEP = 0, ASLEEP low, and
// i's eip bit read at the port.
// Oracles, at the ports (the hart's CSR events are held out of the scoreboard for the step, and
// the model then takes the block's outcome): with the claim's answer taken, it is i, and i reads
// pending afterwards exactly when the MSI's AW and W were accepted after the answer was taken
// (the set follows the claim), not pending when the MSI's B came before the claim's request
// handshake (the claim consumed it), either in between; with the answer not taken, i reads
// pending (rolled back or never claimed). The wake is raised exactly when i is pending while
// the cluster is asleep (judged here, since the model learns the outcome only after the wake;
// the scoreboard's wake rule, hold_wake, is held for the step wherever it runs).
class esk_test_pwr_claim_stop extends esk_test_pwr_base;

  // SLEEP offsets from the claim's hand-off: up to 14 the quiesce meets the claim crossing; 32
  // and 48 come after its answer at every hart clock of the test list (8 H and a hold), so
  // that the answer is taken and the MSI's order against the claim decides.
  localparam int unsigned NumQ = 8;
  localparam int QSweep[NumQ] = '{0, 2, 4, 6, 9, 14, 32, 48};
  localparam int unsigned NumStop = 3;
  localparam int unsigned StopSweep[NumStop] = '{0, 3, 8};
  // MSI offsets from the claim's hand-off: negative ones send the MSI first, so that its B
  // comes before the claim's request (the claim consumes the set) or during the claim.
  localparam int unsigned NumMsi = 11;
  localparam int MsiSweep[NumMsi] = '{-24, -14, -8, -4, 0, 3, 6, 9, 14, 24, 32};
  localparam int unsigned HandshakeAon = 400;

  int unsigned     id;
  int unsigned     hart;
  int unsigned     cluster;
  // Port times of the step (ps).
  longint unsigned t_msi_w;  // the MSI's W handshake
  longint unsigned t_msi_b;  // the MSI's B
  int unsigned     n_steps;
  int unsigned     n_taken;
  int unsigned     n_rolled;
  int unsigned     n_after;  // MSI accepted after the answer: i pending
  int unsigned     n_before;  // MSI's B before the claim request: consumed
  int unsigned     n_between;

  function new(esk_env env_in);
    super.new(env_in, "pwr_claim_stop");
    claim(ChkAxiB);
    claim(ChkCsr);
    watchdog_cycles = 4000000;
    n_steps         = 0;
    n_taken         = 0;
    n_rolled        = 0;
    n_after         = 0;
    n_before        = 0;
    n_between       = 0;
  endfunction

  // The MSI of i, with the times of its W handshake and its B at the aperture port.
  task msi_timed();
    esk_axi_item it;
    it = esk_axi_item::new_write1(env.rand_id(), env.file_addr(hart, esk_pkg::FileM), 3'd2,
                                  {32'd0, 32'(id)}, 8'h0F);
    fork
      env.axi(PortImsic, it);
      begin
        do
        @(posedge env.imsic_vif.clk_i);
        while (!(env.imsic_vif.req.w_valid && env.imsic_vif.rsp.w_ready));
        t_msi_w = longint'($time);
      end
    join
    t_msi_b = longint'($time);
  endtask

  // clstatus polled with the scoreboard holding the page reads (PENDING follows the claim, whose
  // outcome the model learns only after the wake), until ASLEEP is value.
  task wait_asleep_held(bit value);
    logic [31:0] v;
    bit          held;
    held = env.sb.hold_reads[PortAplic];
    for (int unsigned n = 0; n < PollLimit; n++) begin
      env.sb.hold_reads[PortAplic] = 1'b1;
      csp_read(OffClstatus + 8 * cluster, v);
      env.sb.hold_reads[PortAplic] = held;
      if (v[0] == value) begin
        if (!value) env.sb.model.csp.cl_released(cluster);
        return;
      end
      env.wait_fabric(4);
    end
    $display("FAIL: cluster %0d: ASLEEP did not become %0d", cluster, value);
    $fatal(1, "FAIL");
  endtask

  task step(int q, int unsigned s, int m, int unsigned hold);
    esk_csr_item       it;
    esk_pkg::csr_req_t req;
    esk_pkg::csr_rsp_t unused;
    bit                taken;
    bit                pend;
    int unsigned       got;
    bit                woke;
    string             where;
    it = new(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '0);
    req = it.req;
    t_msi_w = 0;
    t_msi_b = 0;
    env.sb.hold_csr[hart] = 1'b1;
    cluster_asleep[cluster] = 1'b1;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[cluster*cfg.HartsPerCluster+j] = 1'b1;
    end
    env.csr[hart].drv.think_max     = 0;
    env.csr[hart].drv.rsp_ready_pct = (hold == 0) ? 100 : 0;
    env.sb.hold_wake[cluster]       = 1'b1;
    // An MSI sent first: the claim is handed to the driver -m fabric cycles after it.
    if (m < 0) begin
      fork
        msi_timed();
      join_none
      env.wait_fabric(-m);
    end
    fork
      env.csr[hart].access(it);
      begin
        automatic int unsigned me = n_steps;
        if (hold != 0) begin
          while (env.csr_vifs[hart].rsp_valid !== 1'b1 && !it.done) begin
            @(posedge env.csr_vifs[hart].clk_i);
          end
          repeat (hold) @(posedge env.csr_vifs[hart].clk_i);
          // A hold that ends after the step (the clock was stopped) changes nothing.
          if (me == n_steps) env.csr[hart].drv.rsp_ready_pct = 100;
        end
      end
      begin
        if (m >= 0) begin
          env.wait_fabric(m);
          msi_timed();
        end
      end
      begin
        env.wait_fabric(q);
        csp_write(OffClctrl + 8 * cluster, 32'd1);
        env.wait_fabric(s);
        env.clk.stop_hart(cluster);
      end
    join_none
    // The hold release and the SLEEP write are the last to end; wait for the SLEEP write and
    // the MSI's B.
    while (env.clk.hart_running(cluster) || t_msi_b == 0) env.wait_fabric(1);
    wait_asleep_held(1'b1);
    taken = it.done && !it.aborted;
    // Power-down with the clock still stopped; the access, if not taken, ends unanswered.
    env.wake.power_down(cluster);
    env.csr[hart].drv.flush();
    while (!it.done) env.wait_fabric(1);
    // The wake: due exactly when i is pending (judged below, once the outcome is read).
    for (int unsigned n = 0; n < HandshakeAon && !env.wake.powered[cluster]; n++) wait_aon(1);
    woke = env.wake.powered[cluster];
    if (!woke) begin
      // No wake (i not pending: the claim consumed the MSI): the cluster's power controller
      // brings it up.
      env.wake.power_up(cluster);
    end
    env.csr[hart].drv.think_max     = 6;
    env.csr[hart].drv.rsp_ready_pct = 60;
    csp_write(OffClctrl + 8 * cluster, 32'd0);
    wait_asleep_held(1'b0);
    cluster_asleep[cluster] = 1'b0;
    eip_bit_unchecked(hart, esk_pkg::FileM, id, pend);
    got = taken ? 32'(it.rsp.rdata[26:16]) : 0;
    if (taken) begin
      n_taken++;
      check(got == id, $sformatf(
            "the claim answered %0d, identity %0d was the only one pending", got, id));
      if (t_msi_w > it.rsp_time) begin
        where = "after the answer";
        n_after++;
        check(pend, $sformatf(
              {
                "claim answer taken, then the MSI of %0d accepted: the identity ",
                "is not pending after the wake (the set is lost)"
              },
              id
              ));
      end else if (t_msi_b < it.req_time) begin
        where = "before the request";
        n_before++;
        check(!pend, $sformatf(
              {
                "the MSI of %0d answered before the claim's request, the ",
                "answer taken: the identity is pending after the wake ",
                "(delivered twice)"
              },
              id
              ));
      end else begin
        where = "during the claim";
        n_between++;
      end
      if (!pend) unused = env.sb.model.csr_access(hart, req);
    end else begin
      where = "claim not taken";
      n_rolled++;
      check(pend, $sformatf(
            {
              "the claim's answer was not taken: identity %0d is not pending ",
              "after the wake (lost)"
            },
            id
            ));
    end
    $display("TEST pwr_claim_stop: q %0d s %0d m %0d hold %0d: taken %0b, MSI %s, %s %0b", q, s, m,
             hold, taken, where, "pending after", pend);
    check(woke == pend, $sformatf(
          "identity %0d pending %0b while asleep, but a wake %s",
          id,
          pend,
          woke ? "was raised" : "was not raised"
          ));
    env.sb.hold_csr[hart]     = 1'b0;
    env.sb.hold_wake[cluster] = 1'b0;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.release_lines(cluster * cfg.HartsPerCluster + j, env.sb.csr_bound());
    end
    if (!pend) env.imsic_msi(hart, esk_pkg::FileM, id);
    env.wait_quiet();
    env.check_lines();
    n_steps++;
  endtask

  virtual task body();
    int unsigned idx;
    cluster = 0;
    hart    = 0;
    id      = rand_id();
    open_file(hart, esk_pkg::FileM, id);
    enable_all_ids(hart, esk_pkg::FileM);
    env.imsic_msi(hart, esk_pkg::FileM, id);
    env.wait_quiet();
    env.check_lines();
    // Every combination, each in one shard (one shard, every combination, unless +shards).
    idx = 0;
    foreach (QSweep[a]) begin
      foreach (StopSweep[b]) begin
        foreach (MsiSweep[c]) begin
          if (in_shard(idx)) step(QSweep[a], StopSweep[b], MsiSweep[c], idx % 3 * 3);
          idx++;
        end
      end
    end
    $display("%s", $sformatf({"TEST pwr_claim_stop: shard %0d of %0d, %0d steps, %0d answers ",
                              "taken (MSI after %0d, before %0d, during %0d), %0d not taken"},
                               shard, shards, n_steps, n_taken, n_after, n_before, n_between,
                               n_rolled));
    // The whole sweep (one shard) must reach each branch of the oracle; a shard judges its
    // points with every oracle and prints its counts.
    if (shards == 1) begin
      check(n_taken != 0 && n_rolled != 0, "the sweep needs claims both taken and not taken");
      check(n_before != 0 && n_after != 0, {
            "the sweep needs MSIs answered before the claim's request and accepted after its ",
            "answer"
            });
    end
  endtask

endclass
