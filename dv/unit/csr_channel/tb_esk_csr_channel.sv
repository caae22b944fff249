`default_nettype none
// tb_esk_csr_channel: self-checking unit test of the hart CSR channel (esk_csr_channel), written
// from the register specification (section "Hart CSR port" and its interpretations) and the
// architecture specification (sections "Interfaces", "Hart CSR channel and claims", "Latency
// budgets"). The testbench plays the file bank's CSR row port (behavioural eip/eie store, answers
// in order per bank after a random latency, random ready) and the top-identity engine
// (eidelivery/eithreshold, interrupt-register answer one cycle after the request, top identities
// two cycles after a row event, top_busy from the cycle after a claim notice until the Clear has
// landed plus a random rescan time, lines low while busy), and drives every hart's CSR port in its
// cluster's clock with random think time and response ready. An independent reference model of
// the registers predicts every answer (data or error) at the request handshake; final state is
// compared with the store. Checks: answers, error accesses change nothing and reach neither port,
// claims clear exactly the answered identity and only when it is not 0, hart-port handshakes,
// lines at the hart port within 3 hart cycles (sgeip one fabric cycle more), cluster_idle_o.
// Clocks from +hart_period_ps and +fab_period_ps (random phase); resets under traffic assert the
// fabric and every cluster reset together. Cluster quiesce (hart CSR channel unit page, "Clocks,
// resets, quiesce and rollback"): a claim's answer against the quiesce at swept offsets, and with
// the hart clock stopped; an answer taken at the port is never rolled back, one not taken is
// pending again, by the rollback's Set when the claim reached the bank, by nothing otherwise.
// Prints PERF claim_response at the reference clocks.
// XLEN: +define+TB_HART_XLEN=<32|64> overrides the configuration's HartXlen.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
`include "esk_typedef.svh"
`include "esk_cfg_default.svh"

module tb_esk_csr_channel;
  timeunit 1ps; timeprecision 1ps;

  localparam esk_pkg::esk_cfg_t BaseCfg = `ESK_DEFAULT_CFG;

  function automatic esk_pkg::esk_cfg_t cfg_with_xlen(esk_pkg::esk_cfg_t c, int unsigned xlen);
    esk_pkg::esk_cfg_t r;
    r          = c;
    r.HartXlen = xlen;
    return r;
  endfunction

`ifdef TB_HART_XLEN
  localparam esk_pkg::esk_cfg_t Cfg = cfg_with_xlen(BaseCfg, `TB_HART_XLEN);
`else
  localparam esk_pkg::esk_cfg_t Cfg = BaseCfg;
`endif
  `ESK_TYPEDEF_ALL(Cfg)

  typedef esk_pkg::csr_req_t csr_req_t;
  typedef esk_pkg::csr_rsp_t csr_rsp_t;

  localparam int NumHarts = int'(Cfg.NumHarts);
  localparam int NumClusters = int'(Cfg.NumClusters);
  localparam int Hpc = int'(Cfg.HartsPerCluster);
  localparam int NumGuests = int'(Cfg.NumGuests);
  localparam int Fph = int'(esk_pkg::files_per_hart(Cfg));
  localparam int NumIds = int'(Cfg.NumIds);
  localparam int NumRows = int'(esk_pkg::rows_per_file(Cfg));
  localparam int IdW = int'(esk_pkg::id_w(Cfg));
  localparam int HartW = int'(esk_pkg::hart_w(Cfg));
  localparam int FileW = int'(esk_pkg::file_w(Cfg));
  localparam int Xlen = int'(Cfg.HartXlen);
  localparam int HgeW = (NumGuests < Xlen - 1) ? NumGuests : Xlen - 1;
  localparam int VecW = NumIds + 1;
  localparam logic [63:0] XlenMask = (Xlen == 32) ? 64'h0000_0000_FFFF_FFFF : '1;
  localparam logic [63:0] HgeMask = ((64'd1 << (HgeW + 1)) - 64'd1) & ~64'd1;
  localparam logic [63:0] ThrMask = (64'd1 << IdW) - 64'd1;

  // Claim response target (requirements, "Targets"), hart cycles, at the reference clocks.
  localparam int PerfTarget = 8;
  localparam int RefHartPs = 2220;
  localparam int RefFabPs = 2000;
  localparam longint WatchdogCycles = 4000000;  // fabric cycles
  localparam int DrainLimit = 20000;  // fabric cycles to reach quiescence
  // Cluster quiesce constants of the hart CSR channel unit page (section "Clocks, resets,
  // quiesce and rollback", parameters of the quiesce sequence): an answer offered at a port is
  // never withdrawn by the close, only by the crossing reset after StopTimeout fabric cycles in
  // QsStop (a core that does not take it, or a stopped hart clock), and QsSettle lasts
  // SettleCycles; the acknowledge follows the close by the port enable's synchronizer (2 F),
  // QsSettle, the reset flop (1 F), its notice (1 F) and QsAck (1 F).
  localparam int StopTimeout = 128;
  localparam int SettleCycles = 4;
  // A taken answer counts as near the close when taken within 8 fabric cycles before it, that
  // is within this many fabric cycles before the acknowledge.
  localparam int NearAckCycles = 8 + 2 + SettleCycles + 3;

  typedef logic [VecW-1:0] idvec_t;

  // ---------------------------------------------------------------------------------------------
  // DUT signals
  // ---------------------------------------------------------------------------------------------
  logic clk_fab;
  logic rst_fab_n;  // fabric reset request, asynchronous
  logic rst_fab_sync_n;  // released in the fabric clock
  logic [NumClusters-1:0] clk_hart;
  logic [NumClusters-1:0] rst_hart_n;
  csr_req_t hart_req[NumHarts];
  logic [NumHarts-1:0] hart_req_valid;
  logic [NumHarts-1:0] hart_req_ready;
  csr_rsp_t hart_rsp[NumHarts];
  logic [NumHarts-1:0] hart_rsp_valid;
  logic [NumHarts-1:0] hart_rsp_ready;
  logic [NumHarts-1:0] hart_meip;
  logic [NumHarts-1:0] hart_seip;
  logic [NumGuests-1:0] hart_geip[NumHarts];
  logic [NumHarts-1:0] hart_sgeip;
  esk_bank_csr_req_t bank_req;
  logic bank_valid;
  logic bank_ready;
  esk_bank_csr_rsp_t bank_rsp;
  logic bank_rsp_valid;
  esk_ireg_req_t ireg_req;
  logic ireg_valid;
  esk_ireg_rsp_t ireg_rsp;
  logic ireg_rsp_valid;
  logic claim_valid;
  logic [HartW-1:0] claim_hart;
  logic [FileW-1:0] claim_file;
  logic [Fph-1:0][IdW-1:0] top_id[NumHarts];
  logic [Fph-1:0] top_busy[NumHarts];
  logic [NumHarts-1:0] meip;
  logic [NumHarts-1:0] seip;
  logic [NumGuests-1:0] geip[NumHarts];
  logic [NumClusters-1:0] cluster_idle;

  // The fabric reset as the top level forms it: asserted asynchronously, released in clk_fab.
  esk_rst_sync i_rst_sync_fab (
      .clk_i (clk_fab),
      .rst_ni(rst_fab_n),
      .rst_no(rst_fab_sync_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Hookup of the design's ports to the testbench's single CSR row port model
  // ---------------------------------------------------------------------------------------------
  // The design has one CSR row port per bank and a claim port (a claim is one bank operation; its
  // answer leaves when the bank captures it) with a claim done per hart. The testbench models one
  // row port on which a claim appears as the Clear of its bit with the claim notice in its first
  // cycle, answered by a response. This hookup presents, in turn, each captured claim (as that
  // Clear, with the notice) and each bank port's request on that one port, holding the presented
  // request until it is taken; the response to a presented claim becomes the claim's done and is
  // not passed to the design. The claim port is always ready. The design's own claim notice
  // (claim_valid_o, the cycle after the capture) is checked here against the capture.
  localparam int NumBanks = int'(Cfg.NumBanks);
  localparam int RowW = int'(esk_pkg::row_w(Cfg));

  // The row operand and mask of a CSR row request: the XLEN-bit data repeated over the row at
  // XLEN 32, the mask from the two half enables.
  function automatic logic [63:0] req_row_data(esk_bank_csr_req_t r);
    return (Xlen == 32) ? {2{32'(r.data)}} : 64'(r.data);
  endfunction
  function automatic logic [63:0] req_row_mask(esk_bank_csr_req_t r);
    return {{32{r.half_en[1]}}, {32{r.half_en[0]}}};
  endfunction
  esk_bank_csr_req_t dut_bank_req[NumBanks];
  logic [NumBanks-1:0] dut_bank_valid;
  logic [NumBanks-1:0] dut_bank_ready;
  logic dut_bank_rsp_valid;
  esk_claim_req_t dut_claim_req;
  logic dut_claim_valid;
  logic [NumHarts-1:0] dut_claim_done;
  logic dut_notice_valid;
  logic [HartW-1:0] dut_notice_hart;
  logic [FileW-1:0] dut_notice_file;
  logic [NumClusters-1:0] dut_cluster_clk_req;
  logic [NumHarts-1:0] dut_hart_req_active;
  logic [NumClusters-1:0] dut_quiesce_ack;
  logic [NumClusters-1:0] qs_req;  // cluster quiesce request (fabric clock)
  logic [NumHarts-1:0] dut_fab_sgeip;
  esk_claim_req_t hk_claim_q[$];  // captured claims not yet presented
  int hk_sel;  // presented: -1 none, NumBanks a claim, else that bank's port
  bit hk_first;  // first cycle of the presented request
  esk_claim_req_t hk_claim;  // the claim presented
  logic [NumHarts-1:0] hk_claim_mark;  // the hart's outstanding operation is a claim
  bit hk_notice_due;
  esk_claim_req_t hk_notice_exp;

  always_comb begin : p_hk_present
    bank_valid     = 1'b0;
    bank_req       = '0;
    claim_valid    = 1'b0;
    claim_hart     = '0;
    claim_file     = '0;
    dut_bank_ready = '0;
    if (hk_sel == NumBanks) begin
      bank_valid       = 1'b1;
      bank_req.hart    = hk_claim.hart;
      bank_req.file    = hk_claim.file;
      bank_req.row     = RowW'(32'(hk_claim.id) / 64);
      bank_req.eie     = 1'b0;
      bank_req.func    = esk_pkg::BankFuncClear;
      bank_req.data    = Xlen'(64'd1 << (32'(hk_claim.id) % Xlen));
      bank_req.half_en = (Xlen == 64) ? 2'b11 : ((32'(hk_claim.id) % 64 >= 32) ? 2'b10 : 2'b01);
      claim_valid      = hk_first;
      claim_hart       = hk_claim.hart;
      claim_file       = hk_claim.file;
    end else if (hk_sel >= 0) begin
      bank_valid             = dut_bank_valid[hk_sel];
      bank_req               = dut_bank_req[hk_sel];
      dut_bank_ready[hk_sel] = bank_ready;
    end
    dut_bank_rsp_valid = bank_rsp_valid && !hk_claim_mark[bank_rsp.hart];
    dut_claim_done     = '0;
    if (bank_rsp_valid && hk_claim_mark[bank_rsp.hart]) dut_claim_done[bank_rsp.hart] = 1'b1;
  end

  always @(posedge clk_fab or negedge rst_fab_sync_n) begin : p_hk_seq
    if (!rst_fab_sync_n) begin
      hk_claim_q.delete();
      hk_sel        <= -1;
      hk_first      <= 1'b0;
      hk_claim_mark <= '0;
      hk_notice_due <= 1'b0;
    end else begin
      int nxt;
      bit taken;
      if (dut_notice_valid !== hk_notice_due)
        fail("design's claim notice not in the cycle after the claim's capture");
      if (hk_notice_due && (dut_notice_hart != hk_notice_exp.hart ||
                            dut_notice_file != hk_notice_exp.file))
        fail("design's claim notice names another file than the captured claim");
      hk_notice_due <= dut_claim_valid;
      if (dut_claim_valid) begin
        hk_notice_exp <= dut_claim_req;
        hk_claim_q.push_back(dut_claim_req);
      end
      for (int hh = 0; hh < NumHarts; hh++) if (dut_claim_done[hh]) hk_claim_mark[hh] <= 1'b0;
      taken = bank_valid && bank_ready;
      if (taken && hk_sel == NumBanks) hk_claim_mark[hk_claim.hart] <= 1'b1;
      nxt = hk_sel;
      if (hk_sel < 0 || taken || (hk_sel < NumBanks && !dut_bank_valid[hk_sel])) nxt = -1;
      hk_first <= 1'b0;
      if (nxt < 0) begin
        if (hk_claim_q.size() > 0) begin
          hk_claim <= hk_claim_q.pop_front();
          nxt = NumBanks;
          hk_first <= 1'b1;
        end else begin
          for (int b = NumBanks - 1; b >= 0; b--) begin
            // A bank whose request is taken in this cycle shows its next one a cycle later.
            if (dut_bank_valid[b] && !(taken && hk_sel == b)) nxt = b;
          end
          if (nxt >= 0) hk_first <= 1'b1;
        end
      end
      hk_sel <= nxt;
    end
  end

  esk_csr_channel #(
      .Cfg           (Cfg),
      .csr_req_t     (csr_req_t),
      .csr_rsp_t     (csr_rsp_t),
      .bank_csr_req_t(esk_bank_csr_req_t),
      .bank_csr_rsp_t(esk_bank_csr_rsp_t),
      .claim_req_t   (esk_claim_req_t),
      .ireg_req_t    (esk_ireg_req_t),
      .ireg_rsp_t    (esk_ireg_rsp_t)
  ) i_dut (
      .clk_i                (clk_fab),
      .rst_ni               (rst_fab_sync_n),
      .clk_cluster_i        ({NumClusters{clk_fab}}),
      .cluster_clk_req_o    (dut_cluster_clk_req),
      .rst_fabric_ni        (rst_fab_n),
      .clk_hart_i           (clk_hart),
      .rst_hart_ni          (rst_hart_n),
      .hart_req_i           (hart_req),
      .hart_req_valid_i     (hart_req_valid),
      .hart_req_ready_o     (hart_req_ready),
      .hart_rsp_o           (hart_rsp),
      .hart_rsp_valid_o     (hart_rsp_valid),
      .hart_rsp_ready_i     (hart_rsp_ready),
      .hart_meip_o          (hart_meip),
      .hart_seip_o          (hart_seip),
      .hart_geip_o          (hart_geip),
      .hart_sgeip_o         (hart_sgeip),
      .bank_req_o           (dut_bank_req),
      .bank_valid_o         (dut_bank_valid),
      .bank_ready_i         (dut_bank_ready),
      .bank_rsp_i           (bank_rsp),
      .bank_rsp_valid_i     (dut_bank_rsp_valid),
      .claim_req_o          (dut_claim_req),
      .claim_req_valid_o    (dut_claim_valid),
      .claim_ready_i        ({NumBanks{1'b1}}),
      .claim_done_i         (dut_claim_done),
      .ireg_req_o           (ireg_req),
      .ireg_valid_o         (ireg_valid),
      .ireg_rsp_i           (ireg_rsp),
      .ireg_rsp_valid_i     (ireg_rsp_valid),
      .claim_valid_o        (dut_notice_valid),
      .claim_hart_o         (dut_notice_hart),
      .claim_file_o         (dut_notice_file),
      .top_id_i             (top_id),
      .top_busy_i           (top_busy),
      .meip_i               (meip),
      .seip_i               (seip),
      .geip_i               (geip),
      .fab_sgeip_o          (dut_fab_sgeip),
      .cluster_idle_o       (cluster_idle),
      .cluster_quiesce_req_i(qs_req),
      .cluster_quiesce_ack_o(dut_quiesce_ack),
      .hart_req_active_o    (dut_hart_req_active)
  );

  // ---------------------------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------------------------
  int fab_ps;
  int hart_ps[NumClusters];
  longint fcyc;  // fabric cycle number: values driven at edge m are "in cycle m"
  bit tb_rst;  // a reset sequence is in progress
  bit line_chk_en;
  bit rand_mode;  // hart drivers generate random accesses
  bit perf_mode;  // claims are timed (subsystem idle)
  int think_max;  // hart cycles between accesses
  int rsp_ready_pct;
  int bank_ready_pct;
  int bank_lat_max;
  int ext_set_pct;  // per fabric cycle
  int rand_budget[NumHarts];  // random accesses still to issue
  int perf_worst;
  int perf_count;
  int claim_worst_any;
  longint n_access;
  longint n_error;
  longint n_claim_nz;
  longint n_claim_zero;
  longint n_bank_ops;
  longint n_ireg_ops;
  longint n_ext_sets;
  longint n_line_changes;  // fabric-side line changes
  longint n_line_checks;  // hart-port samples compared with a stable fabric-side value
  longint n_hgeip_nz;  // hgeip reads answering a nonzero value
  longint n_claim_guest;  // claims of a guest file with a nonzero answer
  int n_resets;
  int n_reset_busy;  // accesses in flight or row operations outstanding at a reset
  // Cluster quiesce: in progress (request raised until the acknowledge fell), the rollback Sets
  // seen per hart meanwhile (count and the bit of the last one), the hart clock held, outcomes.
  bit [NumClusters-1:0] qs_active;
  bit [NumClusters-1:0] hart_clk_stop;
  int qs_sets[NumHarts];
  int qs_set_file[NumHarts];
  int qs_set_id[NumHarts];
  longint qs_take_time[NumHarts];  // time of the last answer taken at the port
  int n_qs;
  int n_qs_taken;  // the claim's answer was taken before the port closed
  int n_qs_rolled;  // not taken, rolled back by a Set
  int n_qs_dropped;  // not taken, the claim never reached the bank
  int n_qs_near;  // taken within NearAckCycles fabric cycles before the acknowledge rose
  // The quiesce seen at the ports (hart CSR channel unit page, "Clocks, resets, quiesce and
  // rollback"): qs_req_time, when the request rose; qs_closed, from the acknowledge's rise to the
  // request's fall, when the ports are closed (the acknowledge comes after the close or after
  // the stop time-out and the crossing reset; the release starts only with the request's fall).
  longint qs_req_time[NumClusters];
  bit [NumClusters-1:0] qs_closed;
  int n_qs_timeout;  // the hart clock stopped: the stop ended by its timeout

  function automatic void fail(string msg);
    $display("FAIL: %s (fabric cycle %0d, time %0t)", msg, fcyc, $time);
    $fatal(1, "tb_esk_csr_channel failed");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model: the registers of every file as the register specification defines them
  // ---------------------------------------------------------------------------------------------
  idvec_t           m_eip  [NumHarts] [Fph];
  idvec_t           m_eie  [NumHarts] [Fph];
  logic             m_del  [NumHarts] [Fph];
  logic   [IdW-1:0] m_thr  [NumHarts] [Fph];
  logic   [   63:0] m_hgeie[NumHarts];

  // Lowest set identity of a vector, 0 if none. While loops and no inlining keep the simulator
  // build small at tensor-array (a for loop over constant bounds is unrolled at every call).
  function automatic int lowest_id(idvec_t v);
    /* verilator no_inline_task */
    int          r;
    int          b;
    logic [63:0] w;
    r = 0;
    while (r < NumRows) begin
      w = v[r*64+:64];
      if (w != 0) begin
        b = 0;
        while (!w[b]) b++;
        return r * 64 + b;
      end
      r++;
    end
    return 0;
  endfunction

  function automatic int filt(int top, logic [IdW-1:0] thr);
    if (top == 0) return 0;
    if (thr != 0 && top >= int'(thr)) return 0;
    return top;
  endfunction

  function automatic int m_topei(int h, int f);
    return filt(lowest_id(m_eip[h][f] & m_eie[h][f]), m_thr[h][f]);
  endfunction

  function automatic logic [63:0] new_value(esk_pkg::esk_csr_op_e op, logic [63:0] old,
                                            logic [63:0] wd);
    case (op)
      esk_pkg::CsrOpWrite: return wd;
      esk_pkg::CsrOpSet:   return old | wd;
      esk_pkg::CsrOpClear: return old & ~wd;
      default:             return old;
    endcase
  endfunction

  // Expected effect of one access: the answer and the operations it may cause at the ports.
  typedef struct {
    logic [63:0] rdata;
    bit          error;
    int          bank_ops;  // row operations (0 or 1; a claim's Clear counts separately)
    int          ireg_min;  // interrupt-register accesses, at least and at most
    int          ireg_max;
    bit          claim_nz;  // a claim that must issue a Clear
    bit          hgeie_wr;
  } m_result_t;

  function automatic m_result_t model_access(int h, csr_req_t r);
    m_result_t        res;
    int               f;
    int               k;
    int               base;
    int               t;
    logic      [63:0] wd;
    logic      [63:0] old;
    logic      [63:0] nv;
    logic      [63:0] wm;
    idvec_t           vec;
    res = '{
        rdata: 64'd0,
        error: 1'b0,
        bank_ops: 0,
        ireg_min: 0,
        ireg_max: 0,
        claim_nz: 1'b0,
        hgeie_wr: 1'b0
    };
    wd = r.wdata & XlenMask;
    f = 0;
    if (r.csr == esk_pkg::CsrRegIreg || r.csr == esk_pkg::CsrRegTopei) begin
      if (r.priv == esk_pkg::PrivM) f = 0;
      else if (r.priv == esk_pkg::PrivS) f = 1;
      else if (r.priv == esk_pkg::PrivVs) begin
        if (r.vgein == 0 || int'(r.vgein) > NumGuests) res.error = 1'b1;
        else f = 1 + int'(r.vgein);
      end else res.error = 1'b1;  // priv encoding 3
    end
    if (res.error) return res;
    case (r.csr)
      esk_pkg::CsrRegIreg: begin
        if (r.isel == esk_pkg::IselEidelivery || r.isel == esk_pkg::IselEithreshold) begin
          res.ireg_min = 1;
          res.ireg_max = (r.op == esk_pkg::CsrOpSet || r.op == esk_pkg::CsrOpClear) ? 2 : 1;
          if (r.isel == esk_pkg::IselEidelivery) begin
            old         = 64'(m_del[h][f]);
            nv          = new_value(r.op, old, wd);
            m_del[h][f] = nv[0];
          end else begin
            old         = 64'(m_thr[h][f]);
            nv          = new_value(r.op, old, wd) & ThrMask;
            m_thr[h][f] = nv[IdW-1:0];
          end
          res.rdata = old;
        end else if (r.isel >= esk_pkg::IselEip0 && r.isel <= esk_pkg::IselEie63) begin
          k = int'(r.isel[5:0]);
          if (Xlen == 64 && k[0]) begin
            res.error = 1'b1;
          end else begin
            base = 32 * k;
            if (base < VecW) begin  // the register names identities of an existing row
              res.bank_ops = 1;
              vec          = r.isel[6] ? m_eie[h][f] : m_eip[h][f];
              wm           = XlenMask;
              if (k == 0) wm[0] = 1'b0;  // identity 0 is read-only zero
              if (Xlen == 32) old = {32'd0, vec[base+:32]};
              else old = vec[base+:64];
              old = old & wm;
              nv  = (new_value(r.op, old, wd) & wm) | (old & ~wm);
              if (Xlen == 32) vec[base+:32] = nv[31:0];
              else vec[base+:64] = nv;
              if (r.isel[6]) m_eie[h][f] = vec;
              else m_eip[h][f] = vec;
              res.rdata = old;
            end
          end
        end else begin
          res.error = 1'b1;
        end
      end
      esk_pkg::CsrRegTopei: begin
        t         = m_topei(h, f);
        res.rdata = (64'(t) << 16) | 64'(t);
        if (r.op != esk_pkg::CsrOpRead && t != 0) begin
          vec          = m_eip[h][f];
          vec[t]       = 1'b0;
          m_eip[h][f]  = vec;
          res.claim_nz = 1'b1;
        end
      end
      esk_pkg::CsrRegHgeip: begin
        if (r.op != esk_pkg::CsrOpRead) res.error = 1'b1;
        else begin
          for (int g = 1; g <= HgeW; g++) begin
            res.rdata[g] = m_del[h][1+g] && (m_topei(h, 1 + g) != 0);
          end
        end
      end
      default: begin  // hgeie
        res.rdata    = m_hgeie[h];
        m_hgeie[h]   = new_value(r.op, m_hgeie[h], wd) & HgeMask;
        res.hgeie_wr = (r.op != esk_pkg::CsrOpRead);
      end
    endcase
    if (res.error) res.rdata = 64'd0;
    res.rdata = res.rdata & XlenMask;
    return res;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Behavioural file bank and top-identity engine state
  // ---------------------------------------------------------------------------------------------
  idvec_t s_eip[NumHarts][Fph];
  idvec_t s_eie[NumHarts][Fph];
  logic s_del[NumHarts][Fph];
  logic [IdW-1:0] s_thr[NumHarts][Fph];
  int s_top1[NumHarts][Fph];  // unfiltered top of the store, one cycle old
  int s_top2[NumHarts][Fph];  // two cycles old: what top_id shows
  bit claim_pend[NumHarts][Fph];
  longint busy_from[NumHarts][Fph];
  longint busy_until[NumHarts][Fph];
  bit busy_drv[NumHarts][Fph];
  longint line_chg[NumHarts][NumGuests+3];  // time of the last change of each line
  logic line_drv[NumHarts][NumGuests+3];  // meip, seip, geip 1.., sgeip
  bit hge_busy[NumHarts];  // an hgeie write is between handshake and answer

  typedef struct {
    int                      hart;
    int                      file;
    int                      row;
    bit                      eie;
    esk_pkg::esk_bank_func_e func;
    logic [63:0]             data;
    logic [63:0]             mask;
    bit                      claim;
    int                      bank;
    longint                  due;
  } bank_op_t;
  bank_op_t bank_q[$];

  typedef struct {
    int hart;
    int file;
    int id;
  } ext_set_t;
  ext_set_t          ext_q            [       $];

  // Per hart counters of port operations, against the model's expectation.
  int                exp_bank         [NumHarts];
  int                acc_bank         [NumHarts];
  int                exp_ireg_min     [NumHarts];
  int                exp_ireg_max     [NumHarts];
  int                acc_ireg         [NumHarts];
  int                exp_clears       [NumHarts];
  int                acc_clears       [NumHarts];
  int                bank_out         [NumHarts];  // accepted, not answered

  // Bank port monitor state
  bit                bank_prev_stall;
  esk_bank_csr_req_t bank_prev_req;
  bit                bank_entry_claim;

  // ---------------------------------------------------------------------------------------------
  // Hart driver state
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    csr_req_t    req;
    bit          has_exp;
    logic [63:0] exp_rdata;
    bit          exp_error;
  } dir_t;
  dir_t      dq            [NumHarts] [$];
  bit        drv_valid     [NumHarts];
  bit        drv_rready    [NumHarts];
  csr_req_t  drv_req       [NumHarts];
  bit        in_flight     [NumHarts];
  bit        cur_is_claim  [NumHarts];
  bit        cur_dir       [NumHarts];
  dir_t      cur_d         [NumHarts];
  m_result_t cur_exp       [NumHarts];
  csr_req_t  cur_req       [NumHarts];
  longint    hs_time       [NumHarts];
  bit        seen_rvalid   [NumHarts];
  int        think         [NumHarts];
  bit        rsp_prev_stall[NumHarts];
  csr_rsp_t  rsp_prev      [NumHarts];

  function automatic csr_req_t mk_req(esk_pkg::esk_csr_op_e op, esk_pkg::esk_csr_reg_e csr,
                                      logic [1:0] priv, int vgein, logic [11:0] isel,
                                      logic [63:0] wdata);
    csr_req_t r;
    r.op    = op;
    r.csr   = csr;
    r.priv  = esk_pkg::esk_priv_e'(priv);
    r.vgein = 6'(vgein);
    r.isel  = isel;
    r.wdata = wdata;
    return r;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // One random access, weighted toward the registers that make claims happen.
  function automatic csr_req_t gen_req();
    /* verilator no_inline_task */
    csr_req_t                     r;
    int                           x;
    int                           k;
    int                           x2;
    esk_pkg::esk_csr_op_e         op;
    esk_pkg::esk_csr_reg_e        csr;
    logic                  [ 1:0] priv;
    int                           vgein;
    logic                  [11:0] isel;
    logic                  [63:0] wd;
    x = $urandom_range(0, 99);
    op = (x < 35) ? esk_pkg::CsrOpRead : (x < 60) ? esk_pkg::CsrOpWrite :
         (x < 80) ? esk_pkg::CsrOpSet : esk_pkg::CsrOpClear;
    x = $urandom_range(0, 99);
    csr = (x < 55) ? esk_pkg::CsrRegIreg : (x < 82) ? esk_pkg::CsrRegTopei :
          (x < 91) ? esk_pkg::CsrRegHgeip : esk_pkg::CsrRegHgeie;
    x = $urandom_range(0, 99);
    priv = (x < 35) ? 2'd0 : (x < 65) ? 2'd1 : (x < 96) ? 2'd2 : 2'd3;
    if (priv == 2'd2 && $urandom_range(0, 99) < 88) vgein = $urandom_range(1, NumGuests);
    else if ($urandom_range(0, 1) == 0) vgein = 0;
    else vgein = $urandom_range(0, 63);
    wd = rand64();
    x  = $urandom_range(0, 99);
    if (x < 10) begin
      isel = esk_pkg::IselEidelivery;
      if ($urandom_range(0, 1) == 0) wd = 64'($urandom_range(0, 3)) | (rand64() & 64'hF0);
    end else if (x < 20) begin
      isel = esk_pkg::IselEithreshold;
      if ($urandom_range(0, 99) < 60) wd = 64'($urandom_range(0, NumIds + 2));
      else if ($urandom_range(0, 1) == 0) wd = 64'd0;
    end else if (x < 84) begin
      // Mostly the registers of row 0, where the outside sets mostly land, so that claims
      // find enabled identities in every configuration.
      x2 = $urandom_range(0, 99);
      if (x2 < 50) k = $urandom_range(0, 1);
      else if (x2 < 88) k = $urandom_range(0, 2 * NumRows - 1);
      else k = $urandom_range(0, 63);
      isel = (x < 52) ? 12'(esk_pkg::IselEip0 + k) : 12'(esk_pkg::IselEie0 + k);
      if (x >= 52 && $urandom_range(0, 99) < 40) wd = '1;
      else if (x < 52 && $urandom_range(0, 99) < 60) wd = rand64() & rand64() & rand64();
    end else begin
      case ($urandom_range(
          0, 5
      ))
        0:       isel = 12'h071;
        1:       isel = 12'($urandom_range(12'h073, 12'h07F));
        2:       isel = 12'($urandom_range(0, 12'h06F));
        3:       isel = 12'($urandom_range(12'h100, 12'hFFF));
        4:       isel = ($urandom_range(0, 1) == 0) ? 12'h06F : 12'h100;
        default: isel = 12'($urandom_range(0, 12'hFFF));
      endcase
    end
    if (csr != esk_pkg::CsrRegIreg) isel = 12'($urandom());
    r = mk_req(op, csr, priv, vgein, isel, wd);
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------------------------
  // Power-on: every clock gives exactly two rising edges with the resets released (init_go),
  // then the resets fall again and the clocks run free (clk_run). See the power-on sequence in
  // the test sequence below.
  bit                 init_phase;
  bit                 init_go;
  bit                 init_pre;
  bit [NumClusters:0] init_pre_done;
  bit                 clk_run;
  bit [NumClusters:0] init_done;

  initial begin
    clk_fab = 1'b0;
    if (!$value$plusargs("fab_period_ps=%d", fab_ps)) fab_ps = RefFabPs;
    if (fab_ps % 2 != 0 || fab_ps < 200) begin
      $display("FAIL: fab_period_ps must be even and at least 200");
      $fatal(1, "bad plusarg");
    end
    // One rising edge in reset drives the testbench's outputs to their idle values.
    wait (init_pre);
    clk_fab = 1'b1;
    #(50);
    clk_fab                    = 1'b0;
    init_pre_done[NumClusters] = 1'b1;
    wait (init_go);
    #(10);
    repeat (2) begin
      clk_fab = 1'b1;
      #(50 * (NumClusters + 1));
      clk_fab = 1'b0;
      #(50 * (NumClusters + 1));
    end
    init_done[NumClusters] = 1'b1;
    wait (clk_run);
    #(2 * $urandom_range(1, fab_ps / 2));
    forever #(fab_ps / 2) clk_fab = ~clk_fab;
  end

  for (genvar gc = 0; gc < NumClusters; gc++) begin : gen_clk
    initial begin
      int p;
      clk_hart[gc] = 1'b0;
      if (!$value$plusargs("hart_period_ps=%d", p)) p = RefHartPs;
      // Clusters after the first run at unrelated periods near the first.
      p           = p + gc * 2 * 53;
      hart_ps[gc] = p;
      if (p % 2 != 0 || p < 200) begin
        $display("FAIL: hart_period_ps must be even and at least 200");
        $fatal(1, "bad plusarg");
      end
      wait (init_pre);
      clk_hart[gc] = 1'b1;
      #(50);
      clk_hart[gc]      = 1'b0;
      init_pre_done[gc] = 1'b1;
      wait (init_go);
      #(20 + 50 * gc);
      repeat (2) begin
        clk_hart[gc] = 1'b1;
        #(50 * (NumClusters + 1));
        clk_hart[gc] = 1'b0;
        #(50 * (NumClusters + 1));
      end
      init_done[gc] = 1'b1;
      wait (clk_run);
      #(2 * $urandom_range(1, p / 2));
      // hart_clk_stop holds the clock low (it stops only while low, as a clock gate does).
      forever begin
        #(p / 2);
        if (!hart_clk_stop[gc] || clk_hart[gc]) clk_hart[gc] = ~clk_hart[gc];
      end
    end
  end

  initial begin
    fcyc = 0;
  end

  // ---------------------------------------------------------------------------------------------
  // Reset of the testbench state (with the DUT's reset)
  // ---------------------------------------------------------------------------------------------
  function automatic void tb_state_reset();
    for (int h = 0; h < NumHarts; h++) begin
      for (int f = 0; f < Fph; f++) begin
        m_eip[h][f]      = '0;
        m_eie[h][f]      = '0;
        m_del[h][f]      = 1'b0;
        m_thr[h][f]      = '0;
        s_eip[h][f]      = '0;
        s_eie[h][f]      = '0;
        s_del[h][f]      = 1'b0;
        s_thr[h][f]      = '0;
        s_top1[h][f]     = 0;
        s_top2[h][f]     = 0;
        claim_pend[h][f] = 1'b0;
        busy_from[h][f]  = 0;
        busy_until[h][f] = 0;
        busy_drv[h][f]   = 1'b0;
      end
      for (int l = 0; l < NumGuests + 3; l++) line_drv[h][l] = 1'b0;
      m_hgeie[h]        = '0;
      hge_busy[h]       = 1'b0;
      exp_bank[h]       = 0;
      acc_bank[h]       = 0;
      exp_ireg_min[h]   = 0;
      exp_ireg_max[h]   = 0;
      acc_ireg[h]       = 0;
      exp_clears[h]     = 0;
      acc_clears[h]     = 0;
      bank_out[h]       = 0;
      in_flight[h]      = 1'b0;
      seen_rvalid[h]    = 1'b0;
      rsp_prev_stall[h] = 1'b0;
      drv_valid[h]      = 1'b0;
      think[h]          = $urandom_range(0, 4);
    end
    bank_q.delete();
    ext_q.delete();
    bank_prev_stall  = 1'b0;
    bank_entry_claim = 1'b0;
  endfunction


  function automatic int slowest_ps();
    int s;
    s = fab_ps;
    for (int c = 0; c < NumClusters; c++) if (hart_ps[c] > s) s = hart_ps[c];
    return s;
  endfunction

  // The fabric reset and every cluster reset asserted together (asynchronously, at a random
  // time), held, then released in random order, each a random time after the other, as the
  // crossing's reset rule allows.
  task automatic do_reset(bit at_once = 1'b0);
    int sp;
    sp          = slowest_ps();
    tb_rst      = 1'b1;
    line_chk_en = 1'b0;
    if (!at_once) #($urandom_range(0, sp));
    rst_fab_n  = 1'b0;
    rst_hart_n = '0;
    for (int h = 0; h < NumHarts; h++) if (in_flight[h] || bank_out[h] != 0) n_reset_busy++;
    tb_state_reset();
    for (int h = 0; h < NumHarts; h++) dq[h].delete();
    #(sp * $urandom_range(3, 8) + $urandom_range(0, sp));
    if ($urandom_range(0, 1) == 0) begin
      rst_fab_n = 1'b1;
      for (int c = 0; c < NumClusters; c++) begin
        #($urandom_range(0, 3 * sp));
        rst_hart_n[c] = 1'b1;
      end
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        #($urandom_range(0, 2 * sp));
        rst_hart_n[c] = 1'b1;
      end
      #($urandom_range(0, 3 * sp));
      rst_fab_n = 1'b1;
    end
    #(6 * sp);
    for (int h = 0; h < NumHarts; h++)
      for (int l = 0; l < NumGuests + 3; l++) line_chg[h][l] = $time;
    line_chk_en = 1'b1;
    tb_rst      = 1'b0;
    n_resets++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Fabric side: file bank row port, interrupt-register port, top identities, busy, lines
  // ---------------------------------------------------------------------------------------------
  function automatic bit hart_quiet(int h);
    // No access of hart h in flight or owed a Clear: an outside set then has a defined order
    // against the hart's accesses (before the next one).
    if (in_flight[h]) return 1'b0;
    if (exp_clears[h] != acc_clears[h] || bank_out[h] != 0) return 1'b0;
    for (int f = 0; f < Fph; f++) if (busy_drv[h][f] || claim_pend[h][f]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit file_busy(int h, int f, longint m);
    return claim_pend[h][f] || (m >= busy_from[h][f] && m < busy_until[h][f]);
  endfunction

  task automatic apply_bank_op(bank_op_t op);
    idvec_t        vec;
    logic   [63:0] old;
    logic   [63:0] nv;
    vec = op.eie ? s_eie[op.hart][op.file] : s_eip[op.hart][op.file];
    old = vec[op.row*64+:64];
    case (op.func)
      esk_pkg::BankFuncWrite: nv = (old & ~op.mask) | (op.data & op.mask);
      esk_pkg::BankFuncSet:   nv = old | (op.data & op.mask);
      esk_pkg::BankFuncClear: nv = old & ~(op.data & op.mask);
      default:                nv = old;
    endcase
    vec[op.row*64+:64] = nv;
    if (op.eie) s_eie[op.hart][op.file] = vec;
    else s_eip[op.hart][op.file] = vec;
    bank_rsp.hart  <= HartW'(op.hart);
    bank_rsp.rdata <= old;
    bank_rsp_valid <= 1'b1;
    bank_out[op.hart]--;
    if (op.claim) begin
      claim_pend[op.hart][op.file] = 1'b0;
      acc_clears[op.hart]++;
      // The Clear's event is in this cycle; busy drops two cycles later, or after a rescan.
      busy_from[op.hart][op.file] = fcyc;
      busy_until[op.hart][op.file] = fcyc + 2 +
          (($urandom_range(0, 1) == 0) ? 64'd0 : 64'($urandom_range(1, 8)));
    end else if ((op.func == esk_pkg::BankFuncWrite || op.func == esk_pkg::BankFuncClear) &&
                 $urandom_range(
            0, 1
        ) == 0) begin
      // A clearing row operation may start a rescan: busy shows within two cycles of the event.
      busy_from[op.hart][op.file]  = fcyc + longint'($urandom_range(1, 2));
      busy_until[op.hart][op.file] = busy_from[op.hart][op.file] + longint'($urandom_range(1, 6));
    end
  endtask

  always @(posedge clk_fab) begin : fabric
    logic     [      IdW-1:0]          thr_prev [NumHarts] [Fph];
    logic                              del_prev [NumHarts] [Fph];
    logic     [      Fph-1:0][IdW-1:0] top_nxt  [NumHarts];
    logic     [      Fph-1:0]          busy_nxt [NumHarts];
    logic     [NumGuests-1:0]          geip_nxt [NumHarts];
    logic     [ NumHarts-1:0]          meip_nxt;
    logic     [ NumHarts-1:0]          seip_nxt;
    bank_op_t                          op;
    int                                h;
    int                                f;
    int                                t;
    int                                pick;
    bit                                taken;
    logic                              l;
    logic     [         63:0]          dm;
    logic     [        127:0]          rnd;
    fcyc = fcyc + 1;
    if (fcyc > WatchdogCycles) fail("watchdog: the test did not finish");
    if (rst_fab_sync_n !== 1'b1 || init_phase) begin
      drive_idle_inputs_fab();
    end else begin
      for (int hh = 0; hh < NumHarts; hh++)
      for (int ff = 0; ff < Fph; ff++) begin
        thr_prev[hh][ff] = s_thr[hh][ff];
        del_prev[hh][ff] = s_del[hh][ff];
      end
      // Claim notice: the first cycle of a claim's Clear on bank_req_o.
      if (claim_valid === 1'b1) begin
        h = int'(claim_hart);
        f = int'(claim_file);
        if (bank_valid !== 1'b1) fail("claim notice without a request on bank_req_o");
        if (bank_prev_stall) fail("claim notice in a later cycle of a stalled request");
        if (h >= NumHarts || f >= Fph) fail("claim notice names no file");
        if (int'(bank_req.hart) != h || int'(bank_req.file) != f)
          fail("claim notice names another file than the Clear on bank_req_o");
        if (bank_req.func != esk_pkg::BankFuncClear || bank_req.eie)
          fail("claim notice with a request that is not an eip Clear");
        dm = req_row_data(bank_req) & req_row_mask(bank_req);
        if (dm == 0 || (dm & (dm - 1)) != 0) fail("claim Clear is not one eip bit");
        if (busy_drv[h][f]) fail("claim notice while top_busy of the file is high");
        t = filt(lowest_id(s_eip[h][f] & s_eie[h][f]), s_thr[h][f]);
        if (t == 0) fail("claim notice while the file's top identity is 0");
        if (int'(bank_req.row) * 64 + $clog2(dm) != t)
          fail($sformatf(
               "claim clears identity %0d, top identity is %0d",
               int'(bank_req.row) * 64 + $clog2(
                   dm
               ),
               t
               ));
        if (acc_clears[h] + (claim_pend[h][f] ? 1 : 0) >= exp_clears[h])
          fail("claim notice without an answered claim that needs a Clear");
        claim_pend[h][f] = 1'b1;
        bank_entry_claim = 1'b1;
      end
      // Bank port: hold rule and acceptance.
      if (bank_prev_stall) begin
        if (bank_valid !== 1'b1) fail("bank_valid_o dropped before ready");
        if (bank_req !== bank_prev_req) fail("bank_req_o changed before ready");
      end
      if (bank_valid === 1'b1 && bank_ready === 1'b1) begin
        op.hart  = int'(bank_req.hart);
        op.file  = int'(bank_req.file);
        op.row   = int'(bank_req.row);
        op.eie   = bank_req.eie;
        op.func  = bank_req.func;
        op.data  = req_row_data(bank_req);
        op.mask  = req_row_mask(bank_req);
        op.claim = bank_entry_claim;
        if (op.hart >= NumHarts || op.file >= Fph || op.row >= NumRows)
          fail("bank request names no row");
        if (^bank_req === 1'bx) fail("bank request payload unknown");
        if (bank_out[op.hart] != 0) fail("second row operation of one hart outstanding");
        if (!op.claim && qs_active[op.hart/Hpc] && acc_bank[op.hart] >= exp_bank[op.hart]) begin
          // A rollback's Set during a quiesce: judged when the quiesce is acknowledged.
          dm = op.data & op.mask;
          if (op.func != esk_pkg::BankFuncSet || op.eie || dm == 0 || (dm & (dm - 1)) != 0)
            fail($sformatf("hart %0d: row operation during a quiesce that is no rollback", op.hart
                 ));
          qs_sets[op.hart]++;
          qs_set_file[op.hart] = op.file;
          qs_set_id[op.hart]   = op.row * 64 + $clog2(dm);
        end else if (!op.claim) begin
          acc_bank[op.hart]++;
          if (acc_bank[op.hart] > exp_bank[op.hart])
            fail($sformatf("hart %0d: row operation that no access needs", op.hart));
        end
        op.bank = int'(esk_pkg::row_bank(Cfg, esk_pkg::row_key(Cfg, op.hart, op.file, op.row)));
        op.due  = fcyc + longint'($urandom_range(1, bank_lat_max));
        bank_out[op.hart]++;
        bank_q.push_back(op);
        n_bank_ops++;
        bank_entry_claim = 1'b0;
        bank_prev_stall  = 1'b0;
      end else begin
        bank_prev_stall = (bank_valid === 1'b1);
        bank_prev_req   = bank_req;
        if (bank_valid !== 1'b1) bank_entry_claim = 1'b0;
      end
      // Bank answers: in order per bank, at most one per cycle.
      pick = -1;
      for (int i = 0; i < bank_q.size() && pick < 0; i++) begin
        if (bank_q[i].due <= fcyc) begin
          taken = 1'b1;
          for (int j = 0; j < i; j++) if (bank_q[j].bank == bank_q[i].bank) taken = 1'b0;
          if (taken && $urandom_range(0, 3) != 0) pick = i;
        end
      end
      if (pick >= 0) begin
        op = bank_q[pick];
        bank_q.delete(pick);
        apply_bank_op(op);
      end else begin
        bank_rsp_valid <= 1'b0;
        rnd = {rand64(), rand64()};
        bank_rsp <= rnd[$bits(esk_bank_csr_rsp_t)-1:0];
      end
      // Interrupt-register port: answer one cycle after the request with the old value.
      if (ireg_valid === 1'b1) begin
        h = int'(ireg_req.hart);
        f = int'(ireg_req.file);
        if (h >= NumHarts || f >= Fph) fail("interrupt-register request names no file");
        acc_ireg[h]++;
        n_ireg_ops++;
        if (acc_ireg[h] > exp_ireg_max[h])
          fail($sformatf("hart %0d: interrupt-register access that no access needs", h));
        ireg_rsp.hart <= HartW'(h);
        if (ireg_req.sel == esk_pkg::IregEidelivery) begin
          ireg_rsp.rdata <= 32'(s_del[h][f]);
          if (ireg_req.we) s_del[h][f] = ireg_req.wdata[0];
        end else begin
          ireg_rsp.rdata <= 32'(s_thr[h][f]);
          if (ireg_req.we) s_thr[h][f] = ireg_req.wdata[IdW-1:0];
        end
        ireg_rsp_valid <= 1'b1;
      end else begin
        ireg_rsp_valid <= 1'b0;
        rnd = {rand64(), rand64()};
        ireg_rsp <= rnd[$bits(esk_ireg_rsp_t)-1:0];
      end
      // Outside sets (messages) to files of quiet harts, applied to the store and the model.
      if (!tb_rst) begin
        if (ext_q.size() > 0) begin
          if (hart_quiet(ext_q[0].hart)) begin
            apply_ext_set(ext_q[0].hart, ext_q[0].file, ext_q[0].id);
            void'(ext_q.pop_front());
          end
        end else if (rand_mode && $urandom_range(0, 99) < ext_set_pct) begin
          h = $urandom_range(0, NumHarts - 1);
          if (hart_quiet(h))
            apply_ext_set(h, $urandom_range(0, Fph - 1), ($urandom_range(0, 99
                          ) < 60) ? $urandom_range(1, 63) : $urandom_range(1, NumIds));
        end
      end
      // Outputs of the top-identity engine: top two cycles after the store, threshold and
      // eidelivery one cycle after their write, busy from the cycle after a claim notice.
      for (int hh = 0; hh < NumHarts; hh++) begin
        for (int ff = 0; ff < Fph; ff++) begin
          busy_drv[hh][ff] = file_busy(hh, ff, fcyc);
          t                = filt(s_top2[hh][ff], thr_prev[hh][ff]);
          if (busy_drv[hh][ff]) begin
            top_nxt[hh][ff] = IdW'($urandom());
            l               = 1'b0;
          end else begin
            top_nxt[hh][ff] = IdW'(t);
            l               = del_prev[hh][ff] && t != 0;
          end
          busy_nxt[hh][ff] = busy_drv[hh][ff];
          if (ff == 0) meip_nxt[hh] = l;
          else if (ff == 1) seip_nxt[hh] = l;
          else geip_nxt[hh][ff-2] = l;
          if (line_drv[hh][ff] != l) begin
            line_chg[hh][ff] = $time;
            n_line_changes++;
          end
          line_drv[hh][ff] = l;
        end
        // sgeip as the fabric computes it from the lines and the model's hgeie.
        l = 1'b0;
        for (int g = 1; g <= HgeW; g++) l = l | (geip_nxt[hh][g-1] & m_hgeie[hh][g]);
        if (line_drv[hh][NumGuests+2] != l || hge_busy[hh]) line_chg[hh][NumGuests+2] = $time;
        line_drv[hh][NumGuests+2] = l;
        for (int ff = 0; ff < Fph; ff++) begin
          s_top2[hh][ff] = s_top1[hh][ff];
          s_top1[hh][ff] = lowest_id(s_eip[hh][ff] & s_eie[hh][ff]);
        end
      end
      top_id     <= top_nxt;
      top_busy   <= busy_nxt;
      geip       <= geip_nxt;
      meip       <= meip_nxt;
      seip       <= seip_nxt;
      bank_ready <= ($urandom_range(0, 99) < bank_ready_pct);
      // cluster_idle_o is low while an access of the cluster is outstanding at its hart port
      // (seen within one hart cycle and a few fabric cycles of the handshake).
      for (int hh = 0; hh < NumHarts; hh++) begin
        if (in_flight[hh] && !tb_rst && !qs_active[hh/Hpc] &&
            $time - hs_time[hh] > 64'(hart_ps[hh/Hpc] + 6 * fab_ps) &&
            cluster_idle[hh/Hpc] !== 1'b0)
          fail($sformatf("cluster_idle_o high while hart %0d has an access outstanding", hh));
      end
    end
  end

  task automatic drive_idle_inputs_fab();
    for (int h = 0; h < NumHarts; h++) begin
      top_id[h]   <= '0;
      top_busy[h] <= '0;
      geip[h]     <= '0;
    end
    meip           <= '0;
    seip           <= '0;
    bank_rsp_valid <= 1'b0;
    ireg_rsp_valid <= 1'b0;
    bank_ready     <= 1'b0;
  endtask

  function automatic void apply_ext_set(int h, int f, int id);
    idvec_t v;
    v           = s_eip[h][f];
    v[id]       = 1'b1;
    s_eip[h][f] = v;
    v           = m_eip[h][f];
    v[id]       = 1'b1;
    m_eip[h][f] = v;
    n_ext_sets++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Hart side: drivers, answer checks, lines
  // ---------------------------------------------------------------------------------------------
  task automatic hart_step(int h);
    int               c;
    bit               rv;
    bit               qr;
    bit               hs;
    int               lat;
    csr_rsp_t         rsp;
    csr_req_t         r;
    logic     [127:0] rnd;
    c = h / Hpc;
    if (init_phase) begin
      drv_valid[h]  = 1'b0;
      drv_rready[h] = 1'b0;
      return;
    end
    rv  = (hart_rsp_valid[h] === 1'b1);
    qr  = (hart_req_ready[h] === 1'b1);
    rsp = hart_rsp[h];
    if (rst_fab_n !== 1'b1 || rst_hart_n[c] !== 1'b1) begin
      if (qr) fail($sformatf("hart %0d: request ready while in reset", h));
      if (rv) fail($sformatf("hart %0d: response valid while in reset", h));
    end
    // Response channel checks. An offered answer stays until taken; only the crossing reset of
    // a quiesce may withdraw one, and that comes StopTimeout fabric cycles after the quiesce
    // request at the earliest (the stop time-out; the close itself never withdraws an answer).
    if (rsp_prev_stall[h] && !(qs_active[c] && !rv &&
                               $time - qs_req_time[c] >= 64'(StopTimeout) * 64'(fab_ps))) begin
      if (!rv) fail($sformatf("hart %0d: response valid dropped before ready", h));
      if (rsp !== rsp_prev[h]) fail($sformatf("hart %0d: response changed before ready", h));
    end
    if (qs_closed[c] && (rv || qr))
      fail($sformatf("hart %0d: handshake offered after the quiesce acknowledge", h));
    // Extra assertion on the design's port enable (not a judgement of the ports).
    if (qs_active[c] && i_dut.port_en_q[c] !== 1'b1 && (rv || qr))
      fail($sformatf("hart %0d: handshake offered while the quiesce has closed the port", h));
    if (rv && !in_flight[h]) fail($sformatf("hart %0d: response without an access", h));
    if (qr && in_flight[h])
      fail($sformatf("hart %0d: request ready with an access outstanding", h));
    if (rv && !seen_rvalid[h]) begin
      seen_rvalid[h] = 1'b1;
      lat            = int'(($time - hs_time[h]) / longint'(hart_ps[c]));
      if (cur_is_claim[h]) begin
        if (perf_mode) begin
          perf_count++;
          if (lat > perf_worst) perf_worst = lat;
        end
        if (lat > claim_worst_any) claim_worst_any = lat;
      end
    end
    if (rv && drv_rready[h]) begin
      check_answer(h, rsp);
      qs_take_time[h]   = $time;
      in_flight[h]      = 1'b0;
      hge_busy[h]       = 1'b0;
      rsp_prev_stall[h] = 1'b0;
      think[h]          = $urandom_range(0, think_max);
    end else begin
      rsp_prev_stall[h] = rv;
      rsp_prev[h]       = rsp;
    end
    // Request channel.
    hs = drv_valid[h] && qr;
    if (hs) begin
      r = cur_req[h];
      cur_exp[h] = model_access(h, r);
      in_flight[h] = 1'b1;
      seen_rvalid[h] = 1'b0;
      hs_time[h] = $time;
      cur_is_claim[h]  = (r.csr == esk_pkg::CsrRegTopei) && (r.op != esk_pkg::CsrOpRead) &&
                         !cur_exp[h].error;
      hge_busy[h] = cur_exp[h].hgeie_wr;
      exp_bank[h] += cur_exp[h].bank_ops;
      exp_ireg_min[h] += cur_exp[h].ireg_min;
      exp_ireg_max[h] += cur_exp[h].ireg_max;
      if (cur_exp[h].claim_nz) begin
        exp_clears[h]++;
        n_claim_nz++;
      end else if (cur_is_claim[h]) n_claim_zero++;
      drv_valid[h] = 1'b0;
      n_access++;
    end
    if (!drv_valid[h] && !in_flight[h]) begin
      if (think[h] > 0) think[h]--;
      else if (dq[h].size() > 0) begin
        cur_d[h]     = dq[h].pop_front();
        cur_dir[h]   = 1'b1;
        cur_req[h]   = cur_d[h].req;
        drv_valid[h] = 1'b1;
      end else if (rand_mode && rand_budget[h] > 0) begin
        rand_budget[h]--;
        cur_dir[h]   = 1'b0;
        cur_req[h]   = gen_req();
        drv_valid[h] = 1'b1;
      end
    end
    rnd           = {rand64(), rand64()};
    drv_req[h]    = drv_valid[h] ? cur_req[h] : rnd[$bits(csr_req_t)-1:0];
    drv_rready[h] = ($urandom_range(0, 99) < rsp_ready_pct);
  endtask

  function automatic string req_str(csr_req_t r);
    return $sformatf(
        "{op %0d csr %0d priv %0d vgein %0d isel 0x%03h wdata 0x%016h}",
        r.op,
        r.csr,
        r.priv,
        r.vgein,
        r.isel,
        r.wdata
    );
  endfunction

  function automatic void check_answer(int h, csr_rsp_t rsp);
    m_result_t e;
    e = cur_exp[h];
    if (^rsp === 1'bx) fail($sformatf("hart %0d: answer unknown", h));
    if (rsp.error !== e.error || rsp.rdata !== e.rdata)
      fail($sformatf(
           "hart %0d: access %s answered error %0b rdata %h, expected error %0b rdata %h",
           h,
           req_str(
               cur_req[h]
           ),
           rsp.error,
           rsp.rdata,
           e.error,
           e.rdata
           ));
    if (cur_dir[h] && cur_d[h].has_exp &&
        (rsp.error !== cur_d[h].exp_error || rsp.rdata !== cur_d[h].exp_rdata))
      fail($sformatf(
           "hart %0d: directed access %s answered error %0b rdata %h, expected %0b %h",
           h,
           req_str(
               cur_req[h]
           ),
           rsp.error,
           rsp.rdata,
           cur_d[h].exp_error,
           cur_d[h].exp_rdata
           ));
    if (rsp.error) n_error++;
    if (cur_req[h].csr == esk_pkg::CsrRegHgeip && rsp.rdata != 0) n_hgeip_nz++;
    if (e.claim_nz && cur_req[h].priv == esk_pkg::PrivVs) n_claim_guest++;
  endfunction

  // Lines at the hart port: a fabric-side value held for 3 hart cycles (sgeip: and one fabric
  // cycle) is at the port; checked at the falling edge, after the last rising edge's update.
  function automatic void line_check(int h);
    int     c;
    longint last_edge;
    longint win;
    logic   o;
    c = h / Hpc;
    // The line synchronizers are reset by the cluster's own reset only (hart CSR channel unit
    // page, "Clocks, resets, quiesce and rollback"): a quiesce does not reset them, so the lines
    // are judged through it; a stopped hart clock gives no falling edge, so no check.
    if (!line_chk_en || tb_rst || rst_fab_n !== 1'b1 || rst_hart_n[c] !== 1'b1) return;
    last_edge = $time - 64'(hart_ps[c] / 2);
    for (int l = 0; l < NumGuests + 3; l++) begin
      win = longint'(3 * hart_ps[c]);
      if (l == 0) o = hart_meip[h];
      else if (l == 1) o = hart_seip[h];
      else if (l < NumGuests + 2) o = hart_geip[h][l-2];
      else begin
        o   = hart_sgeip[h];
        win = win + longint'(fab_ps);
      end
      if (last_edge - line_chg[h][l] >= win) n_line_checks++;
      if (last_edge - line_chg[h][l] >= win && o !== line_drv[h][l])
        fail($sformatf(
             "hart %0d: line %0d is %b at the hart port, %b at the fabric for 3 cycles",
             h,
             l,
             o,
             line_drv[h][l]
             ));
    end
  endfunction

  // One process per cluster drives its harts in turn (a while loop, so that the simulator build
  // holds one copy of the driver per cluster). The port's inputs are registers of that process.
  for (genvar gc = 0; gc < NumClusters; gc++) begin : gen_hart_cluster
    csr_req_t           req_q       [Hpc];
    logic     [Hpc-1:0] req_valid_q;
    logic     [Hpc-1:0] rsp_ready_q;
    always @(posedge clk_hart[gc]) begin
      int j;
      j = 0;
      while (j < Hpc) begin
        hart_step(gc * Hpc + j);
        req_q[j]       <= drv_req[gc*Hpc+j];
        req_valid_q[j] <= drv_valid[gc*Hpc+j];
        rsp_ready_q[j] <= drv_rready[gc*Hpc+j];
        j++;
      end
    end
    always @(negedge clk_hart[gc]) begin
      int j;
      j = 0;
      while (j < Hpc) begin
        line_check(gc * Hpc + j);
        j++;
      end
    end
    for (genvar gj = 0; gj < Hpc; gj++) begin : gen_port
      assign hart_req[gc*Hpc+gj]       = req_q[gj];
      assign hart_req_valid[gc*Hpc+gj] = req_valid_q[gj];
      assign hart_rsp_ready[gc*Hpc+gj] = rsp_ready_q[gj];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------------
  task automatic dpush(int h, csr_req_t r, bit has_exp = 1'b0, logic [63:0] exp_rdata = '0,
                       bit exp_error = 1'b0);
    dir_t d;
    d.req       = r;
    d.has_exp   = has_exp;
    d.exp_rdata = exp_rdata;
    d.exp_error = exp_error;
    dq[h].push_back(d);
  endtask

  function automatic bit all_quiet();
    for (int h = 0; h < NumHarts; h++) begin
      if (dq[h].size() != 0 || drv_valid[h] || in_flight[h]) return 1'b0;
      if (rand_mode && rand_budget[h] > 0) return 1'b0;
      if (!hart_quiet(h)) return 1'b0;
    end
    if (bank_q.size() != 0 || ext_q.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_quiet(string what);
    int n;
    n = 0;
    while (!all_quiet()) begin
      @(posedge clk_fab);
      n++;
      if (n > DrainLimit * 50) fail({"no quiescence after ", what});
    end
    repeat (20) @(posedge clk_fab);
    if (!all_quiet()) fail({"activity after quiescence: ", what});
  endtask

  // Port counters against the model once everything has drained.
  task automatic check_counts(string what);
    for (int h = 0; h < NumHarts; h++) begin
      if (acc_bank[h] != exp_bank[h])
        fail($sformatf(
             "%s: hart %0d made %0d row operations, expected %0d", what, h, acc_bank[h], exp_bank[h]
             ));
      if (acc_clears[h] != exp_clears[h])
        fail($sformatf(
             "%s: hart %0d made %0d claim Clears, expected %0d",
             what,
             h,
             acc_clears[h],
             exp_clears[h]
             ));
      if (acc_ireg[h] < exp_ireg_min[h] || acc_ireg[h] > exp_ireg_max[h])
        fail($sformatf(
             "%s: hart %0d made %0d interrupt-register accesses, expected %0d..%0d",
             what,
             h,
             acc_ireg[h],
             exp_ireg_min[h],
             exp_ireg_max[h]
             ));
    end
  endtask

  task automatic check_state(string what);
    for (int h = 0; h < NumHarts; h++) begin
      for (int f = 0; f < Fph; f++) begin
        if (s_eip[h][f] !== m_eip[h][f])
          fail($sformatf(
               "%s: eip of hart %0d file %0d is %h, expected %h",
               what,
               h,
               f,
               s_eip[h][f],
               m_eip[h][f]
               ));
        if (s_eie[h][f] !== m_eie[h][f])
          fail($sformatf(
               "%s: eie of hart %0d file %0d is %h, expected %h",
               what,
               h,
               f,
               s_eie[h][f],
               m_eie[h][f]
               ));
        if (s_del[h][f] !== m_del[h][f] || s_thr[h][f] !== m_thr[h][f])
          fail($sformatf("%s: eidelivery/eithreshold of hart %0d file %0d differ", what, h, f));
      end
    end
    check_counts(what);
    // Drained: every cluster reports idle.
    repeat (8) @(posedge clk_fab);
    repeat (4) @(posedge clk_hart[0]);
    repeat (8) @(posedge clk_fab);
    if (cluster_idle !== '1) fail({what, ": cluster_idle_o low after the drain"});
  endtask

  function automatic logic [1:0] priv_of(int f);
    return (f == 0) ? 2'd0 : (f == 1) ? 2'd1 : 2'd2;
  endfunction
  function automatic int vgein_of(int f);
    return (f >= 2) ? f - 1 : 0;
  endfunction

  // Every register of every file reads its reset value.
  task automatic directed_reset_values();
    for (int h = 0; h < NumHarts; h += ((NumHarts > 4) ? 7 : 1)) begin
      for (int f = 0; f < Fph; f++) begin
        dpush(h, mk_req(
              esk_pkg::CsrOpRead,
              esk_pkg::CsrRegIreg,
              priv_of(
                  f
              ),
              vgein_of(
                  f
              ),
              esk_pkg::IselEidelivery,
              rand64()
              ), 1, 0, 0);
        dpush(h, mk_req(
              esk_pkg::CsrOpRead,
              esk_pkg::CsrRegIreg,
              priv_of(
                  f
              ),
              vgein_of(
                  f
              ),
              esk_pkg::IselEithreshold,
              rand64()
              ), 1, 0, 0);
        for (int k = 0; k < 64; k++) begin
          if (Xlen == 64 && k % 2 == 1) continue;
          dpush(h, mk_req(
                esk_pkg::CsrOpRead,
                esk_pkg::CsrRegIreg,
                priv_of(
                    f
                ),
                vgein_of(
                    f
                ),
                12'(esk_pkg::IselEip0 + k),
                rand64()
                ), 1, 0, 0);
          dpush(h, mk_req(
                esk_pkg::CsrOpRead,
                esk_pkg::CsrRegIreg,
                priv_of(
                    f
                ),
                vgein_of(
                    f
                ),
                12'(esk_pkg::IselEie0 + k),
                rand64()
                ), 1, 0, 0);
        end
        dpush(h, mk_req(
              esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, priv_of(f), vgein_of(f), 12'h0, rand64()),
              1, 0, 0);
        dpush(h, mk_req(
              esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, priv_of(f), vgein_of(f), 12'h0, rand64()),
              1, 0, 0);
      end
      dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeie, 2'd3, 0, 12'h0, 0), 1, 0, 0);
      dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeip, 2'd0, 0, 12'h0, 0), 1, 0, 0);
    end
    wait_quiet("reset values");
  endtask

  // Every select of 0x000..0x1FF and samples above, written with ones at each level; the
  // illegal ones answer error and zero. Then the other error classes.
  task automatic directed_errors();
    int          h;
    logic [11:0] s;
    bit          legal;
    h = NumHarts - 1;
    for (int i = 0; i < 512 + 64; i++) begin
      s = (i < 512) ? 12'(i) : 12'($urandom_range(512, 4095));
      legal = (s == esk_pkg::IselEidelivery) || (s == esk_pkg::IselEithreshold) ||
              (s >= esk_pkg::IselEip0 && s <= esk_pkg::IselEie63 && !(Xlen == 64 && s[0]));
      dpush(h, mk_req(
            esk_pkg::CsrOpWrite,
            esk_pkg::CsrRegIreg,
            2'($urandom_range(
                0, 2
            )),
            $urandom_range(
                1, NumGuests
            ),
            s,
            '1
            ), !legal, 0, !legal);
    end
    for (int i = 0; i < 16; i++) begin
      // priv encoding 3, VS with VGEIN 0 or above NumGuests, hgeip writes
      dpush(h, mk_req(
            esk_pkg::esk_csr_op_e'(i % 4), esk_pkg::CsrRegIreg, 2'd3, 1, esk_pkg::IselEidelivery, '1
            ), 1, 0, 1);
      dpush(h, mk_req(esk_pkg::esk_csr_op_e'(i % 4), esk_pkg::CsrRegTopei, 2'd3, 1, 0, '1), 1, 0,
            1);
      dpush(h, mk_req(
            esk_pkg::esk_csr_op_e'(i % 4), esk_pkg::CsrRegIreg, 2'd2, 0, 12'(esk_pkg::IselEie0), '1
            ), 1, 0, 1);
      dpush(h, mk_req(
            esk_pkg::esk_csr_op_e'(i % 4),
            esk_pkg::CsrRegTopei,
            2'd2,
            $urandom_range(
                NumGuests + 1, 63
            ),
            0,
            '1
            ), 1, 0, 1);
      dpush(h, mk_req(
            esk_pkg::esk_csr_op_e'(1 + i % 3),
            esk_pkg::CsrRegHgeip,
            2'($urandom_range(
                0, 3
            )),
            0,
            0,
            '1
            ), 1, 0, 1);
      // hgeie and hgeip ignore priv and vgein
      dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeip, 2'd3, 63, 0, '1));
      dpush(h, mk_req(esk_pkg::esk_csr_op_e'(i % 4), esk_pkg::CsrRegHgeie, 2'd3, 0, 0, rand64()));
    end
    wait_quiet("error sweep");
    check_state("error sweep");
  endtask

  // Claims in order, the threshold, a claim with top 0, on the supervisor file of one hart.
  task automatic directed_claims();
    int          h;
    logic [63:0] tv;
    h = 0;
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEithreshold, 0
          ));
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, 0));
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEie0, '1));
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, 12'(esk_pkg::IselEip0 + 1), 0
          ));
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, 12'(esk_pkg::IselEie0 + 1), 0
          ));
    wait_quiet("claim setup");
    ext_q.push_back('{hart: h, file: 1, id: 30});
    ext_q.push_back('{hart: h, file: 1, id: 9});
    ext_q.push_back('{hart: h, file: 1, id: 5});
    wait_quiet("claim sets");
    tv = (64'd5 << 16) | 64'd5;
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, 2'd1, 0, 0, '1), 1, tv, 0);
    dpush(h, mk_req(
          esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEithreshold, 64'd9), 1, 0,
          0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0), 1, tv, 0);
    dpush(h, mk_req(
          esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEithreshold, 64'd5), 1,
          64'd9, 0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0), 1, 0, 0);
    dpush(h, mk_req(esk_pkg::CsrOpSet, esk_pkg::CsrRegTopei, 2'd1, 0, 0, '1), 1, 0, 0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, 0), 1,
          (64'd1 << 5) | (64'd1 << 9) | (64'd1 << 30), 0);
    dpush(h, mk_req(esk_pkg::CsrOpClear, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEithreshold, '1
          ), 1, 64'd5, 0);
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0), 1, tv, 0);
    dpush(h, mk_req(esk_pkg::CsrOpClear, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0), 1,
          (64'd9 << 16) | 64'd9, 0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, 0), 1,
          64'd1 << 30, 0);
    dpush(h, mk_req(
          esk_pkg::CsrOpWrite,
          esk_pkg::CsrRegIreg,
          2'd1,
          0,
          esk_pkg::IselEidelivery,
          64'hFFFF_FFFF_FFFF_FFF3
          ), 1, 0, 0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEidelivery, 0),
          1, 1, 0);
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0), 1,
          (64'd30 << 16) | 64'd30, 0);
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0), 1, 0, 0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, 0), 1, 0,
          0);
    // Identity 0 is read-only zero; XLEN 32 upper data bits are ignored.
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, '1), 1, 0,
          0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, 0), 1,
          XlenMask & ~64'd1, 0);
    // hgeie: bits 1..HgeW only.
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegHgeie, 2'd0, 0, 0, '1), 1, 0, 0);
    dpush(h, mk_req(esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeie, 2'd0, 0, 0, 0), 1, HgeMask, 0);
    wait_quiet("directed claims");
    check_state("directed claims");
  endtask

  // Claim response time at an idle subsystem: one hart, enabled and pending identities, claims
  // after a long random pause.
  task automatic perf_claims();
    int h;
    perf_mode      = 1'b1;
    bank_ready_pct = 100;
    bank_lat_max   = 3;
    think_max      = 0;
    rsp_ready_pct  = 100;
    for (int hh = 0; hh < NumHarts; hh += ((NumHarts > 4) ? 9 : 1)) begin
      h = hh;
      for (int f = 0; f < 2; f++) begin
        dpush(h, mk_req(
              esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, priv_of(f), 0, esk_pkg::IselEithreshold, 0
              ));
        for (int k = 0; k < 2 * NumRows; k += ((Xlen == 64) ? 2 : 1))
        dpush(
            h, mk_req(
            esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, priv_of(f), 0, 12'(esk_pkg::IselEie0 + k), '1
            ));
      end
      wait_quiet("perf setup");
      for (int i = 0; i < 40; i++) begin
        ext_q.push_back('{hart: h, file: i % 2, id: $urandom_range(1, NumIds)});
        wait_quiet("perf set");
        // A pause of random length gives a random phase of the request against the fabric.
        repeat ($urandom_range(5, 40)) @(posedge clk_fab);
        dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, priv_of(i % 2), 0, 0, 0));
        wait_quiet("perf claim");
      end
    end
    perf_mode = 1'b0;
  endtask

  // Cluster quiesce while a claim of hart h (supervisor file) is in flight: the request raised
  // offset fabric cycles after the claim's handshake, or, with stop_clk, after its answer is at
  // the port (not taken) and the hart clock has been stopped. Judged when the acknowledge rises:
  // an answer taken at the port is never rolled back; one not taken leaves the identity pending,
  // by exactly one Set of its bit when the claim's Clear reached the bank, by none otherwise.
  task automatic quiesce_one(int h, int offset, bit stop_clk);
    int     c;
    int     n;
    int     idc;
    int     ready_keep;
    longint close_time;
    idvec_t v;
    c          = h / Hpc;
    ready_keep = rsp_ready_pct;
    ext_q.push_back('{hart: h, file: 1, id: $urandom_range(1, (NumIds < 31) ? NumIds : 31)});
    wait_quiet("quiesce set");
    qs_sets[h]      = 0;
    qs_take_time[h] = 0;
    if (stop_clk) rsp_ready_pct = 0;
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, 2'd1, 0, 0, 0));
    n = 0;
    while (!in_flight[h]) begin
      @(posedge clk_fab);
      if (++n > DrainLimit) fail("quiesce: the claim was not taken at the port");
    end
    if (!cur_is_claim[h] || !cur_exp[h].claim_nz) fail("quiesce: the access is no claim");
    idc = int'(cur_exp[h].rdata[15:0]);
    if (stop_clk) begin
      n = 0;
      while (hart_rsp_valid[h] !== 1'b1) begin
        @(posedge clk_fab);
        if (++n > DrainLimit) fail("quiesce: no answer at the port");
      end
      hart_clk_stop[c] = 1'b1;
      repeat (4) @(posedge clk_fab);
    end else begin
      repeat (offset) @(posedge clk_fab);
    end
    @(negedge clk_fab);
    qs_active[c]   = 1'b1;
    qs_req[c]      = 1'b1;
    qs_req_time[c] = $time;
    n              = 0;
    while (dut_quiesce_ack[c] !== 1'b1) begin
      @(posedge clk_fab);
      if (++n > DrainLimit) fail("quiesce: no acknowledge");
    end
    close_time   = $time;
    qs_closed[c] = 1'b1;
    n_qs++;
    if (!in_flight[h]) begin
      n_qs_taken++;
      if (qs_sets[h] != 0)
        fail($sformatf("quiesce: identity %0d rolled back although the hart took the answer", idc));
      if (close_time - qs_take_time[h] <= 64'(NearAckCycles * fab_ps)) n_qs_near++;
    end else begin
      // Not taken: the access ends with the crossing reset; the identity is pending again.
      in_flight[h]      = 1'b0;
      rsp_prev_stall[h] = 1'b0;
      v                 = m_eip[h][1];
      v[idc]            = 1'b1;
      m_eip[h][1]       = v;
      if (acc_clears[h] == exp_clears[h]) begin
        if (qs_sets[h] != 1 || qs_set_file[h] != 1 || qs_set_id[h] != idc)
          fail($sformatf(
               "quiesce: claim of %0d not taken, %0d rollback Sets (last %0d)",
               idc,
               qs_sets[h],
               qs_set_id[h]
               ));
        n_qs_rolled++;
      end else begin
        if (acc_clears[h] + 1 != exp_clears[h] || claim_pend[h][1])
          fail("quiesce: a claim's Clear still in flight at the acknowledge");
        exp_clears[h]--;
        if (qs_sets[h] != 0) fail("quiesce: a rollback Set for a claim that never cleared");
        n_qs_dropped++;
      end
    end
    if (stop_clk) begin
      if (n < StopTimeout)
        fail("quiesce with the hart clock stopped acknowledged before the stop timeout");
      n_qs_timeout++;
      hart_clk_stop[c] = 1'b0;
      // The line synchronizers held their values while the clock was stopped; they follow the
      // fabric again from the restart.
      for (int j = 0; j < Hpc; j++)
      for (int l = 0; l < NumGuests + 3; l++) line_chg[c*Hpc+j][l] = $time;
    end
    rsp_ready_pct = ready_keep;
    repeat ($urandom_range(0, 8)) @(posedge clk_fab);
    @(negedge clk_fab);
    qs_req[c]    = 1'b0;
    qs_closed[c] = 1'b0;
    n            = 0;
    while (dut_quiesce_ack[c] !== 1'b0) begin
      @(posedge clk_fab);
      if (++n > DrainLimit) fail("quiesce: the acknowledge does not fall");
    end
    for (int j = 0; j < Hpc; j++)
      for (int l = 0; l < NumGuests + 3; l++) line_chg[c*Hpc+j][l] = $time;
    qs_active[c] = 1'b0;
    wait_quiet("quiesce");
    check_state($sformatf("quiesce at offset %0d, stop_clk %0b", offset, stop_clk));
  endtask

  task automatic directed_quiesce();
    int h;
    h = NumHarts - 1;
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEithreshold, 0
          ));
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEip0, 0));
    dpush(h, mk_req(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, 2'd1, 0, esk_pkg::IselEie0, '1));
    wait_quiet("quiesce setup");
    for (int k = 0; k < 48; k++) begin
      rsp_ready_pct = (k % 3 == 0) ? 10 : (k % 3 == 1) ? 40 : 100;
      quiesce_one(h, k, 1'b0);
      if (k % 8 == 7) quiesce_one(h, 0, 1'b1);
    end
    rsp_ready_pct = 70;
    $display("quiesce: %0d, answer taken %0d (%0d within %0d fabric cycles of the acknowledge), %s",
             n_qs, n_qs_taken, n_qs_near, NearAckCycles,
             $sformatf("rolled back %0d, never cleared %0d, with the hart clock stopped %0d",
                       n_qs_rolled, n_qs_dropped, n_qs_timeout));
    if (n_qs_taken == 0 || n_qs_rolled == 0 || n_qs_near == 0 || n_qs_timeout == 0)
      fail("the quiesce sweep did not reach taken, rolled-back and near-the-stop answers");
  endtask

  task automatic set_random_knobs();
    think_max      = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 12);
    rsp_ready_pct  = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(20, 90);
    bank_ready_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(15, 90);
    bank_lat_max   = ($urandom_range(0, 2) == 0) ? 3 : $urandom_range(1, 16);
    ext_set_pct    = $urandom_range(2, 30);
  endtask

  task automatic random_phase(int per_hart, bit with_reset);
    int sp;
    set_random_knobs();
    for (int h = 0; h < NumHarts; h++) rand_budget[h] = per_hart;
    rand_mode = 1'b1;
    if (with_reset) begin
      sp = slowest_ps();
      // Reset at a random time under traffic.
      #($urandom_range(20, 20 + per_hart * 3) * sp);
      do_reset();
      for (int h = 0; h < NumHarts; h++) rand_budget[h] = per_hart / 4;
    end
    wait_quiet("random phase");
    rand_mode = 1'b0;
  endtask

  int accesses;
  int phases;
  initial begin
    $display("tb_esk_csr_channel: %0d harts in %0d clusters, %0d guests, %0d identities, XLEN %0d",
             NumHarts, NumClusters, NumGuests, NumIds, Xlen);
    if (!$value$plusargs("accesses=%d", accesses)) accesses = (NumHarts > 4) ? 60 : 600;
    phases          = (NumHarts > 4) ? 3 : 8;
    tb_rst          = 1'b1;
    line_chk_en     = 1'b0;
    rand_mode       = 1'b0;
    perf_mode       = 1'b0;
    think_max       = 3;
    rsp_ready_pct   = 70;
    bank_ready_pct  = 70;
    bank_lat_max    = 6;
    ext_set_pct     = 10;
    perf_worst      = 0;
    perf_count      = 0;
    claim_worst_any = 0;
    n_access        = 0;
    n_error         = 0;
    n_claim_nz      = 0;
    n_claim_zero    = 0;
    n_bank_ops      = 0;
    n_ireg_ops      = 0;
    n_ext_sets      = 0;
    n_line_changes  = 0;
    n_line_checks   = 0;
    n_hgeip_nz      = 0;
    n_claim_guest   = 0;
    n_resets        = 0;
    n_reset_busy    = 0;
    qs_active       = '0;
    qs_closed       = '0;
    foreach (qs_req_time[k]) qs_req_time[k] = 0;
    qs_req        = '0;
    hart_clk_stop = '0;
    n_qs          = 0;
    n_qs_taken    = 0;
    n_qs_rolled   = 0;
    n_qs_dropped  = 0;
    n_qs_near     = 0;
    n_qs_timeout  = 0;
    for (int h = 0; h < NumHarts; h++) begin
      rand_budget[h]  = 0;
      drv_rready[h]   = 1'b0;
      hs_time[h]      = 0;
      cur_is_claim[h] = 1'b0;
    end
    tb_state_reset();
    // Two-state start: reset high, then low, then high.
    rst_fab_n     = 1'b1;
    rst_hart_n    = '1;
    // Power-on. The resets fall at 1 ps (an edge for every flop reset directly by them); the
    // reset synchronizers inside the channel may start at a random 0 and then never give their
    // flops a falling edge in simulation. So the resets are released for exactly two rising
    // edges of every clock (the synchronizers rise at the second, before any flop they reset
    // has seen a clock edge out of reset) and fall again, which gives every derived reset a
    // falling edge. The testbench ignores the DUT's outputs meanwhile.
    init_phase    = 1'b1;
    init_go       = 1'b0;
    clk_run       = 1'b0;
    init_done     = '0;
    init_pre      = 1'b0;
    init_pre_done = '0;
    #1;
    rst_fab_n  = 1'b0;
    rst_hart_n = '0;
    #1;
    init_pre = 1'b1;
    wait (init_pre_done == '1);
    #1;
    rst_fab_n  = 1'b1;
    rst_hart_n = '1;
    #1;
    init_go = 1'b1;
    wait (init_done == '1);
    #1;
    rst_fab_n  = 1'b0;
    rst_hart_n = '0;
    #1;
    init_phase = 1'b0;
    clk_run    = 1'b1;
    do_reset(1'b1);
    $display("clocks: fabric %0d ps, hart %0d ps (cluster 0)", fab_ps, hart_ps[0]);
    directed_reset_values();
    $display("reset values: done");
    directed_errors();
    $display("error sweep: done");
    directed_claims();
    $display("directed claims: done");
    perf_claims();
    $display("idle claims: %0d timed", perf_count);
    check_state("idle claims");
    directed_quiesce();
    for (int p = 0; p < phases; p++) begin
      random_phase(accesses, 1'b0);
      check_state($sformatf("random phase %0d", p));
      random_phase(accesses, 1'b1);
      check_state($sformatf("random phase %0d with reset", p));
    end
    random_phase(accesses, 1'b0);
    check_state("last random phase");
    // Read back every register of the first hart through the port (the model checks).
    for (int f = 0; f < Fph; f++) begin
      for (int k = 0; k < 2 * NumRows; k++) begin
        dpush(0, mk_req(
              esk_pkg::CsrOpRead,
              esk_pkg::CsrRegIreg,
              priv_of(
                  f
              ),
              vgein_of(
                  f
              ),
              12'(esk_pkg::IselEip0 + k),
              0
              ));
        dpush(0, mk_req(
              esk_pkg::CsrOpRead,
              esk_pkg::CsrRegIreg,
              priv_of(
                  f
              ),
              vgein_of(
                  f
              ),
              12'(esk_pkg::IselEie0 + k),
              0
              ));
      end
    end
    wait_quiet("read back");
    check_state("read back");
    $display("accesses %0d, errors %0d, claims %0d (top 0: %0d), row ops %0d, ireg ops %0d",
             n_access, n_error, n_claim_nz, n_claim_zero, n_bank_ops, n_ireg_ops);
    $display("outside sets %0d, resets under traffic %0d (accesses caught in flight %0d)",
             n_ext_sets, n_resets - 1, n_reset_busy);
    $display("line changes %0d, line samples checked %0d, hgeip nonzero %0d, guest claims %0d",
             n_line_changes, n_line_checks, n_hgeip_nz, n_claim_guest);
    if (perf_count == 0) fail("no claim was timed");
    if (n_line_changes < 20 || n_hgeip_nz == 0 || n_claim_guest == 0)
      fail("too few line changes, nonzero hgeip reads or guest claims for the test to count");
    if (n_claim_nz < 50 || n_error < 50) fail("too few claims or errors for the test to count");
    if (hart_ps[0] == RefHartPs && fab_ps == RefFabPs) begin
      $display("PERF claim_response %0d cycles target %0d", perf_worst, PerfTarget);
      if (perf_worst > PerfTarget)
        fail($sformatf("claim response took %0d hart cycles, target %0d", perf_worst, PerfTarget));
    end else begin
      $display(
          "claim_response %0d hart cycles at hart %0d ps / fabric %0d ps (target %0d at %0d/%0d)",
          perf_worst, hart_ps[0], fab_ps, PerfTarget, RefHartPs, RefFabPs);
    end
    $display("claim response under random traffic: worst %0d hart cycles", claim_worst_any);
    $display("PASS");
    $finish;
  end

endmodule

`default_nettype wire
