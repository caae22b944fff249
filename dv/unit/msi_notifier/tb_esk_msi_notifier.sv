`default_nettype none
// tb_esk_msi_notifier: self-checking unit test of esk_msi_notifier, written from the architecture
// specification (sections "Interfaces", "APLIC-to-file message path", "Latency budgets", "Address
// map") and the register specification (msiaddrcfg, target[i], "MSI address", genmsi), not from
// the RTL. The testbench plays the APLIC (eligibility per domain, a target RAM answering in order
// after a random latency, msiaddrcfg, IE and DM, configuration pulses, genmsi, pending cleared
// where the notifier's offer commits, by the APLIC's own evaluation of the commit condition) and
// the router (msg_ready backpressure on internal messages only, since the router
// always takes an external one; msg_done of internal tags and the AXI master's B of external
// entries after a random latency, any order).
// Its own reference forms every message (internal flag, hart, file, identity; MSI address and
// data for external targets) and the route check from the target and msiaddrcfg.
// Checks: content of every message, in commit order; every sent notice one cycle after this
// model's commit of the same source, none without one; the commit point (CommitLag below) for
// eligibility and for configuration changes; one message per pending episode; liveness and a
// derived fairness bound
// under full load; at most MsiInFlight messages issued and not done; bad targets never sent and
// held until their configuration is written; genmsi done only after its message and the earlier
// messages of its domain; valid/payload stable until ready; idle_o.
// Phases: latency, commit sweeps, staleness of configuration pulses at exact cycles, bad targets,
// genmsi, in-flight limit, full load, random, reset under traffic, final drain. Ends with PASS,
// or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>. Configuration from
// +define+ESK_DEFAULT_CFG; tensor-array runs shorter.
`include "esk_typedef.svh"
`include "esk_cfg_default.svh"
module tb_esk_msi_notifier #(
    // Commit point. The MSI notifier unit page (section "Commit point and cancel rules") has the
    // issue stage offer the message to the APLIC and commit in F9, from the state visible in
    // that cycle; msi_sent_valid_o and msg_valid_o (when the output queue is empty) rise in F10
    // from registers. So the sent notice comes CommitLag = 1 cycle after the commit: the notice
    // cycle minus CommitLag is the last cycle whose msi_pend fall or configuration pulse
    // cancels the message.
    parameter int CommitLag = 1
);

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  `ESK_TYPEDEF_ALL(Cfg)

  localparam int NumSources = Cfg.NumSources;
  localparam int NumDomains = Cfg.NumDomains;
  localparam int NumInFlight = Cfg.MsiInFlight;
  // Internal messages carry a notifier tag (below MsiInFlight), external ones their external
  // entry (below AxiMstOutstanding): two tag spaces, kept here as slots 0..NumInFlight-1 and
  // NumInFlight..NumSlots-1 (architecture specification, "Notifier to router").
  localparam int NumExt = Cfg.AxiMstOutstanding;
  localparam int NumSlots = NumInFlight + NumExt;
  localparam int NumHarts = Cfg.NumHarts;
  localparam int NumGuests = Cfg.NumGuests;
  localparam int NumIds = Cfg.NumIds;
  localparam int SrcW = esk_pkg::src_w(Cfg);
  localparam int DomW = esk_pkg::dom_w(Cfg);
  // Aperture layout typed from the register specification, section "IMSIC aperture":
  // guest_sel_w is the number of bits needed for 0..NumGuests; a region spans
  // 1 << (HartIdxBits + s + 12) when GroupBits is 0, else 1 << (GroupShift + 24 + GroupBits),
  // s being 0 for the machine region and guest_sel_w for the supervisor region. File numbers
  // (architecture specification, "Interfaces"): M is file 0, S file 1, guest g file 1 + g.
  localparam int GuestSelW = (NumGuests + 1 <= 1) ? 1 : $clog2(NumGuests + 1);
  localparam logic [63:0] SpanM = (Cfg.GroupBits == 0) ? 64'd1 << (Cfg.HartIdxBits + 12) :
      64'd1 << (Cfg.GroupShift + 24 + Cfg.GroupBits);
  localparam logic [63:0] SpanS = (Cfg.GroupBits == 0) ?
      64'd1 << (Cfg.HartIdxBits + GuestSelW + 12) : 64'd1 << (Cfg.GroupShift + 24 + Cfg.GroupBits);
  localparam int unsigned SpecFileM = 0;
  localparam int unsigned SpecFileS = 1;
  // Launch requesters of the round-robin: the domains and genmsi.
  localparam int NumReq = NumDomains + 1;
  localparam int PendW = NumSources + 1;
  localparam bit Short = NumSources > 64;
  // Latency, MSI notifier unit page, sections "Pipeline, stage by stage" and "Latency and
  // throughput": msi_pend visible in F4, commit in F9, msg_valid_o and msi_sent_valid_o in F10,
  // notifier idle and the target read answered in the next cycle.
  localparam int IdleLatency = 6;
  localparam int RandCycles = Short ? 3000 : 30000;
  localparam int FullLoadCycles = Short ? 4000 : 6000;
  localparam int StuckLimit = 5000;
  localparam int GmLimit = 5000;
  localparam int DrainLimit = 20000;
  localparam int WatchdogCycles = Short ? 150000 : 250000;
  localparam int NoCycle = -1000000;

  // Command kinds of the directed sequences (applied at the next clock edge)
  localparam int CmdSetPend = 0;
  localparam int CmdDrop = 1;
  localparam int CmdTarget = 2;  // target write, src_cfg_wr pulse
  localparam int CmdSrcCfg = 3;  // sourcecfg rewrite with the same value, src_cfg_wr pulse
  localparam int CmdDeleg = 4;  // delegation change: new owner, pending 0, target 0, pulse
  localparam int CmdDomCfg = 5;  // domaincfg write: IE, DM, dom_cfg_wr pulse
  localparam int CmdAcfg = 6;  // msiaddrcfg write: dom_cfg_wr of every domain
  localparam int CmdGenmsi = 7;  // genmsi write

  // Address configurations used by the tests
  localparam int AcfgOwn = 0;  // the register specification's values for the block's own files
  localparam int AcfgExt = 1;  // both PPNs outside the aperture: every message external
  localparam int AcfgSwap = 2;  // machine PPN in the S region, supervisor PPN in the M region
  localparam int AcfgMixed = 3;  // machine own, supervisor external
  localparam int AcfgRandom = 4;  // random fields around the own values

  typedef struct {
    int                     kind;
    int                     src;
    int                     dom;
    logic [31:0]            val;
    logic [31:0]            val2;
    esk_pkg::msi_addr_cfg_t acfg;
  } cmd_t;

  typedef struct packed {
    logic        good;
    logic        internal;
    logic [31:0] hart;
    logic [31:0] file;
    logic [31:0] id;
    logic [63:0] addr;
    logic [31:0] data;
  } ref_t;

  typedef struct {
    int          src;
    logic [31:0] target;
    int          due;
    int          req_cycle;
  } rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------------------------
  // msg_done: per slot (internal tag or external entry), the message completes
  logic                                    clk;
  logic                                    rst_n;
  logic                   [  NumSources:0] msi_pend             [NumDomains];
  esk_tgt_rd_req_t                         tgt_rd_req;
  logic                                    tgt_rd_valid;
  logic                                    tgt_rd_ready;
  esk_tgt_rd_rsp_t                         tgt_rd_rsp;
  logic                                    tgt_rd_rsp_valid;
  esk_pkg::msi_addr_cfg_t                  acfg_drv;
  logic                   [NumDomains-1:0] dom_ie_drv;
  logic                   [NumDomains-1:0] dom_dm_drv;
  logic                                    src_cfg_wr_valid;
  logic                   [      SrcW-1:0] src_cfg_wr_src;
  logic                   [NumDomains-1:0] dom_cfg_wr;
  esk_genmsi_req_t                         genmsi_req;
  logic                                    genmsi_valid;
  logic                                    genmsi_ready;
  logic                   [NumDomains-1:0] genmsi_done;
  logic                                    msi_sent_valid;
  logic                   [      SrcW-1:0] msi_sent_src;
  logic                                    msi_offer_valid;
  logic                   [      SrcW-1:0] msi_offer_src;
  logic                   [  NumSources:0] msi_offer_src_onehot;
  logic                   [NumDomains-1:0] msi_offer_dom_onehot;
  esk_msg_t                                msg;
  logic                                    msg_valid;
  logic                                    msg_ready;
  logic                   [  NumSlots-1:0] msg_done;
  logic                                    msg_ready_rnd;
  logic                                    idle;

  esk_msi_notifier #(
      .Cfg         (Cfg),
      .tgt_rd_req_t(esk_tgt_rd_req_t),
      .tgt_rd_rsp_t(esk_tgt_rd_rsp_t),
      .genmsi_req_t(esk_genmsi_req_t),
      .msg_t       (esk_msg_t),
      .msi_err_t   (esk_msi_err_t),
      .route_err_t (esk_route_err_t)
  ) i_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .msi_pend_i            (msi_pend),
      .tgt_rd_req_o          (tgt_rd_req),
      .tgt_rd_valid_o        (tgt_rd_valid),
      .tgt_rd_ready_i        (tgt_rd_ready),
      .tgt_rd_rsp_i          (tgt_rd_rsp),
      .tgt_rd_rsp_valid_i    (tgt_rd_rsp_valid),
      .msi_addr_cfg_i        (acfg_drv),
      .dom_ie_i              (dom_ie_drv),
      .dom_dm_i              (dom_dm_drv),
      .src_cfg_wr_valid_i    (src_cfg_wr_valid),
      .src_cfg_wr_src_i      (src_cfg_wr_src),
      .dom_cfg_wr_i          (dom_cfg_wr),
      .genmsi_req_i          (genmsi_req),
      .genmsi_valid_i        (genmsi_valid),
      .genmsi_ready_o        (genmsi_ready),
      .genmsi_done_o         (genmsi_done),
      .msi_offer_valid_o     (msi_offer_valid),
      .msi_offer_src_o       (msi_offer_src),
      .msi_offer_src_onehot_o(msi_offer_src_onehot),
      .msi_offer_dom_onehot_o(msi_offer_dom_onehot),
      .msi_sent_valid_o      (msi_sent_valid),
      .msi_sent_src_o        (msi_sent_src),
      .msg_o                 (msg),
      .msg_valid_o           (msg_valid),
      .msg_int_ready_i       (msg_ready),
      .msg_ext_ready_i       (msg_ready),
      .msg_done_i            (msg_done_int),
      .ext_cpl_valid_i       (ext_cpl_valid),
      .ext_cpl_tag_i         (ext_cpl_tag),
      .ext_cpl_resp_i        (2'b00),
      .ext_to_valid_i        (1'b0),
      .ext_to_tag_i          ('0),
      .ext_blocked_i         ('0),
      .msi_err_valid_o       (),
      .msi_err_o             (),
      .route_err_valid_o     (),
      .route_err_o           (),
      .msi_repend_valid_o    (),
      .msi_repend_src_o      (),
      .msi_repend_dom_o      (),
      .clk_req_o             (),
      .idle_o                (idle)
  );

  // Port hookup of the completion paths: the router model below completes every message on
  // msg_done by slot; an internal tag's done goes to msg_done_i, an external entry's completion
  // to the AXI master's port (OKAY, one per cycle, lowest entry first).
  logic [        NumExt-1:0] hk_cpl_q;
  logic [        NumExt-1:0] hk_cpl_pick;
  logic [   NumInFlight-1:0] msg_done_int;
  logic                      ext_cpl_valid;
  logic [$bits(msg.tag)-1:0] ext_cpl_tag;

  // The router always takes an external message (architecture specification, "Notifier to
  // router"); internal messages see the random backpressure of the direct channel's credits.
  assign msg_ready = msg_ready_rnd || (msg_valid && !msg.internal);

  always_comb begin : p_hk_cpl
    msg_done_int  = msg_done[NumInFlight-1:0];
    hk_cpl_pick   = '0;
    ext_cpl_valid = 1'b0;
    ext_cpl_tag   = '0;
    for (int t = 0; t < NumExt; t++) begin
      if (hk_cpl_q[t] && !ext_cpl_valid) begin
        hk_cpl_pick[t] = 1'b1;
        ext_cpl_valid  = 1'b1;
        ext_cpl_tag    = $bits(msg.tag)'(t);
      end
    end
  end

  always @(posedge clk) begin : p_hk_reg
    if (!rst_n) begin
      hk_cpl_q <= '0;
    end else begin
      hk_cpl_q <= (hk_cpl_q & ~hk_cpl_pick) | msg_done[NumSlots-1:NumInFlight];
    end
  end

  int cyc;
  // Loop bounds held in variables, so that Verilator keeps the testbench's loops as loops (an
  // unrolled testbench takes many minutes to compile).
  int n_src;
  int n_dom;
  int n_if;
  int n_slot;
  int n_hart;
  bit trace;

  function automatic void fail(input string m);
    $display("FAIL: [cycle %0d] %s", cyc, m);
    $fatal(1, "FAIL: %s", m);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference: MSI address (register specification, section "MSI address") and the aperture
  // decode and route check (architecture specification, section "Address map"; register
  // specification, "Interpretations", route check)
  // ---------------------------------------------------------------------------------------------
  function automatic logic [63:0] ref_address(esk_pkg::msi_addr_cfg_t c, bit supervisor,
                                              logic [13:0] hi, logic [5:0] gi);
    logic [63:0] hh;
    logic [63:0] gg;
    logic [63:0] ppn;
    hh = 64'(hi) & ((64'd1 << c.lhxw) - 1);
    gg = (64'(hi) >> c.lhxw) & ((64'd1 << c.hhxw) - 1);
    if (supervisor) ppn = 64'(c.s_ppn) | (gg << (c.hhxs + 12)) | (hh << c.s_lhxs) | 64'(gi);
    else ppn = 64'(c.m_ppn) | (gg << (c.hhxs + 12)) | (hh << c.m_lhxs);
    ppn = ppn & ((64'd1 << esk_pkg::PpnW) - 1);
    return ppn << 12;
  endfunction

  function automatic ref_t ref_msg(int d, logic [13:0] hi, logic [5:0] gi, logic [10:0] eiid,
                                   esk_pkg::msi_addr_cfg_t c);
    ref_t               r;
    bit                 sup;
    bit                 in_m;
    bit                 in_s;
    bit                 hole;
    logic        [63:0] a;
    logic        [63:0] off;
    logic        [63:0] span_m;
    logic        [63:0] span_s;
    int unsigned        sel_w;
    int unsigned        k;
    int unsigned        j;
    int unsigned        grp;
    int unsigned        lo_end;
    int unsigned        hart;
    sup    = !Cfg.DomainIsMachine[d];
    a      = ref_address(c, sup, hi, sup ? gi : 6'd0);
    span_m = SpanM;
    span_s = SpanS;
    in_m   = (a >= Cfg.ImsicMBase) && (a < Cfg.ImsicMBase + span_m);
    in_s   = (a >= Cfg.ImsicSBase) && (a < Cfg.ImsicSBase + span_s);
    r      = '0;
    r.addr = a;
    r.data = 32'(eiid);
    // Fit (register specification, "Interpretations", items 9 and 10): a hart index with a set
    // bit at or above LHXW + HHXW, or in a supervisor-level domain a guest index not below
    // 2^sLHXS, is refused whatever the address (never masked onto another hart or guest).
    if ((64'(hi) >> (int'(c.lhxw) + int'(c.hhxw))) != 0 || (sup && (64'(gi) >> c.s_lhxs) != 0))
    begin
      r.good     = 1'b0;
      r.internal = 1'b0;
      return r;
    end
    if (!in_m && !in_s) begin
      r.good     = 1'b1;
      r.internal = 1'b0;
      return r;
    end
    off    = in_m ? a - Cfg.ImsicMBase : a - Cfg.ImsicSBase;
    sel_w  = in_m ? 0 : GuestSelW;
    k      = int'((off >> 12) & ((64'd1 << sel_w) - 1));
    j      = int'((off >> (12 + sel_w)) & ((64'd1 << Cfg.HartIdxBits) - 1));
    lo_end = 12 + sel_w + Cfg.HartIdxBits;
    hole   = (off[11:0] != 0);
    if (Cfg.GroupBits != 0) begin
      grp = int'((off >> (Cfg.GroupShift + 24)) & ((64'd1 << Cfg.GroupBits) - 1));
      if (((off >> lo_end) & ((64'd1 << (Cfg.GroupShift + 24 - lo_end)) - 1)) != 0) hole = 1'b1;
    end else begin
      grp = 0;
    end
    hart = (grp << Cfg.HartIdxBits) | j;
    if (hart >= NumHarts) hole = 1'b1;
    if (in_s && k > NumGuests) hole = 1'b1;
    r.internal = 1'b1;
    r.hart = hart;
    r.file = in_m ? SpecFileM : SpecFileS + k;
    r.id = 32'(eiid);
    // The file the address names must be the one the target names in the block's own layout:
    // the hart of the Hart Index, and the machine file, or the file of the Guest Index
    // (register specification, "Interpretations", route check).
    r.good = !hole && (in_m == !sup) && (hart < NumHarts) && Cfg.DomainHarts[d][hart % 32]
        && (eiid >= 1) && (int'(eiid) <= NumIds) && (hart == 32'(hi))
        && (r.file == (sup ? SpecFileS + 32'(gi) : SpecFileM));
    return r;
  endfunction

  function automatic ref_t ref_src(int d, logic [31:0] tgt, esk_pkg::msi_addr_cfg_t c);
    return ref_msg(d, tgt[31:18], tgt[17:12], tgt[10:0], c);
  endfunction

  function automatic esk_pkg::msi_addr_cfg_t make_acfg(int kind);
    esk_pkg::msi_addr_cfg_t c;
    c        = '0;
    c.m_ppn  = esk_pkg::PpnW'(Cfg.ImsicMBase >> 12);
    c.s_ppn  = esk_pkg::PpnW'(Cfg.ImsicSBase >> 12);
    c.lhxw   = 4'(Cfg.HartIdxBits);
    c.hhxw   = 3'(Cfg.GroupBits);
    c.hhxs   = 5'(Cfg.GroupShift);
    c.m_lhxs = 3'd0;
    c.s_lhxs = 3'(GuestSelW);
    case (kind)
      AcfgExt: begin
        c.m_ppn = esk_pkg::PpnW'(44'h0_0008_0000 + 44'($urandom_range(0, 255)) * 44'h1000);
        c.s_ppn = esk_pkg::PpnW'(44'h1_0000_0000 + 44'($urandom_range(0, 255)) * 44'h1000);
      end
      AcfgSwap: begin
        c.m_ppn = esk_pkg::PpnW'(Cfg.ImsicSBase >> 12);
        c.s_ppn = esk_pkg::PpnW'(Cfg.ImsicMBase >> 12);
      end
      AcfgMixed: c.s_ppn = esk_pkg::PpnW'(44'h0_000A_0000);
      AcfgRandom: begin
        if ($urandom_range(0, 1) != 0) c.lhxw = 4'($urandom_range(0, 4));
        if ($urandom_range(0, 1) != 0) c.hhxw = 3'($urandom_range(0, 3));
        if ($urandom_range(0, 2) == 0) c.hhxs = 5'($urandom_range(0, 3));
        if ($urandom_range(0, 2) == 0) c.m_lhxs = 3'($urandom_range(0, 3));
        if ($urandom_range(0, 2) == 0) c.s_lhxs = 3'($urandom_range(0, 4));
        if ($urandom_range(0, 3) == 0) c.m_ppn = c.m_ppn | esk_pkg::PpnW'($urandom_range(0, 3));
        if ($urandom_range(0, 3) == 0)
          c.s_ppn = c.s_ppn ^ esk_pkg::PpnW'(1 << $urandom_range(0, 14));
      end
      default:   ;
    endcase
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APLIC model state. "Visible in cycle c": the value driven between the edge that starts c and
  // the edge that ends it.
  // ---------------------------------------------------------------------------------------------
  bit                            pend        [NumSources+1];
  int                            owner       [NumSources+1];
  logic                   [31:0] target      [NumSources+1];
  bit                            ie          [  NumDomains];
  bit                            dm          [  NumDomains];
  esk_pkg::msi_addr_cfg_t        acfg;
  // The two latest cycles in which a change of the source (src_cfg_wr) or of the domain
  // (dom_cfg_wr, IE, DM) became visible.
  int                            src_chg     [NumSources+1] [2];
  int                            dom_chg     [  NumDomains] [2];
  // Pending episodes
  bit                            ep_sent     [NumSources+1];
  int                            pend_rise   [NumSources+1];
  int                            last_rd     [NumSources+1];
  // First cycle of the latest target read request of the source; handshake cycle of the read
  // before the latest
  int                            last_rd_pres[NumSources+1];
  int                            prev_rd     [NumSources+1];
  int                            rd_pres;
  bit                            rd_wait;
  int                            rd_count    [NumSources+1];
  int                            sent_count  [NumSources+1];
  int                            last_sent   [NumSources+1];
  // This model's commit of the source in this cycle (the APLIC clears its pending bit)
  bit                            commit_edge [NumSources+1];
  // Source whose sent notice is due in this cycle (committed in the previous one), or 0
  int                            notice_due;
  int                            notice_next;
  // Committed source messages whose message has not yet reached msg_o, in commit order
  typedef struct {
    int   src;
    int   dom;
    int   commit;
    ref_t r;
  } exp_t;
  exp_t            exp_q             [           $];
  // Waiting: eligible with a good target, from this cycle (or NoCycle)
  int              wait_since        [NumSources+1];
  int              ot_same           [NumSources+1];
  int              ot_other          [NumSources+1];
  int              repend_at         [NumSources+1];

  // Messages by tag
  bit              tag_busy          [    NumSlots];
  bit              tag_gm            [    NumSlots];
  int              tag_dom           [    NumSlots];
  int              tag_issue         [    NumSlots];
  int              tag_done_at       [    NumSlots];
  bit              msg_hold;
  esk_msg_t        msg_q;
  int              n_out;
  int              n_ext_out;
  int              max_out;

  // Target RAM responses
  rsp_t            rsp_q             [           $];
  int              last_due;
  // genmsi per domain
  bit              gm_busy           [  NumDomains];
  int              gm_accept         [  NumDomains];
  bit              gm_expect         [  NumDomains];
  bit              gm_issued         [  NumDomains];
  int              gm_tag            [  NumDomains];
  int              gm_issue          [  NumDomains];
  ref_t            gm_ref            [  NumDomains];
  bit              gm_drv_valid;
  esk_genmsi_req_t gm_drv;
  int              cnt_gm_done;
  bit              gm_ambig          [  NumDomains];
  int              cnt_gm_ambig;
  int              cnt_notice_queued;
  int              cnt_gm_drop;

  // Commands
  cmd_t            cmd_q             [           $];

  // Router and target-RAM behaviour
  int              tgt_ready_pct;
  int              tgt_stall_max;
  int              tgt_stall;
  int              tgt_lat_min;
  int              tgt_lat_max;
  int              msg_ready_pct;
  int              msg_stall_max;
  int              msg_stall;
  int              done_lat_min;
  int              done_lat_max;
  // Random traffic knobs (per mille per cycle)
  bit              rand_on;
  int              p_set;
  int              p_drop;
  int              p_src;
  int              p_dom;
  int              p_acfg;
  int              p_gm;
  int              bad_pct;
  bit              full_load;
  bit              check_fair;
  int              fair_same_bound   [  NumDomains];
  int              dom_size          [  NumDomains];
  int              max_wait;
  int              max_ot_same;
  int              max_ot_other;
  // Statistics
  int              cnt_msg;
  int              cnt_ext;
  int              cnt_int;
  int              cnt_rd;
  int              cnt_reread;
  int              cnt_bad_seen;
  int              cnt_cancel_chk;
  // The source watched by phase_stale_cfg: every cycle of a target read request of it and every
  // cycle of msi_sent for it
  int              watch_src;
  int              watch_rd          [           $];
  int              watch_msg         [           $];
  int              cnt_stale;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic bit elig_cur(int s);
    return pend[s] && ie[owner[s]] && dm[owner[s]];
  endfunction

  function automatic int last_chg(int s, int d, int upto);
    int m;
    m = NoCycle;
    for (int i = 0; i < 2; i++) begin
      if (src_chg[s][i] <= upto && src_chg[s][i] > m) m = src_chg[s][i];
      if (dom_chg[d][i] <= upto && dom_chg[d][i] > m) m = dom_chg[d][i];
    end
    return m;
  endfunction

  function automatic void note_src(int s);
    if (src_chg[s][0] != cyc) begin
      src_chg[s][1] = src_chg[s][0];
      src_chg[s][0] = cyc;
    end
  endfunction
  function automatic void note_dom(int d);
    if (dom_chg[d][0] != cyc) begin
      dom_chg[d][1] = dom_chg[d][0];
      dom_chg[d][0] = cyc;
    end
  endfunction

  function automatic int rand_hart_of(int d);
    int h;
    for (int n = 0; n < 200; n++) begin
      h = $urandom_range(0, NumHarts - 1);
      if (Cfg.DomainHarts[d][h]) return h;
    end
    for (h = 0; h < n_hart; h++) if (Cfg.DomainHarts[d][h]) return h;
    return 0;
  endfunction

  // A target that routes to a file the domain may reach under the own-files address
  // configuration (the hart index equals the hart number there).
  function automatic logic [31:0] good_target(int d);
    logic [31:0] t;
    t        = '0;
    t[31:18] = 14'(rand_hart_of(d));
    t[17:12] = Cfg.DomainIsMachine[d] ? 6'd0 : 6'($urandom_range(0, NumGuests));
    case ($urandom_range(
        0, 7
    ))
      0:       t[10:0] = 11'(NumIds);  // the range limits
      1:       t[10:0] = 11'd1;
      default: t[10:0] = 11'($urandom_range(1, NumIds));
    endcase
    return t;
  endfunction

  // A target that fails the route check under the own-files address configuration.
  // kind 0: identity 0; 1: identity above NumIds; 2: hart outside the domain's set (when the
  // domain has fewer harts than the block); 3: a hole (guest index above NumGuests or hart
  // NumHarts and above, where the layout has one).
  function automatic logic [31:0] bad_target(int d, int kind);
    logic [31:0] t;
    t = good_target(d);
    case (kind)
      0: t[10:0] = 11'd0;
      1:
      t[10:0] = ($urandom_range(0, 1) != 0) ? 11'(NumIds + 1) :
          11'($urandom_range(NumIds + 1, 2047));
      2: begin
        for (int h = 0; h < n_hart; h++) begin
          if (!Cfg.DomainHarts[d][h]) t[31:18] = 14'(h);
        end
      end
      default: begin
        if (!Cfg.DomainIsMachine[d] && (1 << GuestSelW) > NumGuests + 1) begin
          t[17:12] = 6'($urandom_range(NumGuests + 1, (1 << GuestSelW) - 1));
        end else if ((1 << (Cfg.HartIdxBits + Cfg.GroupBits)) > NumHarts) begin
          t[31:18] = 14'(NumHarts);
        end else begin
          t[10:0] = 11'd0;
        end
      end
    endcase
    return t;
  endfunction

  function automatic logic [31:0] rand_target(int d);
    if ($urandom_range(0, 99) < bad_pct) return bad_target(d, $urandom_range(0, 3));
    return good_target(d);
  endfunction

  function automatic void push(int kind, int s, int d, logic [31:0] v, logic [31:0] v2);
    cmd_t c;
    c.kind = kind;
    c.src  = s;
    c.dom  = d;
    c.val  = v;
    c.val2 = v2;
    c.acfg = '0;
    cmd_q.push_back(c);
  endfunction
  function automatic void push_acfg(esk_pkg::msi_addr_cfg_t a);
    cmd_t c;
    c.kind = CmdAcfg;
    c.src  = 0;
    c.dom  = 0;
    c.val  = '0;
    c.val2 = '0;
    c.acfg = a;
    cmd_q.push_back(c);
  endfunction

  function automatic bit gm_any_busy();
    for (int d = 0; d < n_dom; d++) if (gm_busy[d]) return 1'b1;
    return gm_drv_valid;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model reset (the APLIC and the router reset with the notifier)
  // ---------------------------------------------------------------------------------------------
  function automatic void model_reset();
    for (int s = 0; s <= n_src; s++) begin
      pend[s]         = 1'b0;
      owner[s]        = 0;
      target[s]       = '0;
      src_chg[s][0]   = NoCycle;
      src_chg[s][1]   = NoCycle;
      ep_sent[s]      = 1'b0;
      pend_rise[s]    = NoCycle;
      last_rd[s]      = NoCycle;
      last_rd_pres[s] = NoCycle;
      prev_rd[s]      = NoCycle;
      rd_count[s]     = 0;
      sent_count[s]   = 0;
      last_sent[s]    = NoCycle;
      commit_edge[s]  = 1'b0;
      wait_since[s]   = NoCycle;
      ot_same[s]      = 0;
      ot_other[s]     = 0;
      repend_at[s]    = NoCycle;
    end
    for (int d = 0; d < n_dom; d++) begin
      ie[d]         = 1'b0;
      dm[d]         = 1'b0;
      dom_chg[d][0] = NoCycle;
      dom_chg[d][1] = NoCycle;
      gm_busy[d]    = 1'b0;
      gm_ambig[d]   = 1'b0;
      gm_issued[d]  = 1'b0;
    end
    acfg = '0;
    for (int t = 0; t < n_slot; t++) begin
      tag_busy[t]    = 1'b0;
      tag_done_at[t] = NoCycle;
    end
    msg_hold    = 1'b0;
    rd_wait     = 1'b0;
    notice_due  = 0;
    notice_next = 0;
    exp_q.delete();
    rd_pres   = NoCycle;
    n_out     = 0;
    n_ext_out = 0;
    rsp_q.delete();
    last_due     = NoCycle;
    gm_drv_valid = 1'b0;
    cmd_q.delete();
    tgt_stall = 0;
    msg_stall = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle (cyc), on the outputs of the design and the model state of that cycle
  // ---------------------------------------------------------------------------------------------
  // The APLIC's side of the commit point (MSI notifier unit page, "Commit point and cancel
  // rules"; APLIC unit page, pending rules): the offered source commits in this cycle when it is
  // eligible in the offered domain (its msi_pend bit: pending, owned by that domain, the
  // domain's IE and DM set) and no src_cfg_wr of the source and no dom_cfg_wr of the domain
  // arrives in the cycle. The APLIC then clears the pending bit at the end of the cycle. The
  // offer's one-hot selects must name its source and one domain.
  function automatic void chk_offer();
    int s;
    int d;
    int nd;
    notice_next = 0;
    if (!msi_offer_valid) return;
    s  = int'(msi_offer_src);
    d  = 0;
    nd = 0;
    if (s == 0 || s > NumSources) fail($sformatf("offer of source %0d, which is no source", s));
    if (msi_offer_src_onehot != (PendW'(1) << s)) begin
      fail($sformatf("offer of source %0d with one-hot source select %h", s, msi_offer_src_onehot));
    end
    for (int i = 0; i < n_dom; i++) begin
      if (msi_offer_dom_onehot[i]) begin
        d = i;
        nd++;
      end
    end
    if (nd != 1) fail($sformatf("offer with domain select %b, not one-hot", msi_offer_dom_onehot));
    if (pend[s] && owner[s] == d && ie[d] && dm[d] && src_chg[s][0] != cyc
        && dom_chg[d][0] != cyc) begin
      chk_commit(s, d);
      commit_edge[s] = 1'b1;
      notice_next    = s;
    end
  endfunction

  // Checks of a commit of source s in domain d in this cycle (the commit cycle).
  function automatic void chk_commit(int s, int d);
    int   q;
    int   lc;
    exp_t e;
    if (ep_sent[s]) begin
      fail($sformatf(
           "source %0d: second message in one pending episode (pending since %0d)", s, pend_rise[s]
           ));
    end
    // The scan precedes the first cycle of the target read request by two cycles or more, so a
    // change visible from that cycle minus one on came after the scan.
    q = last_rd_pres[s];
    if (q == NoCycle) fail($sformatf("source %0d committed without a target read", s));
    lc = last_chg(s, d, cyc);
    cnt_cancel_chk++;
    if (lc >= q - 1) begin
      fail($sformatf(
           "source %0d committed although its configuration changed in cycle %0d %s %0d (%s)",
           s,
           lc,
           "after the scan (target read in cycle",
           q,
           "not cancelled)"
           ));
    end
    e.r = ref_src(d, target[s], acfg);
    if (!e.r.good) begin
      fail(
          $sformatf(
          "source %0d of domain %0d offered and committed with a bad target 0x%08h", s, d, target[s]
          ));
    end
    e.src    = s;
    e.dom    = d;
    e.commit = cyc;
    exp_q.push_back(e);
    ep_sent[s] = 1'b1;
    // Fairness: count this message against every source still waiting
    if (check_fair) begin
      if (wait_since[s] != NoCycle) begin
        if (cyc - wait_since[s] > max_wait) max_wait = cyc - wait_since[s];
        if (ot_same[s] > max_ot_same) max_ot_same = ot_same[s];
        if (ot_other[s] > max_ot_other) max_ot_other = ot_other[s];
        if (ot_other[s] > (fair_same_bound[d] + 1) * (NumReq - 1) + NumInFlight + 2) begin
          fail($sformatf(
               "fairness: source %0d of domain %0d was overtaken by %0d %s",
               s,
               d,
               ot_other[s],
               "messages of other domains"
               ));
        end
        if (ot_same[s] > fair_same_bound[d]) begin
          fail($sformatf(
               "fairness: source %0d of domain %0d was overtaken by %0d %s %0d",
               s,
               d,
               ot_same[s],
               "messages of its domain, bound",
               fair_same_bound[d]
               ));
        end
      end
      for (int i = 1; i <= n_src; i++) begin
        if (i != s && wait_since[i] != NoCycle) begin
          if (owner[i] == d) ot_same[i]++;
          else ot_other[i]++;
        end
      end
    end
    wait_since[s] = NoCycle;
  endfunction

  // The sent notice of this cycle names the source this model committed in the previous cycle.
  function automatic void chk_notice();
    int s;
    s = msi_sent_valid ? int'(msi_sent_src) : 0;
    if (s != notice_due) begin
      fail($sformatf(
           "sent notice %0b source %0d, expected %0s (the commit of the previous cycle)",
           msi_sent_valid,
           msi_sent_src,
           (notice_due == 0) ? "none" : $sformatf(
               "source %0d", notice_due
           )
           ));
    end
    if (s != 0) begin
      sent_count[s]++;
      last_sent[s] = cyc;
      // The notice of a message that waits behind an older one in the output queue
      if (msg_hold) cnt_notice_queued++;
    end
  endfunction

  // A new message at msg_o: the oldest committed source message whose message has not left yet,
  // unless a genmsi committed before it (messages leave in commit order; a genmsi has no offer
  // and no notice, so only its content tells it apart).
  function automatic bit match_ref(ref_t r);
    if (msg.internal != r.internal) return 1'b0;
    if (r.internal) begin
      return 32'(msg.hart) == r.hart && 32'(msg.file) == r.file && 32'(msg.id) == r.id;
    end
    return msg.addr == r.addr && msg.data == r.data;
  endfunction

  // A genmsi waiting for its message, with the same content as the committed source message at
  // the head of exp_q and taken before that commit, may have committed first: the ports cannot
  // tell which of the two identical messages is the genmsi's. The content check holds either
  // way; for that genmsi the tag-level checks of its genmsi_done are not made (counted).
  function automatic void gm_mark_ambiguous(int commit);
    for (int d = 0; d < n_dom; d++) begin
      if (gm_busy[d] && !gm_issued[d] && gm_expect[d] && gm_accept[d] < commit && match_ref(
              gm_ref[d]
          )) begin
        gm_ambig[d] = 1'b1;
        cnt_gm_ambig++;
      end
    end
  endfunction

  function automatic void chk_source_msg(int tag);
    exp_t e;
    e = exp_q.pop_front();
    chk_payload(e.r, $sformatf(
                "source %0d (domain %0d, committed in cycle %0d)", e.src, e.dom, e.commit));
    tag_dom[tag] = e.dom;
    tag_gm[tag]  = 1'b0;
  endfunction

  function automatic void chk_payload(ref_t r, string what);
    if (msg.internal != r.internal) begin
      fail(
          $sformatf(
          "%s: internal %0b, expected %0b (address 0x%016h)", what, msg.internal, r.internal, r.addr
          ));
    end
    if (r.internal) begin
      if (32'(msg.hart) != r.hart || 32'(msg.file) != r.file || 32'(msg.id) != r.id) begin
        fail($sformatf(
             "%s: hart %0d file %0d id %0d, expected hart %0d file %0d id %0d",
             what,
             msg.hart,
             msg.file,
             msg.id,
             r.hart,
             r.file,
             r.id
             ));
      end
      cnt_int++;
    end else begin
      if (msg.addr != r.addr || msg.data != r.data) begin
        fail($sformatf(
             "%s: external address 0x%016h data 0x%08h, expected 0x%016h 0x%08h",
             what,
             msg.addr,
             msg.data,
             r.addr,
             r.data
             ));
      end
      cnt_ext++;
    end
  endfunction

  function automatic void chk_gm_msg(int tag);
    int hit;
    hit = -1;
    for (int d = 0; d < n_dom; d++) begin
      if (hit < 0 && gm_busy[d] && !gm_issued[d]) begin
        if (msg.internal == gm_ref[d].internal
            && (gm_ref[d].internal ? (32'(msg.hart) == gm_ref[d].hart
                && 32'(msg.file) == gm_ref[d].file && 32'(msg.id) == gm_ref[d].id)
                : (msg.addr == gm_ref[d].addr && msg.data == gm_ref[d].data))) begin
          hit = d;
        end
      end
    end
    if (hit < 0) begin
      fail($sformatf(
           "a message of no commit matches no genmsi: internal %0b hart %0d %s",
           msg.internal,
           msg.hart,
           $sformatf(
               "file %0d id %0d addr 0x%016h data %0d", msg.file, msg.id, msg.addr, msg.data
           )
           ));
    end
    if (!gm_expect[hit]) fail($sformatf("genmsi of domain %0d sent despite a bad route", hit));
    gm_issued[hit] = 1'b1;
    gm_tag[hit]    = tag;
    gm_issue[hit]  = cyc;
    tag_dom[tag]   = hit;
    tag_gm[tag]    = 1'b1;
    if (gm_ref[hit].internal) cnt_int++;
    else cnt_ext++;
  endfunction

  function automatic void check_cycle();
    bit newmsg;
    int tag;
    int busy_cnt;
    // Completions driven in this cycle
    for (int t = 0; t < n_slot; t++) begin
      if (msg_done[t]) begin
        tag_busy[t]    = 1'b0;
        tag_done_at[t] = NoCycle;
        if (t < n_if) n_out--;
        else n_ext_out--;
      end
    end
    // genmsi completion
    for (int d = 0; d < n_dom; d++) begin
      if (genmsi_done[d]) begin
        int ref_cyc;
        if (!gm_busy[d]) fail($sformatf("genmsi_done of domain %0d without a genmsi", d));
        if (gm_expect[d] && !gm_issued[d]) begin
          fail($sformatf("genmsi_done of domain %0d before its message was issued", d));
        end
        // The genmsi's own tag, unless another domain's genmsi has taken it since it committed.
        if (!gm_ambig[d] && gm_issued[d] && tag_busy[gm_tag[d]] && tag_gm[gm_tag[d]]
            && tag_dom[gm_tag[d]] == d) begin
          fail($sformatf("genmsi_done of domain %0d before its message committed", d));
        end
        ref_cyc = gm_issued[d] ? gm_issue[d] : gm_accept[d];
        for (int t = 0; t < n_slot; t++) begin
          if (!gm_ambig[d] && tag_busy[t] && !tag_gm[t] && tag_dom[t] == d
              && tag_issue[t] < ref_cyc) begin
            fail($sformatf(
                 "genmsi_done of domain %0d before message tag %0d %s %0d committed",
                 d,
                 t,
                 "issued in cycle",
                 tag_issue[t]
                 ));
          end
        end
        if (!gm_expect[d]) cnt_gm_drop++;
        gm_busy[d] = 1'b0;
        cnt_gm_done++;
      end else if (gm_busy[d] && cyc - gm_accept[d] > GmLimit) begin
        fail($sformatf("genmsi of domain %0d not done %0d cycles after it was taken", d, GmLimit));
      end
    end
    // Message protocol: the payload of a held message is stable (also a concurrent assertion)
    if (msg_hold) begin
      if (!msg_valid) fail("msg_valid_o fell before msg_ready_i");
      if (msg != msg_q) fail("msg_o changed while msg_valid_o waited for msg_ready_i");
    end
    newmsg = msg_valid && !msg_hold;
    chk_notice();
    if (newmsg) begin
      tag = int'(msg.tag);
      if (msg.internal) begin
        if (tag >= NumInFlight) fail($sformatf("internal tag %0d out of range", tag));
        if (tag_busy[tag]) fail($sformatf("internal tag %0d reused before its msg_done", tag));
        busy_cnt = 0;
        for (int t = 0; t < n_if; t++) busy_cnt += int'(tag_busy[t]);
        if (busy_cnt + 1 > NumInFlight) begin
          fail("more than MsiInFlight internal messages issued and not done");
        end
        n_out++;
        if (n_out > max_out) max_out = n_out;
        if (n_out > NumInFlight) fail($sformatf("%0d internal messages in flight", n_out));
      end else begin
        if (tag >= NumExt) fail($sformatf("external entry %0d out of range", tag));
        if (tag_busy[NumInFlight+tag]) begin
          fail($sformatf("external entry %0d reused before its completion", tag));
        end
        n_ext_out++;
        if (n_ext_out > NumExt) fail($sformatf("%0d external messages in flight", n_ext_out));
        tag = NumInFlight + tag;
      end
      tag_busy[tag]    = 1'b1;
      tag_issue[tag]   = cyc;
      tag_done_at[tag] = NoCycle;
      cnt_msg++;
      if (exp_q.size() != 0 && match_ref(exp_q[0].r)) begin
        gm_mark_ambiguous(exp_q[0].commit);
        chk_source_msg(tag);
      end else begin
        chk_gm_msg(tag);
      end
    end
    // A committed message enters the output queue at the end of its commit cycle, and msg_valid_o
    // is high from the next cycle while the queue holds a message: with msg_valid_o low, every
    // message committed before this cycle has been shown.
    if (!msg_valid && exp_q.size() != 0 && exp_q[0].commit < cyc) begin
      fail($sformatf(
           "source %0d committed in cycle %0d: its message never reached msg_o",
           exp_q[0].src,
           exp_q[0].commit
           ));
    end
    // Handshake: schedule the completion
    if (msg_valid && msg_ready) begin
      tag              = msg.internal ? int'(msg.tag) : NumInFlight + int'(msg.tag);
      tag_done_at[tag] = cyc + $urandom_range(done_lat_min, done_lat_max);
      msg_hold         = 1'b0;
    end else begin
      msg_hold = msg_valid;
    end
    msg_q = msg;
    // Target reads
    if (tgt_rd_valid && int'(tgt_rd_req.src) == watch_src) watch_rd.push_back(cyc);
    if (msi_sent_valid && int'(msi_sent_src) == watch_src) watch_msg.push_back(cyc);
    if (tgt_rd_valid && !rd_wait) rd_pres = cyc;
    rd_wait = tgt_rd_valid && !tgt_rd_ready;
    if (tgt_rd_valid && tgt_rd_ready) begin
      int   s;
      rsp_t e;
      int   due;
      int   lower;
      s = int'(tgt_rd_req.src);
      if (s == 0 || s > NumSources) fail($sformatf("target read of source %0d", s));
      cnt_rd++;
      // A held source (bad target, pending throughout, no configuration written) is masked
      // from the scan: it is not read again. The scan that led to the previous read came after
      // the read before it (a source in the pipeline is not scanned) and after the pending
      // rise; a change since then may have made the previous read stale instead of held.
      lower = (prev_rd[s] > pend_rise[s]) ? prev_rd[s] : pend_rise[s];
      if (last_rd[s] != NoCycle && pend_rise[s] < last_rd[s] && last_chg(
              s, owner[s], cyc
          ) < lower && last_sent[s] < last_rd[s] && !ref_src(
              owner[s], target[s], acfg
          ).good) begin
        fail($sformatf(
             "held source %0d (bad target 0x%08h) read again, %s %0d",
             s,
             target[s],
             "previous read in cycle",
             last_rd[s]
             ));
      end
      if (last_rd[s] != NoCycle && pend_rise[s] >= last_rd[s] && !ref_src(
              owner[s], target[s], acfg
          ).good) begin
        cnt_reread++;
      end
      if (!ref_src(owner[s], target[s], acfg).good) cnt_bad_seen++;
      prev_rd[s]      = last_rd[s];
      last_rd[s]      = cyc;
      last_rd_pres[s] = rd_pres;
      rd_count[s]++;
      due = cyc + $urandom_range(tgt_lat_min, tgt_lat_max);
      if (due <= last_due) due = last_due + 1;
      last_due    = due;
      e.src       = s;
      e.target    = target[s];
      e.due       = due;
      e.req_cycle = cyc;
      rsp_q.push_back(e);
    end
    // idle_o: never high with a message or a target read older than one cycle outstanding
    if (idle) begin
      for (int t = 0; t < n_slot; t++) begin
        if (tag_busy[t] && tag_issue[t] <= cyc - 2) begin
          fail($sformatf("idle_o high with message tag %0d in flight", t));
        end
      end
      if (rsp_q.size() != 0 && rsp_q[0].req_cycle <= cyc - 2) begin
        fail("idle_o high with a target read outstanding");
      end
    end
  endfunction

  // Waiting sources: liveness everywhere, wait measurement under full load.
  function automatic void check_waits();
    for (int s = 1; s <= n_src; s++) begin
      if (elig_cur(s) && !ep_sent[s] && ref_src(owner[s], target[s], acfg).good) begin
        if (wait_since[s] == NoCycle) begin
          wait_since[s] = cyc;
          ot_same[s]    = 0;
          ot_other[s]   = 0;
        end else if (cyc - wait_since[s] > StuckLimit) begin
          fail($sformatf(
               "source %0d (domain %0d) eligible with a good target for %0d cycles %s",
               s,
               owner[s],
               StuckLimit,
               "and not sent"
               ));
        end
      end else begin
        wait_since[s] = NoCycle;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State changes of the next cycle
  // ---------------------------------------------------------------------------------------------
  function automatic void set_pend(int s);
    if (!pend[s]) begin
      pend[s]      = 1'b1;
      ep_sent[s]   = 1'b0;
      pend_rise[s] = cyc;
    end
  endfunction

  function automatic void deleg(int s, int d);
    owner[s]  = d;
    pend[s]   = 1'b0;
    target[s] = '0;
    note_src(s);
  endfunction

  function automatic void apply_cmd(cmd_t c);
    case (c.kind)
      CmdSetPend: set_pend(c.src);
      CmdDrop:    pend[c.src] = 1'b0;
      CmdTarget: begin
        target[c.src] = c.val;
        note_src(c.src);
      end
      CmdSrcCfg:  note_src(c.src);
      CmdDeleg:   deleg(c.src, c.dom);
      CmdDomCfg: begin
        ie[c.dom] = c.val[0];
        dm[c.dom] = c.val2[0];
        note_dom(c.dom);
      end
      CmdAcfg: begin
        acfg = c.acfg;
        for (int d = 0; d < n_dom; d++) note_dom(d);
      end
      CmdGenmsi: begin
        gm_drv_valid      = 1'b1;
        gm_drv.dom        = DomW'(c.dom);
        gm_drv.hart_index = c.val[13:0];
        gm_drv.eiid       = c.val2[10:0];
      end
      default:    fail("unknown command");
    endcase
  endfunction

  // Returns the source whose src_cfg_wr is driven in the new cycle, or 0.
  function automatic int apply_cmds();
    cmd_t keep      [$];
    int   pulse_src;
    pulse_src = 0;
    keep.delete();
    while (cmd_q.size() != 0) begin
      cmd_t c;
      bit   srcp;
      c    = cmd_q.pop_front();
      srcp = (c.kind == CmdTarget || c.kind == CmdSrcCfg || c.kind == CmdDeleg);
      if ((srcp && pulse_src != 0) || (c.kind == CmdGenmsi && gm_drv_valid)) begin
        keep.push_back(c);
      end else begin
        apply_cmd(c);
        if (srcp) pulse_src = c.src;
      end
    end
    cmd_q = keep;
    return pulse_src;
  endfunction

  function automatic int rand_traffic(int pulse_in);
    int pulse_src;
    int s;
    int d;
    pulse_src = pulse_in;
    if (!rand_on) return pulse_src;
    if ($urandom_range(0, 999) < p_set) begin
      for (int n = 0; n < 4; n++) begin
        s = $urandom_range(1, NumSources);
        if (!pend[s] && !commit_edge[s]) begin
          set_pend(s);
          break;
        end
      end
    end
    if ($urandom_range(0, 999) < p_drop) begin
      s       = $urandom_range(1, NumSources);
      pend[s] = 1'b0;
    end
    if (pulse_src == 0 && $urandom_range(0, 999) < p_src) begin
      s = $urandom_range(1, NumSources);
      case ($urandom_range(
          0, 9
      ))
        0: begin
          deleg(s, $urandom_range(0, NumDomains - 1));
        end
        1, 2: note_src(s);
        default: begin
          target[s] = rand_target(owner[s]);
          note_src(s);
        end
      endcase
      pulse_src = s;
    end
    if ($urandom_range(0, 999) < p_dom) begin
      d = $urandom_range(0, NumDomains - 1);
      case ($urandom_range(
          0, 3
      ))
        0: ie[d] = !ie[d];
        1: if (!gm_busy[d] && !(gm_drv_valid && int'(gm_drv.dom) == d)) dm[d] = !dm[d];
        default: begin
          ie[d] = 1'b1;
          if (!gm_busy[d]) dm[d] = 1'b1;
        end
      endcase
      note_dom(d);
    end
    if ($urandom_range(0, 999) < p_acfg && !gm_any_busy()) begin
      case ($urandom_range(
          0, 5
      ))
        0:       acfg = make_acfg(AcfgExt);
        1:       acfg = make_acfg(AcfgMixed);
        2:       acfg = make_acfg(AcfgRandom);
        3:       acfg = make_acfg(AcfgSwap);
        default: acfg = make_acfg(AcfgOwn);
      endcase
      for (d = 0; d < n_dom; d++) note_dom(d);
    end
    if ($urandom_range(0, 999) < p_gm && !gm_drv_valid) begin
      d = $urandom_range(0, NumDomains - 1);
      if (!gm_busy[d] && dm[d]) begin
        gm_drv_valid = 1'b1;
        gm_drv.dom = DomW'(d);
        gm_drv.hart_index = ($urandom_range(0, 3) == 0) ? 14'($urandom_range(0, 16383)) :
            14'(rand_hart_of(d));
        gm_drv.eiid = ($urandom_range(0, 5) == 0) ? 11'($urandom_range(0, 2047)) :
            11'($urandom_range(1, NumIds));
      end
    end
    return pulse_src;
  endfunction

  function automatic bit rnd_ready(int pct, int stall_max, inout int stall);
    bit r;
    r     = (stall >= stall_max) || ($urandom_range(0, 99) < pct);
    stall = r ? 0 : stall + 1;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clock, engine, watchdog
  // ---------------------------------------------------------------------------------------------
  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin : p_watchdog
    wait (cyc >= WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  // Next values of the driven inputs, built with blocking assignments and driven whole.
  logic [  NumSources:0] pw;
  logic [  NumSlots-1:0] dn;
  logic [NumDomains-1:0] iev;
  logic [NumDomains-1:0] dmv;
  logic [NumDomains-1:0] dwv;

  initial
    forever begin : p_engine
      int pulse_src;
      @(posedge clk);
      if (!rst_n) begin
        // Reset: the notifier's handshake outputs are low; the APLIC and router reset too.
        if (msg_valid || tgt_rd_valid || msi_sent_valid || msi_offer_valid
            || genmsi_done != '0) begin
          fail("a valid output of the notifier is high in reset");
        end
        model_reset();
        cyc = cyc + 1;
        for (int d = 0; d < n_dom; d++) msi_pend[d] <= '0;
        tgt_rd_ready     <= 1'b0;
        tgt_rd_rsp_valid <= 1'b0;
        tgt_rd_rsp       <= '0;
        acfg_drv         <= '0;
        dom_ie_drv       <= '0;
        dom_dm_drv       <= '0;
        src_cfg_wr_valid <= 1'b0;
        src_cfg_wr_src   <= '0;
        dom_cfg_wr       <= '0;
        genmsi_valid     <= 1'b0;
        genmsi_req       <= '0;
        msg_ready_rnd    <= 1'b0;
        msg_done         <= '0;
        continue;
      end
      // +trace: one line per cycle with the handshakes of both sides.
      if (trace) begin
        $display("[%0d] pend %h %h rd %0b/%0b %0d rsp %0b %0d %h", cyc, msi_pend[0],
                 msi_pend[n_dom-1], tgt_rd_valid, tgt_rd_ready, tgt_rd_req.src, tgt_rd_rsp_valid,
                 tgt_rd_rsp.src, tgt_rd_rsp.target);
        $display("[%0d] msg %0b/%0b sent %0b %0d int %0b h %0d f %0d id %0d tag %0d a %h", cyc,
                 msg_valid, msg_ready, msi_sent_valid, msi_sent_src, msg.internal, msg.hart,
                 msg.file, msg.id, msg.tag, msg.addr);
        $display("[%0d] done %b idle %0b srcwr %0b %0d domwr %b ie %b dm %b gm %0b/%0b %b", cyc,
                 msg_done, idle, src_cfg_wr_valid, src_cfg_wr_src, dom_cfg_wr, dom_ie_drv,
                 dom_dm_drv, genmsi_valid, genmsi_ready, genmsi_done);
      end
      for (int s = 0; s <= n_src; s++) commit_edge[s] = 1'b0;
      check_cycle();
      chk_offer();
      notice_due = notice_next;
      // genmsi handshake
      if (genmsi_valid && genmsi_ready) begin
        int d;
        d = int'(genmsi_req.dom);
        if (gm_busy[d]) fail("genmsi taken while its domain's genmsi is busy");
        gm_busy[d]   = 1'b1;
        gm_accept[d] = cyc;
        gm_issued[d] = 1'b0;
        gm_ambig[d]  = 1'b0;
        gm_ref[d]    = ref_msg(d, genmsi_req.hart_index, 6'd0, genmsi_req.eiid, acfg);
        gm_expect[d] = gm_ref[d].good;
        gm_drv_valid = 1'b0;
      end
      check_waits();
      // Next cycle
      cyc = cyc + 1;
      for (int s = 1; s <= n_src; s++) begin
        if (commit_edge[s]) begin
          pend[s] = 1'b0;
          if (full_load) repend_at[s] = cyc + 1;
        end
        if (repend_at[s] == cyc) begin
          repend_at[s] = NoCycle;
          set_pend(s);
        end
      end
      pulse_src = apply_cmds();
      pulse_src = rand_traffic(pulse_src);
      // Drive
      for (int d = 0; d < n_dom; d++) begin
        pw = '0;
        for (int s = 1; s <= n_src; s++) begin
          if (pend[s] && owner[s] == d && ie[d] && dm[d]) pw = pw | (PendW'(1) << s);
        end
        msi_pend[d] <= pw;
      end
      if (rsp_q.size() != 0 && rsp_q[0].due == cyc) begin
        rsp_t e;
        e = rsp_q.pop_front();
        tgt_rd_rsp_valid  <= 1'b1;
        tgt_rd_rsp.src    <= SrcW'(e.src);
        tgt_rd_rsp.target <= e.target;
      end else begin
        tgt_rd_rsp_valid <= 1'b0;
        tgt_rd_rsp       <= '0;
      end
      tgt_rd_ready  <= rnd_ready(tgt_ready_pct, tgt_stall_max, tgt_stall);
      msg_ready_rnd <= rnd_ready(msg_ready_pct, msg_stall_max, msg_stall);
      dn = '0;
      for (int t = 0; t < n_slot; t++) begin
        if (tag_busy[t] && tag_done_at[t] == cyc) dn[t] = 1'b1;
      end
      msg_done <= dn;
      acfg_drv <= acfg;
      // Whole-vector assignments: Verilator keeps only the last bit of NBAs to bit-selects in
      // a loop of an initial block.
      for (int d = 0; d < n_dom; d++) begin
        iev[d] = ie[d];
        dmv[d] = dm[d];
        dwv[d] = (dom_chg[d][0] == cyc);
      end
      dom_ie_drv       <= iev;
      dom_dm_drv       <= dmv;
      dom_cfg_wr       <= dwv;
      src_cfg_wr_valid <= (pulse_src != 0);
      src_cfg_wr_src   <= SrcW'(pulse_src);
      genmsi_valid     <= gm_drv_valid;
      genmsi_req       <= gm_drv;
    end

  // ---------------------------------------------------------------------------------------------
  // Protocol assertions
  // ---------------------------------------------------------------------------------------------
  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid && !msg_ready |=> msg_valid && $stable(
      msg
  ))
  else $error("FAIL: msg_valid_o/msg_o not stable until msg_ready_i");
  a_tgt_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tgt_rd_valid && !tgt_rd_ready |=> tgt_rd_valid && $stable(
      tgt_rd_req
  ))
  else $error("FAIL: tgt_rd_valid_o/tgt_rd_req_o not stable until tgt_rd_ready_i");
  a_sent_with_msg :
  assert property (@(posedge clk) disable iff (!rst_n) msi_sent_valid |-> msg_valid)
  else $error("FAIL: msi_sent_valid_o without msg_valid_o");

  // ---------------------------------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------------------------------
  // Wait until the negative edge of cycle c - 1: a command pushed then is visible in cycle c.
  task automatic before_cycle(int c);
    if (cyc >= c) fail($sformatf("sequence timing: cycle %0d already reached", c));
    while (cyc < c - 1) @(negedge clk);
    if (cyc != c - 1) fail("sequence timing lost");
  endtask

  task automatic idle_router();
    tgt_ready_pct = 100;
    tgt_stall_max = 0;
    tgt_lat_min   = 1;
    tgt_lat_max   = 1;
    msg_ready_pct = 100;
    msg_stall_max = 0;
    done_lat_min  = 2;
    done_lat_max  = 2;
  endtask

  task automatic busy_router();
    tgt_ready_pct = 70;
    tgt_stall_max = 3;
    tgt_lat_min   = 1;
    tgt_lat_max   = 4;
    msg_ready_pct = 60;
    msg_stall_max = 4;
    done_lat_min  = 1;
    done_lat_max  = 12;
  endtask

  task automatic traffic_off();
    rand_on   = 1'b0;
    full_load = 1'b0;
  endtask

  function automatic int n_pending_good();
    int n;
    n = 0;
    for (int s = 1; s <= n_src; s++) begin
      if (elig_cur(s) && ref_src(owner[s], target[s], acfg).good) n++;
    end
    return n;
  endfunction

  function automatic bit quiet();
    if (cmd_q.size() != 0 || gm_drv_valid || rsp_q.size() != 0 || msg_valid) return 1'b0;
    for (int t = 0; t < n_slot; t++) if (tag_busy[t]) return 1'b0;
    for (int d = 0; d < n_dom; d++) if (gm_busy[d]) return 1'b0;
    for (int s = 1; s <= n_src; s++) if (repend_at[s] != NoCycle) return 1'b0;
    return n_pending_good() == 0;
  endfunction

  // Diagnosis: every eligible source with its target and route verdict.
  function automatic void dump_eligible();
    ref_t r;
    $display("eligible sources (address configuration 0x%0h):", acfg);
    for (int s = 1; s <= n_src; s++) begin
      if (elig_cur(s)) begin
        r = ref_src(owner[s], target[s], acfg);
        $display("  source %0d domain %0d target 0x%08h good %0b internal %0b hart %0d file %0d %s",
                 s, owner[s], target[s], r.good, r.internal, r.hart, r.file,
                 $sformatf("address 0x%016h, reads %0d, last read %0d", r.addr, rd_count[s],
                           last_rd[s]));
      end
    end
  endfunction

  // Stop the traffic and wait until every eligible source with a good target has been sent and
  // every message and genmsi has completed; then idle_o must rise.
  task automatic drain(string what);
    int n;
    traffic_off();
    n = 0;
    do begin
      @(negedge clk);
      n++;
      if (n > DrainLimit) begin
        fail($sformatf(
             "%s: not drained after %0d cycles (%0d good sources pending)",
             what,
             DrainLimit,
             n_pending_good()
             ));
      end
    end while (!quiet());
    // Held sources whose mask a pulse has just lifted are read once more and dropped again: a
    // configuration write just before the drain may have released every source, and each then
    // needs one target read (at most one launch per cycle, slower while this testbench delays
    // the reads), so the bound is the one phase_mass_hold uses.
    n = 0;
    while (!idle || !quiet()) begin
      @(negedge clk);
      n++;
      if (n > 3 * NumSources + 60) begin
        dump_eligible();
        fail($sformatf("%s: idle_o low %0d cycles after the drain", what, n));
      end
    end
  endtask

  // Configure through the APLIC's pulses: IE and DM of every domain, own-files addresses.
  task automatic setup_domains();
    @(negedge clk);
    push_acfg(make_acfg(AcfgOwn));
    for (int d = 0; d < n_dom; d++) push(CmdDomCfg, 0, d, 1, 1);
    @(negedge clk);
  endtask

  // Owners spread over the domains, good targets, nothing pending. Direct state writes while
  // nothing is pending, followed by an msiaddrcfg write that lifts every mask.
  task automatic setup_sources();
    @(negedge clk);
    for (int s = 1; s <= n_src; s++) begin
      pend[s]   = 1'b0;
      owner[s]  = $urandom_range(0, NumDomains - 1);
      target[s] = good_target(owner[s]);
    end
    push_acfg(make_acfg(AcfgOwn));
    @(negedge clk);
    @(negedge clk);
  endtask

  function automatic int src_of_dom(int d);
    for (int n = 0; n < 1000; n++) begin
      int s;
      s = $urandom_range(1, NumSources);
      if (owner[s] == d) return s;
    end
    for (int s = 1; s <= n_src; s++) if (owner[s] == d) return s;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  int lat_idle;  // measured cycles from msi_pend visible to the issue, notifier idle

  // Latency F4..F10 (pending visible to the sent notice) and the base of the commit sweeps.
  task automatic phase_latency();
    int r;
    int s;
    int mx;
    idle_router();
    mx = 0;
    for (int d = 0; d < n_dom; d++) begin
      s = src_of_dom(d);
      drain("latency: before");
      r = cyc + 3;
      before_cycle(r);
      push(CmdSetPend, s, 0, 0, 0);
      while (sent_count[s] == 0 || last_sent[s] < r) begin
        @(negedge clk);
        if (cyc > r + 100) fail($sformatf("latency: source %0d never sent", s));
      end
      if (last_sent[s] - r > mx) mx = last_sent[s] - r;
      if (d == 0) lat_idle = last_sent[s] - r;
      else if (last_sent[s] - r != lat_idle) begin
        fail($sformatf(
             "latency: domain %0d took %0d cycles, domain 0 %0d", d, last_sent[s] - r, lat_idle));
      end
    end
    $display("PERF notifier_pend_to_issue_cycles %0d (budget %0d, F4 to F10)", mx, IdleLatency);
    if (mx > IdleLatency) begin
      fail($sformatf("latency: msi_pend to issue %0d cycles, budget %0d", mx, IdleLatency));
    end
    drain("latency");
  endtask

  // Commit sweep of an msi_pend fall: a source pending from cycle r whose pending falls in cycle
  // r + k (k = 1 .. lat_idle + 2). Falls at or before the commit cycle (r + lat_idle - CommitLag)
  // send nothing; later falls send exactly one message, in cycle r + lat_idle.
  task automatic phase_commit_fall();
    int r;
    int s;
    int n0;
    int last_none;
    last_none = -1;
    idle_router();
    for (int d = 0; d < n_dom; d++) begin
      for (int k = 1; k <= lat_idle + 2; k++) begin
        s = src_of_dom(d);
        drain("commit sweep: before");
        n0 = sent_count[s];
        r  = cyc + 3;
        before_cycle(r);
        push(CmdSetPend, s, 0, 0, 0);
        before_cycle(r + k);
        push(CmdDrop, s, 0, 0, 0);
        repeat (lat_idle + 30) @(negedge clk);
        if (k <= lat_idle - CommitLag) begin
          if (sent_count[s] != n0) begin
            fail($sformatf(
                 "commit sweep: source %0d (domain %0d) pending in cycles %0d..%0d %s",
                 s,
                 d,
                 r,
                 r + k - 1,
                 "sent a message although its pending fell in time"
                 ));
          end
          if (d == 0) last_none = k;
        end else begin
          if (sent_count[s] != n0 + 1) begin
            fail($sformatf(
                 "commit sweep: source %0d fall at r+%0d sent %0d messages, expected 1",
                 s,
                 k,
                 sent_count[s] - n0
                 ));
          end
          if (last_sent[s] != r + lat_idle) begin
            fail($sformatf(
                 "commit sweep: source %0d issued in r+%0d, expected r+%0d",
                 s,
                 last_sent[s] - r,
                 lat_idle
                 ));
          end
        end
      end
    end
    $display("commit sweep (pending fall): issue in r+%0d; falls up to r+%0d send nothing, %s",
             lat_idle, last_none, "later falls send one message");
    drain("commit sweep");
  endtask

  // Commit sweep of configuration changes: a change visible in cycle r + k cancels the message
  // when k <= lat_idle - CommitLag (it is then sent once with the new configuration, or not at
  // all after a delegation change), else the message is issued in r + lat_idle with the old one.
  task automatic phase_commit_cfg();
    int    r;
    int    s;
    int    n0;
    string kname;
    idle_router();
    for (int kind = 0; kind < 6; kind++) begin
      for (int k = 1; k <= lat_idle + 2; k++) begin
        int d;
        d = (kind + k) % NumDomains;
        s = src_of_dom(d);
        drain("config sweep: before");
        n0 = sent_count[s];
        r  = cyc + 3;
        before_cycle(r);
        push(CmdSetPend, s, 0, 0, 0);
        before_cycle(r + k);
        case (kind)
          0: begin
            kname = "target write";
            push(CmdTarget, s, 0, good_target(d), 0);
          end
          1: begin
            kname = "sourcecfg rewrite";
            push(CmdSrcCfg, s, 0, 0, 0);
          end
          2: begin
            kname = "domaincfg rewrite";
            push(CmdDomCfg, s, d, 1, 1);
          end
          3: begin
            kname = "domain disable";
            push(CmdDomCfg, s, d, 0, 1);
          end
          4: begin
            kname = "msiaddrcfg write";
            push_acfg(make_acfg(($urandom_range(0, 1) != 0) ? AcfgExt : AcfgMixed));
          end
          default: begin
            kname = "delegation change";
            push(CmdDeleg, s, (d + 1) % NumDomains, 0, 0);
          end
        endcase
        if (kind == 3) begin
          @(negedge clk);
          @(negedge clk);
          push(CmdDomCfg, s, d, 1, 1);
        end
        repeat (lat_idle + 40) @(negedge clk);
        if (k <= lat_idle - CommitLag) begin
          if (kind == 5) begin
            if (sent_count[s] != n0) begin
              fail($sformatf("config sweep: %s at r+%0d: source %0d sent", kname, k, s));
            end
          end else if (sent_count[s] != n0 + 1 || last_sent[s] <= r + lat_idle) begin
            fail($sformatf(
                 "config sweep: %s at r+%0d: %0d messages, last in r+%0d; %s",
                 kname,
                 k,
                 sent_count[s] - n0,
                 last_sent[s] - r,
                 "expected the message cancelled and sent once later"
                 ));
          end
        end else begin
          if (sent_count[s] != n0 + 1 || last_sent[s] != r + lat_idle) begin
            fail($sformatf(
                 "config sweep: %s at r+%0d: %0d messages, last in r+%0d; %s %0d",
                 kname,
                 k,
                 sent_count[s] - n0,
                 last_sent[s] - r,
                 "expected one in r+",
                 lat_idle
                 ));
          end
        end
        // Restore the own address configuration and the source's owner and target.
        if (kind == 4) begin
          @(negedge clk);
          push_acfg(make_acfg(AcfgOwn));
        end
        if (kind == 5) begin
          @(negedge clk);
          push(CmdDeleg, s, d, 0, 0);
          push(CmdTarget, s, 0, good_target(d), 0);
        end
        repeat (3) @(negedge clk);
      end
    end
    $display("commit sweep (configuration): six kinds of change, r+1..r+%0d", lat_idle + 2);
    drain("config sweep");
  endtask

  // Staleness of a configuration pulse that changes nothing, at exact cycles. A source becomes
  // eligible (msi_pend visible) in cycle v, notifier idle, every target read ready at once and
  // answered in the next cycle, the router ready; a pulse that changes nothing comes in cycle
  // v + k, k = -2 .. 6. The cycles come from the MSI notifier unit page:
  //   * section "Pipeline, stage by stage": msi_pend visible in F4 (= v), stage A summarizes it
  //     in F4, stage B chooses in F5, the launch presents the target read in F6 (v + StRead),
  //     the issue stage offers the message and commits in F9 (v + StCommit), and the sent
  //     notice comes in F10 (v + StIssue);
  //   * section "Scan": a source dropped from the pipeline in cycle t leaves the busy mask, a
  //     register, at the end of t; stage A summarizes it in t + 1, stage B chooses it in t + 2
  //     and it is presented in t + 3 (StRescan), then sent StIssue - StRead cycles later;
  //   * section "Scan", staleness: a src_cfg_wr of the candidate's source or a dom_cfg_wr of its
  //     domain seen from the cycle of its summary on clears cand_ok; at the choice in F5 the
  //     pulses of the previous cycle F4 (the summary cycle, whose msi_pend predates them) and
  //     of F5 count, a pulse of F3 does not (F4's msi_pend already follows it). So k = 0 and
  //     k = 1 make the candidate stale before it is presented: it is dropped in F6 without a
  //     target read and scanned again (read v + 2 + 3, message v + 6 + 3);
  //   * section "Tags": the ok flag starts as cand_ok less a pulse of the launch cycle, and is
  //     cleared by every later pulse until the message is issued; section "Commit point and
  //     cancel rules": the registered offer is loaded from the ok flag's next state, and an
  //     offer commits only when no pulse arrives in its cycle, else the message is dropped in
  //     the commit cycle F9 and its tag released, and a stale source still eligible is scanned
  //     again. So k = 2 (F6) to k = 5 (F9) give a target read in v + 2, no message in v + 6,
  //     the drop in v + 5, a second read in v + 5 + 3 and the message in v + 8 + 4;
  //   * k = -2, -1 (before the summary cycle) and k = 6, 7 (after the commit) change nothing:
  //     the read in v + 2 and the message in v + 6.
  // A pulse of another domain or of another source never makes the candidate stale (the rules
  // name the candidate's source and domain only). Every target read of the source and every
  // msi_sent for it in the window is compared with this list, so no read comes in a cycle the
  // rules exclude, and exactly one message is sent.
  localparam int StRead = 2;
  localparam int StIssue = IdleLatency;
  localparam int StCommit = IdleLatency - CommitLag;
  localparam int StRescan = 3;
  localparam int StKindDom = 0;  // dom_cfg_wr of the source's domain (domaincfg, IE and DM kept)
  localparam int StKindSrc = 1;  // src_cfg_wr of the source (sourcecfg rewritten unchanged)
  localparam int StKindOtherDom = 2;  // dom_cfg_wr of another domain
  localparam int StKindOtherSrc = 3;  // src_cfg_wr of another source

  function automatic string rel_v(int x);
    return (x < 0) ? $sformatf("v-%0d", -x) : $sformatf("v+%0d", x);
  endfunction

  task automatic phase_stale_cfg();
    int    v;
    int    s;
    int    other;
    int    od;
    int    pulse_at;
    int    c_lo;
    int    c_hi;
    int    exp_rd   [$];
    int    exp_msg  [$];
    string kname;
    string got;
    string want;
    idle_router();
    for (int d = 0; d < n_dom; d++) begin
      for (int kind = StKindDom; kind <= StKindOtherSrc; kind++) begin
        for (int k = -2; k <= StIssue + 1; k++) begin
          s     = src_of_dom(d);
          other = (s % NumSources) + 1;
          od    = (d + 1) % NumDomains;
          drain("staleness: before");
          exp_rd.delete();
          exp_msg.delete();
          if (kind == StKindDom || kind == StKindSrc) begin
            if (k == 0 || k == 1) begin
              // stale before the launch: dropped in F6 (v + StRead) without a read
              exp_rd.push_back(StRead + StRescan);
              exp_msg.push_back(StIssue + StRescan);
            end else if (k >= StRead && k <= StCommit) begin
              // launched with its ok flag clear or cleared later: dropped at the issue stage
              exp_rd.push_back(StRead);
              exp_rd.push_back(StCommit + StRescan);
              exp_msg.push_back(StCommit + StRescan + StIssue - StRead);
            end else begin
              exp_rd.push_back(StRead);
              exp_msg.push_back(StIssue);
            end
          end else begin
            exp_rd.push_back(StRead);
            exp_msg.push_back(StIssue);
          end
          unique case (kind)
            StKindDom:      kname = "domaincfg rewrite of its domain";
            StKindSrc:      kname = "sourcecfg rewrite of the source";
            StKindOtherDom: kname = $sformatf("domaincfg rewrite of domain %0d", od);
            default:        kname = $sformatf("sourcecfg rewrite of source %0d", other);
          endcase
          v         = cyc + 4;
          pulse_at  = v + k;
          watch_src = s;
          watch_rd.delete();
          watch_msg.delete();
          // Commands pushed before cycle c are visible in c; the earlier of the two goes first.
          c_lo = (pulse_at < v) ? pulse_at : v;
          c_hi = (pulse_at > v) ? pulse_at : v;
          for (int c = c_lo; c <= c_hi; c++) begin
            if (c != v && c != pulse_at) continue;
            before_cycle(c);
            if (c == v) push(CmdSetPend, s, 0, 0, 0);
            if (c == pulse_at) begin
              unique case (kind)
                StKindDom:      push(CmdDomCfg, 0, d, 1, 1);
                StKindSrc:      push(CmdSrcCfg, s, 0, 0, 0);
                StKindOtherDom: push(CmdDomCfg, 0, od, 1, 1);
                default:        push(CmdSrcCfg, other, 0, 0, 0);
              endcase
            end
          end
          before_cycle(v + StIssue + 2 * StRescan + StIssue + 8);
          got  = "";
          want = "";
          foreach (watch_rd[i]) got = {got, " ", rel_v(watch_rd[i] - v)};
          foreach (exp_rd[i]) want = {want, " ", rel_v(exp_rd[i])};
          got  = {got, "; sent"};
          want = {want, "; sent"};
          foreach (watch_msg[i]) got = {got, " ", rel_v(watch_msg[i] - v)};
          foreach (exp_msg[i]) want = {want, " ", rel_v(exp_msg[i])};
          if (got != want) begin
            kname = {kname, " in ", rel_v(k)};
            fail($sformatf(
                 "staleness: source %0d of domain %0d eligible from v = %0d, %s: reads%s, %s%s",
                 s,
                 d,
                 v,
                 kname,
                 got,
                 "expected reads",
                 want
                 ));
          end
          cnt_stale++;
          watch_src = -1;
        end
      end
    end
    $display("staleness: %0d cases of a configuration pulse around a source's first eligible %s",
             cnt_stale, "cycle, exact target read and issue cycles");
    drain("staleness");
  endtask

  // Bad targets: never sent, read at most once while held, released only by a configuration
  // write of the source or of its domain, sent once after the target is fixed.
  task automatic phase_bad();
    int s;
    int other;
    int n0;
    int r0;
    int cnt;
    idle_router();
    cnt = 0;
    for (int d = 0; d < n_dom; d++) begin
      for (int kind = 0; kind < 6; kind++) begin
        logic [31:0] bt;
        s = src_of_dom(d);
        drain("bad target: before");
        if (kind < 4) begin
          bt = bad_target(d, kind);
          if (ref_src(d, bt, acfg).good) continue;  // this layout has no such hole
          @(negedge clk);
          push(CmdTarget, s, 0, bt, 0);
        end else if (kind == 4) begin
          // Wrong privilege level: swap the two PPNs (skipped where the swapped address of
          // this target falls outside the aperture, an external target).
          if (ref_src(d, target[s], make_acfg(AcfgSwap)).good) continue;
          @(negedge clk);
          push_acfg(make_acfg(AcfgSwap));
        end else begin
          // Swapped PPNs and, for a machine-level domain, a hart-within-group field of all ones:
          // the address is an S-region page above NumGuests where the layout has one (a hole
          // and the wrong privilege level at once).
          bt        = good_target(d);
          bt[31:18] = 14'((1 << Cfg.HartIdxBits) - 1);
          if (!Cfg.DomainIsMachine[d] || !Cfg.DomainHarts[d][(1<<Cfg.HartIdxBits)-1]) continue;
          if (ref_src(d, bt, make_acfg(AcfgSwap)).good) continue;
          @(negedge clk);
          push(CmdTarget, s, 0, bt, 0);
          push_acfg(make_acfg(AcfgSwap));
        end
        @(negedge clk);
        n0 = sent_count[s];
        r0 = rd_count[s];
        push(CmdSetPend, s, 0, 0, 0);
        repeat (40) @(negedge clk);
        if (sent_count[s] != n0) fail($sformatf("bad target kind %0d of source %0d sent", kind, s));
        if (rd_count[s] != r0 + 1) begin
          fail($sformatf(
               "bad target kind %0d: source %0d read %0d times, expected once",
               kind,
               s,
               rd_count[s] - r0
               ));
        end
        // An unrelated source's write does not lift the mask.
        other = (s % NumSources) + 1;
        push(CmdSrcCfg, other, 0, 0, 0);
        repeat (30) @(negedge clk);
        if (rd_count[s] != r0 + 1) fail("held source read again after another source's write");
        // Its own sourcecfg rewrite and its domain's domaincfg lift the mask: read again, not sent.
        push(CmdSrcCfg, s, 0, 0, 0);
        repeat (30) @(negedge clk);
        if (rd_count[s] != r0 + 2) begin
          fail($sformatf(
               "held source %0d: %0d reads after a sourcecfg rewrite, expected 2",
               s,
               rd_count[s] - r0
               ));
        end
        push(CmdDomCfg, 0, d, 1, 1);
        repeat (30) @(negedge clk);
        if (rd_count[s] != r0 + 3) begin
          fail($sformatf(
               "held source %0d: %0d reads after a domaincfg rewrite, expected 3",
               s,
               rd_count[s] - r0
               ));
        end
        if (sent_count[s] != n0) fail("held source sent");
        // Fix: a good target (or the own address configuration): sent exactly once.
        if (kind < 4) push(CmdTarget, s, 0, good_target(d), 0);
        else push_acfg(make_acfg(AcfgOwn));
        repeat (40) @(negedge clk);
        if (sent_count[s] != n0 + 1) begin
          fail($sformatf(
               "bad target kind %0d fixed: source %0d sent %0d times, expected 1",
               kind,
               s,
               sent_count[s] - n0
               ));
        end
        cnt++;
      end
    end
    $display("bad targets: %0d cases held and released", cnt);
    drain("bad targets");
  endtask

  // Many held sources at once: every source pending with the two PPNs swapped (each target
  // then fails the route check or is external), then a domaincfg rewrite of each domain lifts
  // every mask once. Each held source is read once after each lift; a third read without a
  // write fails in the target-read check, and idle_o must rise within the drain bound.
  task automatic phase_mass_hold();
    idle_router();
    setup_sources();
    @(negedge clk);
    push_acfg(make_acfg(AcfgSwap));
    @(negedge clk);
    for (int s = 1; s <= n_src; s++) push(CmdSetPend, s, 0, 0, 0);
    drain("mass hold: first pass");
    for (int d = 0; d < n_dom; d++) begin
      // The other domains with random IE and DM, then a rewrite of domain d alone.
      @(negedge clk);
      for (int o = 0; o < n_dom; o++) begin
        if (o != d) push(CmdDomCfg, 0, o, $urandom_range(0, 1), $urandom_range(0, 1));
      end
      repeat (3 * NumSources + 50) @(negedge clk);
      drain($sformatf("mass hold: other domains of %0d changed", d));
      push(CmdDomCfg, 0, d, 1, 1);
      repeat (3 * NumSources + 50) @(negedge clk);
      drain($sformatf("mass hold: domain %0d lifted", d));
    end
    // The own address configuration lifts every mask: every source is then sent.
    @(negedge clk);
    push_acfg(make_acfg(AcfgOwn));
    for (int d = 0; d < n_dom; d++) push(CmdDomCfg, 0, d, 1, 1);
    drain("mass hold");
    for (int s = 1; s <= n_src; s++) begin
      if (pend[s]) fail($sformatf("mass hold: source %0d still pending", s));
    end
  endtask

  // genmsi: after earlier messages of its domain, with long completions; a dropped one; an
  // external one.
  task automatic phase_genmsi();
    int s;
    int n;
    idle_router();
    done_lat_min = 30;
    done_lat_max = 60;
    for (int d = 0; d < n_dom; d++) begin
      for (int v = 0; v < 3; v++) begin
        drain("genmsi: before");
        done_lat_min = 30;
        done_lat_max = 60;
        if (v == 2) begin
          @(negedge clk);
          push_acfg(make_acfg(AcfgExt));
          repeat (2) @(negedge clk);
        end
        @(negedge clk);
        for (int i = 0; i < NumInFlight - 1; i++) begin
          s = src_of_dom(d);
          push(CmdSetPend, s, 0, 0, 0);
          @(negedge clk);
        end
        repeat (8) @(negedge clk);
        n = cnt_gm_done;
        push(CmdGenmsi, 0, d, rand_hart_of(d), (v == 1) ? 0 : $urandom_range(1, NumIds));
        while (cnt_gm_done == n) begin
          @(negedge clk);
          if (cyc > WatchdogCycles) break;
        end
        drain("genmsi");
        if (v == 2) begin
          @(negedge clk);
          push_acfg(make_acfg(AcfgOwn));
        end
      end
    end
    $display("genmsi: %0d done, %0d dropped by the route check", cnt_gm_done, cnt_gm_drop);
  endtask

  // In-flight limit: long completions and many pending sources.
  task automatic phase_inflight();
    idle_router();
    done_lat_min = 40;
    done_lat_max = 90;
    max_out      = 0;
    @(negedge clk);
    for (int i = 0; i < 4 * NumInFlight; i++) begin
      push(CmdSetPend, $urandom_range(1, NumSources), 0, 0, 0);
    end
    drain("in-flight limit");
    $display("in flight: at most %0d messages issued and not done (MsiInFlight %0d)", max_out,
             NumInFlight);
    if (max_out != NumInFlight) begin
      fail($sformatf("in-flight limit never reached: at most %0d of %0d", max_out, NumInFlight));
    end
  endtask

  // Full load: every source pending, pending again two cycles after each message; every wait
  // and every overtake count measured against the bound of the round-robin scans.
  task automatic phase_full_load();
    int t_msg;
    int per_msg;
    int bound;
    int mx_launch;
    busy_router();
    tgt_ready_pct = 80;
    tgt_stall_max = 2;
    tgt_lat_max   = 3;
    msg_ready_pct = 75;
    msg_stall_max = 3;
    done_lat_min  = 1;
    done_lat_max  = 8;
    setup_sources();
    for (int d = 0; d < n_dom; d++) dom_size[d] = 0;
    for (int s = 1; s <= n_src; s++) dom_size[owner[s]]++;
    // Bound within a domain (exact round-robin over its sources): a waiting source is overtaken
    // at most once by each other source of its domain, plus the messages already launched or
    // chosen when it became pending (MsiInFlight tags and the candidate stage).
    for (int d = 0; d < n_dom; d++) fair_same_bound[d] = dom_size[d] - 1 + NumInFlight + 2;
    // Cycle bound: at most (N_d + MsiInFlight + 3) * NumReq launches precede the source's
    // (domain round-robin over NumReq requesters). A message holds its tag at most
    // t_msg = launch (2) + read stall and latency + formation and issue (4) + ready stall +
    // completion latency + tag release (2); MsiInFlight tags give one launch per
    // t_msg / MsiInFlight cycles, and one message per stall + 1 cycles through each handshake.
    t_msg   = 2 + tgt_stall_max + tgt_lat_max + 4 + msg_stall_max + done_lat_max + 2;
    per_msg = (t_msg + NumInFlight - 1) / NumInFlight;
    if (per_msg < tgt_stall_max + 1) per_msg = tgt_stall_max + 1;
    if (per_msg < msg_stall_max + 1) per_msg = msg_stall_max + 1;
    mx_launch = 0;
    for (int d = 0; d < n_dom; d++) begin
      if ((dom_size[d] + NumInFlight + 3) * NumReq > mx_launch) begin
        mx_launch = (dom_size[d] + NumInFlight + 3) * NumReq;
      end
    end
    bound        = mx_launch * per_msg + t_msg + IdleLatency;
    max_wait     = 0;
    max_ot_same  = 0;
    max_ot_other = 0;
    check_fair   = 1'b1;
    full_load    = 1'b1;
    @(negedge clk);
    for (int s = 1; s <= n_src; s++) push(CmdSetPend, s, 0, 0, 0);
    repeat (FullLoadCycles) begin
      @(negedge clk);
      for (int s = 1; s <= n_src; s++) begin
        if (wait_since[s] != NoCycle && cyc - wait_since[s] > bound) begin
          fail($sformatf(
               "full load: source %0d (domain %0d) waited %0d cycles, bound %0d",
               s,
               owner[s],
               cyc - wait_since[s],
               bound
               ));
        end
      end
    end
    full_load = 1'b0;
    drain("full load");
    check_fair = 1'b0;
    $display("PERF notifier_full_load_max_wait_cycles %0d (bound %0d; t_msg %0d, %s %0d)",
             max_wait, bound, t_msg, "cycles per message", per_msg);
    $display("full load: most overtakes by the own domain %0d, by other domains %0d", max_ot_same,
             max_ot_other);
    if (max_wait == 0) fail("full load: no wait measured");
  endtask

  task automatic run_random(string what, int cycles, int bad, bit with_cfg);
    busy_router();
    bad_pct = bad;
    p_set   = 400;
    p_drop  = 40;
    p_src   = with_cfg ? 60 : 0;
    p_dom   = with_cfg ? 8 : 0;
    p_acfg  = with_cfg ? 3 : 0;
    p_gm    = 20;
    rand_on = 1'b1;
    repeat (cycles) @(negedge clk);
    rand_on = 1'b0;
    // Domains back on, own addresses, so the drain ends with every good source sent.
    drain($sformatf("%s: first drain", what));
    @(negedge clk);
    push_acfg(make_acfg(AcfgOwn));
    for (int d = 0; d < n_dom; d++) push(CmdDomCfg, 0, d, 1, 1);
    drain(what);
  endtask

  // Release every held source by writing a good target; each must then be sent once.
  task automatic release_held(string what);
    int n;
    n = 0;
    for (int s = 1; s <= n_src; s++) begin
      if (pend[s] && !ref_src(owner[s], target[s], acfg).good) begin
        push(CmdTarget, s, 0, good_target(owner[s]), 0);
        n++;
      end
    end
    drain(what);
    for (int s = 1; s <= n_src; s++) begin
      if (pend[s] && elig_cur(s)) fail($sformatf("%s: source %0d still pending", what, s));
    end
    $display("%s: %0d held sources released and sent", what, n);
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    #(300ps);
    rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    #(300ps);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic phase_reset(int n);
    for (int i = 0; i < n; i++) begin
      setup_domains();
      setup_sources();
      busy_router();
      bad_pct = 10;
      p_set   = 500;
      p_drop  = 30;
      p_src   = 50;
      p_dom   = 5;
      p_acfg  = 2;
      p_gm    = 30;
      rand_on = 1'b1;
      repeat ($urandom_range(50, 400)) @(negedge clk);
      do_reset($urandom_range(1, 4));
      rand_on = 1'b0;
      repeat (3) @(negedge clk);
      if (msg_valid || tgt_rd_valid) fail("reset under traffic: valid outputs after reset");
      if (!idle) fail("reset under traffic: idle_o low after reset");
    end
  endtask

  // Cross-check of the reference address formula against the package function that the
  // specification names (a disagreement is a defect of one of the two).
  task automatic check_formula();
    for (int n = 0; n < 2000; n++) begin
      esk_pkg::msi_addr_cfg_t        c;
      logic                   [13:0] hi;
      logic                   [ 5:0] gi;
      bit                            sup;
      c   = make_acfg(AcfgRandom);
      hi  = 14'($urandom);
      gi  = 6'($urandom);
      sup = 1'($urandom);
      if (ref_address(c, sup, hi, gi) != esk_pkg::msi_address(c, sup, hi, gi)) begin
        fail($sformatf(
             "MSI address formula: reference 0x%016h, esk_pkg::msi_address 0x%016h",
             ref_address(
                 c, sup, hi, gi
             ),
             esk_pkg::msi_address(
                 c, sup, hi, gi
             )
             ));
      end
    end
  endtask

  initial begin : p_main
    n_src             = NumSources;
    n_dom             = NumDomains;
    n_if              = NumInFlight;
    n_slot            = NumSlots;
    n_hart            = NumHarts;
    trace             = $test$plusargs("trace");
    cyc               = 0;
    rand_on           = 1'b0;
    full_load         = 1'b0;
    check_fair        = 1'b0;
    bad_pct           = 0;
    p_set             = 0;
    p_drop            = 0;
    p_src             = 0;
    p_dom             = 0;
    p_acfg            = 0;
    p_gm              = 0;
    max_out           = 0;
    max_wait          = 0;
    cnt_msg           = 0;
    cnt_ext           = 0;
    cnt_int           = 0;
    cnt_rd            = 0;
    cnt_reread        = 0;
    cnt_bad_seen      = 0;
    cnt_cancel_chk    = 0;
    cnt_stale         = 0;
    watch_src         = -1;
    cnt_gm_done       = 0;
    cnt_gm_ambig      = 0;
    cnt_notice_queued = 0;
    cnt_gm_drop       = 0;
    lat_idle          = IdleLatency;
    gm_drv            = '0;
    idle_router();
    model_reset();
    for (int d = 0; d < n_dom; d++) msi_pend[d] = '0;
    tgt_rd_ready     = 1'b0;
    tgt_rd_rsp_valid = 1'b0;
    tgt_rd_rsp       = '0;
    acfg_drv         = '0;
    dom_ie_drv       = '0;
    dom_dm_drv       = '0;
    src_cfg_wr_valid = 1'b0;
    src_cfg_wr_src   = '0;
    dom_cfg_wr       = '0;
    genmsi_valid     = 1'b0;
    genmsi_req       = '0;
    msg_ready_rnd    = 1'b0;
    msg_done         = '0;
    $display("tb_esk_msi_notifier: %0d sources, %0d domains, %0d in flight, %0d harts, %s %0d",
             NumSources, NumDomains, NumInFlight, NumHarts, "CommitLag", CommitLag);
    check_formula();
    // Reset: high, low, high (two-state random initial state).
    rst_n = 1'b1;
    #(300ps);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(300ps);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (!idle) fail("idle_o low after reset");
    setup_domains();
    setup_sources();
    drain("bring-up");
    phase_latency();
    phase_commit_fall();
    phase_commit_cfg();
    phase_stale_cfg();
    phase_bad();
    phase_genmsi();
    phase_mass_hold();
    phase_inflight();
    phase_full_load();
    setup_sources();
    run_random("random, no configuration changes", RandCycles, 0, 1'b0);
    run_random("random with configuration changes", 2 * RandCycles, 15, 1'b1);
    release_held("release after random");
    phase_reset(2);
    setup_domains();
    setup_sources();
    run_random("random after resets", RandCycles, 10, 1'b1);
    release_held("final release");
    $display("messages %0d (internal %0d, external %0d), target reads %0d, %s %0d, %s %0d",
             cnt_msg, cnt_int, cnt_ext, cnt_rd, "reads of bad targets", cnt_bad_seen,
             "re-reads of a bad target in a new pending episode", cnt_reread);
    $display("genmsi done %0d (dropped %0d, %0d of the same content as a source message %s); %s",
             cnt_gm_done, cnt_gm_drop, cnt_gm_ambig, "before it",
             $sformatf("commit checks %0d; cycles %0d", cnt_cancel_chk, cyc));
    $display("sent notices of a message behind an older one in the output queue: %0d",
             cnt_notice_queued);
    if (cnt_ext == 0 || cnt_int == 0)
      fail("coverage: internal and external messages not both seen");
    if (cnt_gm_drop == 0) fail("coverage: no genmsi dropped by the route check");
    $display("PASS");
    $finish;
  end

endmodule

`default_nettype wire
