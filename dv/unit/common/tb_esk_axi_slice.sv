`default_nettype none
// tb_esk_axi_slice: self-checking unit test of esk_axi_slice, ReadChannels 1 and 0 side by side.
//
// A manager model at the slv side sends writes and reads (random IDs, lengths 1 to 4 beats,
// payloads) and a subordinate model at the mst side answers them, both with random valid gaps and
// ready backpressure; the hold input goes high for random periods. Per channel a scoreboard
// queue, filled and emptied at the two handshakes, gives the expected output valid and payload,
// input ready (skid full or hold in effect) and idle_o every cycle; the hold rules, req_pending_o
// and the completion of every accepted burst are checked from the port activity. A stall-free
// phase measures one transfer per cycle per channel (PERF line, enforced), a reset hits mid-
// traffic, and a drain phase ends with every channel empty. Expected values come from the unit
// page and the file header of the slice, not from its internal registers.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_axi_slice;

  import esk_pkg::*;

  localparam int unsigned NumCfg = 2;
  localparam int unsigned RandomCycles = 100000;
  localparam int unsigned ResetCycle = RandomCycles / 2;
  localparam int unsigned PerfCycles = 1200;
  localparam int unsigned PerfWarmup = 100;
  localparam int unsigned PerfWindow = 1000;
  localparam int unsigned DrainCycles = 2000;
  localparam int unsigned PerfStart = RandomCycles;
  localparam int unsigned DrainStart = PerfStart + PerfCycles;
  localparam int unsigned EndCycle = DrainStart + DrainCycles;
  localparam int unsigned WatchdogCycles = EndCycle + 1000;
  // An accepted write or read completes within this many cycles whatever the hold does: every
  // ready and valid of the models is high at least a fifth of the time.
  localparam int unsigned CompleteLimit = 1500;
  // Writes (reads) issued by the manager and not yet answered; within the ingress' limits.
  localparam int unsigned MaxOutstanding = 12;
  localparam int unsigned MaxLen = 3;  // AXI len: 1 to 4 beats

  // Channel index of the scoreboards: request channels AW, W, AR from slv to mst, responses
  // B and R from mst to slv.
  localparam int unsigned ChAw = 0;
  localparam int unsigned ChW = 1;
  localparam int unsigned ChB = 2;
  localparam int unsigned ChAr = 3;
  localparam int unsigned ChR = 4;
  localparam int unsigned NumChan = 5;
  localparam int unsigned BeatW = 128;  // wide enough for every channel payload

  typedef logic [BeatW-1:0] beat_t;
  typedef enum logic [1:0] {
    ModeRandom,
    ModePerf,
    ModeDrain
  } mode_e;

  logic                     clk;
  logic                     rst_n;
  int unsigned              cycle;
  mode_e                    mode;
  logic        [NumCfg-1:0] cfg_ok;
  logic        [NumCfg-1:0] cfg_drained;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  function automatic logic chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial
    forever begin : p_cycle
      @(posedge clk);
      cycle <= cycle + 1;
    end

  initial begin : p_main
    cycle       = 0;
    mode        = ModeRandom;
    cfg_ok      = '0;
    cfg_drained = '0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // Reset under traffic, asserted between clock edges (the reset is asynchronous) and released
    // at an edge.
    wait (cycle == ResetCycle);
    #0.4ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == PerfStart);
    mode <= ModePerf;
    wait (cycle == DrainStart);
    mode <= ModeDrain;
    wait (cycle == EndCycle);
    repeat (2) @(posedge clk);
    if (cfg_drained != '1) begin
      fail($sformatf("a configuration did not drain: %b", cfg_drained));
    end
    if (cfg_ok != '1) begin
      fail($sformatf("a configuration missed its coverage goals: %b", cfg_ok));
    end
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  for (genvar g = 0; g < NumCfg; g++) begin : gen_cfg
    localparam bit ReadChannels = (g == 0);
    localparam int unsigned UsedChan = ReadChannels ? NumChan : ChB + 1;

    axi_req_t                   slv_req;
    axi_rsp_t                   slv_rsp;
    axi_req_t                   mst_req;
    axi_rsp_t                   mst_rsp;
    logic                       hold;
    logic                       req_pending;
    logic                       idle;

    // Channel views, sampled at each edge.
    logic         [NumChan-1:0] in_valid;
    logic         [NumChan-1:0] in_ready;
    beat_t                      in_data         [NumChan];
    logic         [NumChan-1:0] out_valid;
    logic         [NumChan-1:0] out_ready;
    beat_t                      out_data        [NumChan];
    // Scoreboards: the transfers each channel holds, oldest first.
    beat_t                      sb_q            [NumChan] [$];
    // State of the previous cycle (valid only while live is set: the cycle was out of reset).
    logic                       live;
    logic                       in_reset;
    logic                       reset_bad;
    logic         [NumChan-1:0] hold_eff_q;
    logic                       hold_q;
    logic                       req_pending_exp;
    int                         w_owed;
    // Manager model (slv side).
    axi_ax_chan_t               mgr_aw_q        [      $];
    axi_ax_chan_t               mgr_w_q         [      $];
    axi_ax_chan_t               mgr_ar_q        [      $];
    int unsigned                mgr_w_beat;
    int unsigned                wr_open;
    int unsigned                rd_open;
    int unsigned                wr_wait;
    int unsigned                rd_wait;
    int unsigned                aw_taken;
    int unsigned                wlast_taken;
    // Subordinate model (mst side).
    axi_ax_chan_t               sub_aw_q        [      $];
    int unsigned                sub_wlast;
    axi_b_chan_t                sub_b_q         [      $];
    axi_ax_chan_t               sub_r_q         [      $];
    int unsigned                sub_r_beat;
    // Traffic percentages, changed every 256 cycles; the hold's remaining period.
    int unsigned                valid_pct;
    int unsigned                ready_pct;
    int unsigned                hold_left;
    // Statistics and coverage goals.
    int unsigned                transfers       [NumChan];
    int unsigned                skid_full       [NumChan];
    int unsigned                holds;
    int unsigned                held_requests;
    int unsigned                pendings;
    int unsigned                w_owed_passed;
    int unsigned                w_ahead_blocked;
    int unsigned                perf_in         [NumChan];
    int unsigned                perf_out        [NumChan];
    int unsigned                drained_at;

    esk_axi_slice #(
        .axi_req_t   (axi_req_t),
        .axi_rsp_t   (axi_rsp_t),
        .aw_chan_t   (axi_ax_chan_t),
        .w_chan_t    (axi_w_chan_t),
        .b_chan_t    (axi_b_chan_t),
        .ar_chan_t   (axi_ax_chan_t),
        .r_chan_t    (axi_r_chan_t),
        .ReadChannels(ReadChannels)
    ) i_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .slv_req_i    (slv_req),
        .slv_rsp_o    (slv_rsp),
        .mst_req_o    (mst_req),
        .mst_rsp_i    (mst_rsp),
        .hold_i       (hold),
        .req_pending_o(req_pending),
        .idle_o       (idle)
    );

    always_comb begin : p_views
      in_valid        = '0;
      in_ready        = '0;
      out_valid       = '0;
      out_ready       = '0;
      in_data[ChAw]   = BeatW'(slv_req.aw);
      in_valid[ChAw]  = slv_req.aw_valid;
      in_ready[ChAw]  = slv_rsp.aw_ready;
      out_data[ChAw]  = BeatW'(mst_req.aw);
      out_valid[ChAw] = mst_req.aw_valid;
      out_ready[ChAw] = mst_rsp.aw_ready;
      in_data[ChW]    = BeatW'(slv_req.w);
      in_valid[ChW]   = slv_req.w_valid;
      in_ready[ChW]   = slv_rsp.w_ready;
      out_data[ChW]   = BeatW'(mst_req.w);
      out_valid[ChW]  = mst_req.w_valid;
      out_ready[ChW]  = mst_rsp.w_ready;
      in_data[ChB]    = BeatW'(mst_rsp.b);
      in_valid[ChB]   = mst_rsp.b_valid;
      in_ready[ChB]   = mst_req.b_ready;
      out_data[ChB]   = BeatW'(slv_rsp.b);
      out_valid[ChB]  = slv_rsp.b_valid;
      out_ready[ChB]  = slv_req.b_ready;
      in_data[ChAr]   = BeatW'(slv_req.ar);
      out_data[ChAr]  = BeatW'(mst_req.ar);
      in_data[ChR]    = BeatW'(mst_rsp.r);
      out_data[ChR]   = BeatW'(slv_rsp.r);
      if (ReadChannels) begin
        in_valid[ChAr]  = slv_req.ar_valid;
        in_ready[ChAr]  = slv_rsp.ar_ready;
        out_valid[ChAr] = mst_req.ar_valid;
        out_ready[ChAr] = mst_rsp.ar_ready;
        in_valid[ChR]   = mst_rsp.r_valid;
        in_ready[ChR]   = mst_req.r_ready;
        out_valid[ChR]  = slv_rsp.r_valid;
        out_ready[ChR]  = slv_req.r_ready;
      end
    end

    task automatic clear_models();
      for (int unsigned c = 0; c < NumChan; c++) begin
        sb_q[c].delete();
      end
      mgr_aw_q.delete();
      mgr_w_q.delete();
      mgr_ar_q.delete();
      sub_aw_q.delete();
      sub_b_q.delete();
      sub_r_q.delete();
      mgr_w_beat      = 0;
      wr_open         = 0;
      rd_open         = 0;
      wr_wait         = 0;
      rd_wait         = 0;
      aw_taken        = 0;
      wlast_taken     = 0;
      w_owed          = 0;
      sub_wlast       = 0;
      sub_r_beat      = 0;
      live            = 1'b0;
      hold_eff_q      = '0;
      hold_q          = 1'b0;
      req_pending_exp = 1'b0;
    endtask

    function automatic axi_ax_chan_t random_ax(input bit single);
      axi_ax_chan_t ax;
      ax.id    = axi_id_t'($urandom);
      ax.addr  = {$urandom, $urandom};
      ax.len   = single ? 8'd0 : 8'($urandom_range(MaxLen));
      ax.size  = 3'($urandom);
      ax.burst = 2'($urandom);
      ax.lock  = 1'($urandom);
      ax.cache = 4'($urandom);
      ax.prot  = 3'($urandom);
      ax.qos   = 4'($urandom);
      return ax;
    endfunction

    initial begin : p_init
      slv_req         = '0;
      mst_rsp         = '0;
      hold            = 1'b0;
      in_reset        = 1'b0;
      valid_pct       = 50;
      ready_pct       = 50;
      hold_left       = 0;
      holds           = 0;
      held_requests   = 0;
      pendings        = 0;
      w_owed_passed   = 0;
      w_ahead_blocked = 0;
      drained_at      = 0;
      for (int unsigned c = 0; c < NumChan; c++) begin
        transfers[c] = 0;
        skid_full[c] = 0;
        perf_in[c]   = 0;
        perf_out[c]  = 0;
      end
      clear_models();
    end

    // At each edge: check the ports of the cycle that ends against the scoreboards and rules,
    // update the models with its handshakes, then drive the next cycle's inputs.
    initial
      forever begin : p_check_and_drive
        @(posedge clk);
        if (!rst_n) begin
          // In reset: every register empty, every ready low. Checked from the second cycle of a
          // reset: at the very first edge the flops may not have seen a falling reset yet.
          reset_bad = slv_rsp.aw_ready || slv_rsp.w_ready || slv_rsp.ar_ready
              || mst_req.b_ready || (ReadChannels && mst_req.r_ready) || mst_req.aw_valid
              || mst_req.w_valid || mst_req.ar_valid || slv_rsp.b_valid || slv_rsp.r_valid
              || !idle || req_pending;
          if (in_reset && reset_bad) begin
            fail($sformatf("cfg %0d: outputs not at their reset values in reset", g));
          end
          clear_models();
          in_reset = 1'b1;
          slv_req.aw_valid <= 1'b0;
          slv_req.w_valid  <= 1'b0;
          slv_req.ar_valid <= 1'b0;
          mst_rsp.b_valid  <= 1'b0;
          mst_rsp.r_valid  <= 1'b0;
          continue;
        end
        in_reset = 1'b0;
        check_cycle();
        update_models();
        drive_next();
      end

    task automatic check_cycle();
      logic [NumChan-1:0] ready_exp;
      logic               idle_exp;
      if ($isunknown(
              {
                slv_rsp.aw_ready,
                slv_rsp.w_ready,
                slv_rsp.b_valid,
                slv_rsp.ar_ready,
                slv_rsp.r_valid,
                mst_req.aw_valid,
                mst_req.w_valid,
                mst_req.b_ready,
                mst_req.ar_valid,
                mst_req.r_ready,
                req_pending,
                idle
              }
          )) begin
        fail($sformatf("cfg %0d: unknown control output after reset", g));
      end
      idle_exp = 1'b1;
      for (int unsigned c = 0; c < UsedChan; c++) begin
        // Output: valid exactly while the channel holds a transfer, the oldest one offered.
        if (out_valid[c] != (sb_q[c].size() > 0)) begin
          fail($sformatf(
               "cfg %0d ch %0d: out valid %0d with %0d transfers held",
               g,
               c,
               out_valid[c],
               sb_q[c].size()
               ));
        end
        if (out_valid[c] && out_data[c] != sb_q[c][0]) begin
          fail($sformatf(
               "cfg %0d ch %0d: out payload %h, expected %h", g, c, out_data[c], sb_q[c][0]));
        end
        // Ready: a flop, low only while two transfers are held or the hold was in effect in the
        // previous cycle (and in the first cycle after reset, the reset value).
        ready_exp[c] = live && sb_q[c].size() < 2 && !hold_eff_q[c];
        if (in_ready[c] != ready_exp[c]) begin
          fail($sformatf(
               "cfg %0d ch %0d: in ready %0d, expected %0d (%0d held, hold %0d)",
               g,
               c,
               in_ready[c],
               ready_exp[c],
               sb_q[c].size(),
               hold_eff_q[c]
               ));
        end
        if (sb_q[c].size() > 0) begin
          idle_exp = 1'b0;
        end
        if (sb_q[c].size() == 2) begin
          skid_full[c]++;
        end
      end
      if (idle != idle_exp) begin
        fail($sformatf("cfg %0d: idle_o %0d, expected %0d", g, idle, idle_exp));
      end
      // Hold rules at the slv side.
      if (hold_q && in_valid[ChAw] && in_ready[ChAw]) begin
        fail($sformatf("cfg %0d: AW taken in a cycle after hold was high", g));
      end
      if (ReadChannels && hold_q && in_valid[ChAr] && in_ready[ChAr]) begin
        fail($sformatf("cfg %0d: AR taken in a cycle after hold was high", g));
      end
      if (hold_q && in_valid[ChW] && in_ready[ChW] && w_owed <= 0) begin
        fail($sformatf("cfg %0d: W beat taken while held ahead of its AW (owed %0d)", g, w_owed));
      end
      if (req_pending != req_pending_exp) begin
        fail($sformatf("cfg %0d: req_pending_o %0d, expected %0d", g, req_pending, req_pending_exp
             ));
      end
      // ReadChannels 0: the read channels are constant ties.
      if (!ReadChannels && (mst_req.ar_valid || !mst_req.r_ready || slv_rsp.ar_ready
          || slv_rsp.r_valid)) begin
        fail($sformatf("cfg %0d: read channel ties wrong", g));
      end
      // Every accepted write and read completes, also under a long hold.
      if (wr_wait > CompleteLimit || rd_wait > CompleteLimit) begin
        fail(
            $sformatf(
            "cfg %0d: an accepted access waits %0d/%0d cycles for its response", g, wr_wait, rd_wait
            ));
      end
      // Coverage of the hold rules.
      if (hold_q && hold && (in_valid[ChAw] || (ReadChannels && in_valid[ChAr]))) begin
        held_requests++;
      end
      if (req_pending) begin
        pendings++;
      end
      if (hold_q && in_valid[ChW] && in_ready[ChW]) begin
        w_owed_passed++;
      end
      if (hold_q && in_valid[ChW] && !in_ready[ChW] && w_owed <= 0) begin
        w_ahead_blocked++;
      end
    endtask

    task automatic update_models();
      logic         [NumChan-1:0] in_hs;
      logic         [NumChan-1:0] out_hs;
      axi_ax_chan_t               ax;
      in_hs  = in_valid & in_ready;
      out_hs = out_valid & out_ready;
      for (int unsigned c = 0; c < UsedChan; c++) begin
        if (out_hs[c]) begin
          void'(sb_q[c].pop_front());
          transfers[c]++;
        end
        if (in_hs[c]) begin
          sb_q[c].push_back(in_data[c]);
        end
        if (mode == ModePerf && cycle >= PerfStart + PerfWarmup
            && cycle < PerfStart + PerfWarmup + PerfWindow) begin
          perf_in[c] += 32'(in_hs[c]);
          perf_out[c] += 32'(out_hs[c]);
        end
      end
      // Manager side.
      if (in_hs[ChAw]) begin
        void'(mgr_aw_q.pop_front());
        aw_taken++;
      end
      if (in_hs[ChW]) begin
        if (slv_req.w.last) begin
          void'(mgr_w_q.pop_front());
          mgr_w_beat = 0;
          wlast_taken++;
        end else begin
          mgr_w_beat++;
        end
      end
      if (in_hs[ChAr]) begin
        void'(mgr_ar_q.pop_front());
      end
      if (out_hs[ChB]) begin
        wr_open--;
      end
      if (out_hs[ChR] && slv_rsp.r.last) begin
        rd_open--;
      end
      // Completion timers: reset by every response, counting while an accepted access waits.
      wr_wait = wr_open > mgr_aw_q.size() && !out_hs[ChB] ? wr_wait + 1 : 0;
      rd_wait = rd_open > mgr_ar_q.size() && !out_hs[ChR] ? rd_wait + 1 : 0;
      // Subordinate side: a B once both the AW and the last W beat of a write arrived.
      if (out_hs[ChAw]) begin
        ax = mst_req.aw;
        sub_aw_q.push_back(ax);
      end
      if (out_hs[ChW] && mst_req.w.last) begin
        sub_wlast++;
      end
      while (sub_aw_q.size() > 0 && sub_wlast > 0) begin
        ax = sub_aw_q.pop_front();
        sub_wlast--;
        sub_b_q.push_back('{id: ax.id, resp: 2'($urandom)});
      end
      if (in_hs[ChB]) begin
        void'(sub_b_q.pop_front());
      end
      if (out_hs[ChAr]) begin
        ax = mst_req.ar;
        sub_r_q.push_back(ax);
      end
      if (in_hs[ChR]) begin
        if (mst_rsp.r.last) begin
          void'(sub_r_q.pop_front());
          sub_r_beat = 0;
        end else begin
          sub_r_beat++;
        end
      end
      // Registered expectations for the next cycle.
      w_owed           = 32'(aw_taken) - 32'(wlast_taken);
      req_pending_exp  = hold_q && hold && (in_valid[ChAw] || (ReadChannels && in_valid[ChAr]));
      hold_eff_q       = '0;
      hold_eff_q[ChAw] = hold;
      hold_eff_q[ChAr] = hold;
      hold_eff_q[ChW]  = hold && w_owed <= 0;
      hold_q           = hold;
      live             = 1'b1;
    endtask

    task automatic drive_next();
      axi_ax_chan_t ax;
      axi_w_chan_t  w;
      axi_r_chan_t  r;
      int unsigned  vp;
      int unsigned  rp;
      bit           single;
      if (cycle % 256 == 0) begin
        valid_pct = 20 + $urandom_range(80);
        ready_pct = 20 + $urandom_range(80);
      end
      vp     = mode == ModeRandom ? valid_pct : 100;
      rp     = mode == ModeRandom ? ready_pct : 100;
      single = mode == ModePerf;
      // Hold: off for a random period, then on for a short or a long one.
      if (mode != ModeRandom) begin
        hold <= 1'b0;
      end else if (hold_left > 0) begin
        hold_left--;
      end else if (hold) begin
        hold <= 1'b0;
        hold_left = $urandom_range(300);
      end else begin
        hold <= 1'b1;
        holds++;
        hold_left = chance(50) ? $urandom_range(3) : $urandom_range(200);
      end
      // New accesses: a write goes to the AW queue and the W queue at once, so W beats may be
      // offered before their AW (AXI allows it), and W beats wait behind a held AW.
      if (mode != ModeDrain && wr_open < MaxOutstanding && chance(vp)) begin
        ax = random_ax(single);
        mgr_aw_q.push_back(ax);
        mgr_w_q.push_back(ax);
        wr_open++;
      end
      if (ReadChannels && mode != ModeDrain && rd_open < MaxOutstanding && chance(vp)) begin
        ax = random_ax(single);
        mgr_ar_q.push_back(ax);
        rd_open++;
      end
      // Sources: a valid stays up with a stable payload until taken.
      if (!(slv_req.aw_valid && !slv_rsp.aw_ready)) begin
        slv_req.aw_valid <= mgr_aw_q.size() > 0 && chance(vp);
        if (mgr_aw_q.size() > 0) slv_req.aw <= mgr_aw_q[0];
      end
      if (!(slv_req.w_valid && !slv_rsp.w_ready)) begin
        slv_req.w_valid <= mgr_w_q.size() > 0 && chance(vp);
        if (mgr_w_q.size() > 0) begin
          w.data = {$urandom, $urandom};
          w.strb = axi_strb_t'($urandom);
          w.last = mgr_w_beat == 32'(mgr_w_q[0].len);
          slv_req.w <= w;
        end
      end
      // With ReadChannels 0 an AR is offered anyway and never taken.
      if (!(slv_req.ar_valid && !slv_rsp.ar_ready)) begin
        slv_req.ar_valid <= ReadChannels ? mgr_ar_q.size() > 0 && chance(
            vp
        ) : mode != ModeDrain && chance(
            vp
        );
        slv_req.ar <= ReadChannels && mgr_ar_q.size() > 0 ? mgr_ar_q[0] : random_ax(1'b0);
      end
      if (!(mst_rsp.b_valid && !mst_req.b_ready)) begin
        mst_rsp.b_valid <= sub_b_q.size() > 0 && chance(vp);
        if (sub_b_q.size() > 0) mst_rsp.b <= sub_b_q[0];
      end
      // With ReadChannels 0 a stray R beat must be drained (r_ready tied high).
      if (!(mst_rsp.r_valid && !mst_req.r_ready)) begin
        mst_rsp.r_valid <= ReadChannels ? sub_r_q.size() > 0 && chance(vp) : chance(10);
        r.id   = ReadChannels && sub_r_q.size() > 0 ? sub_r_q[0].id : axi_id_t'($urandom);
        r.data = {$urandom, $urandom};
        r.resp = 2'($urandom);
        r.last = ReadChannels && sub_r_q.size() > 0 ? sub_r_beat == 32'(sub_r_q[0].len) : 1'b1;
        mst_rsp.r <= r;
      end
      // Sinks.
      mst_rsp.aw_ready <= chance(rp);
      mst_rsp.w_ready  <= chance(rp);
      mst_rsp.ar_ready <= chance(rp);
      slv_req.b_ready  <= chance(rp);
      slv_req.r_ready  <= chance(rp);
    endtask

    // Results: the stall-free window moves one transfer per cycle in and out of every channel;
    // the drain ends with nothing held and nothing outstanding; every hold rule was exercised.
    initial
      forever begin : p_goals
        @(posedge clk);
        if (rst_n && mode == ModeDrain && drained_at == 0 && idle && wr_open == 0
            && rd_open == 0 && mgr_aw_q.size() == 0 && mgr_w_q.size() == 0) begin
          drained_at = cycle;
          cfg_drained[g] <= 1'b1;
        end
        if (cycle == PerfStart + PerfCycles) begin
          for (int unsigned c = 0; c < UsedChan; c++) begin
            $display("PERF axi_slice_throughput ReadChannels=%0d ch=%0d in=%0d/%0d out=%0d/%0d",
                     ReadChannels, c, perf_in[c], PerfWindow, perf_out[c], PerfWindow);
            if (perf_in[c] != PerfWindow || perf_out[c] != PerfWindow) begin
              fail($sformatf(
                   "cfg %0d ch %0d: %0d in and %0d out transfers in %0d cycles",
                   g,
                   c,
                   perf_in[c],
                   perf_out[c],
                   PerfWindow
                   ));
            end
          end
        end
        if (cycle == EndCycle) begin
          $display("cfg %0d (ReadChannels %0d): transfers AW %0d W %0d B %0d AR %0d R %0d,", g,
                   ReadChannels, transfers[ChAw], transfers[ChW], transfers[ChB], transfers[ChAr],
                   transfers[ChR]);
          $display("  skid full AW %0d W %0d B %0d AR %0d R %0d, holds %0d, held requests %0d,",
                   skid_full[ChAw], skid_full[ChW], skid_full[ChB], skid_full[ChAr],
                   skid_full[ChR], holds, held_requests);
          $display("  req_pending %0d, W passed while held %0d, W ahead of AW blocked %0d,",
                   pendings, w_owed_passed, w_ahead_blocked, " drained at cycle %0d", drained_at);
          cfg_ok[g] <= holds > 20 && held_requests > 0 && pendings > 0 && w_owed_passed > 0
              && w_ahead_blocked > 0 && skid_full[ChAw] > 0 && skid_full[ChW] > 0
              && skid_full[ChB] > 0 && (!ReadChannels || (skid_full[ChAr] > 0
              && skid_full[ChR] > 0)) && transfers[ChB] > 1000;
        end
      end
  end

endmodule
`default_nettype wire
