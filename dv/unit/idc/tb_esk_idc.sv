`default_nettype none
// tb_esk_idc: self-checking unit test of esk_idc, written from the IDC unit page ("Interrupt
// delivery controllers (IDC)": "Ports", "Cached top and topi", "Rescan triggers", "Register
// access and ready", "Line", "Latency") and the register specification (section "Interrupt
// delivery controllers (IDC)").
// The testbench plays the APLIC (stimulus process, at falling edges): per source an owner
// domain, a target IDC, an IPRIO, pending, enable and a level input; per domain IE and DM; it
// drives idc_pend, idc_hart and idc_prio from that state, pulses src_cfg_wr with every change of
// a source's owner, target or IPRIO and dom_cfg_wr with every IE or DM change, removes a claimed
// source in the cycle after the claim pulse (a level source stays while its input is high), and
// issues register accesses holding valid and payload until ready. The APLIC's register slave is
// serial (unit page, sections "Ports", input requirements, and "Register access and ready",
// commit point): the effects of register accesses (a non-level pending clear, an enable change,
// a sourcecfg or target write with its pulse, a domaincfg write with its pulse, a claim's
// removal) reach the inputs no later than the cycle before a topi or claimi read's first cycle
// and never while it waits; the stimulus holds those events back from that cycle to the read's
// response. Wire events (an edge setting pending, a level input rising or falling) come in any
// cycle. The checker (at rising edges)
// sees only the unit's ports and keeps an independent reference written from the page: the IDC
// registers, per source the cycle since which it has been eligible with its configuration
// unchanged, and the rules:
//   * response exactly one cycle after acceptance with the value before the access; only topi
//     and claimi reads may wait;
//   * a topi/claimi answer (first presented in P, accepted in A; section "Register access and
//     ready", commit point) is the topi of A: it names a source eligible for that IDC in some
//     cycle from P-3 to A ("the answer may name a source whose eligibility ended in P-3 or
//     later") with its configuration of A (the one of P: no configuration changes while the
//     read waits), its IPRIO, passing ithreshold of A; no source eligible from P-1 to A with
//     unchanged configuration is better (lower IPRIO, then lower number); 0 only when none such
//     passes; a claimi that answers a source pulses claim with it, one that answers 0 clears
//     iforce;
//   * read wait: accepted at most ReadWaitMax = NumWords + 4 cycles after its first cycle,
//     whatever the triggers do meanwhile (section "Register access and ready", wait bound);
//   * line = IE && !DM && idelivery && (iforce || a source passes) (section "Line"): exact after
//     2 x (NumWords + 4) + 3 cycles without input changes in the domain; never rises unless the
//     rule held in one of the two cycles before ("never rises without one"); never falls while
//     a source passing ithreshold has been eligible for 2 x (NumWords + 4) + 2 cycles (one
//     rescan and one drain) under unchanged registers; low when no source at all was eligible
//     for the IDC in the three cycles before and iforce has been 0 for two cycles (the early
//     fall through the eligibility summary: "the line output is low 3 cycles after the source
//     left idc_pend ... whatever rescans or configuration pulses are going on").
// PERF lines (design values of the unit page, section "Latency"; a figure above its target is a
// FAIL): idc_claim_next_topi (claim pulse to the acceptance of a topi read presented right after
// the claimi, two sources, the second in the last source word: NumWords + 4), idc_read_wait
// (worst wait of every topi/claimi read, first cycle to acceptance: NumWords + 4),
// idc_rise_to_line (first cycle of an eligibility rise at an idle domain to the line output: 6),
// idc_fall_after_claim (claim pulse of the last source to the line output low: the claimi
// accepted in A, its pulse in A+1, the line low in A+5: 4); with +toggle_read also
// idc_wait_toggling (a topi read while a level source of the IDC toggles every 2 to 6 cycles,
// against the page's wait bound NumWords + 4; the toggling stops after the testbench's own
// ToggleReadWatchdog of four rescans so that the run ends with its verdict). Directed
// scenarios per IDC, a rescan trigger in every cycle around a read's wait (held triggers, rules
// at held_triggers, not in the +toggle_read run; a count of the reads that met one, which must
// not be 0), then random phases (bursts and quiet windows);
// a broken line rule is counted and the run goes on to its end. Debug: +tb_trace.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
`include "esk_typedef.svh"
`include "esk_cfg_default.svh"

module tb_esk_idc;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  `ESK_TYPEDEF_ALL(Cfg)

  localparam int NumDom = int'(Cfg.NumDomains);
  localparam int NumSrc = int'(Cfg.NumSources);
  localparam int NumIdc = int'(Cfg.NumIdcHarts);
  localparam int NumIdcPorts = (NumIdc > 0) ? NumIdc : 1;
  localparam int PrioW = int'(Cfg.IprioBits);
  localparam int IdcW = int'(esk_pkg::idc_hart_w(Cfg));
  localparam int SrcW = int'(esk_pkg::src_w(Cfg));
  localparam int DomW = int'(esk_pkg::dom_w(Cfg));
  // 64-bit source words (word w holds sources 64w..64w+63, source 0 included)
  localparam int NumWords = (NumSrc + 1 + 63) / 64;
  localparam int PrioMax = (1 << PrioW) - 1;
  // Register words (byte offset bits 4:2 of the 32-byte structure; register specification)
  localparam logic [2:0] WIdelivery = 3'd0;
  localparam logic [2:0] WIforce = 3'd1;
  localparam logic [2:0] WIthreshold = 3'd2;
  localparam logic [2:0] WTopi = 3'd6;
  localparam logic [2:0] WClaimi = 3'd7;
  // Design values of the unit page
  localparam int RescanCycles = NumWords + 4;  // trigger to exact caches; drain; read wait
  localparam int ClaimNextTarget = NumWords + 4;  // claim pulse to the next valid topi
  localparam int ReadWaitTarget = NumWords + 4;
  localparam int RiseTarget = 6;  // idc_pend rise to idc_meip_o / idc_seip_o
  // claimi accepted in A, claim pulse in A+1, line output low in A+5 (section "Line")
  localparam int FallAfterClaimTarget = 4;
  // The last source out of idc_pend in L, the line output low in L+3 (section "Line")
  localparam int EarlyFallCycles = 3;
  // Line windows: exact after QuietCycles without input changes; no fall while a source has
  // been eligible for FallWindow cycles
  localparam int QuietCycles = 2 * RescanCycles + 3;
  localparam int FallWindow = 2 * RescanCycles + 2;
  localparam int WatchdogCycles = 400000;
  // topi/claimi fields: source 25:16, IPRIO 7:0
  localparam logic [31:0] TopiFields = 32'h03FF_00FF;
  // When the toggling of a level source stops under a topi read that still waits (four
  // rescans; the page's bound is one, judged in check_request), so that the run ends.
  localparam int ToggleReadWatchdog = 4 * RescanCycles;
  // An answer may name a source eligible in P-3 or later (section "Register access and ready")
  localparam int StaleName = 3;
  localparam int NeverBefore = -32'sh7FFF_FFFF;
  localparam int PoolSize = 24;  // sources that the random phases move
  localparam int Never = 32'h7FFF_FFFF;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  logic         [     NumDom-1:0][ NumSrc:0] idc_pend;
  logic         [       NumSrc:0][ IdcW-1:0] idc_hart;
  logic         [       NumSrc:0][PrioW-1:0] idc_prio;
  logic         [     NumDom-1:0]            dom_ie;
  logic         [     NumDom-1:0]            dom_dm;
  logic                                      src_cfg_wr_valid;
  logic         [       SrcW-1:0]            src_cfg_wr_src;
  logic         [     NumDom-1:0]            dom_cfg_wr;
  esk_idc_req_t                              req;
  logic                                      req_valid;
  logic                                      req_ready;
  esk_idc_rsp_t                              rsp;
  logic                                      rsp_valid;
  logic                                      claim_valid;
  logic         [       SrcW-1:0]            claim_src;
  logic         [NumIdcPorts-1:0]            meip;
  logic         [NumIdcPorts-1:0]            seip;
  logic                                      idle;

  esk_idc #(
      .Cfg      (Cfg),
      .idc_req_t(esk_idc_req_t),
      .idc_rsp_t(esk_idc_rsp_t)
  ) i_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .idc_pend_i        (idc_pend),
      .idc_hart_i        (idc_hart),
      .idc_prio_i        (idc_prio),
      .dom_ie_i          (dom_ie),
      .dom_dm_i          (dom_dm),
      .src_cfg_wr_valid_i(src_cfg_wr_valid),
      .src_cfg_wr_src_i  (src_cfg_wr_src),
      .dom_cfg_wr_i      (dom_cfg_wr),
      .req_i             (req),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .rsp_o             (rsp),
      .rsp_valid_o       (rsp_valid),
      .claim_valid_o     (claim_valid),
      .claim_src_o       (claim_src),
      .idc_meip_o        (meip),
      .idc_seip_o        (seip),
      .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Coverage only, never an expected value: per domain and IDC the IDC's own held-trigger flag
  // (defer_d: a trigger arrived while a read of the IDC waits, to be applied after its answer),
  // read through the hierarchy to count the reads that met a held trigger.
  logic [NumDom-1:0][NumIdcPorts-1:0] probe_defer;
  for (genvar gd = 0; gd < NumDom; gd++) begin : gen_probe
    if (has_idc(gd)) begin : gen_idc
      assign probe_defer[gd] = NumIdcPorts'(i_dut.gen_dom[gd].gen_idc.i_dom.defer_d);
    end else begin : gen_none
      assign probe_defer[gd] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration, from the unit page's rules over the configuration struct
  // ---------------------------------------------------------------------------------------------
  function automatic bit in_dom(int d, int k);
    return d < NumDom && k < NumIdc && Cfg.DomainHarts[d][k];
  endfunction

  function automatic bit has_idc(int d);
    for (int k = 0; k < NumIdc; k++) if (in_dom(d, k)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit better(int pa, int sa, int pb, int sb);
    return (pa < pb) || (pa == pb && sa < sb);
  endfunction

  int unsigned fails;

  function automatic void fail(string msg);
    fails++;
    $display("FAIL: cycle %0d: %s", cyc, msg);
    $fatal(1, "FAIL: %s", msg);
  endfunction

  // A broken line rule: counted and printed (the first MaxLinePrints), and the run goes on, so
  // that every other check still runs to the end; the run fails at its end.
  localparam int MaxLinePrints = 20;
  int unsigned line_fails;

  function automatic void fail_line(string msg);
    fails++;
    line_fails++;
    if (line_fails <= MaxLinePrints) $display("FAIL: cycle %0d: %s", cyc, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checker: reference state from the ports only
  // ---------------------------------------------------------------------------------------------
  int cyc;  // index of the cycle that ends at the current rising edge
  // IDC registers (value in the current cycle)
  bit m_idel[NumDom][NumIdcPorts];
  bit m_ifrc[NumDom][NumIdcPorts];
  int m_thr[NumDom][NumIdcPorts];
  int m_reg_chg[NumDom][NumIdcPorts];  // first cycle of the registers' current values
  int gone_at[NumDom][NumIdcPorts];  // last cycle with a source passing for the IDC
  // Per source: first cycle of its current eligibility with unchanged configuration (Never)
  int e_since[NumSrc+1];
  logic [NumDom-1:0][NumSrc:0] e_prev_pend;
  logic [NumSrc:0][IdcW-1:0] e_prev_hart;
  logic [NumSrc:0][PrioW-1:0] e_prev_prio;
  logic [NumDom-1:0] e_prev_ie;
  logic [NumDom-1:0] e_prev_dm;
  int dom_chg[NumDom];  // last cycle with an input change of the domain
  int dom_iedm[NumDom];  // first cycle of the domain's current IE and DM
  // Per domain and source: the last cycle with it in idc_pend under its present configuration
  int e_last[NumDom][NumSrc+1];
  // Per domain and IDC: "some source is eligible for k", bit 0 this cycle
  logic [3:0] any_hist[NumDom][NumIdcPorts];
  // Lines: the rule's value per output in the last cycles, and the outputs
  bit ex_m[NumIdcPorts][3];  // [0] this cycle, [1] one before, [2] two before
  bit ex_s[NumIdcPorts][3];
  logic [NumIdcPorts-1:0] o_meip_q;
  logic [NumIdcPorts-1:0] o_seip_q;
  // The request being presented
  bit rq_on;
  int rq_first;
  esk_idc_req_t rq_q;
  // The accepted access whose response is due
  bit acc_q;
  esk_idc_req_t acc_req;
  logic [31:0] acc_exp;  // expected rdata of a plain access
  bit acc_top;  // a topi/claimi read: judged by the rule below
  bit acc_elig[NumSrc+1];  // eligible for the IDC in some cycle from P-3 to A
  int acc_prio[NumSrc+1];
  int acc_thr;
  int acc_best;  // best source eligible from P-1 to A and passing (0: none)
  int acc_first;  // P, the first cycle of the accepted read
  // The configuration of P (section "Register access and ready", commit point: the answer never
  // reflects a configuration older than the one in P and may or may not reflect a change after
  // P-1): per source its target IDC and IPRIO in P, and "eligible for the IDC in some cycle
  // from P-3 on while that configuration lasted", for a read that is waiting (rq_*) and for the
  // accepted one (acc_*). Only the unit-level held-trigger scenario changes a configuration
  // while a read waits; the serial register stimulus never does.
  int rq_cfg_hart[NumSrc+1];
  int rq_cfg_prio[NumSrc+1];
  bit rq_cfg_elig[NumSrc+1];
  bit rq_cfg_same[NumSrc+1];
  bit acc_cfg_elig[NumSrc+1];
  int acc_cfg_prio[NumSrc+1];
  // Claim pulse expected in this cycle and its domain
  // PERF
  int perf_read_wait;
  int perf_claim_next;
  int perf_rise;
  int perf_fall;
  int perf_toggle_wait;
  bit toggle_read;  // +toggle_read: the toggling-source read of each IDC
  bit trace;  // +tb_trace: one line per cycle
  int n_top_reads;
  int n_claims;
  int n_quiet_checks;
  int n_fall_checks;
  int rise_on_enable;  // rises without a source right after IE, DM or idelivery enabled the line
  int last_claim_pulse;  // cycle of the last claim pulse
  int last_topi_accept;  // cycle of the last topi acceptance
  int last_wait;

  function automatic bit elig_for(int s, int d, int k);
    return idc_pend[d][s] && int'(idc_hart[s]) == k && in_dom(d, k);
  endfunction

  function automatic int prio_of(int s);
    return int'(idc_prio[s]);
  endfunction

  function automatic bit passes(int d, int k, int p);
    return m_thr[d][k] == 0 || p < m_thr[d][k];
  endfunction

  // The rule of the line of IDC k of domain d in the current cycle (a source eligible now).
  function automatic bit line_rule(int d, int k);
    bit any;
    any = 1'b0;
    if (!(dom_ie[d] && !dom_dm[d] && m_idel[d][k])) return 1'b0;
    if (m_ifrc[d][k]) return 1'b1;
    for (int s = 1; s <= NumSrc; s++) begin
      if (elig_for(s, d, k) && passes(d, k, prio_of(s))) any = 1'b1;
    end
    return any;
  endfunction

  // A source passing ithreshold has been eligible for IDC k of d since cycle first or earlier.
  function automatic bit held_since(int d, int k, int first);
    for (int s = 1; s <= NumSrc; s++) begin
      if (elig_for(s, d, k) && passes(d, k, prio_of(s)) && e_since[s] <= first) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic reset_checker();
    for (int d = 0; d < NumDom; d++) begin
      for (int k = 0; k < NumIdcPorts; k++) begin
        m_idel[d][k]    = 1'b0;
        m_ifrc[d][k]    = 1'b0;
        m_thr[d][k]     = 0;
        m_reg_chg[d][k] = 0;
        gone_at[d][k]   = 0;
      end
      dom_chg[d]  = 0;
      dom_iedm[d] = 0;
      for (int s = 0; s <= NumSrc; s++) e_last[d][s] = NeverBefore;
      for (int k = 0; k < NumIdcPorts; k++) any_hist[d][k] = '0;
    end
    for (int s = 0; s <= NumSrc; s++) e_since[s] = Never;
    e_prev_pend = '0;
    e_prev_hart = '0;
    e_prev_prio = '0;
    e_prev_ie   = '0;
    e_prev_dm   = '0;
    for (int h = 0; h < NumIdcPorts; h++) begin
      for (int i = 0; i < 3; i++) begin
        ex_m[h][i] = 1'b0;
        ex_s[h][i] = 1'b0;
      end
    end
    o_meip_q = '0;
    o_seip_q = '0;
    rq_on    = 1'b0;
    acc_q    = 1'b0;
  endtask

  // 1. The response of the access accepted in the previous cycle, and the claim pulse.
  task automatic check_response();
    int          src;
    int          p;
    logic [31:0] v;
    int          d;
    int          k;
    if (rsp_valid !== acc_q)
      fail($sformatf("rsp_valid %b, an access accepted: %b", rsp_valid, acc_q));
    if (!acc_q) begin
      if (claim_valid !== 1'b0) fail("claim pulse without a response");
      return;
    end
    v = rsp.rdata;
    d = int'(acc_req.dom);
    k = int'(acc_req.idc);
    if (!acc_top) begin
      // A write's response carries the old value; for topi and claimi, which ignore writes,
      // the page gives none (the APLIC answers a write with B only), so it is not compared.
      if (v !== acc_exp && !(acc_req.we && acc_req.word inside {WTopi, WClaimi})) begin
        fail($sformatf(
             "domain %0d IDC %0d word %0d we %0d: rdata 0x%08h, expected 0x%08h",
             d,
             k,
             acc_req.word,
             acc_req.we,
             v,
             acc_exp
             ));
      end
      if (claim_valid !== 1'b0) fail("claim pulse after an access other than claimi");
      return;
    end
    n_top_reads++;
    if ((v & ~TopiFields) != '0) fail($sformatf("topi 0x%08h: bits outside its fields", v));
    src = int'(v[25:16]);
    p   = int'(v[7:0]);
    if (v != 0) begin
      if (src < 1 || src > NumSrc || !(acc_elig[src] || acc_cfg_elig[src])) begin
        fail($sformatf(
             "domain %0d IDC %0d topi 0x%08h: source %0d not eligible in cycles %0d..%0d",
             d,
             k,
             v,
             src,
             acc_first - StaleName,
             cyc - 1
             ));
      end
      // the IPRIO of the configuration of A, or of the one of P while the source was eligible
      // under it
      if (!((acc_elig[src] && p == acc_prio[src]) || (acc_cfg_elig[src] && p == acc_cfg_prio[src])))
      begin
        fail($sformatf(
             "topi 0x%08h: IPRIO %0d, the source has %0d (%0d in the read's first cycle)",
             v,
             p,
             acc_prio[src],
             acc_cfg_prio[src]
             ));
      end
      if (!(acc_thr == 0 || p < acc_thr))
        fail($sformatf("topi 0x%08h fails ithreshold %0d", v, acc_thr));
      if (acc_best != 0 && better(acc_prio[acc_best], acc_best, p, src)) begin
        fail($sformatf(
             "domain %0d IDC %0d topi 0x%08h: source %0d (IPRIO %0d) is better",
             d,
             k,
             v,
             acc_best,
             acc_prio[acc_best]
             ));
      end
    end else if (acc_best != 0) begin
      fail($sformatf("domain %0d IDC %0d topi 0: source %0d eligible from P-1 to A", d, k, acc_best
           ));
    end
    if (acc_req.word == WClaimi) begin
      if (v != 0) begin
        n_claims++;
        if (claim_valid !== 1'b1 || int'(claim_src) != src) begin
          fail($sformatf(
               "claimi answered %0d: claim pulse %b source %0d", src, claim_valid, claim_src));
        end
        last_claim_pulse = cyc;
        dom_chg[d]       = cyc;
      end else begin
        if (claim_valid !== 1'b0) fail("claim pulse after a claimi that answered 0");
        if (m_ifrc[d][k]) begin
          m_ifrc[d][k]    = 1'b0;  // cleared at acceptance: 0 from this cycle
          m_reg_chg[d][k] = cyc;
          dom_chg[d]      = cyc;
        end
      end
    end else if (claim_valid !== 1'b0) begin
      fail("claim pulse after a topi read");
    end
  endtask

  // 2. Eligibility history and input changes of the current cycle.
  task automatic track_inputs();
    bit any_cfg;
    any_cfg = src_cfg_wr_valid === 1'b1;
    for (int s = 1; s <= NumSrc; s++) begin
      bit e;
      bit chg;
      e = 1'b0;
      for (int d = 0; d < NumDom; d++) e |= idc_pend[d][s];
      chg = idc_hart[s] != e_prev_hart[s] || idc_prio[s] != e_prev_prio[s] ||
          (any_cfg && int'(src_cfg_wr_src) == s);
      for (int d = 0; d < NumDom; d++) chg |= (idc_pend[d][s] != e_prev_pend[d][s]);
      if (!e) e_since[s] = Never;
      else if (chg || e_since[s] == Never) e_since[s] = cyc;
      // an eligibility under an earlier configuration does not count for the new one
      if (idc_hart[s] != e_prev_hart[s] || idc_prio[s] != e_prev_prio[s] ||
          (any_cfg && int'(src_cfg_wr_src) == s)) begin
        for (int d = 0; d < NumDom; d++) e_last[d][s] = NeverBefore;
      end
      for (int d = 0; d < NumDom; d++) if (idc_pend[d][s]) e_last[d][s] = cyc;
    end
    for (int d = 0; d < NumDom; d++) begin
      if (idc_pend[d] != e_prev_pend[d] || any_cfg || dom_cfg_wr[d] || dom_ie[d] != e_prev_ie[d] ||
          dom_dm[d] != e_prev_dm[d]) begin
        dom_chg[d] = cyc;
      end
      for (int k = 0; k < NumIdcPorts; k++) begin
        bit a;
        a = 1'b0;
        for (int s = 1; s <= NumSrc; s++) a |= elig_for(s, d, k);
        any_hist[d][k] = {any_hist[d][k][2:0], a};
      end
      if (dom_ie[d] != e_prev_ie[d] || dom_dm[d] != e_prev_dm[d]) dom_iedm[d] = cyc;
    end
    e_prev_pend = idc_pend;
    e_prev_hart = idc_hart;
    e_prev_prio = idc_prio;
    e_prev_ie   = dom_ie;
    e_prev_dm   = dom_dm;
  endtask

  // 3. Lines: the outputs of this cycle against the rule.
  task automatic check_line_out(int h, bit machine, bit o, bit o_prev, bit ex[3]);
    string nm;
    string why;
    nm = machine ? "idc_meip" : "idc_seip";
    for (int d = 0; d < NumDom; d++) begin
      if (!has_idc(d) || !in_dom(d, h) || Cfg.DomainIsMachine[d] != machine) continue;
      // exact after a quiet window (the output is the rule of the previous cycle, registered)
      if (cyc - dom_chg[d] > QuietCycles) begin
        n_quiet_checks++;
        if (o != ex[1]) begin
          fail_line($sformatf(
                    "%s[%0d] is %0d after %0d quiet cycles; the rule gives %0d",
                    nm,
                    h,
                    o,
                    QuietCycles,
                    ex[1]
                    ));
        end
      end
      if (o && !o_prev && !ex[1] && !ex[2]) begin
        if (cyc - dom_iedm[d] <= 2) why = "IE or DM changed in the last two cycles";
        else if (cyc - m_reg_chg[d][h] <= 2) why = "an IDC register changed in the last two cycles";
        else why = "IE, DM and the IDC registers unchanged";
        fail_line($sformatf(
                  "%s[%0d] rose with no source passing and iforce 0 (%s; %s %0d %s%b)",
                  nm,
                  h,
                  why,
                  "the last cycle with a passing source was",
                  cyc - gone_at[d][h],
                  "cycles before; some source eligible for the IDC, cycle-3 to this cycle: ",
                  any_hist[d][h]
                  ));
        if (cyc - dom_iedm[d] <= 2 || cyc - m_reg_chg[d][h] <= 2) rise_on_enable++;
      end
      // early fall (section "Line": after the last eligible source left idc_pend, the line
      // output is low 3 cycles later): no source at all eligible for the IDC in the
      // EarlyFallCycles cycles before this one, and iforce 0 and unchanged in the two cycles
      // before (its write reaches the line in 2). A source eligible again in one of those
      // cycles is not "the last eligible source" gone, so such a cycle is not judged here.
      if (o && any_hist[d][h][EarlyFallCycles:1] == '0 && !m_ifrc[d][h] &&
          cyc - m_reg_chg[d][h] >= 2) begin
        fail_line($sformatf(
                  "%s[%0d] high with no source eligible for the IDC in the %0d cycles before, %s",
                  nm,
                  h,
                  EarlyFallCycles,
                  "iforce 0"
                  ));
      end
      // registers, IE and DM unchanged in the two cycles before the fall
      if (!o && o_prev && cyc - m_reg_chg[d][h] >= 2 && cyc - dom_iedm[d] >= 2 && dom_ie[d] &&
          !dom_dm[d] && m_idel[d][h]) begin
        n_fall_checks++;
        if (held_since(d, h, cyc - 1 - FallWindow)) begin
          fail_line(
              $sformatf(
              "%s[%0d] fell while a passing source was eligible for %0d cycles", nm, h, FallWindow
              ));
        end
      end
    end
  endtask

  task automatic check_lines();
    for (int h = 0; h < NumIdcPorts; h++) begin
      bit rm;
      bit rs;
      rm = 1'b0;
      rs = 1'b0;
      for (int d = 0; d < NumDom; d++) begin
        if (!has_idc(d) || !in_dom(d, h)) continue;
        if (Cfg.DomainIsMachine[d]) rm |= line_rule(d, h);
        else rs |= line_rule(d, h);
      end
      for (int d = 0; d < NumDom; d++) begin
        if (!has_idc(d) || !in_dom(d, h)) continue;
        for (int s = 1; s <= NumSrc; s++) begin
          if (elig_for(s, d, h) && passes(d, h, prio_of(s))) gone_at[d][h] = cyc;
        end
      end
      ex_m[h][2] = ex_m[h][1];
      ex_m[h][1] = ex_m[h][0];
      ex_m[h][0] = rm;
      ex_s[h][2] = ex_s[h][1];
      ex_s[h][1] = ex_s[h][0];
      ex_s[h][0] = rs;
      if ($isunknown(meip[h]) || $isunknown(seip[h])) fail("a line is unknown");
      check_line_out(h, 1'b1, meip[h], o_meip_q[h], ex_m[h]);
      check_line_out(h, 1'b0, seip[h], o_seip_q[h], ex_s[h]);
    end
    o_meip_q = meip;
    o_seip_q = seip;
  endtask

  // 4. The request of this cycle: ready rule, wait bound, acceptance.
  task automatic check_request();
    bit top_read;
    int d;
    int k;
    int wait_c;
    int bound;
    acc_q = 1'b0;
    if (req_valid !== 1'b1) begin
      if (rq_on) fail("request withdrawn before ready");
      return;
    end
    d        = int'(req.dom);
    k        = int'(req.idc);
    top_read = !req.we && (req.word == WTopi || req.word == WClaimi);
    if (!rq_on) begin
      rq_on    = 1'b1;
      rq_first = cyc;
      rq_q     = req;
      for (int s = 1; s <= NumSrc; s++) begin
        rq_cfg_hart[s] = int'(idc_hart[s]);
        rq_cfg_prio[s] = prio_of(s);
        rq_cfg_same[s] = 1'b1;
        rq_cfg_elig[s] = int'(idc_hart[s]) == k && in_dom(d, k) && e_last[d][s] >= cyc - StaleName;
      end
    end else begin
      if (req !== rq_q) fail("request payload changed before ready");
      for (int s = 1; s <= NumSrc; s++) begin
        if (int'(idc_hart[s]) != rq_cfg_hart[s] || prio_of(s) != rq_cfg_prio[s]) begin
          rq_cfg_same[s] = 1'b0;
        end
        if (rq_cfg_same[s] && elig_for(s, d, k)) rq_cfg_elig[s] = 1'b1;
      end
    end
    wait_c = cyc - rq_first;
    bound  = ReadWaitTarget;
    if (!top_read && req_ready !== 1'b1) fail($sformatf("word %0d we %0d waits", req.word, req.we));
    if (wait_c > bound) begin
      fail($sformatf("domain %0d IDC %0d read waits %0d cycles: bound %0d", d, k, wait_c, bound));
    end
    if (req_ready !== 1'b1) return;
    // Accepted in this cycle
    rq_on     = 1'b0;
    acc_q     = 1'b1;
    acc_req   = req;
    acc_top   = top_read;
    acc_exp   = '0;
    last_wait = wait_c;
    if (top_read) begin
      if (wait_c > perf_read_wait) perf_read_wait = wait_c;
      // Coverage only: a trigger of the IDC held during this read's wait (the IDC's own held
      // flag, read through the hierarchy), to be applied in the next cycle
      if (probe_defer[d][k]) begin
        n_held_reads++;
        if (held_dir) n_held_reads_dir++;
      end
      acc_thr   = m_thr[d][k];
      acc_best  = 0;
      acc_first = rq_first;
      for (int s = 1; s <= NumSrc; s++) begin
        acc_elig[s] = int'(idc_hart[s]) == k && in_dom(d, k) &&
            e_last[d][s] >= rq_first - StaleName;
        acc_prio[s] = prio_of(s);
        acc_cfg_elig[s] = rq_cfg_elig[s];
        acc_cfg_prio[s] = rq_cfg_prio[s];
        // eligible from P-1 to A with unchanged configuration
        if (elig_for(s, d, k) && passes(d, k, acc_prio[s]) && e_since[s] <= rq_first - 1) begin
          if (acc_best == 0 || better(acc_prio[s], s, acc_prio[acc_best], acc_best)) acc_best = s;
        end
      end
      if (req.word == WTopi) last_topi_accept = cyc;
      return;
    end
    unique case (req.word)
      WIdelivery:  acc_exp = 32'(m_idel[d][k]);
      WIforce:     acc_exp = 32'(m_ifrc[d][k]);
      WIthreshold: acc_exp = 32'(m_thr[d][k]);
      default:     acc_exp = '0;
    endcase
    if (req.we) begin
      unique case (req.word)
        WIdelivery: begin
          m_idel[d][k]    = req.wdata[0];
          m_reg_chg[d][k] = cyc + 1;
          dom_chg[d]      = cyc + 1;
        end
        WIforce: begin
          m_ifrc[d][k]    = req.wdata[0];
          m_reg_chg[d][k] = cyc + 1;
          dom_chg[d]      = cyc + 1;
        end
        WIthreshold: begin
          m_thr[d][k]     = int'(req.wdata) & PrioMax;
          m_reg_chg[d][k] = cyc + 1;
          dom_chg[d]      = cyc + 1;
        end
        default: ;
      endcase
    end
  endtask

  always @(posedge clk) begin : p_checker
    if (rst_n !== 1'b1) begin
      reset_checker();
    end else begin
      if (trace) begin
        $display("%s", $sformatf(
                           {"TRACE %0d: req %b/%b dom %0d idc %0d word %0d we %0d; rsp %b 0x%08h; ",
                            "claim %b %0d; meip %b seip %b; cfg %b dom %b; pend %h %h"}, cyc,
                             req_valid, req_ready, req.dom, req.idc, req.word, req.we, rsp_valid,
                             rsp.rdata, claim_valid, claim_src, meip, seip, src_cfg_wr_valid,
                             dom_cfg_wr, idc_pend[0], idc_pend[NumDom-1]));
      end
      check_response();
      track_inputs();
      check_lines();
      check_request();
    end
    cyc++;
    if (cyc >= WatchdogCycles) fail("watchdog: cycle limit reached");
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus: the APLIC side, at falling edges
  // ---------------------------------------------------------------------------------------------
  int s_owner[NumSrc+1];
  int s_tgt[NumSrc+1];
  int s_pr[NumSrc+1];
  bit s_pend[NumSrc+1];
  bit s_en[NumSrc+1];
  bit s_lvl[NumSrc+1];  // level mode: pending follows the input
  bit s_in[NumSrc+1];
  bit s_ie[NumDom];
  bit s_dm[NumDom];
  int pool[PoolSize];
  int claim_pending;  // source claimed in the previous cycle (0: none)
  bit rnd_events;  // random source and domain events each cycle
  int evt_pct;
  int toggle_src;  // a level source toggled every 2 to 6 cycles (0: none)
  int toggle_next;
  bit reg_block;  // a topi or claimi read waits: no register access effects
  int last_reg_cyc;  // the last cycle with the effect of a register access at the inputs
  bit cfg_pulse_q;
  int cfg_src_q;
  logic [NumDom-1:0] dom_pulse_q;
  // Register port of the stimulus
  bit st_busy;
  logic [31:0] st_rdata;
  bit st_done;

  function automatic int rnd(int n);  // 0..n
    return (n <= 0) ? 0 : int'($urandom_range(32'(n)));
  endfunction

  function automatic int rnd_dom_idc(output int k);
    int d;
    do begin
      d = rnd(NumDom - 1);
      k = rnd(NumIdc - 1);
    end while (!in_dom(
        d, k
    ));
    return d;
  endfunction

  // Drives every input from the stimulus state (called at a falling edge).
  task automatic drive_inputs();
    logic [NumDom-1:0][NumSrc:0] p;
    p = '0;
    for (int s = 1; s <= NumSrc; s++) begin
      int d;
      d = s_owner[s];
      if (d < NumDom && has_idc(d) && s_pend[s] && s_en[s] && !s_dm[d] && in_dom(d, s_tgt[s])) begin
        p[d][s] = 1'b1;
      end
      idc_hart[s] = IdcW'(s_tgt[s]);
      idc_prio[s] = PrioW'(s_pr[s]);
    end
    idc_hart[0] = '0;
    idc_prio[0] = '0;
    idc_pend    = p;
    for (int d = 0; d < NumDom; d++) begin
      dom_ie[d] = s_ie[d];
      dom_dm[d] = s_dm[d];
    end
    src_cfg_wr_valid = cfg_pulse_q;
    src_cfg_wr_src   = SrcW'(cfg_src_q);
    dom_cfg_wr       = dom_pulse_q;
    cfg_pulse_q      = 1'b0;
    dom_pulse_q      = '0;
  endtask

  function automatic void cfg_pulse(int s);
    cfg_pulse_q  = 1'b1;
    cfg_src_q    = s;
    last_reg_cyc = cyc + 1;  // at the latest in the next cycle's inputs
  endfunction

  // One random event of a source or a domain. A wire event (an edge setting pending, a level
  // input) may come in any cycle; the effect of a register access (every other event) is held
  // back while reg_block is set, and its cycle is recorded in last_reg_cyc.
  function automatic void random_event();
    int s;
    int c;
    bit wire_evt;
    s        = pool[rnd(PoolSize-1)];
    c        = rnd(99);
    wire_evt = ((c < 30 || c >= 82) && (s_lvl[s] || !s_pend[s]));
    if (reg_block && !wire_evt) return;
    if (!wire_evt) last_reg_cyc = cyc;
    if (c < 30) begin
      if (s_lvl[s]) s_in[s] = !s_in[s];
      else s_pend[s] = 1'b1;
    end else if (c < 45) begin
      if (!s_lvl[s]) s_pend[s] = 1'b0;
    end else if (c < 55) begin
      s_en[s] = !s_en[s];
    end else if (c < 65) begin
      s_pr[s] = 1 + rnd(PrioMax - 1);
      cfg_pulse(s);
    end else if (c < 72) begin
      s_tgt[s] = rnd(NumIdc - 1);
      cfg_pulse(s);
    end else if (c < 76) begin
      s_owner[s] = rnd(NumDom - 1);
      s_pend[s]  = s_lvl[s] && s_in[s];
      cfg_pulse(s);
    end else if (c < 80) begin
      cfg_pulse(s);  // a target write that changes nothing
    end else if (c < 82) begin
      int d;
      d = rnd(NumDom - 1);
      if (has_idc(d)) begin
        if (rnd(1) == 0) s_ie[d] = !s_ie[d];
        else s_dm[d] = !s_dm[d];
        dom_pulse_q[d] = 1'b1;
      end
    end else begin
      if (s_lvl[s]) s_in[s] = !s_in[s];
      else s_pend[s] = !s_pend[s];
    end
    for (int i = 1; i <= NumSrc; i++) if (s_lvl[i]) s_pend[i] = s_in[i];
  endfunction

  // One cycle of the APLIC side: the claim of the previous cycle, random events, the inputs.
  task automatic tick();
    @(negedge clk);
    if (claim_pending != 0) begin
      if (!(s_lvl[claim_pending] && s_in[claim_pending])) s_pend[claim_pending] = 1'b0;
      claim_pending = 0;
    end
    if (claim_valid === 1'b1) begin
      claim_pending = int'(claim_src);
      last_reg_cyc  = cyc + 1;  // the claimed source leaves idc_pend in the next cycle
    end
    if (rnd_events && rnd(99) < evt_pct) random_event();
    if (toggle_src != 0 && cyc >= toggle_next) begin
      s_in[toggle_src]   = !s_in[toggle_src];
      s_pend[toggle_src] = s_in[toggle_src];
      toggle_next        = cyc + 2 + rnd(4);
    end
    if (rsp_valid === 1'b1 && st_busy) begin
      st_rdata  = rsp.rdata;
      st_done   = 1'b1;
      st_busy   = 1'b0;
      req_valid = 1'b0;
    end
    drive_inputs();
  endtask

  // Presents a register access in the current cycle (called at a falling edge, after tick) and
  // returns its response (at the falling edge of the response cycle); cycles counts the cycles
  // from its first presentation to its acceptance.
  task automatic access (int d, int k, logic [2:0] word, bit we, logic [31:0] wdata,
                         output logic [31:0] rdata, output int cycles);
    bit top_read;
    // The APLIC's register slave is serial: a topi or claimi read starts only after the effects
    // of earlier accesses are at the inputs (no later than the cycle before its first cycle),
    // and none arrives while it waits (unit page, "Ports", input requirements; "Register access
    // and ready", commit point).
    top_read = !we && (word == WTopi || word == WClaimi);
    if (top_read) begin
      reg_block = 1'b1;
      while (cyc <= last_reg_cyc) tick();
    end
    st_busy   = 1'b1;
    st_done   = 1'b0;
    req.dom   = DomW'(d);
    req.idc   = IdcW'(k);
    req.word  = word;
    req.we    = we;
    req.wdata = wdata;
    req_valid = 1'b1;
    while (!st_done) tick();
    reg_block = 1'b0;
    rdata     = st_rdata;
    cycles    = last_wait;
  endtask

  task automatic write_reg(int d, int k, logic [2:0] word, logic [31:0] v);
    logic [31:0] r;
    int          c;
    access (d, k, word, 1'b1, v, r, c);
  endtask

  task automatic read_reg(int d, int k, logic [2:0] word, output logic [31:0] v);
    int c;
    access (d, k, word, 1'b0, '0, v, c);
  endtask

  task automatic idle_cycles(int n);
    repeat (n) tick();
  endtask

  // Every source inactive (never eligible); every domain with an IDC direct, with IE as given.
  function automatic void reset_sources(bit ie);
    for (int s = 1; s <= NumSrc; s++) begin
      s_owner[s] = 0;
      s_tgt[s]   = 0;
      s_pr[s]    = 1;
      s_pend[s]  = 1'b0;
      s_en[s]    = 1'b0;
      s_lvl[s]   = 1'b0;
      s_in[s]    = 1'b0;
    end
    for (int d = 0; d < NumDom; d++) begin
      s_ie[d] = ie;
      s_dm[d] = !has_idc(d);
    end
  endfunction

  // Every source inactive (never eligible), every domain direct with IE 1.
  task automatic clear_sources();
    reset_sources(1'b1);
    dom_pulse_q = '1;
    tick();
    idle_cycles(QuietCycles + 4);
  endtask

  function automatic void set_source(int s, int d, int k, int p, bit lvl);
    s_owner[s] = d;
    s_tgt[s]   = k;
    s_pr[s]    = p;
    s_en[s]    = 1'b1;
    s_lvl[s]   = lvl;
    s_in[s]    = 1'b0;
    s_pend[s]  = 1'b0;
    cfg_pulse(s);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed scenarios
  // ---------------------------------------------------------------------------------------------
  task automatic directed(int d, int k);
    logic [31:0] v;
    int          c;
    int          s1;
    int          s2;
    int          sl;
    int          t;
    int          n;
    s1 = 1 + 3 * d + k;
    s2 = NumSrc - k;  // the last source word
    sl = 8 + 3 * d + k;
    $display("tb_esk_idc: cycle %0d: directed scenarios of domain %0d IDC %0d", cyc, d, k);
    clear_sources();
    write_reg(d, k, WIdelivery, 32'hFFFF_FFFF);
    write_reg(d, k, WIthreshold, '0);
    write_reg(d, k, WIforce, '0);
    // Rise at an idle domain
    set_source(s1, d, k, 1, 1'b0);
    tick();
    set_source(s2, d, k, 2, 1'b0);
    idle_cycles(QuietCycles + 4);
    s_pend[s1] = 1'b1;
    tick();
    t = cyc;  // the first cycle with the source eligible
    n = 0;
    while (!(Cfg.DomainIsMachine[d] ? meip[k] : seip[k]) && n < 200) begin
      tick();
      n++;
    end
    if (cyc - t > perf_rise) perf_rise = cyc - t;
    s_pend[s2] = 1'b1;
    idle_cycles(QuietCycles + 4);
    // claimi then topi presented in the next cycle
    access (d, k, WClaimi, 1'b0, '0, v, c);
    if (v != {6'd0, 10'(s1), 8'd0, 8'd1})
      fail($sformatf("claimi 0x%08h, expected source %0d", v, s1));
    access (d, k, WTopi, 1'b0, '0, v, c);
    if (v != {6'd0, 10'(s2), 8'd0, 8'd2})
      fail($sformatf("topi 0x%08h, expected source %0d", v, s2));
    if (last_topi_accept - last_claim_pulse > perf_claim_next) begin
      perf_claim_next = last_topi_accept - last_claim_pulse;
    end
    // Claim of the last source: the line falls after one rescan and one drain at most
    idle_cycles(QuietCycles + 4);
    access (d, k, WClaimi, 1'b0, '0, v, c);
    if (v != {6'd0, 10'(s2), 8'd0, 8'd2})
      fail($sformatf("claimi 0x%08h, expected source %0d", v, s2));
    n = 0;
    while ((Cfg.DomainIsMachine[d] ? meip[k] : seip[k]) && n < 200) begin
      tick();
      n++;
    end
    if (cyc - last_claim_pulse > perf_fall) perf_fall = cyc - last_claim_pulse;
    // iforce: a line with topi 0, cleared by a claimi that answers 0
    write_reg(d, k, WIforce, 32'd3);
    read_reg(d, k, WIforce, v);
    if (v != 1) fail("iforce does not hold bit 0");
    idle_cycles(4);
    read_reg(d, k, WClaimi, v);
    if (v != 0) fail("claimi with nothing pending answered a source");
    read_reg(d, k, WIforce, v);
    if (v != 0) fail("claimi of 0 left iforce set");
    read_reg(d, k, 3'd4, v);
    if (v != 0) fail("a reserved word reads non-zero");
    if (toggle_read) toggling_read(d, k, sl, s2);
  endtask

  // A topi read while a level source of the IDC (IPRIO 1, the best) toggles every 2 to 6 cycles:
  // the read must complete within ToggleReadWatchdog cycles; the toggling stops there, so that
  // the read completes and the run ends with its verdict.
  task automatic toggling_read(int d, int k, int sl, int s2);
    logic [31:0] v;
    int          c;
    int          t0;
    bit          over;
    set_source(sl, d, k, 1, 1'b1);
    tick();
    s_pend[s2] = 1'b1;
    idle_cycles(QuietCycles + 4);
    toggle_src  = sl;
    toggle_next = cyc;
    idle_cycles(4);
    t0        = cyc;
    over      = 1'b0;
    reg_block = 1'b1;
    present(d, k, WTopi);
    while (!st_done) begin
      tick();
      if (!over && cyc - t0 > ToggleReadWatchdog) begin
        over       = 1'b1;
        toggle_src = 0;
      end
    end
    toggle_src = 0;
    reg_block  = 1'b0;
    c          = last_wait;
    if (c > perf_toggle_wait) perf_toggle_wait = c;
    s_in[sl]   = 1'b0;
    s_pend[sl] = 1'b0;
    if (over) begin
      $display(
          "%s",
          $sformatf(
              {"FAIL: domain %0d IDC %0d topi read still waiting after %0d cycles of a ",
               "toggling level source (the watchdog); answered %0d cycles after its first cycle ",
               "once the toggling stopped"}, d, k, ToggleReadWatchdog, c));
      fails++;
    end
    idle_cycles(QuietCycles + 4);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Held triggers: a rescan trigger of an IDC in every cycle around the wait of a topi or claimi
  // read of it (unit page, sections "Rescan triggers" (held triggers) and "Register access and
  // ready")
  // ---------------------------------------------------------------------------------------------
  // The page's triggers that can arrive while a read of IDC k waits (a claim of k cannot: one
  // access at a time): the cached source no longer eligible (a level input falling), src_cfg_wr
  // (here: the cached source's IPRIO rewritten worse than the second source's), dom_cfg_wr of the
  // domain with nothing changed, and a DM switch to MSI delivery (dom_cfg_wr, every source of the
  // domain leaves idc_pend).
  localparam int HtLost = 0;
  localparam int HtIprio = 1;
  localparam int HtDomCfg = 2;
  localparam int HtDm = 3;
  localparam int HtNone = 4;  // the baseline read, no trigger
  // Offsets of the trigger from the first read's first cycle P: two cycles before, P itself,
  // every cycle of the wait (at most ReadWaitTarget) and the cycles after its acceptance.
  localparam int HtFirstOff = -2;
  localparam int HtLastOff = ReadWaitTarget + 2;
  int n_held_reads;  // reads that met a held trigger (probe, coverage only)
  int n_held_reads_dir;  // the same, in the directed held-trigger scenario
  bit held_dir;
  int n_held_runs;

  // One run: the domain quiet with the level source st (IPRIO 1, the cached top) and the edge
  // source s2 (IPRIO 2) eligible for IDC k; the edge source sr (IPRIO 3) rises in P-1, so that
  // the domain is not quiet in P-1 and a read presented in P waits (section "Register access
  // and ready": no dirty word in P-1); the first read (topi or claimi, word w) is presented in
  // P, the trigger comes in P + off, and a topi read is presented in the cycle after the first
  // read's acceptance A1 (its response cycle). Returns the waits of both reads and their
  // answers. The checker judges every answer, the waits against ReadWaitTarget and the lines.
  task automatic held_run(int d, int k, int st, int s2, int sr, logic [2:0] w, int kind, int off,
                          output int wait1, output int wait2, output logic [31:0] ans1,
                          output logic [31:0] ans2);
    int p;
    int t;
    int phase;  // 0: before the first read, 1: first read, 2: second read, 3: done
    // Restore: st level with its input high and IPRIO 1, s2 pending, sr not pending, direct
    // delivery, then quiet.
    s_lvl[st]  = 1'b1;
    s_in[st]   = 1'b1;
    s_pend[st] = 1'b1;
    if (s_pr[st] != 1) begin
      s_pr[st] = 1;
      cfg_pulse(st);
    end
    s_pend[s2] = 1'b1;
    s_pend[sr] = 1'b0;
    if (s_dm[d]) begin
      s_dm[d]        = 1'b0;
      dom_pulse_q[d] = 1'b1;
    end
    idle_cycles(QuietCycles + 4);
    p     = cyc + 3;
    t     = p + off;
    phase = 0;
    wait1 = -1;
    wait2 = -1;
    ans1  = '0;
    ans2  = '0;
    while (phase < 3 || cyc < t) begin
      // Here the inputs of cycle cyc are driven; a request set now is presented in cyc, a
      // stimulus change takes effect in cyc + 1.
      if (phase == 0 && cyc == p) begin
        phase = 1;
        present(d, k, w);
      end
      if (cyc + 1 == p - 1) s_pend[sr] = 1'b1;
      if (cyc + 1 == t) begin
        unique case (kind)
          HtLost: begin
            s_in[st]   = 1'b0;
            s_pend[st] = 1'b0;
          end
          HtIprio: begin
            s_pr[st] = PrioMax;
            cfg_pulse(st);
          end
          HtDomCfg: dom_pulse_q[d] = 1'b1;
          HtDm: begin
            s_dm[d]        = 1'b1;
            dom_pulse_q[d] = 1'b1;
          end
          default:  ;
        endcase
      end
      tick();
      if (st_done && phase == 1) begin
        // the response cycle A1 + 1 of the first read: the second read starts now
        phase = 2;
        wait1 = last_wait;
        ans1  = st_rdata;
        present(d, k, WTopi);
      end else if (st_done && phase == 2) begin
        phase = 3;
        wait2 = last_wait;
        ans2  = st_rdata;
      end
      if (cyc > p + 4 * RescanCycles + 40) fail("held trigger: the reads did not complete");
    end
    idle_cycles(2);
  endtask

  // Presents a register read in the current cycle (called right after tick).
  task automatic present(int d, int k, logic [2:0] w);
    st_busy   = 1'b1;
    st_done   = 1'b0;
    req.dom   = DomW'(d);
    req.idc   = IdcW'(k);
    req.word  = w;
    req.we    = 1'b0;
    req.wdata = '0;
    req_valid = 1'b1;
  endtask

  // The page's rules judged here, besides the checker's answer, wait and line rules:
  //   * a trigger after P is held and never restarts the walk the read waits for ("The walk a
  //     held read waits for is therefore never restarted"): with the trigger in P+1 .. A1, the
  //     first read is accepted when the same read without a trigger is;
  //   * a held trigger is applied in the cycle after the acceptance, so a read presented then
  //     waits ("A read that finds a held trigger pending waits: the trigger is applied in P");
  //   * the held trigger is applied: after a held IPRIO rewrite of the cached top to PrioMax,
  //     the second read (presented after the first was answered) answers s2 with IPRIO 2, the
  //     only answer the commit point allows (s2 eligible from before P to A, the rewritten
  //     source worse, its old configuration older than the one in P).
  task automatic held_triggers(int d, int k);
    int           st;
    int           s2;
    int           sr;
    int           w0;
    int           w1;
    int           w2;
    int           b2;
    logic  [31:0] a1;
    logic  [31:0] a2;
    logic  [ 2:0] w;
    string        kname;
    st = 4 + 3 * d + k;
    s2 = NumSrc - 8 - k;
    sr = 20 + 3 * d + k;
    $display("tb_esk_idc: cycle %0d: held triggers of domain %0d IDC %0d", cyc, d, k);
    held_dir = 1'b1;
    clear_sources();
    write_reg(d, k, WIdelivery, 32'd1);
    write_reg(d, k, WIthreshold, '0);
    write_reg(d, k, WIforce, '0);
    set_source(st, d, k, 1, 1'b1);
    tick();
    set_source(s2, d, k, 2, 1'b0);
    tick();
    set_source(sr, d, k, 3, 1'b0);
    tick();
    for (int wi = 0; wi < 2; wi++) begin
      w = (wi == 0) ? WTopi : WClaimi;
      held_run(d, k, st, s2, sr, w, HtNone, 0, w0, b2, a1, a2);
      if (w0 < 1) fail($sformatf("held trigger: word %0d read not made to wait (its baseline)", w));
      for (int kind = HtLost; kind <= HtDm; kind++) begin
        unique case (kind)
          HtLost:   kname = "cached level source falls";
          HtIprio:  kname = "IPRIO rewrite of the cached source";
          HtDomCfg: kname = "domaincfg rewrite";
          default:  kname = "DM switch to MSI delivery";
        endcase
        for (int off = HtFirstOff; off <= HtLastOff; off++) begin
          held_run(d, k, st, s2, sr, w, kind, off, w1, w2, a1, a2);
          n_held_runs++;
          if (off >= 1 && w1 != w0) begin
            fail($sformatf(
                 "held trigger (%s in P+%0d): word %0d read accepted after %0d cycles, %s %0d",
                 kname,
                 off,
                 w,
                 w1,
                 "without the trigger after",
                 w0
                 ));
          end
          if (off >= 1 && off <= w1 && w2 < 1) begin
            fail($sformatf(
                 "held trigger (%s in P+%0d, first read accepted in P+%0d): %s",
                 kname,
                 off,
                 w1,
                 "the next read was accepted in its first cycle, before the held trigger"
                 ));
          end
          if (kind == HtIprio && off >= 1 && off <= w1 && w == WTopi &&
              a2 != {6'd0, 10'(s2), 8'd0, 8'd2}) begin
            fail($sformatf(
                 "held trigger (%s in P+%0d): the next topi answered 0x%08h, %s %0d",
                 kname,
                 off,
                 a2,
                 "expected the held rewrite applied: source",
                 s2
                 ));
          end
        end
      end
    end
    held_dir = 1'b0;
    clear_sources();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random phases
  // ---------------------------------------------------------------------------------------------
  task automatic random_phase(int cycles, bit quiet_end);
    int          d;
    int          k;
    logic [ 2:0] w;
    bit          we;
    logic [31:0] v;
    logic [31:0] r;
    int          c;
    int          t_end;
    logic [ 2:0] words [8];
    words      = '{WIdelivery, WIforce, WIthreshold, 3'd3, 3'd5, WTopi, WClaimi, WClaimi};
    rnd_events = 1'b1;
    evt_pct    = 10 + rnd(60);
    t_end      = cyc + cycles;
    while (cyc < t_end) begin
      d  = rnd_dom_idc(k);
      w  = words[rnd(7)];
      we = (w == WIdelivery || w == WIforce || w == WIthreshold) ? rnd(3) == 0 : rnd(15) == 0;
      if (w == WIdelivery && we) v = (rnd(7) == 0) ? 32'd0 : 32'd1;
      else if (w == WIthreshold) v = (rnd(3) == 0) ? 32'd0 : $urandom;
      else v = $urandom;
      if (w == WIforce && we) v = (rnd(3) == 0) ? 32'd1 : 32'd0;
      access (d, k, w, we, v, r, c);
      idle_cycles(rnd(3) == 0 ? rnd(12) : 0);
    end
    rnd_events = 1'b0;
    if (quiet_end) begin
      // Quiet window: only reads that change nothing, then exact lines
      t_end = cyc + QuietCycles + 16;
      while (cyc < t_end) begin
        d = rnd_dom_idc(k);
        w = (rnd(1) == 0) ? WTopi : WIthreshold;
        access (d, k, w, 1'b0, '0, r, c);
        idle_cycles(rnd(4));
      end
    end
  endtask

  initial begin : p_main
    int n_phases;
    fails            = 0;
    cyc              = 0;
    perf_read_wait   = 0;
    perf_claim_next  = 0;
    perf_rise        = 0;
    perf_fall        = 0;
    perf_toggle_wait = 0;
    toggle_read      = $test$plusargs("toggle_read");
    trace            = $test$plusargs("tb_trace");
    toggle_src       = 0;
    toggle_next      = 0;
    n_top_reads      = 0;
    n_claims         = 0;
    n_quiet_checks   = 0;
    n_fall_checks    = 0;
    line_fails       = 0;
    rise_on_enable   = 0;
    last_claim_pulse = 0;
    last_topi_accept = 0;
    last_wait        = 0;
    n_held_reads     = 0;
    n_held_reads_dir = 0;
    held_dir         = 1'b0;
    n_held_runs      = 0;
    claim_pending    = 0;
    reg_block        = 1'b0;
    last_reg_cyc     = 0;
    rnd_events       = 1'b0;
    evt_pct          = 0;
    cfg_pulse_q      = 1'b0;
    cfg_src_q        = 0;
    dom_pulse_q      = '0;
    st_busy          = 1'b0;
    st_done          = 1'b0;
    req              = '0;
    req_valid        = 1'b0;
    n_phases         = (NumSrc > 64) ? 24 : 60;
    void'($value$plusargs("phases=%d", n_phases));
    reset_sources(1'b0);
    // The line checks take one direct-mode domain per hart and privilege level (shipped
    // configurations); a configuration with two would need the OR of their rules here.
    for (int h = 0; h < NumIdc; h++) begin
      int nm;
      int ns;
      nm = 0;
      ns = 0;
      for (int d = 0; d < NumDom; d++) begin
        if (has_idc(d) && in_dom(d, h)) begin
          if (Cfg.DomainIsMachine[d]) nm++;
          else ns++;
        end
      end
      if (nm > 1 || ns > 1) $fatal(1, "tb_esk_idc: two direct-mode domains share a hart line");
    end
    rst_n = 1'b0;
    drive_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    tick();
    // Directed, per IDC
    for (int d = 0; d < NumDom; d++) begin
      for (int k = 0; k < NumIdc; k++) if (in_dom(d, k)) directed(d, k);
    end
    // The held-trigger scenario's stimulus does not depend on the seed; the +toggle_read run,
    // which repeats the directed scenarios for its toggling read, leaves it out.
    if (!toggle_read) begin
      for (int d = 0; d < NumDom; d++) begin
        for (int k = 0; k < NumIdc; k++) if (in_dom(d, k)) held_triggers(d, k);
      end
    end
    // Random: a pool of sources across the words (the first and last of each word among them)
    for (int i = 0; i < PoolSize; i++) begin
      case (i % 4)
        0: pool[i] = 1 + rnd(NumSrc - 1);
        1: pool[i] = (64 * rnd(NumWords - 1) + 63 <= NumSrc) ? 64 * rnd(NumWords - 1) + 63 : NumSrc;
        2: pool[i] = (64 * rnd(NumWords - 1) > 0) ? 64 * rnd(NumWords - 1) : 1;
        default: pool[i] = NumSrc - rnd(3);
      endcase
    end
    for (int i = 0; i < PoolSize; i++) begin
      int s;
      s          = pool[i];
      s_lvl[s]   = rnd(3) == 0;
      s_in[s]    = 1'b0;
      s_pend[s]  = 1'b0;
      s_en[s]    = 1'b1;
      s_owner[s] = rnd(NumDom - 1);
      s_tgt[s]   = rnd(NumIdc - 1);
      s_pr[s]    = 1 + rnd(PrioMax - 1);
      cfg_pulse(s);
      tick();
    end
    for (int d = 0; d < NumDom; d++) begin
      int k;
      for (k = 0; k < NumIdc; k++) if (in_dom(d, k)) write_reg(d, k, WIdelivery, 32'd1);
    end
    for (int p = 0; p < n_phases; p++) begin
      $display("tb_esk_idc: cycle %0d: random phase %0d", cyc, p);
      random_phase(200 + rnd(400), 1'b1);
    end
    idle_cycles(QuietCycles + 4);
    $display("%s",
             $sformatf(
                 {"tb_esk_idc: %0d topi/claimi answers judged, %0d claims, %0d quiet line checks, ",
                  "%0d line falls judged"}, n_top_reads, n_claims, n_quiet_checks, n_fall_checks));
    if (n_top_reads == 0 || n_claims == 0 || n_quiet_checks == 0 || n_fall_checks == 0) begin
      fail("a check never ran");
    end
    $display(
        "%s",
        $sformatf(
            {"tb_esk_idc: %0d topi/claimi reads met a held trigger (%0d in the %0d held-trigger ",
             "runs, %0d in the other scenarios and the random phases)"}, n_held_reads,
              n_held_reads_dir, n_held_runs, n_held_reads - n_held_reads_dir));
    if (!toggle_read && n_held_reads_dir == 0) begin
      fail("no read of the held-trigger scenario met a held trigger");
    end
    if (n_held_reads == 0) fail("no read met a held trigger");
    $display("PERF idc_claim_next_topi %0d cycles target %0d", perf_claim_next, ClaimNextTarget);
    $display("PERF idc_read_wait %0d cycles target %0d", perf_read_wait, ReadWaitTarget);
    $display("PERF idc_rise_to_line %0d cycles target %0d", perf_rise, RiseTarget);
    $display("PERF idc_fall_after_claim %0d cycles target %0d", perf_fall, FallAfterClaimTarget);
    if (toggle_read) begin
      $display("PERF idc_wait_toggling %0d cycles target %0d", perf_toggle_wait, ReadWaitTarget);
      if (perf_toggle_wait > ReadWaitTarget) fail("idc_wait_toggling above its target");
    end
    if (perf_claim_next > ClaimNextTarget) fail("idc_claim_next_topi above its target");
    if (perf_read_wait > ReadWaitTarget) fail("idc_read_wait above its target");
    if (perf_rise > RiseTarget) fail("idc_rise_to_line above its target");
    if (perf_fall > FallAfterClaimTarget) fail("idc_fall_after_claim above its target");
    if (line_fails != 0) begin
      $display("FAIL: %0d line rule failures, %0d of them rises right after an enable", line_fails,
               rise_on_enable);
    end
    if (fails != 0) $fatal(1, "FAIL: %0d failures", fails);
    $display("PASS");
    $finish;
  end

endmodule
`default_nettype wire
