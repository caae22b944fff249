// esk_test_reset_traffic: reset of the whole block under traffic, from random initial state.
//
// Each round: the random test's configuration and traffic (esk_test_random: every port with
// random valid gaps and backpressure, errors, wires, CSR accesses), cut after a random
// 300..3000 fabric cycles by a reset of every domain at once (from then on the stimulus
// methods drive nothing and the traffic processes run out) (asserted at a time not aligned to
// any clock, released per domain at random times; esk_env::reset_block). The scoreboard's model
// is reset with the block; transactions cut by the reset have no expected response. After the
// reset the block must answer as after power-on: the next round configures it again, runs its
// traffic to the end, and makes the random test's exact checks (pending, enable, inputs,
// sourcecfg and target words, genmsi, every file claimed empty), all against the model.
// Checks: B, R, CSR, external MSIs and line levels against the model, before and after each
// reset; at least one reset must have found transactions in flight, else the test fails.
class esk_test_reset_traffic extends esk_test_random;

  function new(esk_env env_in);
    super.new(env_in);
    name            = "reset_traffic";
    rounds          = 3;
    ap_writes       = (cfg.NumHarts > 4) ? 200 : 120;
    watchdog_cycles = 6000000;
  endfunction

  virtual task body();
    int unsigned cut;
    int unsigned in_flight;
    int unsigned cut_traffic;
    cut_traffic = 0;
    set_backpressure();
    for (int unsigned r = 0; r < rounds; r++) begin
      configure(2 * r);
      cut = 300 + rnd(2700);
      $display("[%0t ps] reset_traffic round %0d: reset in %0d fabric cycles", $time, r, cut);
      // The traffic runs out without stimulus once the reset starts (esk_env::stim_off).
      fork
        traffic();
        begin
          env.wait_fabric(cut);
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
