// esk_test_pwr_edge: a wired edge in each always-on cycle around the accept, and the deep idle
// to QACTIVE figure, on both configurations.
//
// Stimulus: source 1 in Edge1, MSI delivery mode, aimed at hart 0's machine file. First the
// request-to-accept time L of the idle block is measured in always-on cycles (QREQn lowered a
// fixed time after an always-on edge). Then, for k = -Around..Around, a request lowered the
// same way and a rising edge of source 1 made at always-on cycle L + k after it (held in the
// always-on clock): the edge falls before, at or after the accept. Last, Reps times: the block
// in Q_STOPPED with the fabric clock stopped, an edge (rising or falling, at an always-on edge
// or at a random time) and the count of always-on edges to QACTIVE.
// Checks: each raced request is answered legally (monitor, bound checker); an accepted one sees
// QACTIVE rise within 3 always-on cycles of the first edge that samples the input plus the
// cycles the request was still in Q_REQUEST; after the exit (or the deny) the interrupt reaches
// the file and the line (nothing lost: scoreboard against the reference model), and the claim
// returns it; in deep idle QACTIVE is high within the requirements' 3 always-on cycles
// (counted as the power controller unit page, "Cycle budgets", says: from the first always-on
// edge that samples the changed input up to and including the edge at which QACTIVE is high),
// printed as PERF pwr_qactive_edge.
class esk_test_pwr_edge extends esk_test_pwr_base;

  localparam int unsigned Around = 5;
  localparam int unsigned Reps = 6;
  localparam int unsigned QactiveTarget = 3;
  localparam int unsigned ReqOffsetPs = 3000;

  int unsigned id;

  function new(esk_env env_in);
    super.new(env_in, "pwr_edge");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  // Claims the edge's interrupt and returns the input low, with the block in Q_RUN.
  task clean_up();
    int unsigned got;
    env.wait_quiet();
    env.check_lines();
    env.topei(0, esk_pkg::FileM, 1'b1, got);
    if (env.wires.level(1)) begin
      env.wire_set(1, 1'b0, 1'b1);
      wait_aon(6);
    end
    env.claim_all(0, esk_pkg::FileM);
    env.wait_quiet();
    wait_qactive_low();
  endtask

  task measure_accept(output int unsigned l);
    bit              accepted;
    longint unsigned t0;
    t0 = aon_now() + 1;
    env.qch.drv.request_at(ReqOffsetPs, accepted);
    l = int'(aon_now() - t0);
    check(accepted, "an idle block denied a quiesce request");
    leave();
    wait_qactive_low();
  endtask

  virtual task body();
    bit              accepted;
    int unsigned     l;
    int unsigned     n_deny;
    int unsigned     at;
    int unsigned     worst;
    longint unsigned t_sample;
    longint unsigned n;
    id = rand_id();
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, 1, esk_pkg::SmEdge1, 0, 0, id);
    open_file(0, esk_pkg::FileM, id);
    env.wait_quiet();
    wait_qactive_low();
    measure_accept(l);
    measure_accept(l);
    $display("[%0t ps] request to accept of the idle block: %0d always-on cycles", $time, l);

    // An edge in each always-on cycle around the accept.
    n_deny = 0;
    for (int k = -int'(Around); k <= int'(Around); k++) begin
      at = int'(l) + k;
      hold_lines();
      fork
        env.qch.drv.request_at(ReqOffsetPs, accepted);
        begin
          @(posedge env.qch_vif.clk_aon_i);
          repeat (at) @(posedge env.qch_vif.clk_aon_i);
          env.wires.vif.irq[0] <= 1'b1;
          t_sample = aon_now() + 1;
        end
      join
      if (!accepted) begin
        n_deny++;
      end else begin
        while (aon_now() < t_sample + 3) wait_aon(1);
        for (int unsigned w = 0; w < 4 && env.qch_vif.qactive !== 1'b1; w++) wait_aon(1);
        check(env.qch_vif.qactive === 1'b1, $sformatf(
              "an edge %0d always-on cycles from the accept was not denied and raised no QACTIVE", k
              ));
        if (rnd(1)) stop_fabric();
      end
      leave();
      release_lines();
      clean_up();
    end
    $display("[%0t ps] edges around the accept: %0d of %0d requests denied", $time, n_deny,
             2 * Around + 1);

    // Deep idle to QACTIVE.
    worst = 0;
    for (int unsigned r = 0; r < Reps; r++) begin
      request(accepted, 1'b1);
      stop_fabric();
      wait_aon(4 + rnd(8));
      if (r % 2 == 0) begin
        env.wires.vif.irq[0] <= 1'b1;
        @(posedge env.qch_vif.clk_aon_i);
      end else begin
        #(1 + rnd(int'(env.aon_ps) - 2));
        env.wires.vif.irq[0] = 1'b1;
        @(posedge env.qch_vif.clk_aon_i);
      end
      // This edge is the first that samples the changed input.
      n = 1;
      while (env.qch_vif.qactive !== 1'b1 && n < 20) begin
        @(posedge env.qch_vif.clk_aon_i);
        #1;
        n++;
      end
      if (env.qch_vif.qactive !== 1'b1) n = 99;
      if (int'(n) > worst) worst = int'(n);
      $display("[%0t ps] deep idle: QACTIVE at always-on edge %0d of the edge", $time, n);
      wait_aon(4);
      leave();
      clean_up();
    end
    $display("PERF pwr_qactive_edge %0d cycles target %0d", worst, QactiveTarget);
    check(worst <= QactiveTarget, $sformatf(
          "deep idle to QACTIVE took %0d always-on cycles (target %0d)", worst, QactiveTarget));
  endtask

endclass
