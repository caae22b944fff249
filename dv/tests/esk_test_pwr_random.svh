// esk_test_pwr_random: the random traffic of pwr_deep (wired edges, MSIs, CSR reads) with power
// events mixed in: Q-channel requests with random timing (the fabric clock stopped after every
// accept) and, per cluster, random sleep periods (SLEEP = 1 in the page, ASLEEP, power-down,
// woken by the wake responder on an interrupt or left asleep for a while, SLEEP = 0).
//
// At tensor-array (more than BigHarts harts) the traffic runs for BigRounds rounds of edges and
// MSIs instead of Rounds, with the same kinds of events and gaps as at bring-up: with four
// clusters sleeping and waking in turn, a wake or a page access of a sleep period is in progress
// for much of the time, so that many requests are rightly denied, and the longer traffic phase
// keeps the reach check (an accept with the fabric clock stopped) met. The CSR traffic of at
// most CsrHarts harts in bursts (pwr_deep) keeps the run short: the setup and the final drain of
// every file take most of its time. +pwr_big_rounds=<n> sets the rounds at tensor-array.
// Checks: those of pwr_deep, and the wake responder's and the bound checker's four-phase rules;
// the CSR traffic of a cluster pauses while it sleeps (its port is held in reset).
class esk_test_pwr_random extends esk_test_pwr_deep;

  localparam int unsigned BigHarts = 8;
  localparam int unsigned BigRounds = 80;
  localparam int unsigned SleepGap = 200;  // always-on cycles between sleep periods, at most
  localparam int unsigned WakeWait = 300;  // always-on cycles a sleep period waits for its wake

  bit asleep[esk_pkg::MaxHarts];

  function new(esk_env env_in);
    int unsigned v;
    super.new(env_in, "pwr_random");
    foreach (asleep[c]) asleep[c] = 1'b0;
    if (cfg.NumHarts > BigHarts) begin
      rounds = BigRounds;
      if ($value$plusargs("pwr_big_rounds=%d", v)) rounds = v;
    end
  endfunction

  task sleep_proc(int unsigned c);
    int unsigned w0;
    while (run_on) begin
      wait_aon(20 + rnd(SleepGap));
      if (!run_on) break;
      asleep[c] = 1'b1;
      // The cluster's harts finish their accesses first (software quiesces the harts).
      for (int unsigned h = c * cfg.HartsPerCluster; h < (c + 1) * cfg.HartsPerCluster; h++) begin
        while (!env.csr[h].idle()) env.wait_fabric(1);
      end
      w0 = env.wake.wakes[c];
      sleep(c);
      env.wake.power_down(c);
      for (int unsigned n = 0; n < WakeWait && env.wake.wakes[c] == w0; n++) wait_aon(1);
      if (!env.wake.powered[c]) env.wake.power_up(c);
      wake_up(c);
      asleep[c] = 1'b0;
    end
  endtask

  virtual task csr_proc(int unsigned h);
    logic [63:0] v;
    while (run_on) begin
      if (!asleep[h/cfg.HartsPerCluster] && !csr_quiet) begin
        env.ireg_read(h, esk_pkg::FileM, esk_pkg::IselEidelivery, v);
      end
      wait_aon(2 + rnd(30));
    end
  endtask

  virtual task body();
    for (int unsigned c = 0; c < cfg.NumClusters; c++) begin
      fork
        automatic int unsigned cc = c;
        begin
          while (!run_on) wait_aon(1);
          sleep_proc(cc);
        end
      join_none
    end
    super.body();
  endtask

endclass
