`default_nettype none
// tb_esk_gateway: self-checking unit test of esk_gateway, written from "Esker-AIA architecture"
// (sections "Clocks and resets", "Wired inputs and the gating transition", "Latency budgets"),
// the register specification (sourcecfg source modes, rectified input, pending rules) and the
// gateway's unit page (ports, power controller handshake, stated limits), not from the RTL.
//
// Reference: from the input waveform the testbench drives, per source and per fabric edge, the
// rectified level (F1 to F3 latency) and the rising rectified edges (one rect_rise_o each, in
// F1 to F3, Edge and Level modes; none for Inactive, Detached and the reserved modes); a mode
// change makes no edge. Across a gating transition (arm, fabric clock stopped, restart, resume,
// freeze, done), each source's rises are counted before the hold, while held and from the take
// on, and must match one of the ways the specification allows the input transitions to be split
// between the fabric and the always-on side (each transition counted by one side only; the
// always-on side's rising edges reported as one rise at the take; pulses shorter than the
// stated limit may be missed, never doubled). aon_activity_o: within three always-on cycles of
// a recorded transition, never without one, high until the disarm. Phases: random traffic with
// mode changes, mode changes on stable inputs, gating transitions (random, edge sweeps against
// arm, clock stop, restart, resume and freeze, short pulses, entry abandoned without a stop,
// mode changes between the hold and the take), reset under traffic and during a transition.
// Clocks: fabric 2 ns (gated), always-on 10 ns, random phases. Ends with PASS, or FAIL: reason
// and a non-zero exit. Seed: +verilator+seed+<n>. Tensor-array runs fewer scenarios.
`include "esk_cfg_default.svh"
module tb_esk_gateway;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  localparam int unsigned N = Cfg.NumSources;
  // The tensor-array configuration (512 sources) runs fewer scenarios.
  localparam bit Short = N > 64;
  localparam longint FabPs = 2000;
  localparam longint AonPs = 10000;
  // The stated limit (four always-on periods) with a margin for the generator.
  localparam longint HoldPs = 4 * AonPs + 1000;
  localparam int unsigned RandScenarios = Short ? 10 : 400;
  localparam int unsigned SweepRounds = Short ? 1 : 20;
  localparam int unsigned ShortRounds = Short ? 2 : 60;
  localparam int unsigned RunPhaseNs = Short ? 300 : 600;
  localparam int unsigned WatchdogAon = Short ? 120000 : 400000;
  // Done answers the resume within this many fabric cycles of the always-on edge after Z0 (the
  // unit page: about five, one more with a late synchronizer).
  localparam longint DoneBoundFab = 8;

  // Sweep anchors
  localparam int unsigned AnchorArm = 0;
  localparam int unsigned AnchorStop = 1;
  localparam int unsigned AnchorRestart = 2;
  localparam int unsigned AnchorResume = 3;
  localparam int unsigned AnchorFreeze = 4;
  // Scenario kinds
  localparam int unsigned KindRandom = 0;
  localparam int unsigned KindSweep = 1;
  localparam int unsigned KindPulse = 2;
  localparam int unsigned KindModeHeld = 3;
  // Reset points inside a gating transition
  localparam int unsigned RstNone = 0;
  localparam int unsigned RstArmed = 1;
  localparam int unsigned RstStopped = 2;
  localparam int unsigned RstResumed = 3;
  localparam int unsigned RstFrozen = 4;

  // One input transition: time in ps, source bit, new raw level, short-pulse id (-1 if none).
  typedef struct packed {
    longint t;
    int     src;
    logic   v;
    int     pulse;
  } ev_t;

  // One expected rise: window of fabric edges, optional (near a mode change).
  typedef struct packed {
    longint lo;
    longint hi;
    longint e_tr;
    bit     opt;
  } exp_t;

  // -----------------------------------------------------------------------------------------------
  // Clocks, resets, DUT
  // -----------------------------------------------------------------------------------------------
  logic                     clk_free;
  logic                     clk_aon;
  logic                     fab_run_req;
  logic                     fab_run_q;
  wire                      clk_fab = clk_free & fab_run_q;
  logic                     rst_fab_n;
  logic                     rst_aon_n;
  logic             [N-1:0] irq;
  esk_pkg::esk_sm_e         src_mode                       [N:0];
  logic             [  N:0] src_mode_chg;
  logic             [  N:0] rect_level;
  logic             [  N:0] rect_rise;
  logic                     aon_arm;
  logic                     aon_freeze;
  logic                     aon_activity;
  logic                     fab_resume;
  logic                     fab_resume_done;
  longint                   fphase;
  longint                   aphase;

  esk_gateway #(
      .Cfg(Cfg)
  ) i_dut (
      .clk_i              (clk_fab),
      .rst_ni             (rst_fab_n),
      .clk_aon_i          (clk_aon),
      .rst_aon_ni         (rst_aon_n),
      .irq_i              (irq),
      .src_mode_i         (src_mode),
      .src_mode_chg_i     (src_mode_chg),
      .rect_level_o       (rect_level),
      .rect_rise_o        (rect_rise),
      .aon_arm_i          (aon_arm),
      .aon_freeze_i       (aon_freeze),
      .aon_activity_o     (aon_activity),
      .aon_activity_next_o(),
      .aon_recording_o    (),
      .fab_resume_i       (fab_resume),
      .fab_resume_done_o  (fab_resume_done),
      .fab_wait_resume_o  ()
  );

  // -----------------------------------------------------------------------------------------------
  // Testbench state
  // -----------------------------------------------------------------------------------------------
  // Loop bound of the per-source loops: a variable, so that the compiler keeps them as loops.
  int                  n_src = N;
  // Input driver: events sorted by time, pushed only while the queue is empty.
  ev_t                 ev_q               [$];
  event                ev_kick;
  // Planning state: level after every scheduled event, time of the last one, per source.
  logic        [N-1:0] plan_lvl;
  longint              last_t             [N];
  // Reference decode of the modes as the fabric sees them (bit k is source k + 1).
  logic        [N-1:0] m_act;
  logic        [N-1:0] m_inv;
  logic        [N-1:0] m_lvl;
  bit                  mode_dirty;
  // Fabric monitor
  logic        [N-1:0] h1;
  logic        [N-1:0] h2;
  logic        [N-1:0] h3;
  logic        [N-1:0] h4;
  longint              fab_edge;
  int unsigned         fab_edges_rst;
  exp_t                exp_q              [N] [$];
  logic        [N-1:0] pend_v;
  int unsigned         res_cnt;
  int unsigned         done_cnt;
  bit                  done_prev;
  longint              t_done;
  // Gating window
  bit                  win_open;
  logic        [N-1:0] w_excl;
  longint              w1_end;
  longint              w2_end;
  logic        [N-1:0] w_init;
  ev_t                 w_tr               [N] [$];
  int unsigned         cnt1               [N];
  int unsigned         cnt2               [N];
  int unsigned         cnt3               [N];
  longint              entry_lo;
  longint              entry_hi;
  longint              exit_lo;
  longint              exit_hi;
  // Always-on monitor
  bit                  scn_armed;
  longint              t_first_any;
  longint              t_first_req;
  bit                  req_valid;
  bit                  arm_s1;
  bit                  arm_s2;
  bit                  act_s1;
  // Statistics
  int unsigned         n_rises;
  int unsigned         n_exp_rises;
  int unsigned         n_level_checks;
  int unsigned         n_mode_chg;
  int unsigned         n_chg_level_checks;
  int unsigned         n_chg_new_rises;
  int unsigned         n_scn;
  int unsigned         n_scn_stop;
  int unsigned         n_sweep;
  int unsigned         n_pulse_scn;
  int unsigned         n_mode_held;
  int unsigned         n_resets;
  int unsigned         n_take_rises;
  int unsigned         n_window_src;
  int unsigned         n_act_req;
  longint              max_rise_lat;
  longint              max_act_lat;

  function automatic void fail(string msg);
    $display("FAIL: [%0t] %s", $time, msg);
    $fatal(1, "FAIL: %s", msg);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Mode decode of the specification (sourcecfg SM): Edge1, Edge0, Level1 and Level0 rectify;
  // Edge0 and Level0 invert; Inactive, Detached and the reserved values give zero.
  // -----------------------------------------------------------------------------------------------
  function automatic bit sm_active(esk_pkg::esk_sm_e m);
    return m inside {esk_pkg::SmEdge1, esk_pkg::SmEdge0, esk_pkg::SmLevel1, esk_pkg::SmLevel0};
  endfunction

  function automatic bit sm_inverted(esk_pkg::esk_sm_e m);
    return m inside {esk_pkg::SmEdge0, esk_pkg::SmLevel0};
  endfunction

  function automatic bit sm_level(esk_pkg::esk_sm_e m);
    return m inside {esk_pkg::SmLevel1, esk_pkg::SmLevel0};
  endfunction

  function automatic void decode_modes();
    logic [N-1:0] a;
    logic [N-1:0] i;
    logic [N-1:0] l;
    for (int k = 0; k < n_src; k++) begin
      a[k] = sm_active(src_mode[k+1]);
      i[k] = sm_inverted(src_mode[k+1]);
      l[k] = sm_level(src_mode[k+1]);
    end
    m_act = a;
    m_inv = i;
    m_lvl = l;
  endfunction

  function automatic esk_pkg::esk_sm_e pick_mode(int unsigned active_pct);
    if ($urandom_range(99) < active_pct) begin
      return esk_pkg::esk_sm_e'(4 + $urandom_range(3));
    end
    return esk_pkg::esk_sm_e'($urandom_range(3));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Time helpers: the fabric clock's edges lie on the grid of clk_free, the always-on ones on
  // their own; input changes fall on odd picoseconds, clock edges on even ones.
  // -----------------------------------------------------------------------------------------------
  function automatic longint next_aon(longint t);
    longint n;
    n = (t - aphase + AonPs - 1) / AonPs;
    return aphase + n * AonPs;
  endfunction

  function automatic longint next_fab(longint t);
    longint n;
    n = (t - fphase + FabPs - 1) / FabPs;
    return fphase + n * FabPs;
  endfunction

  task automatic wait_until(longint t);
    if (t > $time) begin
      #((t - $time) * 1ps);
    end
  endtask

  function automatic longint rand_ps(longint lo, longint hi);
    return lo + longint'($urandom_range(32'(hi - lo)));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Clocks: clk_free and the always-on clock run always; the fabric clock is clk_free gated by a
  // flop on the falling edge (no glitch), as a clock gate would.
  // -----------------------------------------------------------------------------------------------
  initial begin : p_clk_free
    clk_free = 1'b0;
    // fphase is set at time zero by p_main; the first rising edge is at fphase.
    #1ps;
    #((fphase - 1) * 1ps);
    forever begin
      clk_free = 1'b1;
      #((FabPs / 2) * 1ps);
      clk_free = 1'b0;
      #((FabPs / 2) * 1ps);
    end
  end

  initial begin : p_clk_aon
    clk_aon = 1'b0;
    #1ps;
    #((aphase - 1) * 1ps);
    forever begin
      clk_aon = 1'b1;
      #((AonPs / 2) * 1ps);
      clk_aon = 1'b0;
      #((AonPs / 2) * 1ps);
    end
  end

  always @(negedge clk_free) begin : p_clk_gate
    fab_run_q <= fab_run_req;
  end

  // -----------------------------------------------------------------------------------------------
  // Input driver
  // -----------------------------------------------------------------------------------------------
  initial begin : p_drive
    logic [N-1:0] tmp;
    #1ps;
    forever begin
      if (ev_q.size() == 0) begin
        @(ev_kick);
      end
      while (ev_q.size() != 0) begin
        wait_until(ev_q[0].t);
        tmp = irq;
        while (ev_q.size() != 0 && ev_q[0].t <= $time) begin
          tmp[ev_q[0].src] = ev_q[0].v;
          void'(ev_q.pop_front());
        end
        irq = tmp;
      end
    end
  end

  // Schedule a flip of source k at time t (made odd); record it in the gating window.
  function automatic void sched(ref ev_t list[$], input int k, input longint t, input int pulse);
    ev_t e;
    e.t = t | 64'd1;
    if (e.t <= last_t[k]) e.t = last_t[k] + 2;
    e.src       = k;
    plan_lvl[k] = ~plan_lvl[k];
    e.v         = plan_lvl[k];
    e.pulse     = pulse;
    list.push_back(e);
    last_t[k] = e.t;
  endfunction

  function automatic void push_events(ref ev_t list[$]);
    if (ev_q.size() != 0) begin
      fail("testbench: events pushed while the driver is busy");
    end
    list.sort(x) with (x.t);
    foreach (list[i]) begin
      if (list[i].t <= $time) begin
        fail("testbench: event scheduled in the past");
      end
      ev_q.push_back(list[i]);
      if (win_open) begin
        w_tr[list[i].src].push_back(list[i]);
      end
    end
    ->ev_kick;
  endfunction

  task automatic wait_events_done();
    while (ev_q.size() != 0) begin
      #(1000ps);
    end
  endtask

  task automatic fab_cycles(int unsigned n);
    repeat (n) @(posedge clk_fab);
  endtask

  // -----------------------------------------------------------------------------------------------
  // APLIC side: registered mode and a one-cycle change pulse, driven after a fabric edge.
  // -----------------------------------------------------------------------------------------------
  task automatic set_modes(int srcs[$], esk_pkg::esk_sm_e modes[$]);
    logic [N:0] chg;
    @(posedge clk_fab);
    #100ps;
    chg = '0;
    foreach (srcs[i]) begin
      src_mode[srcs[i]+1] = modes[i];
      chg[srcs[i]+1]      = 1'b1;
      n_mode_chg++;
    end
    src_mode_chg = chg;
    @(posedge clk_fab);
    #100ps;
    src_mode_chg = '0;
  endtask

  task automatic program_all_modes(int unsigned active_pct);
    int               srcs [$];
    esk_pkg::esk_sm_e modes[$];
    for (int k = 0; k < n_src; k++) begin
      srcs.push_back(k);
      modes.push_back(pick_mode(active_pct));
    end
    set_modes(srcs, modes);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Fabric monitor: what the APLIC takes at each fabric edge.
  // -----------------------------------------------------------------------------------------------
  function automatic void flush_expect();
    for (int k = 0; k < n_src; k++) begin
      exp_q[k].delete();
    end
    pend_v = '0;
  endfunction

  // A transition of source k first sampled d fabric edges ago (d = 1 to 3).
  function automatic bit hist_tr(int k, int d);
    unique case (d)
      1:       return h1[k] ^ h2[k];
      2:       return h2[k] ^ h3[k];
      default: return h3[k] ^ h4[k];
    endcase
  endfunction

  initial begin : p_fab_mon
    logic [N-1:0] h0;
    logic [N-1:0] lvl;
    logic [N-1:0] rise;
    logic [N-1:0] chg;
    logic [N-1:0] r1;
    logic [N-1:0] r2;
    logic [N-1:0] r3;
    logic [N-1:0] bad;
    logic [N-1:0] tr;
    logic [N-1:0] todo;
    logic [N-1:0] pv;
    logic [N-1:0] o_act;
    logic [N-1:0] o_inv;
    logic [N-1:0] l_act;
    logic [N-1:0] l_inv;
    exp_t         x;
    // Start after the first reset assertion (resets fall at 1 ps).
    #2ps;
    forever begin
      @(posedge clk_fab);
      h0 = irq;
      if (!rst_fab_n) begin
        fab_edges_rst = 0;
      end else begin
        fab_edge++;
        fab_edges_rst++;
        lvl   = rect_level[N:1];
        rise  = rect_rise[N:1];
        chg   = src_mode_chg[N:1];
        // The decode before this edge's change: the old mode of a source whose change pulse is
        // high now.
        o_act = m_act;
        o_inv = m_inv;
        if (mode_dirty || chg != '0) begin
          decode_modes();
          mode_dirty = 1'b0;
        end
        if (rect_level[0] || rect_rise[0]) begin
          fail("source 0: rect_level_o[0] or rect_rise_o[0] set");
        end
        if ($isunknown({rect_level, rect_rise, fab_resume_done})) begin
          fail("fabric outputs unknown after reset");
        end
        // Rectified level: the input of one of the last three samples (F1 to F3), rectified by the
        // mode; exact once the input has been stable for three samples. The gateway's unit page
        // (section "Source modes and rectification"): in the cycle in which src_mode_chg_i is
        // high the outputs are still rectified with the old mode, from the next cycle on with
        // the new one.
        l_act = (m_act & ~chg) | (o_act & chg);
        l_inv = (m_inv & ~chg) | (o_inv & chg);
        if (fab_edges_rst > 4) begin
          r1  = l_act & (h1 ^ l_inv);
          r2  = l_act & (h2 ^ l_inv);
          r3  = l_act & (h3 ^ l_inv);
          bad = (lvl ^ r1) & (lvl ^ r2) & (lvl ^ r3);
          n_level_checks++;
          // Changed sources whose old and new mode rectify the last three samples differently:
          // the ones at which the change-cycle check tells the two modes apart.
          for (int k = 0; k < n_src; k++) begin
            if (chg[k] && (r1[k] != (m_act[k] & (h1[k] ^ m_inv[k])))) n_chg_level_checks++;
          end
          if (bad != '0) begin
            for (int k = 0; k < n_src; k++) begin
              if (bad[k]) begin
                fail($sformatf(
                     {
                       "source %0d: rect_level_o %0b, rectified input of the last three ",
                       "samples %0b %0b %0b (mode %s%s)"
                     },
                     k + 1,
                     lvl[k],
                     r1[k],
                     r2[k],
                     r3[k],
                     src_mode[k+1].name(),
                     chg[k] ? ", change cycle: old mode expected" : ""
                     ));
              end
            end
          end
        end
        // In the change cycle the rise also follows the old mode: none for a source whose old
        // mode is Inactive, Detached or reserved (the APLIC ignores the rise itself).
        if ((rise & chg & ~o_act) != '0) begin
          for (int k = 0; k < n_src; k++) begin
            if (rise[k] && chg[k] && !o_act[k]) begin
              fail($sformatf(
                   "source %0d: rect_rise_o in the cycle of a change from a mode %s",
                   k + 1,
                   "that does not rectify"
                   ));
            end
          end
        end
        // Resume answer
        if (fab_resume) begin
          res_cnt++;
        end
        if (fab_resume_done) begin
          if (done_prev) begin
            fail("fab_resume_done_o high for two cycles");
          end
          done_cnt++;
          t_done = $time;
          if (done_cnt > res_cnt) begin
            fail("fab_resume_done_o without a fab_resume_i pulse");
          end
        end
        done_prev = fab_resume_done;
        // Rising rectified edges
        tr        = h0 ^ h1;
        if (fab_edges_rst <= 2) begin
          tr = '0;
        end
        // Inside a gating window the rises are counted, except for the sources whose mode
        // changed while held: those detect at once, as with the clock running.
        if (win_open && (rise & ~w_excl) != '0) begin
          for (int k = 0; k < n_src; k++) begin
            if (rise[k] && !w_excl[k]) begin
              if ($time < w1_end) cnt1[k]++;
              else if ($time < w2_end) cnt2[k]++;
              else cnt3[k]++;
            end
          end
        end
        if (!win_open || w_excl != '0) begin
          todo = (tr | rise | pend_v | chg) & (win_open ? w_excl : '1);
          pv   = pend_v;
          if (todo != '0) begin
            for (int k = 0; k < n_src; k++) begin
              if (todo[k]) begin
                // A mode change at this edge E (the change cycle ends at E): the rise of this
                // cycle is ignored (the APLIC ignores it). The unit page: the outputs follow the
                // old mode up to E, the new mode from E + 1, and the reference taken in the
                // change cycle is the sample at the change, so a rise from E + 1 on is a new-mode
                // rise against that sample. The transitions sampled in the three cycles before:
                // at E - 3, an old-mode rise (nominally taken at E - 1, at E with a late first
                // flop, then ignored): optional, only if the old mode rectifies it to 1; at
                // E - 2, nominally in the change cycle, with a late first flop at E + 1 in the
                // new mode: optional, only if the old or the new mode rectifies it to 1; at
                // E - 1, after the sample at the change: a new-mode rise at E + 1 (E + 2 with a
                // late first flop), required if the new mode rectifies it to 1.
                if (chg[k]) begin
                  // Static in this initial block: emptied for every source.
                  exp_t kept[$];
                  kept.delete();
                  foreach (exp_q[k][i]) begin
                    if (exp_q[k][i].e_tr < fab_edge - 3) kept.push_back(exp_q[k][i]);
                  end
                  if (hist_tr(k, 3) && o_act[k] && (h3[k] ^ o_inv[k])) begin
                    x.lo   = fab_edge - 2;
                    x.hi   = fab_edge;
                    x.e_tr = fab_edge - 3;
                    x.opt  = 1'b1;
                    kept.push_back(x);
                  end
                  if (hist_tr(
                          k, 2
                      ) && ((o_act[k] && (h2[k] ^ o_inv[k])) ||
                            (m_act[k] && (h2[k] ^ m_inv[k])))) begin
                    x.lo   = fab_edge - 1;
                    x.hi   = fab_edge + 1;
                    x.e_tr = fab_edge - 2;
                    x.opt  = 1'b1;
                    kept.push_back(x);
                  end
                  if (hist_tr(k, 1) && m_act[k] && (h1[k] ^ m_inv[k])) begin
                    x.lo   = fab_edge + 1;
                    x.hi   = fab_edge + 2;
                    x.e_tr = fab_edge - 1;
                    x.opt  = 1'b0;
                    kept.push_back(x);
                    n_exp_rises++;
                    n_chg_new_rises++;
                  end
                  exp_q[k] = kept;
                end
                while (exp_q[k].size() != 0 && exp_q[k][0].hi < fab_edge) begin
                  if (!exp_q[k][0].opt) begin
                    fail($sformatf(
                         {
                           "source %0d: rising rectified edge sampled at fabric edge %0d ",
                           "not on rect_rise_o by edge %0d (mode %s)"
                         },
                         k + 1,
                         exp_q[k][0].e_tr,
                         exp_q[k][0].hi,
                         src_mode[k+1].name()
                         ));
                  end
                  void'(exp_q[k].pop_front());
                end
                // A rise takes the first required expectation in its window (the optional ones
                // before it are dropped), else the first optional one.
                if (rise[k] && !chg[k]) begin
                  int     sel;
                  longint lat;
                  sel = -1;
                  foreach (exp_q[k][i]) begin
                    if (sel < 0 && !exp_q[k][i].opt && exp_q[k][i].lo <= fab_edge) sel = i;
                  end
                  if (sel < 0 && exp_q[k].size() != 0 && exp_q[k][0].lo <= fab_edge) sel = 0;
                  if (sel >= 0) begin
                    lat = fab_edge - exp_q[k][sel].e_tr + 1;
                    if (!exp_q[k][sel].opt && lat > max_rise_lat) max_rise_lat = lat;
                    for (int i = 0; i <= sel; i++) void'(exp_q[k].pop_front());
                    n_rises++;
                  end else begin
                    fail($sformatf(
                         {
                           "source %0d: rect_rise_o without a rising rectified edge of ",
                           "the input (mode %s, level %0b)"
                         },
                         k + 1,
                         src_mode[k+1].name(),
                         lvl[k]
                         ));
                  end
                end
                if (tr[k]) begin
                  x.lo   = fab_edge + 1;
                  x.hi   = fab_edge + 3;
                  x.e_tr = fab_edge;
                  x.opt  = 1'b0;
                  if (x.opt || (m_act[k] && (h0[k] ^ m_inv[k]))) begin
                    exp_q[k].push_back(x);
                    if (!x.opt) n_exp_rises++;
                  end
                end
                pv[k] = exp_q[k].size() != 0;
              end
            end
          end
          pend_v = pv;
        end
      end
      h4 = h3;
      h3 = h2;
      h2 = h1;
      h1 = h0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Always-on monitor: activity as the power controller's QACTIVE flop takes it.
  // -----------------------------------------------------------------------------------------------
  initial begin : p_aon_mon
    bit a;
    #2ps;
    forever begin
      @(posedge clk_aon);
      if (!rst_aon_n) begin
        arm_s1 = 1'b0;
        arm_s2 = 1'b0;
        act_s1 = 1'b0;
      end else begin
        if ($isunknown(aon_activity)) begin
          fail("aon_activity_o unknown after reset");
        end
        a = aon_activity;
        if (a && !arm_s1 && !arm_s2) begin
          fail("aon_activity_o high while disarmed");
        end
        if (a && !(scn_armed && $time > t_first_any + AonPs)) begin
          fail("aon_activity_o high without a transition of an active source since the arm");
        end
        if (act_s1 && !a && arm_s1 && arm_s2) begin
          fail("aon_activity_o fell while armed");
        end
        // A1 is the first always-on edge after the transition; activity is registered at A3,
        // so the sample at A4 sees it.
        if (req_valid && arm_s1 && !a && $time >= next_aon(t_first_req) + 3 * AonPs) begin
          fail($sformatf(
               {
                 "aon_activity_o not high three always-on cycles after the ", "transition at %0t"
               },
               t_first_req
               ));
        end
        if (a && !act_s1 && req_valid && $time >= t_first_req) begin
          if ((($time - next_aon(t_first_req)) / AonPs) > max_act_lat) begin
            max_act_lat = ($time - next_aon(t_first_req)) / AonPs;
          end
        end
        arm_s2 = arm_s1;
        arm_s1 = aon_arm;
        act_s1 = a;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Reset under traffic: both domains asserted close together in random order, released apart;
  // the APLIC's modes return to Inactive (its reset), then are programmed again.
  // -----------------------------------------------------------------------------------------------
  task automatic do_reset();
    bit fab_first;
    n_resets++;
    fab_first = $urandom_range(1) == 0;
    #((2 * $urandom_range(400) + 1) * 1ps);
    if (fab_first) rst_fab_n = 1'b0;
    else rst_aon_n = 1'b0;
    #((2 * $urandom_range(200) + 2) * 1ps);
    rst_fab_n = 1'b0;
    rst_aon_n = 1'b0;
    for (int k = 0; k <= n_src; k++) begin
      src_mode[k] = esk_pkg::SmInactive;
    end
    src_mode_chg = '0;
    mode_dirty   = 1'b1;
    decode_modes();
    flush_expect();
    win_open    = 1'b0;
    scn_armed   = 1'b0;
    req_valid   = 1'b0;
    aon_arm     = 1'b0;
    aon_freeze  = 1'b0;
    fab_resume  = 1'b0;
    fab_run_req = 1'b1;
    res_cnt     = 0;
    done_cnt    = 0;
    done_prev   = 1'b0;
    #((2 * $urandom_range(40000) + 20000) * 1ps);
    if ($urandom_range(1) == 0) begin
      rst_fab_n = 1'b1;
      #((2 * $urandom_range(15000) + 2) * 1ps);
      rst_aon_n = 1'b1;
    end else begin
      rst_aon_n = 1'b1;
      #((2 * $urandom_range(15000) + 2) * 1ps);
      rst_fab_n = 1'b1;
    end
    fab_cycles(8);
    repeat (2) @(posedge clk_aon);
    program_all_modes(85);
    fab_cycles(6);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Fabric clock running: random traffic (pulses from a fraction of a cycle upward) and mode
  // changes at random edges, near transitions too.
  // -----------------------------------------------------------------------------------------------
  task automatic run_phase(longint dur_ps, int unsigned n_chg, int unsigned tog_pct, bit reset);
    ev_t              list [$];
    longint           t0;
    longint           t;
    int               srcs [$];
    esk_pkg::esk_sm_e modes[$];
    t0 = $time + 3000;
    for (int k = 0; k < n_src; k++) begin
      if ($urandom_range(99) < tog_pct) begin
        t = t0 + rand_ps(0, 20000);
        while (t < t0 + dur_ps) begin
          sched(list, k, t, -1);
          if ($urandom_range(3) == 0) t += rand_ps(1, 2500);
          else t += rand_ps(2000, 60000);
        end
      end
    end
    push_events(list);
    for (int i = 0; i < n_chg; i++) begin
      fab_cycles($urandom_range(30, 1));
      srcs.delete();
      modes.delete();
      for (int j = 0; j < $urandom_range(3, 1); j++) begin
        srcs.push_back($urandom_range(N - 1));
        if ($urandom_range(4) == 0) modes.push_back(src_mode[srcs[j]+1]);
        else modes.push_back(pick_mode(80));
      end
      // One pulse per source: keep the list free of repeats.
      for (int j = srcs.size() - 1; j > 0; j--) begin
        for (int i2 = 0; i2 < j; i2++) begin
          if (srcs[i2] == srcs[j]) begin
            srcs.delete(j);
            modes.delete(j);
            break;
          end
        end
      end
      set_modes(srcs, modes);
      if (reset && i == n_chg / 2) begin
        do_reset();
      end
    end
    wait_events_done();
    fab_cycles(12);
  endtask

  // Mode changes on stable inputs (no edge from the change itself), then one transition of every
  // source, detected in the new mode; with and without a real change of the mode.
  task automatic mode_change_phase(int unsigned rounds);
    ev_t              list [$];
    int               srcs [$];
    esk_pkg::esk_sm_e modes[$];
    for (int r = 0; r < rounds; r++) begin
      srcs.delete();
      modes.delete();
      for (int k = 0; k < n_src; k++) begin
        srcs.push_back(k);
        modes.push_back(($urandom_range(5) == 0) ? src_mode[k+1] : pick_mode(75));
      end
      fab_cycles(6);
      set_modes(srcs, modes);
      fab_cycles(6);
      list.delete();
      for (int k = 0; k < n_src; k++) begin
        if ($urandom_range(3) != 0) sched(list, k, $time + rand_ps(1000, 30000), -1);
      end
      push_events(list);
      wait_events_done();
      fab_cycles(6);
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Gating window evaluation: per source, every split of the transitions allowed by the
  // specification (before the hold: fabric; between the fabric's last sample and the always-on
  // slice's last sample: always-on; after: fabric) and every choice of missed short pulses gives
  // (rises before the hold, rises from the take on); the observed counts must be one of them.
  // -----------------------------------------------------------------------------------------------
  function automatic void close_window();
    for (int k = 0; k < n_src; k++) begin
      int    n;
      int    p_lo;
      int    p_hi;
      int    q_lo;
      int    q_hi;
      bit    found;
      bit    act;
      bit    inv;
      bit    lvl;
      int    c1;
      int    c_after;
      int    pulses  [$];
      string allowed;
      if (w_excl[k]) continue;
      n   = w_tr[k].size();
      act = m_act[k];
      inv = m_inv[k];
      lvl = m_lvl[k];
      if (cnt2[k] != 0) begin
        fail($sformatf("source %0d: %0d rise(s) while the detector is held", k + 1, cnt2[k]));
      end
      if (n == 0 && cnt1[k] == 0 && cnt3[k] == 0) continue;
      n_window_src++;
      p_lo = 0;
      p_hi = 0;
      q_lo = 0;
      q_hi = 0;
      foreach (w_tr[k][i]) begin
        if (w_tr[k][i].t < entry_lo) p_lo++;
        if (w_tr[k][i].t < entry_hi) p_hi++;
        if (w_tr[k][i].t < exit_lo) q_lo++;
        if (w_tr[k][i].t < exit_hi) q_hi++;
      end
      found   = 1'b0;
      allowed = "";
      for (int p = p_lo; p <= p_hi; p++) begin
        for (int q = (p > q_lo ? p : q_lo); q <= q_hi; q++) begin
          c1      = 0;
          c_after = 0;
          for (int i = 0; i < n; i++) begin
            if (act && (w_tr[k][i].v ^ inv)) begin
              if (i < p) c1++;
              else if (i >= q) c_after++;
            end
          end
          pulses.delete();
          for (int i = p; i < q; i++) begin
            if (w_tr[k][i].pulse >= 0) begin
              bit known;
              known = 1'b0;
              foreach (pulses[j]) if (pulses[j] == w_tr[k][i].pulse) known = 1'b1;
              if (!known) pulses.push_back(w_tr[k][i].pulse);
            end
          end
          for (int mask = 0; mask < (1 << pulses.size()); mask++) begin
            int seen;
            bit rise_seen;
            bit fin;
            int take_min;
            int take_max;
            seen      = 0;
            rise_seen = 1'b0;
            for (int i = p; i < q; i++) begin
              bit missed;
              missed = 1'b0;
              foreach (pulses[j]) begin
                if (w_tr[k][i].pulse == pulses[j] && !mask[j]) missed = 1'b1;
              end
              if (!missed) begin
                seen++;
                if (act && (w_tr[k][i].v ^ inv)) rise_seen = 1'b1;
              end
            end
            fin = (q > p) ? (act && (w_tr[k][q-1].v ^ inv)) : 1'b0;
            if (!act || seen == 0) begin
              take_min = 0;
              take_max = 0;
            end else if (!lvl) begin
              take_min = int'(rise_seen);
              take_max = int'(rise_seen);
            end else begin
              take_max = int'(fin);
              // A level that fell again before the fabric's sample at the take is not reported.
              take_min = (fin && !(q < n && w_tr[k][q].t < exit_hi)) ? 1 : 0;
            end
            allowed = {
              allowed, $sformatf(" (%0d,%0d..%0d)", c1, c_after + take_min, c_after + take_max)
            };
            if (cnt1[k] == c1 && cnt3[k] >= c_after + take_min
                && cnt3[k] <= c_after + take_max) begin
              found = 1'b1;
            end
          end
        end
      end
      if (!found) begin
        string tl;
        tl = "";
        foreach (w_tr[k][i]) begin
          tl = {
            tl,
            $sformatf(" %0t:%0b%s", w_tr[k][i].t, w_tr[k][i].v, (w_tr[k][i].pulse >= 0) ? "p" : "")
          };
        end
        fail($sformatf(
             {
               "source %0d (mode %s, initial %0b): rises before the hold %0d, from the take on ",
               "%0d; allowed (before, after):%s; transitions:%s; entry %0t..%0t, exit %0t..%0t"
             },
             k + 1,
             src_mode[k+1].name(),
             w_init[k],
             cnt1[k],
             cnt3[k],
             allowed,
             tl,
             entry_lo,
             entry_hi,
             exit_lo,
             exit_hi
             ));
      end
      n_take_rises += cnt3[k];
    end
  endfunction

  function automatic void open_window();
    if (pend_v != '0) begin
      fail("testbench: expected rises outstanding when the gating window opens");
    end
    for (int k = 0; k < n_src; k++) begin
      w_tr[k].delete();
      cnt1[k] = 0;
      cnt2[k] = 0;
      cnt3[k] = 0;
    end
    w_init   = irq;
    w_excl   = '0;
    win_open = 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // One gating transition, by the power controller rules of the unit page.
  // -----------------------------------------------------------------------------------------------
  task automatic gated(int unsigned kind, int unsigned anchor, int unsigned rst_step);
    ev_t              list        [$];
    int               srcs        [$];
    esk_pkg::esk_sm_e modes       [$];
    bit               do_stop;
    longint           t_open;
    longint           t_a0;
    longint           t_stop;
    longint           t_restart;
    longint           t_res;
    longint           t_z0;
    longint           t_end;
    longint           t_anchor;
    longint           t_chg;
    int               chg_srcs    [$];
    esk_pkg::esk_sm_e chg_modes   [$];
    longint           base;
    longint           t;
    longint           mid_lo;
    longint           mid_hi;
    int unsigned      done_before;
    int               pulse_id;
    bit               want_rise   [N];
    n_scn++;
    // Sweep set-up: modes and initial levels such that most sources make one rising rectified
    // edge at their offset.
    if (kind == KindSweep) begin
      n_sweep++;
      for (int k = 0; k < n_src; k++) begin
        srcs.push_back(k);
        modes.push_back(pick_mode(90));
        want_rise[k] = $urandom_range(3) != 0;
      end
      set_modes(srcs, modes);
      fab_cycles(4);
      for (int k = 0; k < n_src; k++) begin
        bit init;
        init = ~(want_rise[k] ^ sm_inverted(modes[k]));
        if (plan_lvl[k] != init) sched(list, k, $time + rand_ps(1000, 3000), -1);
      end
      push_events(list);
      list.delete();
      wait_events_done();
      fab_cycles(8);
    end
    if (kind == KindPulse) n_pulse_scn++;
    // Plan
    t_open = $time;
    if (kind == KindSweep && anchor == AnchorArm) t_a0 = next_aon(t_open + 40000);
    else t_a0 = next_aon(t_open + rand_ps(20000, 150000));
    do_stop = (kind != KindRandom) || (anchor inside {AnchorStop, AnchorRestart})
        || ($urandom_range(4) != 0);
    if (kind == KindSweep && !(anchor inside {AnchorStop, AnchorRestart})) begin
      do_stop = $urandom_range(3) != 0;
    end
    // A mode change while held needs the fabric clock: this kind does not stop it.
    if (kind == KindModeHeld) do_stop = 1'b0;
    if (do_stop) begin
      n_scn_stop++;
      t_stop = t_a0 + 3 * AonPs + 1000 + rand_ps(0, 60000);
      if (kind == KindPulse) t_restart = t_stop + rand_ps(400000, Short ? 600000 : 1500000);
      else t_restart = t_stop + rand_ps(60000, Short ? 400000 : 2000000);
      t_res = next_fab(t_restart + 3 * FabPs + rand_ps(0, 60000));
    end else begin
      t_stop    = -1;
      t_restart = -1;
      t_res     = next_fab(t_a0 + 3 * AonPs + rand_ps(0, 100000));
      if (kind == KindModeHeld) t_res = next_fab(t_a0 + 3 * AonPs + rand_ps(150000, 300000));
    end
    t_chg    = t_a0 + 5 * AonPs + rand_ps(0, 60000);
    t_z0     = next_aon(t_res + FabPs + 3 * AonPs + rand_ps(0, 40000));
    t_end    = t_z0 + rand_ps(60000, 300000);
    entry_lo = t_a0 + AonPs - 4000;
    entry_hi = t_a0 + 3 * AonPs + 2000;
    exit_lo  = t_z0 - AonPs - 3000;
    exit_hi  = t_z0 + AonPs + DoneBoundFab * FabPs + 2000;
    w1_end   = t_a0 + 5 * AonPs;
    w2_end   = t_z0;
    mid_lo   = entry_hi + HoldPs;
    mid_hi   = exit_lo - HoldPs;
    // Inputs
    open_window();
    if (kind == KindSweep) begin
      unique case (anchor)
        AnchorArm: begin
          t_anchor = t_a0;
          base     = -16000;
        end
        AnchorStop: begin
          t_anchor = t_stop;
          base     = -30000;
        end
        AnchorRestart: begin
          t_anchor = t_restart;
          base     = -30000;
        end
        AnchorResume: begin
          t_anchor = t_res + FabPs;
          base     = -30000;
        end
        default: begin
          t_anchor = t_z0;
          base     = -30000;
        end
      endcase
      for (int k = 0; k < n_src; k++) begin
        t = t_anchor + base + (longint'(k) % 32) * FabPs + rand_ps(0, FabPs - 1);
        if (t <= $time + 1000) t = $time + 1001;
        sched(list, k, t, -1);
      end
    end else begin
      pulse_id = 0;
      for (int k = 0; k < n_src; k++) begin
        if (kind == KindModeHeld && $urandom_range(2) == 0) begin
          // Quiet until its mode changes while held (at t_chg), then transitions that the
          // fabric detects at once; the take must leave the source alone.
          w_excl[k] = 1'b1;
          chg_srcs.push_back(k);
          chg_modes.push_back(pick_mode(80));
          t = last_t[k] + HoldPs;
          if (t < t_chg + 20000) t = t_chg + 20000 + rand_ps(0, 40000);
          while (t < t_end) begin
            sched(list, k, t, -1);
            t += HoldPs + rand_ps(0, 100000);
          end
        end else if (kind == KindPulse && $urandom_range(
                1
            ) == 0 && mid_hi > mid_lo + 2 * HoldPs) begin
          // Short pulses only, each below the stated limit, inside the recording time.
          t = mid_lo + rand_ps(0, 2 * AonPs);
          for (int j = 0; j < 2 && t + 40000 < mid_hi; j++) begin
            sched(list, k, t, pulse_id);
            sched(list, k, last_t[k] + 2 * rand_ps(1, 19000), pulse_id);
            pulse_id++;
            t = last_t[k] + HoldPs + rand_ps(0, 60000);
          end
        end else if ($urandom_range(1) == 0) begin
          t = last_t[k] + HoldPs;
          if (t < t_open + 1000) t = t_open + 1000 + rand_ps(0, 60000);
          while (t < t_end) begin
            sched(list, k, t, -1);
            t += HoldPs + (($urandom_range(3) == 0) ? 0 : rand_ps(0, 250000));
          end
        end
      end
    end
    push_events(list);
    // Activity expectations: any transition of an active source from the entry on allows it;
    // the first one that is surely recorded requires it three always-on cycles later.
    t_first_any = 64'h7fff_ffff_ffff;
    t_first_req = 64'h7fff_ffff_ffff;
    for (int k = 0; k < n_src; k++) begin
      if (!m_act[k] && !w_excl[k]) continue;
      foreach (w_tr[k][i]) begin
        if (w_tr[k][i].t >= entry_lo && w_tr[k][i].t < t_first_any) begin
          t_first_any = w_tr[k][i].t;
        end
        if (!w_excl[k] && w_tr[k][i].pulse < 0 && w_tr[k][i].t >= t_a0 + 5 * AonPs
            && w_tr[k][i].t < exit_lo
            && w_tr[k][i].t < t_first_req) begin
          t_first_req = w_tr[k][i].t;
        end
      end
    end
    // Arm (A0), from an always-on flop.
    wait_until(t_a0 + 100);
    aon_arm   = 1'b1;
    scn_armed = 1'b1;
    req_valid = t_first_req != 64'h7fff_ffff_ffff;
    if (req_valid) n_act_req++;
    if (rst_step == RstArmed) begin
      wait_until(t_a0 + rand_ps(0, 3 * AonPs));
      do_reset();
      wait_events_done();
      fab_cycles(10);
      return;
    end
    if (kind == KindModeHeld) begin
      n_mode_held++;
      wait_until(t_chg);
      set_modes(chg_srcs, chg_modes);
    end
    if (do_stop) begin
      wait_until(t_stop);
      fab_run_req = 1'b0;
      if (rst_step == RstStopped) begin
        wait_until(t_stop + rand_ps(AonPs, 60000));
        do_reset();
        wait_events_done();
        fab_cycles(10);
        return;
      end
      wait_until(t_restart);
      fab_run_req = 1'b1;
    end
    // One resume pulse, sampled at the fabric edge t_res + FabPs.
    wait_until(t_res + 100);
    if (fab_run_q !== 1'b1) fail("testbench: fabric clock not running at the resume");
    done_before = done_cnt;
    fab_resume  = 1'b1;
    wait_until(t_res + FabPs + 100);
    fab_resume = 1'b0;
    if (rst_step == RstResumed) begin
      wait_until(t_res + rand_ps(FabPs, 3 * AonPs));
      do_reset();
      wait_events_done();
      fab_cycles(10);
      return;
    end
    // Freeze (Z0), from an always-on flop, after the resume pulse.
    wait_until(t_z0 + 100);
    aon_freeze = 1'b1;
    if (rst_step == RstFrozen) begin
      wait_until(t_z0 + rand_ps(100, AonPs + 8 * FabPs));
      do_reset();
      wait_events_done();
      fab_cycles(10);
      return;
    end
    wait_until(t_z0 + AonPs + DoneBoundFab * FabPs + 500);
    if (done_cnt != done_before + 1) begin
      fail($sformatf(
           {
             "fab_resume_done_o: %0d pulse(s) within %0d fabric cycles of the ",
             "frozen flag (one expected)"
           },
           done_cnt - done_before,
           DoneBoundFab
           ));
    end
    if (t_done <= t_z0) begin
      fail("fab_resume_done_o before the freeze");
    end
    exit_hi = t_done + 2000;
    // Disarm together, after the done pulse.
    wait_until(next_aon($time + rand_ps(0, 2 * AonPs)) + 100);
    aon_freeze = 1'b0;
    aon_arm    = 1'b0;
    wait_events_done();
    fab_cycles(12);
    repeat (2) @(posedge clk_aon);
    close_window();
    win_open  = 1'b0;
    scn_armed = 1'b0;
    req_valid = 1'b0;
    // Rule 1: at least four always-on cycles before the next arm.
    repeat (4) @(posedge clk_aon);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Watchdog in always-on cycles (the fabric clock stops).
  // -----------------------------------------------------------------------------------------------
  initial begin : p_watchdog
    #1ps;
    repeat (WatchdogAon) @(posedge clk_aon);
    fail("watchdog: always-on cycle limit reached");
  end

  initial begin : p_main
    // Time zero: every testbench signal known, resets high then low (a falling edge in two-state
    // simulation).
    fphase       = 2 * longint'($urandom_range(32'(FabPs / 2 - 1))) + 2;
    aphase       = 2 * longint'($urandom_range(32'(AonPs / 2 - 1))) + 2;
    rst_fab_n    = 1'b1;
    rst_aon_n    = 1'b1;
    fab_run_req  = 1'b1;
    fab_run_q    = 1'b1;
    irq          = '0;
    plan_lvl     = '0;
    src_mode_chg = '0;
    for (int k = 0; k <= n_src; k++) src_mode[k] = esk_pkg::SmInactive;
    for (int k = 0; k < n_src; k++) last_t[k] = 0;
    mode_dirty = 1'b1;
    decode_modes();
    aon_arm     = 1'b0;
    aon_freeze  = 1'b0;
    fab_resume  = 1'b0;
    win_open    = 1'b0;
    w_excl      = '0;
    scn_armed   = 1'b0;
    req_valid   = 1'b0;
    t_first_any = 0;
    t_first_req = 0;
    fab_edge    = 0;
    h1          = '0;
    h2          = '0;
    h3          = '0;
    h4          = '0;
    flush_expect();
    $display("tb_esk_gateway: %0d sources, fabric phase %0d ps, always-on phase %0d ps", N, fphase,
             aphase);
    #1ps;
    rst_fab_n = 1'b0;
    rst_aon_n = 1'b0;
    // Random initial input levels.
    begin
      ev_t list[$];
      for (int k = 0; k < n_src; k++) begin
        if ($urandom_range(1) == 0) sched(list, k, 3000 + rand_ps(0, 20000), -1);
      end
      push_events(list);
    end
    #(40ns);
    rst_aon_n = 1'b1;
    #(7ns);
    rst_fab_n = 1'b1;
    fab_cycles(8);
    program_all_modes(85);
    fab_cycles(6);

    // Fabric clock running: random traffic with mode changes; mode changes on stable inputs.
    run_phase(longint'(RunPhaseNs) * 1000, 20, 60, 1'b0);
    mode_change_phase(Short ? 3 : 8);
    run_phase(longint'(RunPhaseNs) * 1000, 20, 60, 1'b0);

    // Gating transitions: edge sweeps against each step of the handover.
    for (int r = 0; r < SweepRounds; r++) begin
      for (int a = AnchorArm; a <= AnchorFreeze; a++) begin
        gated(KindSweep, a, RstNone);
        run_phase(100000, 4, 30, 1'b0);
      end
    end
    // Random transitions, some abandoned without a clock stop.
    for (int r = 0; r < RandScenarios; r++) begin
      gated(KindRandom, 0, RstNone);
      // Sometimes the next arming follows at the minimum distance (four always-on cycles).
      if ($urandom_range(2) == 0) begin
        program_all_modes(85);
        run_phase(100000, 4, 30, 1'b0);
      end else if ($urandom_range(1) == 0) begin
        run_phase(100000, 4, 30, 1'b0);
      end
    end
    // Pulses shorter than the stated limit while gated.
    for (int r = 0; r < ShortRounds; r++) begin
      gated(KindPulse, 0, RstNone);
      run_phase(60000, 2, 20, 1'b0);
    end
    // Mode changes between the hold and the take (fabric clock running).
    for (int r = 0; r < ShortRounds; r++) begin
      gated(KindModeHeld, 0, RstNone);
      run_phase(60000, 2, 20, 1'b0);
    end
    // Reset under traffic: with the fabric clock running, and at each step of a transition.
    run_phase(longint'(RunPhaseNs) * 1000, 10, 60, 1'b1);
    for (int s = RstArmed; s <= RstFrozen; s++) begin
      gated(KindRandom, 0, s);
      run_phase(100000, 4, 30, 1'b0);
    end
    gated(KindRandom, 0, RstNone);
    run_phase(100000, 4, 30, 1'b0);

    $display("tb_esk_gateway: %0d fabric edges, %0d level checks, %0d rises matched", fab_edge,
             n_level_checks, n_rises);
    $display("tb_esk_gateway: %0d rises required by the input (those pending at a reset dropped)",
             n_exp_rises);
    $display(
        "%s",
        $sformatf(
            {"tb_esk_gateway: %0d change-cycle level checks that tell the old mode from the new, ",
             "%0d new-mode rises required right after a change"}, n_chg_level_checks,
              n_chg_new_rises));
    $display(
        "%s",
        $sformatf(
            {"tb_esk_gateway: %0d mode changes, %0d gating transitions (%0d with the clock ",
             "stopped, %0d sweeps, %0d with short pulses), %0d sources checked over windows, ",
             "%0d rises from the take on, %0d activity deadlines, %0d resets, %0d gating ",
             "transitions with mode changes while held"}, n_mode_chg, n_scn, n_scn_stop, n_sweep,
              n_pulse_scn, n_window_src, n_take_rises, n_act_req, n_resets, n_mode_held));
    $display("PERF gateway wired edge to rect_rise_o taken by the APLIC: at most F%0d",
             max_rise_lat);
    $display("PERF gateway input transition to aon_activity_o registered: at most A%0d"
             , max_act_lat);
    if (n_rises == 0 || n_take_rises == 0 || n_act_req == 0 || n_level_checks == 0
        || n_sweep == 0 || n_mode_held == 0 || n_chg_level_checks == 0) begin
      fail("a check never ran");
    end
    $display("PASS");
    $finish;
  end

endmodule
`default_nettype wire
