// esk_test_reset_traffic: reset of the whole block under traffic, from random initial state.
//
// Each round: the random test's configuration and traffic (esk_test_random: every port with
// random valid gaps and backpressure, errors, wires, CSR accesses), cut after a random
// 300..3000 fabric cycles, and then at the first cycle with a transaction open at a port (unless
// the traffic has ended), by a reset of every domain at once (from then on the stimulus
// methods drive nothing and the traffic processes run out) (asserted at a time not aligned to
// any clock, released per domain at random times; esk_env::reset_block). The scoreboard's model
// is reset with the block; transactions cut by the reset have no expected response. After the
// reset the block must answer as after power-on: the next round configures it again, runs its
// traffic to the end, and makes the random test's exact checks (pending, enable, inputs,
// sourcecfg and target words, genmsi, every file claimed empty), all against the model.
// Checks: B, R, CSR, external MSIs and line levels against the model, before and after each
// reset; at least one reset must have found transactions in flight, else the test fails.
// Size: 3 rounds; +rounds=<n> sets the number.
class esk_test_reset_traffic extends esk_test_random;

  function new(esk_env env_in);
    super.new(env_in);
    name            = "reset_traffic";
    rounds          = 3;
    ap_writes       = (cfg.NumHarts > 4) ? 200 : 120;
    watchdog_cycles = 6000000;
    void'($value$plusargs("rounds=%d", rounds));
    if (rounds == 0) rounds = 1;
  endfunction

  // Transactions open at the ports, counted as esk_env::reset_block counts them.
  function int unsigned open_at_ports();
    int unsigned n;
    n = env.imsic.drv.wr_out.size() + env.imsic.drv.rd_out.size() +
        env.aplic.drv.wr_out.size() + env.aplic.drv.rd_out.size() + (env.msi.idle() ? 0 : 1);
    foreach (env.csr[h]) if (!env.csr[h].idle()) n++;
    return n;
  endfunction

  virtual task body();
    int unsigned cut;
    int unsigned in_flight;
    int unsigned cut_traffic;
    bit          traffic_done;
    cut_traffic = 0;
    set_backpressure();
    for (int unsigned r = 0; r < rounds; r++) begin
      configure(2 * r);
      cut = 300 + rnd(2700);
      $display("[%0t ps] reset_traffic round %0d: reset in %0d fabric cycles", $time, r, cut);
      // The traffic runs out without stimulus once the reset starts (esk_env::stim_off).
      traffic_done = 1'b0;
      fork
        begin
          traffic();
          traffic_done = 1'b1;
        end
        begin
          env.wait_fabric(cut);
          // The traffic has quiet cycles between transactions: the reset waits for one in
          // flight, so that each round resets the block under traffic.
          while (!traffic_done && open_at_ports() == 0) env.wait_fabric(1);
          env.stim_off = 1'b1;
          env.reset_block(in_flight, 20000 + rnd(40000), 30000);
          if (in_flight != 0) cut_traffic++;
        end
      join
      env.stim_off             = 1'b0;
      env.sb.aplic_rdata_check = 1'b1;
      $display("[%0t ps] reset_traffic round %0d: out of reset", $time, r);
      configure(2 * r + 1);
      traffic();
      exact_checks();
    end
    $display("TEST reset_traffic: %0d of %0d resets cut transactions in flight", cut_traffic,
             rounds);
    if (cut_traffic == 0) env.sb.mismatch("reset_traffic: no reset found a transaction in flight");
  endtask

endclass
