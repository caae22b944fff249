// esk_test_pwr_qreq_quiesce: QREQn falling at every fabric cycle of a cluster quiesce, with the
// cluster's hart clock stopped, on both configurations.
//
// Rule under test (architecture specification, "Power and quiesce interfaces", cluster_idle):
// the power controller accepts a Q-channel request only while every cluster's quiesce handshake
// is at rest (request equal to acknowledge) and no claim rollback is owed, so the fabric clock is
// never stopped with a cluster quiesce half done. With the hart clock stopped the cluster quiesce
// runs on its time-out (hart CSR channel unit page, "Clocks, resets, quiesce and rollback":
// StopTimeout, 128 fabric cycles), which makes it longer than the Q-channel's own decision.
// Stimulus, per step k = 0, KStep, 2 KStep, ... up to Span fabric cycles: the cluster's hart clock
// stopped (its reset left released), SLEEP = 1 written in clctrl, and QREQn lowered k fabric
// cycles after the write's B (at a random point of an always-on period). After an accept the
// fabric clock is stopped for a few always-on cycles and restarted, and the channel left; after
// a deny it is left. Then ASLEEP is awaited, the hart clock restarted and SLEEP = 0 written.
// Checks: after an accept, the first clstatus read after the return to Q_RUN shows ASLEEP = 1:
// the cluster's quiesce had completed when the block accepted (the exit and the read take about
// 50 fabric cycles, less than what is left of a quiesce frozen early in its time-out, so a frozen
// one reads ASLEEP = 0 in most steps); an answer within the bound of QuiesceTimeout (a request
// while the quiesce runs may wait for it, or be denied); every Q-channel transition legal (its
// monitor and the bound checker); SLEEP = 1 reaches ASLEEP and SLEEP = 0 releases it. The sweep
// must have had an accept and a request that fell while the quiesce was still running (an
// accept that came before ASLEEP could first be read, judged by the times at the ports).
class esk_test_pwr_qreq_quiesce extends esk_test_pwr_base;

  localparam int unsigned Span = 170;  // fabric cycles: StopTimeout 128, drain, settle, reset
  localparam int unsigned QuiesceTimeoutF = 1024;
  localparam int unsigned BigHarts = 8;

  int unsigned k_step;
  int unsigned n_accept;
  int unsigned n_deny;
  int unsigned n_early;  // requests lowered less than StopTimeout cycles after the SLEEP write

  function new(esk_env env_in);
    int unsigned v;
    super.new(env_in, "pwr_qreq_quiesce");
    claim(ChkAxiB);
    k_step = (cfg.NumHarts > BigHarts) ? 3 : 1;
    if ($value$plusargs("qreq_quiesce_step=%d", v)) k_step = (v == 0) ? 1 : v;
    watchdog_cycles = 3000000;
    n_accept        = 0;
    n_deny          = 0;
    n_early         = 0;
  endfunction

  task step(int unsigned c, int unsigned k);
    bit                     accepted;
    logic            [31:0] v;
    longint unsigned        t0;
    longint unsigned        bound;
    cluster_asleep[c] = 1'b1;
    for (int unsigned j = 0; j < cfg.HartsPerCluster; j++) begin
      env.sb.hold_lines[c*cfg.HartsPerCluster+j] = 1'b1;
    end
    wait_qactive_low();
    env.clk.stop_hart(c);
    env.wait_fabric(2);
    csp_write(OffClctrl + 8 * c, 32'd1);
    env.wait_fabric(k);
    t0 = aon_now();
    env.qch.drv.request_at(rnd(int'(env.aon_ps) - 2) + 1, accepted);
    bound = QuiesceTimeoutF * env.fabric_ps / env.aon_ps + AcceptBound;
    check(aon_now() - t0 <= bound, $sformatf(
          "a request %0d F after SLEEP = 1 was answered after %0d always-on cycles (bound %0d)",
          k,
          aon_now() - t0,
          bound
          ));
    if (k < 128) n_early++;
    if (accepted) begin
      n_accept++;
      stop_fabric();
      wait_aon(2 + rnd(6));
      leave();
      csp_read(OffClstatus + 8 * c, v);
      check(v[0] == 1'b1, $sformatf(
            {
              "cluster %0d: a quiesce request %0d F after SLEEP = 1 was ",
              "accepted while the cluster quiesce was in progress (ASLEEP ",
              "reads 0 after the exit)"
            },
            c,
            k
            ));
      $display("TEST pwr_qreq_quiesce: k %0d accepted, ASLEEP %0d after the exit", k, v[0]);
    end else begin
      n_deny++;
      leave();
      $display("TEST pwr_qreq_quiesce: k %0d denied", k);
    end
    wait_asleep(c, 1'b1);
    env.clk.start_hart(c);
    wake_up(c);
    env.wait_quiet();
  endtask

  virtual task body();
    int unsigned last;
    last = cfg.NumClusters - 1;
    env.wait_quiet();
    for (int unsigned k = 0; k <= Span; k += k_step) step(0, k);
    if (last != 0) begin
      for (int unsigned k = 0; k <= Span; k += 8 * k_step) step(last, k);
    end
    $display("TEST pwr_qreq_quiesce: %0d accepted, %0d denied, %0d requests in the time-out",
             n_accept, n_deny, n_early);
    check(n_accept != 0, "no request was accepted");
    check(n_early != 0, "no request fell while the cluster quiesce waited for its time-out");
  endtask

endclass
