`default_nettype none
// tb_esk_top_identity: self-checking unit test of esk_top_identity, written from the architecture
// specification ("Interfaces", "Top identity", "Hart CSR channel and claims", "Latency budgets")
// and the register specification (eidelivery, eithreshold, topei, interrupt outputs).
// The testbench plays the file bank, the CSR engines and the IDC: a behavioural eip/eie store per
// (hart, file, row) takes random sets, CSR row writes and claim Clears and emits one row event per
// bank per cycle; rescan reads are answered in order per bank after a random latency under ready
// backpressure; claim notices and eidelivery/eithreshold accesses keep one access outstanding per
// hart; idc_meip_i/idc_seip_i are random. The reference (top, eithreshold, eidelivery) is the
// store's. Checks: top_id_o two cycles after each change whenever top_busy_o is low; the stable
// line (high while a deliverable identity exists with eidelivery 1, two cycles after the row event
// that made it so, or by the fall of top_busy_o after an interrupt-register write; rising only with
// one; exact while top_busy_o is low; low two cycles after eidelivery 0; changing only at clock
// edges); with eidelivery 0x40000000 the IDC line one cycle later, and 0 read back where it does
// not exist; top_busy_o through claims and rescans; the interrupt-register response; rescan
// valid and payload held until ready; rescan reads bounded by clearing operations; the next top
// after a claim at an idle bank (PERF next_top, target 12 fabric cycles). Directed scenarios,
// then constrained-random phases with a reset under traffic. Ends with PASS, or FAIL: reason and
// a non-zero exit. Seed: +verilator+seed+<n>.
`include "esk_typedef.svh"
`include "esk_cfg_default.svh"

module tb_esk_top_identity;

  localparam esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG;
  `ESK_TYPEDEF_ALL(Cfg)

  localparam int NumHarts = int'(Cfg.NumHarts);
  localparam int NumGuests = int'(Cfg.NumGuests);
  localparam int NumBanks = int'(Cfg.NumBanks);
  localparam int Fph = int'(esk_pkg::files_per_hart(Cfg));
  localparam int NumFiles = NumHarts * Fph;
  localparam int NumRows = int'(esk_pkg::rows_per_file(Cfg));
  localparam int IdW = int'(esk_pkg::id_w(Cfg));
  localparam int HartW = int'(esk_pkg::hart_w(Cfg));
  localparam int FileW = int'(esk_pkg::file_w(Cfg));
  localparam int RowW = int'(esk_pkg::row_w(Cfg));

  // Next top after a claim at an idle bank: the requirement's figure, in fabric cycles.
  localparam int PerfTarget = 12;
  // A change driven at clock edge q (valid in the cycle after it) is in the registered outputs
  // that the testbench samples at edge q + Lag: event or interrupt-register write in cycle E,
  // cache at E + 1, outputs at E + 2 (two cycles, architecture "Latency budgets").
  localparam int Lag = 3;
  // Longest time top_busy_o may stay high under the heaviest random traffic and backpressure.
  localparam int BusyLimit = 4000;
  // Longest drain of a phase once stimulus stops.
  localparam int DrainLimit = 6000;
  localparam int WatchdogCycles = 600000;
  // Smallest distance between the completion of one access of a hart and its next access
  // (the crossing round trip is longer than the engine's two-cycle output lag).
  localparam int HartGap = 3;
  localparam int NumHot = 3;
  localparam int NumIdcHarts = int'(Cfg.NumIdcHarts);
  localparam int NumIdcPorts = (NumIdcHarts > 0) ? NumIdcHarts : 1;
  // eidelivery value that selects the IDC line (register specification, eidelivery).
  localparam logic [31:0] EidelIdc = 32'h4000_0000;
  // An IDC line driven at clock edge q is in meip_o/seip_o sampled at edge q + IdcLag (one cycle).
  localparam int IdcLag = 2;
  // Depth of the per-cycle history rings (at least Lag + 2).
  localparam int Ring = 8;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                                                      clk;
  logic                                                      rst_n;
  esk_row_evt_t    [   NumBanks-1:0]                         row_evt;
  logic            [   NumBanks-1:0]                         row_evt_valid;
  esk_rescan_req_t                                           rescan_req;
  logic                                                      rescan_valid;
  logic                                                      rescan_ready;
  logic            [   NumBanks-1:0]                         rescan_free;
  logic                                                      claim_valid;
  logic            [      HartW-1:0]                         claim_hart;
  logic            [      FileW-1:0]                         claim_file;
  esk_ireg_req_t                                             ireg_req;
  logic                                                      ireg_valid;
  esk_ireg_rsp_t                                             ireg_rsp;
  logic                                                      ireg_rsp_valid;
  logic            [   NumHarts-1:0][      Fph-1:0][IdW-1:0] top_id;
  logic            [   NumHarts-1:0][      Fph-1:0]          top_busy;
  logic            [   NumHarts-1:0]                         meip;
  logic            [   NumHarts-1:0]                         seip;
  logic            [   NumHarts-1:0][NumGuests-1:0]          geip;
  logic                                                      idle;
  logic            [NumIdcPorts-1:0]                         idc_meip;
  logic            [NumIdcPorts-1:0]                         idc_seip;

  esk_top_identity #(
      .Cfg         (Cfg),
      .row_evt_t   (esk_row_evt_t),
      .rescan_req_t(esk_rescan_req_t),
      .ireg_req_t  (esk_ireg_req_t),
      .ireg_rsp_t  (esk_ireg_rsp_t)
  ) i_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .row_evt_i       (row_evt),
      .row_evt_valid_i (row_evt_valid),
      .rescan_req_o    (rescan_req),
      .rescan_valid_o  (rescan_valid),
      .rescan_ready_i  (rescan_ready),
      .rescan_free_i   (rescan_free),
      .claim_valid_i   (claim_valid),
      .claim_hart_i    (claim_hart),
      .claim_file_i    (claim_file),
      .ireg_req_i      (ireg_req),
      .ireg_valid_i    (ireg_valid),
      .ireg_rsp_o      (ireg_rsp),
      .ireg_rsp_valid_o(ireg_rsp_valid),
      .idc_meip_i      (idc_meip),
      .idc_seip_i      (idc_seip),
      .top_id_o        (top_id),
      .top_busy_o      (top_busy),
      .meip_o          (meip),
      .seip_o          (seip),
      .geip_o          (geip),
      .idle_o          (idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Bank model: operations queued per bank, applied when emitted
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OpSet    = 2'd0,
    OpCsr    = 2'd1,
    OpRescan = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e                kind;
    logic [15:0]             fi;
    logic [7:0]              row;
    logic                    eie;
    esk_pkg::esk_bank_func_e func;
    logic [63:0]             data;
    logic [63:0]             mask;
    logic                    claim;
    int                      ready;  // earliest clock edge at which the event is driven
  } op_t;

  op_t                    set_q          [NumBanks] [      $];
  op_t                    csr_q          [NumBanks] [      $];
  op_t                    rsc_q          [NumBanks] [      $];
  int                     rsc_last_ready [NumBanks];

  // Store and interrupt registers (the reference state)
  logic [           63:0] eip_s          [NumFiles] [NumRows];
  logic [           63:0] eie_s          [NumFiles] [NumRows];
  bit                     del_m          [NumFiles];
  // eidelivery is 0x40000000 (only in the M and S files of IDC harts)
  bit                     apl_m          [NumFiles];
  int                     thr_m          [NumFiles];
  int                     cur_top        [NumFiles];
  // eidelivery 1 and a deliverable identity (pending, enabled, passes eithreshold)
  bit                     cur_line       [NumFiles];
  // This cycle, an eidelivery or eithreshold write made the file deliverable.
  bit                     ireg_rise      [NumFiles];
  int                     snap_top       [NumFiles] [   Ring];
  bit                     snap_line      [NumFiles] [   Ring];
  bit                     snap_del       [NumFiles] [   Ring];
  bit                     snap_apl       [NumFiles] [   Ring];
  bit                     snap_ireg_rise [NumFiles] [   Ring];
  // IDC lines as driven at each clock edge
  logic [NumIdcPorts-1:0] idc_m_hist     [    Ring];
  logic [NumIdcPorts-1:0] idc_s_hist     [    Ring];
  logic [NumIdcPorts-1:0] idc_m_drv;
  logic [NumIdcPorts-1:0] idc_s_drv;
  // Line monitor: line seen at the previous edge as the file's own line (eidelivery 1), the
  // current deliverable run began with an interrupt-register write and the line has not been
  // high in it yet, and the number of cycles the line has stayed high after the last
  // deliverable identity went.
  bit                     prev_own       [NumFiles];
  bit                     late_ok        [NumFiles];
  int                     stale_run      [NumFiles];
  // Row summary as told by the events (what the engine can know)
  bit                     ev_ne          [NumFiles] [NumRows];
  bit                     ev_ne_prev     [NumFiles] [NumRows];
  int                     ev_ne_time     [NumFiles] [NumRows];

  // Per-file check state
  bit                     claim_open     [NumFiles];
  int                     claim_from     [NumFiles];
  int                     rsc_open       [NumFiles];
  int                     rsc_from       [NumFiles];
  int                     must_busy_until[NumFiles];
  int                     busy_run       [NumFiles];
  int                     clears         [NumFiles];
  int                     reads          [NumFiles];
  bit                     perf_pend      [NumFiles];
  int                     perf_p         [NumFiles];
  bit                     perf_meas      [NumFiles];

  // CSR engines, one access outstanding per hart
  typedef enum logic [1:0] {
    HIdle      = 2'd0,
    HWaitRow   = 2'd1,
    HWaitClear = 2'd2,
    HWaitBusy  = 2'd3
  } hst_e;

  typedef enum logic [1:0] {
    ActClaim = 2'd0,
    ActRow   = 2'd1,
    ActIreg  = 2'd2
  } act_kind_e;

  typedef struct packed {
    act_kind_e               kind;
    logic [7:0]              file;
    logic [7:0]              row;
    logic                    eie;
    esk_pkg::esk_bank_func_e func;
    logic [63:0]             data;
    logic [63:0]             mask;
    esk_pkg::esk_ireg_e      sel;
    logic                    we;
    logic [31:0]             wdata;
  } act_t;

  hst_e hst        [NumHarts];
  int   h_ready    [NumHarts];
  int   h_file     [NumHarts];
  int   h_wait_from[NumHarts];
  act_t hq         [NumHarts] [$];

  typedef struct packed {
    int               due;
    logic [HartW-1:0] hart;
    logic [31:0]      rdata;
  } ireg_exp_t;

  ireg_exp_t       ireg_exp_q       [     $];

  // Rescan port monitor
  bit              last_valid;
  bit              last_hs;
  esk_rescan_req_t last_req;
  bit              ready_drv;
  int              last_rsc_fi;
  int              last_rsc_row;

  // Knobs of the current phase
  bit              k_random;
  bit              k_perf;
  int              k_set_pm;
  int              k_act_pm;
  int              k_claim_w;
  int              k_row_w;
  int              k_ireg_w;
  int              k_ready_pm;
  int              k_gap_pm;
  int              k_rsc_min;
  int              k_rsc_lat;
  int              k_csr_lat;
  int              k_hot_pm;
  int              k_low_id_pm;
  int              k_idc_pm;
  int              hot              [NumHot];

  // Statistics (a check that never ran is a failure at the end)
  int              n_events;
  int              n_claims;
  int              n_top_checks;
  int              n_line_hi;
  int              n_busy_hi;
  int              n_ireg_rsp;
  int              n_rescans;
  int              n_bp;
  int              n_resets;
  int              n_perf;
  int              perf_worst;
  int              info_worst;
  int              n_unmarked;
  int              n_answer_empty;
  int              n_not_lowest;
  int              n_multi_evt;
  int              n_line_busy_hi;
  int              n_line_late_fall;
  int              n_line_late_rise;
  int              stale_worst;
  int              n_apl_checks;
  int              n_apl_hi;
  int              n_apl_lo;
  int              n_apl_rd;
  int              n_apl_refused;
  realtime         t_edge;

  int              cyc;
  bit              in_reset;
  bit              checking;
  int              reset_edge;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic void fail(input string msg);
    $display("FAIL: cycle %0d: %s", cyc, msg);
    $fatal(1, "FAIL: %s", msg);
  endfunction

  function automatic int lowest_bit(logic [63:0] v);
    for (int i = 0; i < 64; i++) begin
      if (v[i]) return i;
    end
    return -1;
  endfunction

  function automatic int ref_top(int fi);
    for (int r = 0; r < NumRows; r++) begin
      logic [63:0] pe;
      pe = eip_s[fi][r] & eie_s[fi][r];
      if (pe != 0) return r * 64 + lowest_bit(pe);
    end
    return 0;
  endfunction

  function automatic void update_ref(int fi);
    int t;
    t = ref_top(fi);
    if (thr_m[fi] != 0 && t >= thr_m[fi]) t = 0;
    cur_top[fi]  = t;
    cur_line[fi] = del_m[fi] && (t != 0);
  endfunction

  function automatic int bank_of(int fi, int row);
    return int
        '(esk_pkg::row_bank(Cfg, esk_pkg::row_key(Cfg, int'(fi / Fph), int'(fi % Fph), int'(row))));
  endfunction

  function automatic bit line_of(int fi);
    int h;
    int f;
    h = fi / Fph;
    f = fi % Fph;
    if (f == esk_pkg::FileM) return meip[h];
    if (f == esk_pkg::FileS) return seip[h];
    return geip[h][f-2];
  endfunction

  // eidelivery 0x40000000 exists in the M and S files of harts 0..NumIdcHarts-1 (register
  // specification, eidelivery).
  function automatic bit idc_file(int fi);
    int f;
    f = fi % Fph;
    return (fi / Fph) < NumIdcHarts && (f == esk_pkg::FileM || f == esk_pkg::FileS);
  endfunction

  function automatic logic [31:0] eidel_read(int fi);
    if (apl_m[fi]) return EidelIdc;
    return 32'(del_m[fi]);
  endfunction

  // The IDC line of an IDC file as driven at the edge whose history slot is k.
  function automatic bit idc_line_at(int fi, int k);
    int h;
    h = fi / Fph;
    if (!idc_file(fi)) return 1'b0;
    if (fi % Fph == esk_pkg::FileM) return idc_m_hist[k][h];
    return idc_s_hist[k][h];
  endfunction

  function automatic int rnd(int n);  // 0..n-1
    return (n <= 1) ? 0 : int'($urandom_range(n - 1));
  endfunction

  function automatic bit chance(int pm);
    return int'($urandom_range(999)) < pm;
  endfunction

  function automatic int pick_file();
    if (chance(k_hot_pm)) return hot[rnd(NumHot)];
    return rnd(NumFiles);
  endfunction

  // A random identity 1..NumIds, often low in its row and in a low row so that sets, claims and
  // clears meet in the same rows.
  function automatic int pick_id();
    int r;
    int b;
    r = chance(500) ? rnd((NumRows > 1) ? 2 : 1) : rnd(NumRows);
    b = chance(k_low_id_pm) ? rnd(8) : rnd(64);
    if (r == 0 && b == 0) b = 1;
    return r * 64 + b;
  endfunction

  function automatic logic [63:0] rnd64();
    return {$urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model reset (the file bank clears every row after reset)
  // ---------------------------------------------------------------------------------------------
  function automatic void model_reset();
    for (int b = 0; b < NumBanks; b++) begin
      set_q[b].delete();
      csr_q[b].delete();
      rsc_q[b].delete();
      rsc_last_ready[b] = 0;
    end
    for (int fi = 0; fi < NumFiles; fi++) begin
      for (int r = 0; r < NumRows; r++) begin
        eip_s[fi][r]      = '0;
        eie_s[fi][r]      = '0;
        ev_ne[fi][r]      = 1'b0;
        ev_ne_prev[fi][r] = 1'b0;
        ev_ne_time[fi][r] = 0;
      end
      del_m[fi]     = 1'b0;
      apl_m[fi]     = 1'b0;
      thr_m[fi]     = 0;
      cur_top[fi]   = 0;
      cur_line[fi]  = 1'b0;
      ireg_rise[fi] = 1'b0;
      prev_own[fi]  = 1'b0;
      late_ok[fi]   = 1'b0;
      stale_run[fi] = 0;
      for (int k = 0; k < Ring; k++) begin
        snap_top[fi][k]       = 0;
        snap_line[fi][k]      = 1'b0;
        snap_del[fi][k]       = 1'b0;
        snap_apl[fi][k]       = 1'b0;
        snap_ireg_rise[fi][k] = 1'b0;
      end
      claim_open[fi]      = 1'b0;
      claim_from[fi]      = 0;
      rsc_open[fi]        = 0;
      rsc_from[fi]        = 0;
      must_busy_until[fi] = -1;
      busy_run[fi]        = 0;
      clears[fi]          = 0;
      reads[fi]           = 0;
      perf_pend[fi]       = 1'b0;
      perf_p[fi]          = 0;
      perf_meas[fi]       = 1'b0;
    end
    for (int h = 0; h < NumHarts; h++) begin
      hst[h]         = HIdle;
      h_ready[h]     = 0;
      h_file[h]      = 0;
      h_wait_from[h] = 0;
      hq[h].delete();
    end
    ireg_exp_q.delete();
    last_valid = 1'b0;
    last_hs    = 1'b0;
    last_req   = '0;
    ready_drv  = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Apply one bank operation to the store; returns its row event
  // ---------------------------------------------------------------------------------------------
  function automatic esk_row_evt_t apply_op(op_t op);
    esk_row_evt_t        e;
    int                  fi;
    int                  r;
    int                  h;
    logic         [63:0] pe_old;
    logic         [63:0] pe_new;
    logic         [63:0] t;
    fi     = int'(op.fi);
    r      = int'(op.row);
    h      = fi / Fph;
    pe_old = eip_s[fi][r] & eie_s[fi][r];
    if (op.kind == OpSet) begin
      eip_s[fi][r] = eip_s[fi][r] | op.data;
    end else if (op.kind == OpCsr) begin
      t = op.eie ? eie_s[fi][r] : eip_s[fi][r];
      case (op.func)
        esk_pkg::BankFuncWrite: t = (t & ~op.mask) | (op.data & op.mask);
        esk_pkg::BankFuncSet:   t = t | (op.data & op.mask);
        esk_pkg::BankFuncClear: t = t & ~(op.data & op.mask);
        default:                ;
      endcase
      // The bit of identity 0 is read-only zero in eip and eie.
      if (r == 0) t[0] = 1'b0;
      if (op.eie) eie_s[fi][r] = t;
      else eip_s[fi][r] = t;
    end
    pe_new = eip_s[fi][r] & eie_s[fi][r];
    if ((pe_old & ~pe_new) != 0) clears[fi]++;
    e.hart     = HartW'(h);
    e.file     = FileW'(fi % Fph);
    e.row      = RowW'(r);
    e.rescan   = (op.kind == OpRescan);
    e.csr      = (op.kind == OpCsr);
    e.nonempty = (pe_new != 0);
    // first is the lowest set bit; for an empty row it is not defined, so it is random.
    e.first    = (pe_new != 0) ? 6'(lowest_bit(pe_new)) : 6'($urandom);
    if (ev_ne[fi][r] != e.nonempty) begin
      ev_ne_prev[fi][r] = ev_ne[fi][r];
      ev_ne_time[fi][r] = cyc;
    end
    ev_ne[fi][r] = e.nonempty;
    update_ref(fi);
    n_events++;
    // Completion of CSR operations and of rescan reads
    if (op.kind == OpCsr) begin
      if (op.claim) begin
        if (!claim_open[fi]) fail($sformatf("claim Clear of file %0d without a notice", fi));
        claim_open[fi] = 1'b0;
        if (must_busy_until[fi] < cyc + 2) must_busy_until[fi] = cyc + 2;
        hst[h]         = HWaitBusy;
        h_wait_from[h] = cyc + Lag;
      end else begin
        hst[h]     = HIdle;
        h_ready[h] = cyc + HartGap + rnd(4);
      end
    end else if (op.kind == OpRescan) begin
      rsc_open[fi]--;
      if (must_busy_until[fi] < cyc + 2) must_busy_until[fi] = cyc + 2;
      if (!e.nonempty) n_answer_empty++;
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sample the outputs at a clock edge (values of the cycle that ended) and check them
  // ---------------------------------------------------------------------------------------------
  function automatic void check_reset_outputs();
    if (top_id != '0 || top_busy != '0 || meip != '0 || seip != '0 || geip != '0)
      fail("outputs not zero during reset");
    if (rescan_valid || ireg_rsp_valid) fail("valid output during reset");
  endfunction

  function automatic void check_rescan_port();
    int fi;
    int row;
    int lo;
    bit hs;
    hs = rescan_valid && ready_drv;
    if (last_valid && !last_hs) begin
      if (!rescan_valid) fail("rescan_valid_o dropped before ready");
      if (rescan_req != last_req) fail("rescan_req_o changed before ready");
      n_bp++;
    end
    if (rescan_valid) begin
      if (int'(rescan_req.hart) >= NumHarts || int'(rescan_req.file) >= Fph
          || int'(rescan_req.row) >= NumRows)
        fail($sformatf("rescan request out of range: %p", rescan_req));
      if (idle) fail("idle_o high while a rescan read is offered");
    end
    if (hs) begin
      fi  = int'(rescan_req.hart) * Fph + int'(rescan_req.file);
      row = int'(rescan_req.row);
      reads[fi]++;
      n_rescans++;
      last_rsc_fi  = fi;
      last_rsc_row = row;
      // At most one rescan read per claim, eie clear or eip clear (architecture "Scheduling
      // rule"); clears[] counts every operation that removed a pending-and-enabled bit.
      if (reads[fi] > clears[fi])
        fail($sformatf(
             "file %0d: %0d rescan reads after only %0d clearing operations",
             fi,
             reads[fi],
             clears[fi]
             ));
      // Findings: the row should be marked in the summary the events gave (with the engine's
      // lag) and be the lowest marked row.
      if (!ev_ne[fi][row] && !(ev_ne_prev[fi][row] && ev_ne_time[fi][row] >= cyc - 5)) n_unmarked++;
      lo = -1;
      for (int r = 0; r < NumRows; r++) begin
        if (lo < 0 && ev_ne[fi][r]) lo = r;
      end
      if (lo != row) n_not_lowest++;
      if (rsc_open[fi] == 0) rsc_from[fi] = cyc + 1;
      rsc_open[fi]++;
      begin
        op_t op;
        int  b;
        int  rdy;
        op      = '0;
        op.kind = OpRescan;
        op.fi   = 16'(fi);
        op.row  = 8'(row);
        b       = bank_of(fi, row);
        rdy     = cyc + 1 + (k_perf ? 0 : k_rsc_min + rnd(k_rsc_lat + 1));
        if (rdy <= rsc_last_ready[b]) rdy = rsc_last_ready[b] + 1;
        rsc_last_ready[b] = rdy;
        op.ready          = rdy;
        rsc_q[b].push_back(op);
      end
    end
    last_valid = rescan_valid;
    last_hs    = hs;
    last_req   = rescan_req;
  endfunction

  function automatic void check_ireg_port();
    if (ireg_exp_q.size() != 0 && ireg_exp_q[0].due == cyc) begin
      if (!ireg_rsp_valid) fail("no interrupt-register response one cycle after the request");
      if (ireg_rsp.hart != ireg_exp_q[0].hart || ireg_rsp.rdata != ireg_exp_q[0].rdata)
        fail($sformatf(
             "ireg response hart %0d data 0x%0h, expected hart %0d data 0x%0h",
             ireg_rsp.hart,
             ireg_rsp.rdata,
             ireg_exp_q[0].hart,
             ireg_exp_q[0].rdata
             ));
      if (ireg_exp_q[0].rdata == EidelIdc) n_apl_rd++;
      void'(ireg_exp_q.pop_front());
      n_ireg_rsp++;
    end else if (ireg_rsp_valid) begin
      fail("interrupt-register response without a request");
    end
  endfunction

  // The line of one file at this edge against the reference of Lag edges ago (stable-line rule,
  // architecture "Top identity" and the unit's "Threshold, delivery and the stable line").
  function automatic void check_line(int fi, bit busy, bit line);
    int k;
    int kp;
    bit dlv;
    bit dlv_prev;
    k        = (cyc - Lag) % Ring;
    kp       = (cyc - Lag - 1) % Ring;
    dlv      = snap_line[fi][k];
    dlv_prev = snap_line[fi][kp];
    if (snap_apl[fi][k]) begin
      // eidelivery 0x40000000: the IDC's line, one cycle after it was driven, in every cycle.
      n_apl_checks++;
      if (line != idc_line_at(fi, (cyc - IdcLag) % Ring))
        fail($sformatf(
             "file %0d: eidelivery 0x40000000: line %0b, IDC line %0b one cycle earlier",
             fi,
             line,
             idc_line_at(
                 fi, (cyc - IdcLag) % Ring
             )
             ));
      if (line) n_apl_hi++;
      else n_apl_lo++;
      prev_own[fi]  = 1'b0;
      late_ok[fi]   = 1'b0;
      stale_run[fi] = 0;
    end else if (!snap_del[fi][k]) begin
      // eidelivery 0: low two cycles after the write, whatever the file holds.
      if (line) fail($sformatf("file %0d: line high two cycles after eidelivery 0", fi));
      prev_own[fi]  = 1'b0;
      late_ok[fi]   = 1'b0;
      stale_run[fi] = 0;
    end else begin
      // A deliverable run that began with an eithreshold or eidelivery write may find the engine
      // in a search or claim window that does not know the identity: the line may then rise
      // late, at the latest when top_busy_o falls (checked below as the exact rule).
      if (dlv && !dlv_prev) late_ok[fi] = snap_ireg_rise[fi][k];
      if (!dlv) late_ok[fi] = 1'b0;
      if (dlv && !line) begin
        if (!(late_ok[fi] && busy))
          fail($sformatf(
               "file %0d: line low while a deliverable identity exists (top %0d, top_busy_o %0b)",
               fi,
               snap_top[fi][k],
               busy
               ));
        n_line_late_rise++;
      end
      if (line && !prev_own[fi] && !dlv)
        fail($sformatf("file %0d: line rose without a deliverable identity", fi));
      if (!busy && line != dlv)
        fail($sformatf(
             "file %0d (hart %0d file %0d): line %0b, expected %0b with top_busy_o low",
             fi,
             fi / Fph,
             fi % Fph,
             line,
             dlv
             ));
      if (line && dlv) late_ok[fi] = 1'b0;
      if (line && !dlv) begin
        n_line_late_fall++;
        stale_run[fi]++;
        if (stale_run[fi] > stale_worst) stale_worst = stale_run[fi];
        if (stale_run[fi] > BusyLimit)
          fail($sformatf(
               "file %0d: line high %0d cycles after the last deliverable identity", fi, BusyLimit
               ));
      end else begin
        stale_run[fi] = 0;
      end
      if (busy && line) n_line_busy_hi++;
      prev_own[fi] = line;
    end
  endfunction

  function automatic void check_files();
    for (int fi = 0; fi < NumFiles; fi++) begin
      int h;
      int f;
      int exp_top;
      bit busy;
      bit line;
      bit must;
      int lat;
      h       = fi / Fph;
      f       = fi % Fph;
      busy    = top_busy[h][f];
      line    = line_of(fi);
      exp_top = snap_top[fi][(cyc-Lag)%Ring];
      check_line(fi, busy, line);
      must = (claim_open[fi] && cyc >= claim_from[fi]) || (rsc_open[fi] > 0 && cyc >= rsc_from[fi])
          || (cyc <= must_busy_until[fi]);
      if (must && !busy)
        fail($sformatf(
             "file %0d (hart %0d file %0d): top_busy_o low during a claim or rescan", fi, h, f));
      if (busy) begin
        n_busy_hi++;
        busy_run[fi]++;
        if (busy_run[fi] > BusyLimit)
          fail($sformatf("file %0d: top_busy_o high for %0d cycles", fi, BusyLimit));
      end else begin
        busy_run[fi] = 0;
        n_top_checks++;
        if (int'(top_id[h][f]) != exp_top)
          fail($sformatf(
               "file %0d (hart %0d file %0d): top_id_o %0d, expected %0d",
               fi,
               h,
               f,
               top_id[h][f],
               exp_top
               ));
        if (line && !snap_apl[fi][(cyc-Lag)%Ring]) n_line_hi++;
        if (perf_pend[fi] && cyc >= perf_p[fi] + 2) begin
          lat = cyc - perf_p[fi];
          if (perf_meas[fi]) begin
            n_perf++;
            if (lat > perf_worst) perf_worst = lat;
          end else if (lat > info_worst) begin
            info_worst = lat;
          end
          perf_pend[fi] = 1'b0;
        end
      end
      if (rsc_open[fi] > 0 && idle) fail("idle_o high while a rescan read is in flight");
    end
    // Harts waiting for the end of a claim
    for (int h = 0; h < NumHarts; h++) begin
      if (hst[h] == HWaitBusy && cyc >= h_wait_from[h] && !top_busy[h][h_file[h]]) begin
        hst[h]     = HIdle;
        h_ready[h] = cyc + rnd(3);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------------------------
  esk_row_evt_t  [NumBanks-1:0] evt_d;
  logic          [NumBanks-1:0] evt_v_d;
  logic                         claim_v_d;
  logic          [   HartW-1:0] claim_h_d;
  logic          [   FileW-1:0] claim_f_d;
  esk_ireg_req_t                ireg_d;
  logic                         ireg_v_d;

  function automatic void random_row_act(ref act_t a, input int f);
    int kind;
    a      = '0;
    a.kind = ActRow;
    a.file = 8'(f);
    a.row  = 8'(chance(600) ? rnd((NumRows > 1) ? 2 : 1) : rnd(NumRows));
    kind   = rnd(10);
    if (kind < 3) begin  // enable many
      a.eie  = 1'b1;
      a.func = esk_pkg::BankFuncSet;
      a.data = rnd64() | rnd64();
      a.mask = chance(500) ? '1 : rnd64();
    end else if (kind < 5) begin  // disable a few
      a.eie  = 1'b1;
      a.func = esk_pkg::BankFuncClear;
      a.data = (64'd1 << rnd(64)) | (chance(300) ? (64'd1 << rnd(8)) : 64'd0);
      a.mask = '1;
    end else if (kind < 6) begin
      a.eie  = 1'b1;
      a.func = esk_pkg::BankFuncWrite;
      a.data = rnd64() | rnd64() | rnd64();
      a.mask = chance(500) ? '1 : rnd64();
    end else if (kind < 8) begin  // clear a few pending bits
      a.eie  = 1'b0;
      a.func = esk_pkg::BankFuncClear;
      a.data = (64'd1 << rnd(64)) | (64'd1 << rnd(8));
      a.mask = chance(500) ? '1 : rnd64();
    end else if (kind < 9) begin
      a.eie  = 1'b0;
      a.func = esk_pkg::BankFuncSet;
      a.data = (64'd1 << rnd(64)) | (64'd1 << rnd(8));
      a.mask = '1;
    end else begin
      a.eie  = 1'b0;
      a.func = esk_pkg::BankFuncWrite;
      a.data = rnd64() & rnd64();
      a.mask = chance(500) ? '1 : rnd64();
    end
  endfunction

  function automatic void random_ireg_act(ref act_t a, input int f);
    a      = '0;
    a.kind = ActIreg;
    a.file = 8'(f);
    a.sel  = chance(500) ? esk_pkg::IregEidelivery : esk_pkg::IregEithreshold;
    a.we   = chance(600);
    if (a.sel == esk_pkg::IregEidelivery) begin
      case (rnd(
          20
      ))
        0, 1, 2: a.wdata = EidelIdc;
        3:       a.wdata = EidelIdc | 32'(rnd(2));
        4, 5:    a.wdata = $urandom;
        default: a.wdata = 32'(chance(750));
      endcase
    end else begin
      case (rnd(
          4
      ))
        0, 1:    a.wdata = 0;
        2:       a.wdata = 32'(pick_id() + rnd(3));
        default: a.wdata = $urandom;
      endcase
    end
  endfunction

  // Start one access of hart h if the ports allow it; returns 1 when started.
  function automatic bit start_act(int h, act_t a);
    int  fi;
    int  id;
    op_t op;
    fi = h * Fph + int'(a.file);
    case (a.kind)
      ActClaim: begin
        if (claim_v_d) return 1'b0;
        if (top_busy[h][int'(a.file)]) return 1'b0;
        id = int'(top_id[h][int'(a.file)]);
        // topei 0: the write changes nothing and gives no notice; the access is done.
        if (id == 0) begin
          h_ready[h] = cyc + HartGap;
          return 1'b1;
        end
        claim_v_d      = 1'b1;
        claim_h_d      = HartW'(h);
        claim_f_d      = FileW'(a.file);
        claim_open[fi] = 1'b1;
        claim_from[fi] = cyc + 2;
        perf_pend[fi]  = 1'b1;
        perf_p[fi]     = cyc;
        perf_meas[fi]  = k_perf;
        n_claims++;
        op       = '0;
        op.kind  = OpCsr;
        op.fi    = 16'(fi);
        op.row   = 8'(id / 64);
        op.eie   = 1'b0;
        op.func  = esk_pkg::BankFuncClear;
        op.data  = 64'd1 << (id % 64);
        op.mask  = 64'd1 << (id % 64);
        op.claim = 1'b1;
        op.ready = cyc + 3 + (k_perf ? 0 : rnd(k_csr_lat + 1));
        csr_q[bank_of(fi, id/64)].push_back(op);
        hst[h]    = HWaitClear;
        h_file[h] = int'(a.file);
        return 1'b1;
      end
      ActRow: begin
        op       = '0;
        op.kind  = OpCsr;
        op.fi    = 16'(fi);
        op.row   = a.row;
        op.eie   = a.eie;
        op.func  = a.func;
        op.data  = a.data;
        op.mask  = a.mask;
        op.ready = cyc + 3 + (k_perf ? 0 : rnd(k_csr_lat + 1));
        csr_q[bank_of(fi, int'(a.row))].push_back(op);
        hst[h] = HWaitRow;
        return 1'b1;
      end
      default: begin
        ireg_exp_t x;
        if (ireg_v_d) return 1'b0;
        ireg_v_d     = 1'b1;
        ireg_d.hart  = HartW'(h);
        ireg_d.file  = FileW'(a.file);
        ireg_d.sel   = a.sel;
        ireg_d.we    = a.we;
        ireg_d.wdata = a.wdata;
        x.due        = cyc + 2;
        x.hart       = HartW'(h);
        x.rdata      = (a.sel == esk_pkg::IregEidelivery) ? eidel_read(fi) : 32'(thr_m[fi]);
        ireg_exp_q.push_back(x);
        if (a.we) begin
          bit was_line;
          was_line = cur_line[fi];
          if (a.sel == esk_pkg::IregEidelivery) begin
            // Exactly 0x40000000 selects the IDC line where it exists; any other value is
            // stored as its bit 0, so 0x40000000 elsewhere reads back 0.
            apl_m[fi] = idc_file(fi) && a.wdata == EidelIdc;
            del_m[fi] = a.wdata[0];
            if (a.wdata == EidelIdc && !idc_file(fi)) n_apl_refused++;
          end else begin
            thr_m[fi] = int'(a.wdata[IdW-1:0]);
          end
          update_ref(fi);
          if (!was_line && cur_line[fi]) ireg_rise[fi] = 1'b1;
        end
        h_ready[h] = cyc + HartGap + rnd(3);
        return 1'b1;
      end
    endcase
  endfunction

  function automatic void stimulus();
    claim_v_d = 1'b0;
    claim_h_d = HartW'($urandom);
    claim_f_d = FileW'($urandom);
    ireg_v_d  = 1'b0;
    // Payloads of invalid cycles are random: the engine must not look at them.
    begin
      logic [95:0] noise;
      noise  = {$urandom, $urandom, $urandom};
      ireg_d = noise[$bits(esk_ireg_req_t)-1:0];
    end
    evt_v_d = '0;
    for (int b = 0; b < NumBanks; b++) begin
      logic [63:0] noise;
      noise    = rnd64();
      evt_d[b] = noise[$bits(esk_row_evt_t)-1:0];
    end
    // Random sets: port 0 and port 1 of the bank
    if (k_random) begin
      for (int p = 0; p < 2; p++) begin
        if (chance(k_set_pm)) begin
          int  fi;
          int  id;
          int  b;
          op_t op;
          fi = pick_file();
          id = pick_id();
          b  = bank_of(fi, id / 64);
          if (set_q[b].size() < 4) begin
            op       = '0;
            op.kind  = OpSet;
            op.fi    = 16'(fi);
            op.row   = 8'(id / 64);
            op.data  = 64'd1 << (id % 64);
            op.ready = cyc + rnd(2);
            set_q[b].push_back(op);
          end
        end
      end
    end
    // CSR engines: directed queue first, then random accesses
    for (int i = 0; i < NumHarts; i++) begin
      int   h;
      act_t a;
      h = (i + int'(cyc)) % NumHarts;  // rotate the port priority
      if (hst[h] != HIdle || h_ready[h] > cyc) continue;
      if (hq[h].size() != 0) begin
        if (start_act(h, hq[h][0])) void'(hq[h].pop_front());
      end else if (k_random && chance(k_act_pm)) begin
        int w;
        int f;
        w = rnd(k_claim_w + k_row_w + k_ireg_w);
        f = chance(k_hot_pm) ? (hot[rnd(NumHot)] % Fph) : rnd(Fph);
        if (w < k_claim_w) begin
          a      = '0;
          a.kind = ActClaim;
          a.file = 8'(f);
        end else if (w < k_claim_w + k_row_w) begin
          random_row_act(a, f);
        end else begin
          random_ireg_act(a, f);
        end
        void'(start_act(h, a));
      end
    end
    // Banks: one event each; rescan reads first, then sets and CSR operations in random order
    for (int b = 0; b < NumBanks; b++) begin
      op_t op;
      bit  have;
      bit  set_ok;
      bit  csr_ok;
      have = 1'b0;
      if (!k_perf && chance(k_gap_pm)) continue;
      set_ok = set_q[b].size() != 0 && set_q[b][0].ready <= cyc;
      csr_ok = csr_q[b].size() != 0 && csr_q[b][0].ready <= cyc;
      if (rsc_q[b].size() != 0 && rsc_q[b][0].ready <= cyc) begin
        op   = rsc_q[b].pop_front();
        have = 1'b1;
      end else if (set_ok && (!csr_ok || chance(500))) begin
        op   = set_q[b].pop_front();
        have = 1'b1;
      end else if (csr_ok) begin
        op   = csr_q[b].pop_front();
        have = 1'b1;
      end
      if (have) begin
        if (bank_of(int'(op.fi), int'(op.row)) != b) fail("testbench: operation in wrong bank");
        evt_d[b]   = apply_op(op);
        evt_v_d[b] = 1'b1;
      end
    end
    begin
      int seen[NumFiles];
      for (int fi = 0; fi < NumFiles; fi++) seen[fi] = 0;
      for (int b = 0; b < NumBanks; b++) begin
        if (evt_v_d[b]) begin
          int fi;
          fi = int'(evt_d[b].hart) * Fph + int'(evt_d[b].file);
          seen[fi]++;
          if (seen[fi] == 2) n_multi_evt++;
        end
      end
    end
    ready_drv = k_perf ? 1'b1 : chance(k_ready_pm);
    // IDC lines: random levels that hold for a few cycles, changing on some edges.
    for (int i = 0; i < NumIdcPorts; i++) begin
      if (chance(k_idc_pm)) idc_m_drv[i] = !idc_m_drv[i];
      if (chance(k_idc_pm)) idc_s_drv[i] = !idc_s_drv[i];
    end
    idc_meip      <= idc_m_drv;
    idc_seip      <= idc_s_drv;
    row_evt       <= evt_d;
    row_evt_valid <= evt_v_d;
    claim_valid   <= claim_v_d;
    claim_hart    <= claim_h_d;
    claim_file    <= claim_f_d;
    ireg_req      <= ireg_d;
    ireg_valid    <= ireg_v_d;
    rescan_ready  <= ready_drv;
    // The bank readies follow the port's ready: the engine offers reads only in such cycles.
    rescan_free   <= {NumBanks{ready_drv}};
  endfunction

  function automatic void snapshot();
    for (int fi = 0; fi < NumFiles; fi++) begin
      snap_top[fi][cyc%Ring]       = cur_top[fi];
      snap_line[fi][cyc%Ring]      = cur_line[fi];
      snap_del[fi][cyc%Ring]       = del_m[fi];
      snap_apl[fi][cyc%Ring]       = apl_m[fi];
      snap_ireg_rise[fi][cyc%Ring] = ireg_rise[fi];
      ireg_rise[fi]                = 1'b0;
    end
    idc_m_hist[cyc%Ring] = idc_m_drv;
    idc_s_hist[cyc%Ring] = idc_s_drv;
  endfunction

  // Every rising edge: sample and check the outputs of the cycle that ended, then drive the next
  // cycle's inputs. The scenarios below change queues and knobs at falling edges only.
  always @(posedge clk) begin : p_cycle
    t_edge = $realtime;
    cyc++;
    if (cyc >= WatchdogCycles) fail("watchdog: cycle limit reached");
    if (in_reset) begin
      if (cyc > reset_edge + 1) check_reset_outputs();
      row_evt_valid <= '0;
      claim_valid   <= 1'b0;
      ireg_valid    <= 1'b0;
      rescan_ready  <= 1'b0;
      rescan_free   <= '0;
      ready_drv = 1'b0;
      idc_meip <= idc_m_drv;
      idc_seip <= idc_s_drv;
    end else begin
      if (checking) begin
        check_rescan_port();
        check_ireg_port();
        check_files();
      end
      stimulus();
    end
    snapshot();
  end

  // The lines are flops: outside reset they change only at a rising clock edge.
  always @(meip or seip or geip) begin : p_line_edges
    if (checking && rst_n && !in_reset && $realtime != t_edge)
      fail("an interrupt line changed between clock edges");
  end

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic run(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit quiet();
    for (int b = 0; b < NumBanks; b++) begin
      if (set_q[b].size() != 0 || csr_q[b].size() != 0 || rsc_q[b].size() != 0) return 1'b0;
    end
    for (int h = 0; h < NumHarts; h++) begin
      if (hst[h] != HIdle || hq[h].size() != 0) return 1'b0;
    end
    if (rescan_valid || !idle || ireg_exp_q.size() != 0) return 1'b0;
    for (int fi = 0; fi < NumFiles; fi++) begin
      if (rsc_open[fi] != 0 || claim_open[fi] || top_busy[fi/Fph][fi%Fph]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Tick until every queue, access and rescan is done and the outputs have settled.
  task automatic wait_quiet(input string what);
    int n;
    int calm;
    n    = 0;
    calm = 0;
    while (calm < Lag + 2) begin
      tick();
      n++;
      if (quiet()) calm++;
      else calm = 0;
      if (n > DrainLimit) fail($sformatf("%s: did not settle within %0d cycles", what, DrainLimit));
    end
  endtask

  // Reset asserted and released between clock edges (asynchronous), with the model cleared.
  task automatic do_reset(int n);
    @(negedge clk);
    rst_n      = 1'b0;
    in_reset   = 1'b1;
    reset_edge = cyc;
    n_resets++;
    model_reset();
    run(n);
    rst_n = 1'b1;
    model_reset();
    in_reset = 1'b0;
  endtask

  function automatic void knobs_off();
    k_random    = 1'b0;
    k_perf      = 1'b0;
    k_set_pm    = 0;
    k_act_pm    = 0;
    k_claim_w   = 1;
    k_row_w     = 1;
    k_ireg_w    = 1;
    k_ready_pm  = 1000;
    k_gap_pm    = 0;
    k_rsc_min   = 0;
    k_rsc_lat   = 0;
    k_csr_lat   = 0;
    k_hot_pm    = 0;
    k_low_id_pm = 500;
    k_idc_pm    = 150;
    for (int i = 0; i < NumHot; i++) hot[i] = i;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed-scenario helpers
  // ---------------------------------------------------------------------------------------------
  function automatic void d_set(int fi, int id);
    op_t op;
    op       = '0;
    op.kind  = OpSet;
    op.fi    = 16'(fi);
    op.row   = 8'(id / 64);
    op.data  = 64'd1 << (id % 64);
    op.ready = cyc + 1;
    set_q[bank_of(fi, id/64)].push_back(op);
  endfunction

  function automatic void d_row(int fi, int row, bit eie, esk_pkg::esk_bank_func_e func,
                                logic [63:0] data);
    act_t a;
    a      = '0;
    a.kind = ActRow;
    a.file = 8'(fi % Fph);
    a.row  = 8'(row);
    a.eie  = eie;
    a.func = func;
    a.data = data;
    a.mask = '1;
    hq[fi/Fph].push_back(a);
  endfunction

  function automatic void d_ireg(int fi, esk_pkg::esk_ireg_e sel, bit we, logic [31:0] wdata);
    act_t a;
    a       = '0;
    a.kind  = ActIreg;
    a.file  = 8'(fi % Fph);
    a.sel   = sel;
    a.we    = we;
    a.wdata = wdata;
    hq[fi/Fph].push_back(a);
  endfunction

  function automatic void d_claim(int fi);
    act_t a;
    a      = '0;
    a.kind = ActClaim;
    a.file = 8'(fi % Fph);
    hq[fi/Fph].push_back(a);
  endfunction

  // Enable every identity of a file and deliver it.
  function automatic void d_enable_all(int fi);
    for (int r = 0; r < NumRows; r++) d_row(fi, r, 1'b1, esk_pkg::BankFuncWrite, '1);
    d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, 32'd1);
    d_ireg(fi, esk_pkg::IregEithreshold, 1'b1, 32'd0);
  endfunction

  // Clear every pending bit of a file through CSR writes.
  function automatic void d_clear_all(int fi);
    for (int r = 0; r < NumRows; r++) d_row(fi, r, 1'b0, esk_pkg::BankFuncWrite, '0);
  endfunction

  // Expected values written by hand in the directed scenarios, checked after settling against
  // the outputs and against the store's reference.
  function automatic void expect_top(int fi, int exp_top, bit exp_line, string what);
    int h;
    int f;
    h = fi / Fph;
    f = fi % Fph;
    if (cur_top[fi] != exp_top || cur_line[fi] != exp_line)
      fail($sformatf(
           "%s: testbench reference top %0d line %0b, hand value %0d %0b",
           what,
           cur_top[fi],
           cur_line[fi],
           exp_top,
           exp_line
           ));
    if (top_busy[h][f]) fail($sformatf("%s: top_busy_o high after settling", what));
    if (int'(top_id[h][f]) != exp_top || line_of(fi) != exp_line)
      fail($sformatf(
           "%s: file %0d top_id_o %0d line %0b, expected %0d %0b",
           what,
           fi,
           top_id[h][f],
           line_of(
               fi
           ),
           exp_top,
           exp_line
           ));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed scenarios
  // ---------------------------------------------------------------------------------------------
  int dir_files[$];

  task automatic directed();
    int fi;
    int n0;
    int r_hi;
    int id_a;
    int id_b;
    knobs_off();
    dir_files.delete();
    if (NumFiles <= 12) begin
      for (int i = 0; i < NumFiles; i++) dir_files.push_back(i);
    end else begin
      for (int f = 0; f < Fph; f++) begin
        dir_files.push_back(f);
        dir_files.push_back((NumHarts - 1) * Fph + f);
      end
      dir_files.push_back(5 * Fph + 3);
    end
    r_hi = NumRows - 1;

    // Reset values: eidelivery and eithreshold of every file read 0.
    for (int i = 0; i < NumFiles; i++) begin
      d_ireg(i, esk_pkg::IregEidelivery, 1'b0, 32'd0);
      d_ireg(i, esk_pkg::IregEithreshold, 1'b0, 32'd0);
    end
    wait_quiet("reset values");

    // One identity per file: top, line mapping (meip, seip, geip of the right file only).
    foreach (dir_files[i]) d_enable_all(dir_files[i]);
    wait_quiet("enable");
    foreach (dir_files[i]) d_set(dir_files[i], 1 + (i % 60));
    wait_quiet("one identity per file");
    foreach (dir_files[i]) expect_top(dir_files[i], 1 + (i % 60), 1'b1, "one identity");
    foreach (dir_files[i]) d_claim(dir_files[i]);
    wait_quiet("claim of the only identity");
    foreach (dir_files[i]) expect_top(dir_files[i], 0, 1'b0, "claim of the only identity");

    // eie gates the top.
    fi = dir_files[1];
    d_row(fi, 0, 1'b1, esk_pkg::BankFuncClear, 64'd1 << 5);
    wait_quiet("eie clear");
    d_set(fi, 5);
    wait_quiet("set of a disabled identity");
    expect_top(fi, 0, 1'b0, "disabled identity");
    d_row(fi, 0, 1'b1, esk_pkg::BankFuncSet, 64'd1 << 5);
    wait_quiet("eie set");
    expect_top(fi, 5, 1'b1, "enabled identity");

    // A lower set replaces the top, a higher one does not; sets in several rows at once.
    fi   = dir_files[2];
    id_a = r_hi * 64 + 40;
    id_b = r_hi * 64 + 30;
    d_set(fi, id_a);
    run(1);
    d_set(fi, id_b);
    run(1);
    d_set(fi, id_a + 5);
    wait_quiet("higher set");
    expect_top(fi, id_b, 1'b1, "lower set replaces");
    for (int r = NumRows - 1; r >= 0; r--) d_set(fi, r * 64 + 20);
    wait_quiet("sets in every row");
    expect_top(fi, 20, 1'b1, "sets in every row");
    d_set(fi, 3);
    wait_quiet("lowest set");
    expect_top(fi, 3, 1'b1, "lowest set");
    d_clear_all(fi);
    wait_quiet("clear all");
    expect_top(fi, 0, 1'b0, "clear all");

    // eithreshold: topei = top only when the top is below it; no rescan.
    fi = dir_files[3];
    d_set(fi, 10);
    d_set(fi, 20);
    wait_quiet("threshold setup");
    n0 = n_rescans;
    d_ireg(fi, esk_pkg::IregEithreshold, 1'b1, 32'd10);
    wait_quiet("threshold 10");
    expect_top(fi, 0, 1'b0, "threshold equal to the top");
    d_ireg(fi, esk_pkg::IregEithreshold, 1'b1, 32'd11);
    wait_quiet("threshold 11");
    expect_top(fi, 10, 1'b1, "threshold above the top");
    d_ireg(fi, esk_pkg::IregEithreshold, 1'b1, 32'hFFFF_FC00 | 32'd3);
    wait_quiet("threshold with high bits");
    expect_top(fi, 0, 1'b0, "threshold 3 after dropping high bits");
    d_ireg(fi, esk_pkg::IregEithreshold, 1'b0, 32'd0);  // reads 3
    d_ireg(fi, esk_pkg::IregEithreshold, 1'b1, 32'd0);
    wait_quiet("threshold 0");
    expect_top(fi, 10, 1'b1, "threshold 0");
    if (n_rescans != n0) fail("a threshold change caused a rescan read");

    // eidelivery: bit 0 only, gates the line, not topei.
    d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, 32'd2);
    wait_quiet("eidelivery 2");
    expect_top(fi, 10, 1'b0, "eidelivery written 2");
    d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, 32'hFFFF_FFFF);
    d_ireg(fi, esk_pkg::IregEidelivery, 1'b0, 32'd0);  // reads 1
    wait_quiet("eidelivery all ones");
    expect_top(fi, 10, 1'b1, "eidelivery written all ones");
    if (n_rescans != n0) fail("an eidelivery change caused a rescan read");

    // Claims at an idle bank (the PERF measurement): row still nonempty, row emptied with
    // another row set (one rescan), and the last identity.
    k_perf = 1'b1;
    foreach (dir_files[i]) begin
      fi = dir_files[i];
      d_clear_all(fi);
      wait_quiet("perf clear");
      d_ireg(fi, esk_pkg::IregEithreshold, 1'b1, 32'd0);
      d_set(fi, 10);
      d_set(fi, 20);
      if (NumRows > 1) begin
        d_set(fi, 64 + 6);
        d_set(fi, r_hi * 64 + 1);
      end else begin
        d_set(fi, 40);
      end
      wait_quiet("perf setup");
      n0 = n_rescans;
      d_claim(fi);
      wait_quiet("perf claim 1");
      expect_top(fi, 20, 1'b1, "claim, row still nonempty");
      d_claim(fi);
      wait_quiet("perf claim 2");
      if (NumRows > 1) begin
        expect_top(fi, 64 + 6, 1'b1, "claim emptying the row");
        if (n_rescans != n0 + 1 || last_rsc_fi != fi || last_rsc_row != 1)
          fail($sformatf(
               "claim emptying row 0: %0d reads, last of file %0d row %0d",
               n_rescans - n0,
               last_rsc_fi,
               last_rsc_row
               ));
        d_claim(fi);
        wait_quiet("perf claim 3");
        expect_top(fi, r_hi * 64 + 1, 1'b1, "claim, next row above");
        if (n_rescans != n0 + 2 || last_rsc_row != r_hi)
          fail("claim emptying row 1: wrong rescan reads");
      end else begin
        expect_top(fi, 40, 1'b1, "claim, row still nonempty");
      end
      n0 = n_rescans;
      d_claim(fi);
      wait_quiet("perf last claim");
      expect_top(fi, 0, 1'b0, "claim of the last identity");
      if (n_rescans != n0) n_unmarked++;
    end
    k_perf = 1'b0;

    // eie clear and eip clear of the top start the rescan of the lowest other row.
    fi     = dir_files[4];
    d_set(fi, 7);
    d_set(fi, 9);
    if (NumRows > 1) d_set(fi, r_hi * 64 + 2);
    wait_quiet("clear setup");
    n0 = n_rescans;
    d_row(fi, 0, 1'b1, esk_pkg::BankFuncClear, 64'd1 << 7);
    wait_quiet("eie clear of the top");
    expect_top(fi, 9, 1'b1, "eie clear, row still nonempty");
    d_row(fi, 0, 1'b0, esk_pkg::BankFuncClear, 64'd1 << 9);
    wait_quiet("eip clear of the top");
    expect_top(fi, (NumRows > 1) ? r_hi * 64 + 2 : 0, NumRows > 1, "eip clear of the top");
    if (NumRows > 1 && (n_rescans != n0 + 1 || last_rsc_row != r_hi))
      fail("eip clear emptying the top row: wrong rescan reads");
    d_row(fi, 0, 1'b1, esk_pkg::BankFuncSet, 64'd1 << 7);  // 7 is still pending
    wait_quiet("eie set again");
    expect_top(fi, 7, 1'b1, "re-enabled identity");
    d_clear_all(fi);
    wait_quiet("clear all 2");

    if (NumRows > 1) begin
      // A slow rescan read with sets arriving before its answer, in a lower row and in the read
      // row, and backpressure on the rescan port.
      fi = dir_files[5];
      d_set(fi, 5);
      d_set(fi, 2 * 64 + 40);
      wait_quiet("slow rescan setup");
      k_rsc_min  = 12;
      k_ready_pm = 0;
      d_row(fi, 0, 1'b1, esk_pkg::BankFuncClear, 64'd1 << 5);
      run(30);
      k_ready_pm = 1000;
      run(4);
      d_set(fi, 2 * 64 + 30);
      run(2);
      d_set(fi, 64 + 50);
      wait_quiet("slow rescan");
      expect_top(fi, 64 + 50, 1'b1, "sets during a slow rescan");
      // The read row empties before the answer: the search goes on to the next row.
      id_a = 64 + 3;
      d_clear_all(fi);
      wait_quiet("clear all 3");
      d_row(fi, 0, 1'b1, esk_pkg::BankFuncSet, 64'd1 << 5);
      d_set(fi, 5);
      d_set(fi, id_a);
      d_set(fi, r_hi * 64 + 60);
      wait_quiet("emptied read row setup");
      k_rsc_min = 20;
      d_row(fi, 0, 1'b0, esk_pkg::BankFuncClear, 64'd1 << 5);
      d_row(fi, 1, 1'b0, esk_pkg::BankFuncClear, 64'd1 << 3);
      wait_quiet("emptied read row");
      expect_top(fi, r_hi * 64 + 60, 1'b1, "read row emptied before the answer");
      k_rsc_min = 0;
      d_clear_all(fi);
      wait_quiet("clear all 4");
    end

    // eidelivery 0x40000000 on every file: the M and S files of IDC harts read it back, every
    // other file reads 0 (the value is stored as its bit 0).
    begin
      bit del_keep[NumFiles];
      for (int i = 0; i < NumFiles; i++) begin
        del_keep[i] = del_m[i];
        d_ireg(i, esk_pkg::IregEidelivery, 1'b1, EidelIdc);
        d_ireg(i, esk_pkg::IregEidelivery, 1'b0, 32'd0);
      end
      wait_quiet("eidelivery 0x40000000 everywhere");
      // On an IDC file with a deliverable identity: the line follows the IDC input while
      // eidelivery is 0x40000000 (also across a claim), is the file's own line with 1, and is low
      // with 0 or with 0x40000000 written with a low bit set (that value is stored as 1).
      if (NumIdcHarts > 0) begin
        for (int f = 0; f < 2; f++) begin
          fi = (NumIdcHarts - 1) * Fph + f;
          d_row(fi, 0, 1'b1, esk_pkg::BankFuncWrite, '1);
          d_set(fi, 4);
          d_set(fi, 9);
          run(150);
          d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, 32'd1);
          wait_quiet("IDC file, eidelivery 1");
          expect_top(fi, 4, 1'b1, "IDC file, eidelivery 1");
          d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, EidelIdc);
          run(150);
          d_claim(fi);
          run(150);
          d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, 32'd0);
          wait_quiet("IDC file, eidelivery 0");
          expect_top(fi, 9, 1'b0, "IDC file, eidelivery 0");
          d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, EidelIdc | 32'd1);
          d_ireg(fi, esk_pkg::IregEidelivery, 1'b0, 32'd0);  // reads 1
          wait_quiet("IDC file, eidelivery 0x40000001");
          expect_top(fi, 9, 1'b1, "IDC file, eidelivery 0x40000001");
          d_ireg(fi, esk_pkg::IregEidelivery, 1'b1, EidelIdc);
          run(100);
          d_clear_all(fi);
          run(100);
        end
      end
      for (int i = 0; i < NumFiles; i++) begin
        d_ireg(i, esk_pkg::IregEidelivery, 1'b1, 32'(del_keep[i]));
      end
      wait_quiet("eidelivery restored");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Constrained-random phases
  // ---------------------------------------------------------------------------------------------
  task automatic random_phase(int phase, int cycles, bit with_reset);
    knobs_off();
    k_random = 1'b1;
    for (int i = 0; i < NumHot; i++) hot[i] = rnd(NumFiles);
    case (phase % 4)
      0: begin  // moderate traffic, no backpressure
        k_set_pm   = 300;
        k_act_pm   = 200;
        k_claim_w  = 4;
        k_row_w    = 3;
        k_ireg_w   = 2;
        k_ready_pm = 1000;
        k_gap_pm   = 100;
        k_rsc_lat  = 2;
        k_csr_lat  = 3;
        k_hot_pm   = 600;
      end
      1: begin  // heavy sets and claims, rescan backpressure
        k_set_pm   = 700;
        k_act_pm   = 500;
        k_claim_w  = 8;
        k_row_w    = 2;
        k_ireg_w   = 1;
        k_ready_pm = 400;
        k_gap_pm   = 200;
        k_rsc_lat  = 6;
        k_csr_lat  = 8;
        k_hot_pm   = 850;
      end
      2: begin  // enable and pending changes, thresholds, slow rescans, strong backpressure
        k_set_pm   = 250;
        k_act_pm   = 600;
        k_claim_w  = 3;
        k_row_w    = 5;
        k_ireg_w   = 3;
        k_ready_pm = 150;
        k_gap_pm   = 300;
        k_rsc_min  = 2;
        k_rsc_lat  = 20;
        k_csr_lat  = 30;
        k_hot_pm   = 700;
      end
      default: begin  // one hot file and few identities: every hazard in the same rows
        k_set_pm    = 600;
        k_act_pm    = 700;
        k_claim_w   = 6;
        k_row_w     = 4;
        k_ireg_w    = 1;
        k_ready_pm  = 600;
        k_gap_pm    = 150;
        k_rsc_lat   = 4;
        k_csr_lat   = 5;
        k_hot_pm    = 950;
        k_low_id_pm = 900;
        hot[1]      = hot[0];
        hot[2]      = hot[0];
      end
    endcase
    // Phases 0 and 2 make an M or S file of an IDC hart hot, so that eidelivery 0x40000000 meets
    // claims, rescans and line holds there.
    if (NumIdcHarts > 0 && (phase % 4 == 0 || phase % 4 == 2))
      hot[0] = rnd(NumIdcHarts) * Fph + rnd(2);
    // Enable the hot files so that sets give tops.
    for (int i = 0; i < NumHot; i++) begin
      for (int r = 0; r < NumRows; r++) d_row(hot[i], r, 1'b1, esk_pkg::BankFuncWrite, '1);
      d_ireg(hot[i], esk_pkg::IregEidelivery, 1'b1, 32'd1);
    end
    if (with_reset) begin
      run(cycles / 2);
      // Reset under traffic: queues, rescans and claims in flight are dropped with the bank.
      do_reset(2 + rnd(4));
      for (int i = 0; i < NumHot; i++) begin
        for (int r = 0; r < NumRows; r++) d_row(hot[i], r, 1'b1, esk_pkg::BankFuncWrite, '1);
        d_ireg(hot[i], esk_pkg::IregEidelivery, 1'b1, 32'd1);
      end
      run(cycles / 2);
    end else begin
      run(cycles);
    end
    k_random = 1'b0;
    wait_quiet($sformatf("random phase %0d drain", phase));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin : p_main
    int cycles;
    cyc              = 0;
    in_reset         = 1'b0;
    checking         = 1'b0;
    reset_edge       = 0;
    last_rsc_fi      = -1;
    last_rsc_row     = -1;
    n_line_busy_hi   = 0;
    n_line_late_fall = 0;
    n_line_late_rise = 0;
    stale_worst      = 0;
    n_apl_checks     = 0;
    n_apl_hi         = 0;
    n_apl_lo         = 0;
    n_apl_rd         = 0;
    n_apl_refused    = 0;
    t_edge           = 0;
    idc_m_drv        = '0;
    idc_s_drv        = '0;
    for (int k = 0; k < Ring; k++) begin
      idc_m_hist[k] = '0;
      idc_s_hist[k] = '0;
    end
    n_events       = 0;
    n_claims       = 0;
    n_top_checks   = 0;
    n_line_hi      = 0;
    n_busy_hi      = 0;
    n_ireg_rsp     = 0;
    n_rescans      = 0;
    n_bp           = 0;
    n_resets       = 0;
    n_perf         = 0;
    perf_worst     = 0;
    info_worst     = 0;
    n_unmarked     = 0;
    n_answer_empty = 0;
    n_not_lowest   = 0;
    n_multi_evt    = 0;
    knobs_off();
    model_reset();
    // Random initial state, then reset high, low (a falling edge before the first clock edge,
    // so that no assertion sees the random state), high.
    rst_n         = 1'b1;
    row_evt       = '0;
    row_evt_valid = '0;
    claim_valid   = 1'b0;
    claim_hart    = '0;
    claim_file    = '0;
    ireg_req      = '0;
    ireg_valid    = 1'b0;
    rescan_ready  = 1'b0;
    rescan_free   = '0;
    idc_meip      = '0;
    idc_seip      = '0;
    in_reset      = 1'b1;
    #100ps;
    rst_n = 1'b0;
    do_reset(3);
    checking = 1'b1;
    run(5);

    directed();
    $display("directed scenarios done at cycle %0d", cyc);

    cycles = (NumFiles > 12) ? 6000 : 12000;
    for (int p = 0; p < 8; p++) begin
      random_phase(p, cycles, p == 5);
      $display("random phase %0d done at cycle %0d", p, cyc);
    end

    // Read back every file's interrupt registers, then a last reset and its values.
    for (int i = 0; i < NumFiles; i++) begin
      d_ireg(i, esk_pkg::IregEidelivery, 1'b0, 32'd0);
      d_ireg(i, esk_pkg::IregEithreshold, 1'b0, 32'd0);
    end
    wait_quiet("read back");
    do_reset(3);
    for (int i = 0; i < NumFiles; i++) d_ireg(i, esk_pkg::IregEithreshold, 1'b0, 32'd0);
    wait_quiet("values after the last reset");

    $display("events %0d claims %0d rescan reads %0d ireg responses %0d resets %0d", n_events,
             n_claims, n_rescans, n_ireg_rsp, n_resets);
    $display("top checks %0d (line high %0d), busy samples %0d, backpressured offers %0d,",
             n_top_checks, n_line_hi, n_busy_hi, n_bp);
    $display("cycles with several events to one file %0d", n_multi_evt);
    $display("line high while top_busy_o high %0d, high after the last deliverable identity %0d",
             n_line_busy_hi, n_line_late_fall);
    $display(
        "(longest run %0d cycles), low while deliverable after an interrupt-register write %0d",
        stale_worst, n_line_late_rise);
    $display(
        "eidelivery 0x40000000: line checks %0d (high %0d, low %0d), read back %0d, refused %0d",
        n_apl_checks, n_apl_hi, n_apl_lo, n_apl_rd, n_apl_refused);
    $display("NOTE rescan reads of rows not marked in the summary: %0d", n_unmarked);
    $display("NOTE rescan reads not of the lowest marked row: %0d", n_not_lowest);
    $display("NOTE rescan answers with no pending-and-enabled bit: %0d", n_answer_empty);
    $display("INFO next top after a claim under random traffic: worst %0d cycles", info_worst);
    $display("PERF next_top %0d cycles target %0d", perf_worst, PerfTarget);
    if (n_perf == 0) fail("no next-top measurement");
    if (perf_worst > PerfTarget)
      fail($sformatf("next top after a claim took %0d cycles, target %0d", perf_worst, PerfTarget));
    if (n_claims < 200 || n_top_checks < 10000 || n_line_hi < 1000 || n_ireg_rsp < 200
        || n_busy_hi < 100 || n_resets < 3)
      fail("a check ran too rarely (see the counts above)");
    if (n_line_busy_hi < 100 || n_apl_refused < 1)
      fail("the stable line or the eidelivery refusal was checked too rarely");
    if (NumIdcHarts > 0 && (n_apl_checks < 1000 || n_apl_hi < 100 || n_apl_lo < 100
        || n_apl_rd < 2 * NumIdcHarts))
      fail("eidelivery 0x40000000 was checked too rarely (see the counts above)");
    if (NumRows > 1 && (n_rescans < 50 || n_multi_evt < 20 || n_bp < 20))
      fail("too few rescan reads or multi-bank cycles");
    $display("PASS");
    $finish;
  end

endmodule

`default_nettype wire
