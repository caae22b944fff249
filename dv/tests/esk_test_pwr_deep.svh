// esk_test_pwr_deep: deep idle entered and left under random traffic, with no lost edge, MSI or
// claim (bring-up: MSIs and CSR accesses; pwr_deep_wired: wired edges and CSR accesses only).
//
// Stimulus: sources 1..NumSrc in Edge1, MSI delivery mode, aimed at hart 0's machine file (one
// identity each); every file of every hart open with every identity enabled. While the
// Q-channel agent requests with random timing (the fabric clock stopped after every accept,
// restarted on QACTIVE), for rounds rounds (Rounds): random wired edges (each level held at
// least four always-on periods, timed against the always-on clock), with +pwr_msi=1 MSIs at
// random gaps to the supervisor and guest files of random harts, and CSR reads of eidelivery and
// eithreshold from at most CsrHarts harts spread over the clusters (every hart at bring-up).
// The CSR traffic comes in bursts: it runs for CsrBusyMin..CsrBusyMax always-on cycles, then
// pauses for CsrQuietMin..CsrQuietMax, so that the agent's requests also meet a block without
// CSR requests waiting and deep idle is reached at every configuration (with a CSR request
// nearly always waiting, every request is rightly denied). Then the agent stops, the traffic
// drains, and every file is claimed empty.
// Checks: every Q-channel handshake legal (monitor, bound checker); every B, R and CSR response
// against the reference model while the traffic runs; the lines against the model throughout
// (the scoreboard's strict line rule in run, its hold rule while the fabric clock is stopped,
// reopened from the model at each return to Q_RUN); every interrupt held across deep idle: the
// lines at the model's level after the traffic, and each claim of the final drain returns
// the model's identity (no edge, MSI or claim lost); at least one accept with the clock stopped
// happened.
class esk_test_pwr_deep extends esk_test_pwr_base;

  localparam int unsigned Rounds = 40;
  localparam int unsigned NumSrc = 4;
  localparam int unsigned CsrHarts = 4;
  localparam int unsigned CsrBusyMin = 60;
  localparam int unsigned CsrBusyMax = 240;
  localparam int unsigned CsrQuietMin = 100;
  localparam int unsigned CsrQuietMax = 300;

  bit          with_msi;
  bit          run_on;
  bit          csr_quiet;  // the CSR traffic pauses
  int unsigned rounds;
  int unsigned gap_max;  // always-on cycles between wired edges and between MSIs, at most

  function new(esk_env env_in, string name_in = "pwr_deep");
    super.new(env_in, name_in);
    rounds    = Rounds;
    gap_max   = 40;
    csr_quiet = 1'b0;
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  task wires_proc();
    int unsigned s;
    for (int unsigned r = 0; r < rounds; r++) begin
      s = 1 + rnd(NumSrc - 1);
      env.wire_set(s, !env.wires.level(s), 1'b1);
      wait_aon(5 + rnd(gap_max));
    end
  endtask

  task msi_proc();
    int unsigned h;
    int unsigned f;
    for (int unsigned r = 0; r < rounds; r++) begin
      h = rnd(cfg.NumHarts - 1);
      f = esk_pkg::FileS + rnd(cfg.NumGuests);
      env.imsic_msi(h, f, rand_id());
      wait_aon(3 + rnd(gap_max + 10));
    end
  endtask

  // The CSR traffic's bursts and pauses, common to every hart.
  task csr_phase_proc();
    while (run_on) begin
      csr_quiet = 1'b0;
      wait_aon(CsrBusyMin + rnd(CsrBusyMax - CsrBusyMin));
      csr_quiet = 1'b1;
      wait_aon(CsrQuietMin + rnd(CsrQuietMax - CsrQuietMin));
    end
    csr_quiet = 1'b0;
  endtask

  // The harts with CSR traffic: every hart, or CsrHarts of them spread over the clusters.
  function bit csr_hart(int unsigned h);
    if (cfg.NumHarts <= CsrHarts) return 1'b1;
    return (h % (cfg.NumHarts / CsrHarts)) == 0;
  endfunction

  virtual task csr_proc(int unsigned h);
    logic [63:0] v;
    while (run_on) begin
      if (!csr_quiet) begin
        env.ireg_read(h, esk_pkg::FileM, rnd(1
                      ) ? esk_pkg::IselEidelivery : esk_pkg::IselEithreshold, v);
      end
      wait_aon(2 + rnd(30));
    end
  endtask

  virtual task body();
    int unsigned stops;
    int unsigned v;
    if (!$value$plusargs("pwr_msi=%d", v)) v = 1;
    with_msi = (v != 0);
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    for (int unsigned s = 1; s <= NumSrc; s++) setup_source(0, s, esk_pkg::SmEdge1, 0, 0, s);
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) begin
        env.ireg_write(h, f, esk_pkg::IselEidelivery, 64'd1);
        enable_all_ids(h, f);
      end
    end
    env.wait_quiet();
    wait_qactive_low();
    stops                 = env.clk.fabric_stops;
    env.qch.drv.stop_pct  = 100;
    env.qch.drv.dwell_max = 400;
    env.qch.drv.gap_max   = 20;
    env.qch.start_auto();
    run_on = 1'b1;
    fork
      csr_phase_proc();
    join_none
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      if (!csr_hart(h)) continue;
      fork
        automatic int unsigned hh = h;
        csr_proc(hh);
      join_none
    end
    fork
      wires_proc();
      if (with_msi) msi_proc();
    join
    run_on = 1'b0;
    env.qch.stop_auto();
    env.wait_quiet();
    env.check_lines();
    $display("[%0t ps] %0d accepts, %0d denies, %0d clock stops", $time, env.qch.mon.accepts,
             env.qch.mon.denies, env.clk.fabric_stops - stops);
    check(env.clk.fabric_stops != stops, "no request was accepted with the clock stopped");
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) env.claim_all(h, f, cfg.NumIds + 1);
    end
    env.wait_quiet();
  endtask

endclass
