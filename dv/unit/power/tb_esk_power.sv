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
// 2. a fabric reset alone, pulse short or long, at every fabric-cycle offset from the QREQn fall
//    through the request, the stopped state and the exit: every handshake completes, a request
//    while the reset is held is denied, the hold is released, and then a quiesce and a wired
//    edge in run and in deep idle work and the edge is delivered exactly once;
// 3. the always-on reset alone in Q_RUN, the fabric half out of reset: afterwards a quiesce of
//    the idle block is accepted and the wired edge paths work as after power-on;
// 4. cluster sleep by the clctrl write pulse (unit page, "Cluster sleep and wake").
// Checks: every wait has a bound (FAIL on time-out); rise counts per source; the port hold in
// every fabric cycle of Q_STOPPED; the unit's own assertions (Q-channel rules, bounded response).
// Clocks: +fab_period_ps (default 2000), +aon_period_ps (default 10000), random phase. Ends with
// PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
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
  esk_pkg::esk_sm_e                       src_mode                                  [NumSources:0];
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
  logic                 [NumClusters-1:0] cl_sleep;
  logic                 [NumClusters-1:0] cl_quiesce_ack;
  logic                 [NumClusters-1:0] wake_ack;
  logic                 [NumClusters-1:0] sleep_wr;
  logic                                   sleep_wdata;
  logic                 [   NumHarts-1:0] hart_req_active;
  logic                 [   NumHarts-1:0] fab_meip;
  logic                 [NumClusters-1:0] hart_up;  // the cluster's hart clock runs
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
      .wake_ack_i           (wake_ack),
      .imsic_axi_valid_i    (2'b00),
      .aplic_axi_valid_i    (2'b00),
      .hart_req_valid_i     (hart_req_active),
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
      .sleep_wr_i           (sleep_wr),
      .sleep_wdata_i        (sleep_wdata),
      .cl_sleep_o           (cl_sleep),
      .cluster_quiesce_req_o(cl_quiesce_req),
      .cluster_quiesce_ack_i(cl_quiesce_ack),
      .fab_meip_i           (fab_meip),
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
  // The CSR channel's side of the cluster quiesce handshake (architecture specification, "Power
  // and quiesce interfaces"; fabric flops, cleared by the fabric reset): the acknowledge rises
  // QsDrainCycles after the request when the cluster's hart clock runs, QsTimeoutCycles after
  // it when it is stopped (the stop time-out), and falls QsDrainCycles after the request fell,
  // only while the hart clock runs (both halves leave reset).
  // ---------------------------------------------------------------------------------------------
  localparam int QsDrainCycles = 6;
  localparam int QsTimeoutCycles = 40;
  int unsigned qs_cnt[NumClusters];

  always_ff @(posedge clk_fab or negedge rst_fab_n) begin : p_csr_quiesce
    if (!rst_fab_n) begin
      cl_quiesce_ack <= '0;
      for (int c = 0; c < NumClusters; c++) qs_cnt[c] <= 0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        if (cl_quiesce_req[c] == cl_quiesce_ack[c]) begin
          qs_cnt[c] <= 0;
        end else if (cl_quiesce_req[c] ?
                     (qs_cnt[c] >= (hart_up[c] ? QsDrainCycles : QsTimeoutCycles)) :
                     (hart_up[c] && qs_cnt[c] >= QsDrainCycles)) begin
          cl_quiesce_ack[c] <= cl_quiesce_req[c];
          qs_cnt[c]         <= 0;
        end else begin
          qs_cnt[c] <= qs_cnt[c] + 1;
        end
      end
    end
  end

  // The clusters' power controllers: each wake request is acknowledged after a short random
  // delay; a cluster that is down is powered up first (its hart clock starts). Rises counted.
  int unsigned                   wake_rises    [NumClusters];
  logic        [NumClusters-1:0] wake_req_prev;

  always @(posedge clk_aon or negedge rst_aon_n) begin : p_wake_count
    if (!rst_aon_n) begin
      for (int c = 0; c < NumClusters; c++) wake_rises[c] <= 0;
      wake_req_prev <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        if (wake_req[c] === 1'b1 && wake_req_prev[c] !== 1'b1) wake_rises[c] <= wake_rises[c] + 1;
      end
      wake_req_prev <= wake_req;
    end
  end

  for (genvar gc = 0; gc < NumClusters; gc++) begin : gen_wake_responder
    initial begin : p_wake_responder
      wake_ack[gc] = 1'b0;
      forever begin
        @(posedge clk_aon);
        if (rst_aon_n !== 1'b1 || wake_req[gc] !== 1'b1) continue;
        #($urandom_range(2 * aon_ps));
        hart_up[gc]  = 1'b1;
        wake_ack[gc] = 1'b1;
        while (wake_req[gc] === 1'b1) @(posedge clk_aon);
        #($urandom_range(2 * aon_ps));
        wake_ack[gc] = 1'b0;
      end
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
    while (hold !== 1'b0 || i_dut.i_fab.rst_release_pending !== 1'b0 || rst_fab_n !== 1'b1) begin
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

  // ---------------------------------------------------------------------------------------------
  // Cluster sleep through the page's clctrl write pulse (power controller unit page, "Cluster
  // sleep and wake"). Cluster 0, its first hart's machine line.
  // ---------------------------------------------------------------------------------------------
  // Always-on cycles a wake may take from the line: 1 F + 4 A, and the register stage of the
  // line; margin of one cycle.
  localparam int WakeBound = 6;
  // Always-on cycles within which a wake of a cluster still asleep with its line high follows
  // the acknowledge's fall (responder delays up to 2 A each, synchronizers, margin).
  localparam int RewakeBound = 24;

  // A clctrl write as the page makes it: a one-cycle pulse; the read value is the written one
  // from the cycle after the pulse on.
  task automatic write_sleep(int c, bit v);
    @(negedge clk_fab);
    sleep_wr[c] = 1'b1;
    sleep_wdata = v;
    @(negedge clk_fab);
    sleep_wr[c] = 1'b0;
    if (cl_sleep[c] !== v)
      fail($sformatf("clctrl.SLEEP reads %0b after writing %0b", cl_sleep[c], v));
  endtask

  task automatic wait_asleep(int c, bit v, string what);
    int n;
    n = 0;
    while (cl_asleep[c] !== v) begin
      @(posedge clk_aon);
      if (++n > WaitBound) fail($sformatf("%s: ASLEEP does not become %0b", what, v));
    end
  endtask

  // The next wake request of cluster c within bound always-on cycles.
  task automatic wait_wake(int c, int unsigned rises, int bound, string what);
    int n;
    n = 0;
    while (wake_rises[c] < rises) begin
      @(posedge clk_aon);
      if (++n > bound) fail({what, ": no wake request"});
    end
  endtask

  // The line falls; once the handshake in progress has ended, no further wake request.
  task automatic line_off_quiet(int c, string what);
    int unsigned r0;
    int          n;
    @(negedge clk_fab);
    fab_meip[c*Cfg.HartsPerCluster] = 1'b0;
    wait_aon(6);
    n = 0;
    while (wake_req[c] !== 1'b0 || wake_ack[c] !== 1'b0) begin
      @(posedge clk_aon);
      if (++n > WaitBound) fail({what, ": the wake handshake does not end"});
    end
    r0 = wake_rises[c];
    wait_aon(30);
    if (wake_rises[c] != r0) fail({what, ": a wake request with no interrupt deliverable"});
  endtask

  task automatic cluster_sleep(int c);
    bit          acc;
    int unsigned r0;
    int          h;
    h = c * int'(Cfg.HartsPerCluster);

    // SLEEP = 1: the quiesce handshake, ASLEEP.
    write_sleep(c, 1'b1);
    wait_asleep(c, 1'b1, "SLEEP = 1");
    if (cl_quiesce_req[c] !== 1'b1) fail("ASLEEP without the cluster quiesce request");

    // The port activity of a sleeping cluster raises neither QACTIVE nor a deny.
    hart_req_active[h] = 1'b1;
    wait_aon(6);
    if (qactive !== 1'b0) fail("QACTIVE high for the CSR port activity of a sleeping cluster");
    q_request(acc, "sleeping cluster with its port active");
    if (!acc) fail("a quiesce request denied for the CSR port activity of a sleeping cluster");
    n_accept++;
    q_exit("sleeping cluster with its port active");
    wait_fabric_idle("sleeping cluster with its port active");
    hart_req_active[h] = 1'b0;

    // Powered down, an interrupt: a wake powers it up; with the line still high and SLEEP still
    // 1, a new request follows each acknowledge's fall.
    hart_up[c]         = 1'b0;
    r0                 = wake_rises[c];
    @(negedge clk_fab);
    fab_meip[h] = 1'b1;
    wait_wake(c, r0 + 1, WakeBound, "an interrupt to a sleeping cluster");
    wait_wake(c, r0 + 2, RewakeBound, "the interrupt still deliverable after the acknowledge");
    if (!hart_up[c]) fail("the cluster not powered up by its wake");
    line_off_quiet(c, "asleep, line low");

    // A fabric reset in deep idle with the fabric clock stopped: the sleep state stays, and the
    // first interrupt after the reset wakes the cluster.
    hart_up[c] = 1'b0;
    q_request(acc, "deep idle with a sleeping cluster");
    if (!acc) fail("an idle block with a sleeping cluster denied the quiesce request");
    n_accept++;
    @(negedge clk_aon);
    fab_run = 1'b0;
    wait_aon(4);
    #($urandom_range(aon_ps - 1));
    rst_fab_in_n = 1'b0;
    wait_aon(20);
    if (i_dut.aon_sleep[c] !== 1'b1 || i_dut.aon_asleep[c] !== 1'b1) begin
      fail("a fabric reset with the fabric clock stopped cleared SLEEP or ASLEEP");
    end
    if (qactive !== 1'b1) fail("no QACTIVE for the fabric's recovery");
    @(negedge clk_aon);
    fab_run = 1'b1;
    wait_aon(2);
    rst_fab_in_n = 1'b1;
    q_exit("deep idle with a sleeping cluster, fabric reset");
    wait_fabric_idle("deep idle with a sleeping cluster, fabric reset");
    wait_asleep(c, 1'b1, "after the fabric reset");
    if (cl_sleep[c] !== 1'b1) fail("clctrl.SLEEP reads 0 after a fabric reset");
    r0 = wake_rises[c];
    @(negedge clk_fab);
    fab_meip[h] = 1'b1;
    wait_wake(c, r0 + 1, WakeBound, "the first interrupt after a fabric reset");
    line_off_quiet(c, "after the fabric reset, line low");

    // SLEEP = 0 while the cluster is down: it stays ASLEEP (its halves cannot leave reset) and
    // the first interrupt wakes it, after which ASLEEP falls.
    hart_up[c] = 1'b0;
    wait_aon(4);
    r0 = wake_rises[c];
    write_sleep(c, 1'b0);
    wait_aon(40);
    if (cl_asleep[c] !== 1'b1) fail("ASLEEP fell while the cluster's hart clock is stopped");
    if (wake_rises[c] != r0) fail("a wake request with no interrupt deliverable in the release");
    if (cl_sleep[c] !== 1'b0) fail("clctrl.SLEEP does not read 0 after writing 0");
    @(negedge clk_fab);
    fab_meip[h] = 1'b1;
    wait_wake(c, r0 + 1, WakeBound, "an interrupt in the release");
    wait_asleep(c, 1'b0, "the release after the wake");
    line_off_quiet(c, "awake, line low");
    if (cl_quiesce_req[c] !== 1'b0 || cl_quiesce_ack[c] !== 1'b0) begin
      fail("the cluster quiesce handshake is not at rest when awake");
    end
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
    qreqn           = 1'b1;
    fab_run         = 1'b1;
    irq             = '0;
    mode_wr_src     = 0;
    mode_wr_val     = esk_pkg::SmInactive;
    mode_wr_req     = 1'b0;
    sleep_wr        = '0;
    sleep_wdata     = 1'b0;
    hart_req_active = '0;
    fab_meip        = '0;
    hart_up         = '1;
    // Start high and fall, so that every reset flop sees an asserting edge.
    rst_fab_in_n    = 1'b1;
    rst_aon_in_n    = 1'b1;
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

    // 4. Cluster sleep through the clctrl write: ASLEEP, the port activity of a sleeping cluster
    // masked, a new wake after each acknowledge, a fabric reset in deep idle with the fabric
    // clock stopped keeps the sleep state, SLEEP = 0 with the hart clock stopped waits for the
    // wake. First and last cluster.
    cluster_sleep(0);
    if (NumClusters > 1) cluster_sleep(NumClusters - 1);
    check_after_reset("after the cluster sleep");
    $display("TEST tb_esk_power: cluster sleep: %0d wake requests of cluster 0", wake_rises[0]);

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
