`default_nettype none
// tb_esk_power: directed unit test of the power and quiesce controller (esk_power) with the
// wired-source gateway (esk_gateway) it arms and resumes, written from the power controller's
// unit page (sections "Q-channel device state machine", "Fabric reset during a handshake",
// "Quiesce decision") and the gateway's unit page ("Power controller handshake").
// The testbench plays the clock controller on the Q-channel (QREQn, the fabric clock stop and
// restart), the APLIC's source-mode registers (reset by the fabric reset to Inactive, written by
// the test) and idle units. Scenarios:
// 1. quiesce, deep idle with the fabric clock stopped, a wired edge: QACTIVE within 3 always-on
//    cycles, exit, the edge delivered once;
// 2. a fabric reset alone, pulse short or long, asserted at every fabric-cycle offset from the
//    QREQn fall through the request, the stopped state and the exit: every handshake completes
//    (accept or deny, then Q_RUN), a request made while the reset is held is denied, the port
//    hold is released, and afterwards a new quiesce and a wired edge in run and in deep idle each
//    work and the edge is delivered exactly once;
// 3. the always-on reset alone in Q_RUN, the fabric half out of reset: afterwards a quiesce of
//    the idle block is accepted and the wired edge paths work as after power-on.
// Checks: every wait has a bound (FAIL on time-out); rise counts per source; the port hold in
// every fabric cycle of Q_STOPPED; the unit's own assertions (Q-channel rules, bounded response).
// Clocks: +fab_period_ps (default 2000), +aon_period_ps (default 10000), random phase.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
`include "esk_cfg_default.svh"

module tb_esk_power;
  timeunit 1ps; timeprecision 1ps;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  localparam int NumSources = int'(Cfg.NumSources);
  localparam int NumClusters = int'(Cfg.NumClusters);
  localparam int NumHarts = int'(Cfg.NumHarts);
  // Always-on cycles any single wait of the controller may take (QuiesceTimeout of 1024 fabric
  // cycles is about 205 always-on cycles at the reference clocks).
  localparam int WaitBound = 2000;
  // Fabric cycles for a wired edge to reach the gateway's rise output in run (2 synchronizer
  // flops, one more when the first resolves late, margin).
  localparam int EdgeBound = 8;
  // Fabric-cycle offsets of the reset sweep, from the QREQn fall.
  localparam int SweepOffsets = 200;

  // ---------------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------------
  int   fab_ps;
  int   aon_ps;
  logic clk_fab;
  logic clk_aon;
  logic fab_run;  // clock controller: the fabric clock runs
  logic rst_fab_in_n;  // fabric reset input, asynchronous
  logic rst_aon_in_n;  // always-on reset input, asynchronous
  logic rst_fab_n;
  logic rst_aon_n;

  initial begin
    if (!$value$plusargs("fab_period_ps=%d", fab_ps)) fab_ps = 2000;
    if (!$value$plusargs("aon_period_ps=%d", aon_ps)) aon_ps = 10000;
  end

  // The fabric clock stops only while low, as a clock controller's gate does.
  initial begin : p_clk_fab
    clk_fab = 1'b0;
    #(1 + $urandom_range(fab_ps - 1));
    forever begin
      #(fab_ps / 2);
      if (fab_run || clk_fab) clk_fab = !clk_fab;
    end
  end

  initial begin : p_clk_aon
    clk_aon = 1'b0;
    #(1 + $urandom_range(aon_ps - 1));
    forever begin
      #(aon_ps / 2);
      clk_aon = !clk_aon;
    end
  end

  esk_rst_sync #(
      .Stages(2)
  ) i_rst_sync_fab (
      .clk_i (clk_fab),
      .rst_ni(rst_fab_in_n),
      .rst_no(rst_fab_n)
  );

  esk_rst_sync #(
      .Stages(2)
  ) i_rst_sync_aon (
      .clk_i (clk_aon),
      .rst_ni(rst_aon_in_n),
      .rst_no(rst_aon_n)
  );

  // ---------------------------------------------------------------------------------------------
  // DUT: power controller and gateway
  // ---------------------------------------------------------------------------------------------
  logic                                   qreqn;
  logic                                   qacceptn;
  logic                                   qdeny;
  logic                                   qactive;
  logic                 [ NumSources-1:0] irq;
  esk_pkg::esk_sm_e                       src_mode         [NumSources:0];
  logic                 [   NumSources:0] src_mode_chg;
  logic                 [   NumSources:0] rect_level;
  logic                 [   NumSources:0] rect_rise;
  logic                                   gw_arm;
  logic                                   gw_freeze;
  logic                                   gw_activity;
  logic                                   gw_activity_next;
  logic                                   gw_recording;
  logic                                   gw_resume;
  logic                                   gw_resume_done;
  logic                                   gw_wait_resume;
  logic                                   hold;
  logic                 [NumClusters-1:0] wake_req;
  logic                 [NumClusters-1:0] cl_quiesce_req;
  esk_pkg::esk_qstate_e                   pwr_qstate;
  logic                                   pwr_light_idle;
  logic                                   pwr_denied;
  esk_pkg::esk_qdeny_e                    pwr_cause;
  logic                 [NumClusters-1:0] cl_asleep;
  logic                 [NumClusters-1:0] cl_wake;
  logic                 [NumClusters-1:0] cl_pending;
  logic                                   clk_bank;
  logic                                   clk_notifier;
  logic                 [NumClusters-1:0] clk_cluster;

  esk_gateway #(
      .Cfg(Cfg)
  ) i_gateway (
      .clk_i              (clk_fab),
      .rst_ni             (rst_fab_n),
      .clk_aon_i          (clk_aon),
      .rst_aon_ni         (rst_aon_n),
      .irq_i              (irq),
      .src_mode_i         (src_mode),
      .src_mode_chg_i     (src_mode_chg),
      .rect_level_o       (rect_level),
      .rect_rise_o        (rect_rise),
      .aon_arm_i          (gw_arm),
      .aon_freeze_i       (gw_freeze),
      .aon_activity_o     (gw_activity),
      .aon_activity_next_o(gw_activity_next),
      .aon_recording_o    (gw_recording),
      .fab_resume_i       (gw_resume),
      .fab_resume_done_o  (gw_resume_done),
      .fab_wait_resume_o  (gw_wait_resume)
  );

  esk_power #(
      .Cfg(Cfg)
  ) i_dut (
      .clk_fabric_i         (clk_fab),
      .rst_fabric_ni        (rst_fab_n),
      .clk_aon_i            (clk_aon),
      .rst_aon_ni           (rst_aon_n),
      .test_en_i            (1'b0),
      .qreqn_i              (qreqn),
      .qacceptn_o           (qacceptn),
      .qdeny_o              (qdeny),
      .qactive_o            (qactive),
      .wake_req_o           (wake_req),
      .wake_ack_i           ('0),
      .imsic_axi_valid_i    (2'b00),
      .aplic_axi_valid_i    (2'b00),
      .hart_req_valid_i     ({NumHarts{1'b0}}),
      .gw_arm_o             (gw_arm),
      .gw_freeze_o          (gw_freeze),
      .gw_activity_next_i   (gw_activity_next),
      .gw_recording_i       (gw_recording),
      .gw_resume_o          (gw_resume),
      .gw_wait_resume_i     (gw_wait_resume),
      .gw_resume_done_i     (gw_resume_done),
      .ingress_idle_i       (1'b1),
      .aplic_idle_i         (1'b1),
      .notifier_idle_i      (1'b1),
      .router_idle_i        (1'b1),
      .msi_master_idle_i    (1'b1),
      .bank_idle_i          (1'b1),
      .top_idle_i           (1'b1),
      .idc_idle_i           (1'b1),
      .cluster_idle_i       ({NumClusters{1'b1}}),
      .hold_o               (hold),
      .imsic_req_pending_i  (1'b0),
      .aplic_req_pending_i  (1'b0),
      .bank_clk_req_i       (1'b1),
      .notifier_clk_req_i   (1'b1),
      .cluster_clk_req_i    ({NumClusters{1'b1}}),
      .clk_bank_o           (clk_bank),
      .clk_notifier_o       (clk_notifier),
      .clk_cluster_o        (clk_cluster),
      .light_idle_en_i      (1'b0),
      .sleep_i              ({NumClusters{1'b0}}),
      .cluster_quiesce_req_o(cl_quiesce_req),
      .cluster_quiesce_ack_i({NumClusters{1'b0}}),
      .fab_meip_i           ({NumHarts{1'b0}}),
      .fab_seip_i           ({NumHarts{1'b0}}),
      .fab_sgeip_i          ({NumHarts{1'b0}}),
      .pwr_qstate_o         (pwr_qstate),
      .pwr_light_idle_o     (pwr_light_idle),
      .pwr_denied_o         (pwr_denied),
      .pwr_deny_cause_o     (pwr_cause),
      .cl_asleep_o          (cl_asleep),
      .cl_wake_o            (cl_wake),
      .cl_pending_o         (cl_pending)
  );

  // ---------------------------------------------------------------------------------------------
  // APLIC source modes (fabric flops, Inactive after the fabric reset) and the rise counts
  // ---------------------------------------------------------------------------------------------
  int unsigned      mode_wr_src;  // source to write (1..NumSources), 0: none
  esk_pkg::esk_sm_e mode_wr_val;
  bit               mode_wr_req;
  int unsigned      rise_cnt                                                 [NumSources+1];

  always_ff @(posedge clk_fab or negedge rst_fab_n) begin : p_modes
    if (!rst_fab_n) begin
      for (int i = 0; i <= NumSources; i++) src_mode[i] <= esk_pkg::SmInactive;
      src_mode_chg <= '0;
    end else begin
      src_mode_chg <= '0;
      if (mode_wr_req) begin
        src_mode[mode_wr_src]     <= mode_wr_val;
        src_mode_chg[mode_wr_src] <= 1'b1;
      end
    end
  end

  // Counted across fabric resets (cleared by the always-on reset only).
  always_ff @(posedge clk_fab or negedge rst_aon_n) begin : p_rise_count
    if (!rst_aon_n) begin
      for (int i = 0; i <= NumSources; i++) rise_cnt[i] <= 0;
    end else if (rst_fab_n) begin
      for (int i = 1; i <= NumSources; i++) begin
        if (rect_rise[i]) rise_cnt[i] <= rise_cnt[i] + 1;
      end
    end
  end

  // The slave ports are held whenever the channel is in Q_STOPPED (QREQn and QACCEPTn low) and
  // the fabric is out of reset, also after a fabric reset in Q_STOPPED: no AW or AR can be taken.
  always @(posedge clk_fab) begin : p_chk_hold_stopped
    if (rst_fab_n === 1'b1 && rst_aon_n === 1'b1 && qreqn === 1'b0 && qacceptn === 1'b0 &&
        hold !== 1'b1) begin
      $display("FAIL: the port hold is low in Q_STOPPED (time %0t)", $time);
      $fatal(1, "FAIL");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  int unsigned n_accept;
  int unsigned n_deny;
  int unsigned n_deny_in_reset;
  int unsigned n_stopped;

  task automatic fail(string msg);
    $display("FAIL: %s (time %0t)", msg, $time);
    $fatal(1, "FAIL");
  endtask

  task automatic wait_aon(int n);
    repeat (n) @(posedge clk_aon);
  endtask

  task automatic wait_fab(int n);
    repeat (n) @(posedge clk_fab);
  endtask

  // Write one source's mode through the model of the APLIC register (fabric clock running).
  task automatic set_mode(int unsigned src, esk_pkg::esk_sm_e m);
    @(negedge clk_fab);
    mode_wr_src = src;
    mode_wr_val = m;
    mode_wr_req = 1'b1;
    @(negedge clk_fab);
    mode_wr_req = 1'b0;
  endtask

  // Q-channel, controller side: lower QREQn in Q_RUN and wait for the answer.
  task automatic q_request(output bit accepted, input string what);
    int n;
    if (qacceptn !== 1'b1 || qdeny !== 1'b0) fail({"request outside Q_RUN: ", what});
    #($urandom_range(aon_ps - 1));
    qreqn = 1'b0;
    n     = 0;
    while (qacceptn === 1'b1 && qdeny === 1'b0) begin
      @(posedge clk_aon);
      if (++n > WaitBound) fail({"no answer to a quiesce request: ", what});
    end
    if (qacceptn === 1'b0 && qdeny === 1'b1) fail({"QACCEPTn low and QDENY high: ", what});
    accepted = (qacceptn === 1'b0);
  endtask

  // Q-channel, controller side: restart the fabric clock, raise QREQn and wait for Q_RUN.
  task automatic q_exit(input string what);
    int n;
    if (!fab_run) begin
      @(negedge clk_aon);
      fab_run = 1'b1;
      wait_aon(1);
    end
    #($urandom_range(aon_ps - 1));
    qreqn = 1'b1;
    n     = 0;
    while (qacceptn !== 1'b1 || qdeny !== 1'b0) begin
      @(posedge clk_aon);
      if (++n > WaitBound) fail({"no return to Q_RUN: ", what});
    end
  endtask

  // The fabric half idle again: hold released, recovery over.
  task automatic wait_fabric_idle(string what);
    int n;
    n = 0;
    while (hold !== 1'b0 || i_dut.i_fab.recovering !== 1'b0 || rst_fab_n !== 1'b1) begin
      @(posedge clk_aon);
      if (++n > WaitBound) fail({"the fabric half does not return to PIdle: ", what});
    end
    wait_aon(4);
  endtask

  // A rising edge on a source (run, fabric clock running): exactly one rise within EdgeBound.
  task automatic edge_in_run(int unsigned src, string what);
    int unsigned rises_before;
    irq[src-1] = 1'b0;
    wait_aon(4);
    rises_before = rise_cnt[src];
    #($urandom_range(fab_ps - 1));
    irq[src-1] = 1'b1;
    wait_fab(EdgeBound);
    if (rise_cnt[src] != rises_before + 1) begin
      fail($sformatf(
           "%s: source %0d, %0d rises for one edge in run", what, src, rise_cnt[src] - rises_before
           ));
    end
    wait_aon(4);
    if (rise_cnt[src] != rises_before + 1) fail({what, ": a second rise of one edge"});
  endtask

  // Quiesce, stop the fabric clock, one rising edge in deep idle: QACTIVE within 3 always-on
  // cycles (4 with a late synchronizer flop), exit, the edge delivered once.
  task automatic edge_in_deep_idle(int unsigned src, string what);
    bit          acc;
    int unsigned rises_before;
    int          n;
    irq[src-1] = 1'b0;
    wait_aon(8);
    rises_before = rise_cnt[src];
    q_request(acc, what);
    if (!acc) fail({what, ": an idle block denied the quiesce request"});
    n_accept++;
    @(negedge clk_aon);
    fab_run = 1'b0;
    wait_aon(6);
    if (qactive !== 1'b0) fail({what, ": QACTIVE high in deep idle with nothing pending"});
    @(negedge clk_aon);
    irq[src-1] = 1'b1;
    n          = 0;
    while (qactive !== 1'b1) begin
      @(posedge clk_aon);
      if (++n > 4) fail({what, ": no QACTIVE within 4 always-on cycles of a wired edge"});
    end
    q_exit(what);
    wait_fab(EdgeBound + 8);
    if (rise_cnt[src] != rises_before + 1) begin
      fail($sformatf(
           "%s: source %0d, %0d rises for one edge in deep idle",
           what,
           src,
           rise_cnt[src] - rises_before
           ));
    end
    wait_fabric_idle(what);
  endtask

  // After a fabric reset: the modes are Inactive again; configure sources 1 (Edge1) and 2
  // (Level1) and check a clean quiesce and the edge paths.
  task automatic check_after_reset(string what);
    bit acc;
    wait_fabric_idle(what);
    set_mode(1, esk_pkg::SmEdge1);
    set_mode(2, esk_pkg::SmLevel1);
    wait_aon(2);
    q_request(acc, {what, ", clean request"});
    if (!acc) fail({what, ": an idle block denied the first quiesce after the recovery"});
    n_accept++;
    q_exit(what);
    wait_fabric_idle(what);
    edge_in_run(1, what);
    edge_in_deep_idle(1, what);
  endtask

  // One handshake with a fabric reset asserted off fabric-cycle offsets from the QREQn fall,
  // for len_ps; the controller keeps to the Q-channel and stops the fabric clock in Q_STOPPED
  // when stop is set (restarting it on QACTIVE or to leave).
  task automatic reset_in_handshake(int offset, int len_ps, bit stop, bit dwell_long);
    bit     acc;
    longint t_assert;
    longint t_release;
    string  what;
    what      = $sformatf("fabric reset at offset %0d, %0d ps, stop %0b", offset, len_ps, stop);
    t_assert  = 0;
    t_release = 0;
    fork
      begin : controller
        int n;
        q_request(acc, what);
        if (acc) n_accept++;
        else n_deny++;
        if (acc) begin
          if (stop) begin
            n_stopped++;
            @(negedge clk_aon);
            fab_run = 1'b0;
          end
          n = 0;
          // Dwell in Q_STOPPED; QACTIVE (a recovery) asks for the clock.
          while (n < (dwell_long ? 40 : 2) && !(qactive === 1'b1 && !fab_run)) begin
            @(posedge clk_aon);
            n++;
          end
        end else begin
          wait_aon(dwell_long ? 20 : 1);
        end
        q_exit(what);
        // A request while the reset is still held, well after its assertion, is denied (when
        // the reset is still held at the answer; it may end while the request waits).
        if (rst_fab_in_n === 1'b0 && t_assert != 0 &&
            longint'($time) > t_assert + 6 * longint'(aon_ps)) begin
          q_request(acc, {what, ", request during the reset"});
          if (rst_fab_in_n === 1'b0) begin
            if (acc) fail({what, ": a request accepted while the fabric reset is held"});
            n_deny_in_reset++;
          end
          q_exit(what);
        end
      end
      begin : resetter
        // Offsets are counted from the QREQn fall in fabric periods of wall time.
        while (qreqn !== 1'b0) #(fab_ps / 4);
        #(offset * fab_ps + $urandom_range(fab_ps - 1));
        // A clock controller restarts a stopped fabric clock for the reset to end.
        rst_fab_in_n = 1'b0;
        t_assert     = longint'($time);
        #(len_ps);
        if (!fab_run) begin
          @(negedge clk_aon);
          fab_run = 1'b1;
        end
        rst_fab_in_n = 1'b1;
        t_release    = longint'($time);
      end
    join
    if (!fab_run) begin
      @(negedge clk_aon);
      fab_run = 1'b1;
    end
    check_after_reset(what);
  endtask

  initial begin : p_watchdog
    #(64'd4_000_000_000);
    fail("watchdog: simulation time limit");
  end

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin : p_main
    int len_short;
    int len_long;
    qreqn        = 1'b1;
    fab_run      = 1'b1;
    irq          = '0;
    mode_wr_src  = 0;
    mode_wr_val  = esk_pkg::SmInactive;
    mode_wr_req  = 1'b0;
    // Start high and fall, so that every reset flop sees an asserting edge.
    rst_fab_in_n = 1'b1;
    rst_aon_in_n = 1'b1;
    #1;
    rst_fab_in_n    = 1'b0;
    rst_aon_in_n    = 1'b0;
    n_accept        = 0;
    n_deny          = 0;
    n_deny_in_reset = 0;
    n_stopped       = 0;
    #(5 * aon_ps);
    rst_aon_in_n = 1'b1;
    rst_fab_in_n = 1'b1;
    wait_aon(4);

    // 1. The normal path.
    check_after_reset("power-on");
    edge_in_deep_idle(1, "deep idle, second");

    // 2. Fabric reset sweep: short pulses (below one fabric period to a few), long pulses
    // (tens of always-on cycles), with the fabric clock running or stopped in Q_STOPPED.
    for (int k = 0; k < SweepOffsets; k++) begin
      len_short = 1 + $urandom_range(3 * fab_ps);
      len_long  = (20 + $urandom_range(40)) * aon_ps;
      reset_in_handshake(k, len_short, k[0], 1'b0);
      reset_in_handshake(k, len_long, k[1], k[0]);
    end

    // 3. The always-on reset alone, in Q_RUN, with the fabric half out of reset and its clock
    // running (each reset may be asserted at any time, integration guide): after its release,
    // with QREQn held high meanwhile, an idle block accepts a quiesce again and the edge paths
    // work as after power-on.
    @(negedge clk_aon);
    rst_aon_in_n = 1'b0;
    #(5 * aon_ps);
    rst_aon_in_n = 1'b1;
    wait_aon(4);
    check_after_reset("always-on reset alone");

    $display("TEST tb_esk_power: %0d accepts, %0d denies, %0d stops, %0d denied in reset",
             n_accept, n_deny, n_stopped, n_deny_in_reset);
    if (n_deny == 0 || n_stopped == 0 || n_deny_in_reset == 0) begin
      fail("the sweep did not reach accepts, denies and requests during a held reset");
    end
    $display("PASS");
    $finish;
  end

endmodule
`default_nettype wire
