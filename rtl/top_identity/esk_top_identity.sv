`default_nettype none
// esk_top_identity: top-identity engine of all interrupt files.
//
// Function: decodes the file bank's row events (one per bank per cycle) to the row slots of each
// file, the claim notice and the eidelivery/eithreshold accesses to their file; holds one
// esk_top_identity_file per file (summary, cached top, interrupt registers, busy, stable line)
// and the shared rescan issue path esk_top_identity_rescan; maps the file lines to meip, seip,
// geip. meip/seip of an IDC hart follow idc_meip_i/idc_seip_i while the file's eidelivery is
// 0x40000000. Lines never fall while a deliverable identity exists (file unit page).
// Latency: row event to cache 1 cycle, cache to top_id_o and lines 1 cycle (an MSI's event at F3
// raises its line at F5); idc_meip_i/idc_seip_i to meip_o/seip_o 1 cycle; claim notice to
// top_busy_o 1 cycle; eithreshold or eidelivery write to the line 2 cycles; interrupt-register
// response 1 cycle after the request (old value). At an idle bank the next top after a claim is
// out 5 cycles after the notice, or 9 when it needs one rescan read.
// Handshakes: row events, claim notice and interrupt-register requests are valid only (always
// accepted); the rescan port is valid/ready with valid and payload held until ready. The row
// events must come from registers: the update stage uses them in the cycle they arrive.
// idle_o: registered; high only when no rescan is pending or in flight.
module esk_top_identity #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               row_evt_t    = logic,
    parameter  type               rescan_req_t = logic,
    parameter  type               ireg_req_t   = logic,
    parameter  type               ireg_rsp_t   = logic,
    // Derived, do not override: counts and widths of the configuration.
    localparam int unsigned       NumHarts     = Cfg.NumHarts,
    localparam int unsigned       NumGuests    = Cfg.NumGuests,
    localparam int unsigned       NumBanks     = Cfg.NumBanks,
    localparam int unsigned       FilesPerHart = esk_pkg::files_per_hart(Cfg),
    localparam int unsigned       HartW        = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW        = esk_pkg::file_w(Cfg),
    localparam int unsigned       IdW          = esk_pkg::id_w(Cfg),
    // Harts with an IDC (at least one port bit when the configuration has none).
    localparam int unsigned       NumIdcPorts  = (Cfg.NumIdcHarts > 0) ? Cfg.NumIdcHarts : 1
) (
    input  logic                                                     clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Row events from the file bank, one per bank per cycle
    input  row_evt_t    [   NumBanks-1:0]                            row_evt_i,
    input  logic        [   NumBanks-1:0]                            row_evt_valid_i,
    // Rescan reads to the file bank
    output rescan_req_t                                              rescan_req_o,
    output logic                                                     rescan_valid_o,
    input  logic                                                     rescan_ready_i,
    // Per bank: the file bank's rescan holding register is free (registers there)
    input  logic        [   NumBanks-1:0]                            rescan_free_i,
    // Claim notice from the CSR engine: the claim's Clear is on the CSR row port this cycle
    input  logic                                                     claim_valid_i,
    input  logic        [      HartW-1:0]                            claim_hart_i,
    input  logic        [      FileW-1:0]                            claim_file_i,
    // eidelivery and eithreshold accesses from the CSR engine
    input  ireg_req_t                                                ireg_req_i,
    input  logic                                                     ireg_valid_i,
    output ireg_rsp_t                                                ireg_rsp_o,
    output logic                                                     ireg_rsp_valid_o,
    // Lines of the APLIC's direct-mode domains per IDC hart (registered in the IDC)
    input  logic        [NumIdcPorts-1:0]                            idc_meip_i,
    input  logic        [NumIdcPorts-1:0]                            idc_seip_i,
    // Threshold-filtered top identity and busy of each file (registered)
    output logic        [   NumHarts-1:0][FilesPerHart-1:0][IdW-1:0] top_id_o,
    output logic        [   NumHarts-1:0][FilesPerHart-1:0]          top_busy_o,
    // Interrupt lines (registered): machine, supervisor, guest g at index g - 1
    output logic        [   NumHarts-1:0]                            meip_o,
    output logic        [   NumHarts-1:0]                            seip_o,
    output logic        [   NumHarts-1:0][   NumGuests-1:0]          geip_o,
    // No rescan pending or in flight (registered)
    output logic                                                     idle_o
);

  localparam int unsigned NumRows = esk_pkg::rows_per_file(Cfg);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam int unsigned FirstW = $clog2(esk_pkg::RowBits);
  // Width of the interrupt-register data on the port.
  localparam int unsigned IregDataW = 32;

  // ---------------------------------------------------------------------------------------------
  // Row event decode: per bank, one-hot hart, file and row of its event (hart qualified by valid)
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0][    NumHarts-1:0] evt_hart_oh;
  logic [NumBanks-1:0][FilesPerHart-1:0] evt_file_oh;
  logic [NumBanks-1:0][     NumRows-1:0] evt_row_oh;
  logic [NumBanks-1:0]                   evt_nonempty;
  logic [NumBanks-1:0]                   evt_rescan;
  logic [NumBanks-1:0]                   evt_csr;
  logic [NumBanks-1:0][      FirstW-1:0] evt_first;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_decode
    always_comb begin : p_decode
      for (int unsigned h = 0; h < NumHarts; h++) begin
        evt_hart_oh[b][h] = row_evt_valid_i[b] && (row_evt_i[b].hart == HartW'(h));
      end
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        evt_file_oh[b][f] = row_evt_i[b].file == FileW'(f);
      end
      for (int unsigned r = 0; r < NumRows; r++) begin
        evt_row_oh[b][r] = row_evt_i[b].row == RowW'(r);
      end
    end
    assign evt_nonempty[b] = row_evt_i[b].nonempty;
    assign evt_rescan[b]   = row_evt_i[b].rescan;
    assign evt_csr[b]      = row_evt_i[b].csr;
    assign evt_first[b]    = row_evt_i[b].first;
  end

  // ---------------------------------------------------------------------------------------------
  // Claim notice and interrupt-register access decode
  // ---------------------------------------------------------------------------------------------
  logic [    NumHarts-1:0] claim_hart_oh;
  logic [FilesPerHart-1:0] claim_file_oh;
  logic [    NumHarts-1:0] ireg_hart_oh;
  logic [FilesPerHart-1:0] ireg_file_oh;
  logic                    ireg_del_we;
  logic                    ireg_thr_we;

  always_comb begin : p_access_decode
    for (int unsigned h = 0; h < NumHarts; h++) begin
      claim_hart_oh[h] = claim_valid_i && (claim_hart_i == HartW'(h));
      ireg_hart_oh[h]  = ireg_req_i.hart == HartW'(h);
    end
    for (int unsigned f = 0; f < FilesPerHart; f++) begin
      claim_file_oh[f] = claim_file_i == FileW'(f);
      ireg_file_oh[f]  = ireg_req_i.file == FileW'(f);
    end
    ireg_del_we = ireg_valid_i && ireg_req_i.we && (ireg_req_i.sel == esk_pkg::IregEidelivery);
    ireg_thr_we = ireg_valid_i && ireg_req_i.we && (ireg_req_i.sel == esk_pkg::IregEithreshold);
  end

  // ---------------------------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------------------------
  logic [NumHarts-1:0][FilesPerHart-1:0]           file_del;
  logic [NumHarts-1:0][FilesPerHart-1:0]           file_apl;
  logic [NumHarts-1:0][FilesPerHart-1:0][ IdW-1:0] file_thr;
  logic [NumHarts-1:0][FilesPerHart-1:0]           file_rescan_req;
  logic [NumHarts-1:0][FilesPerHart-1:0][RowW-1:0] file_rescan_row;
  logic [NumHarts-1:0][FilesPerHart-1:0]           file_rescan_issue;
  logic [NumHarts-1:0][FilesPerHart-1:0]           file_rescan_active;
  logic [NumHarts-1:0][FilesPerHart-1:0]           file_line;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    for (genvar f = 0; f < FilesPerHart; f++) begin : gen_file
      // Row slots: row r of this file lives in one bank, fixed by the package's bank mapping.
      logic [NumRows-1:0]             slot_hit;
      logic [NumRows-1:0]             slot_nonempty;
      logic [NumRows-1:0][FirstW-1:0] slot_first;
      logic [NumRows-1:0]             slot_rescan;
      logic [NumRows-1:0]             slot_csr;

      // The M and S files of an IDC hart take eidelivery 0x40000000: their line then comes from
      // the APLIC's machine-level or supervisor-level direct-mode domains.
      localparam bit AplicDirect = (h < Cfg.NumIdcHarts)
          && ((f == esk_pkg::FileM) || (f == esk_pkg::FileS));
      logic idc_line;

      if (AplicDirect && f == esk_pkg::FileM) begin : gen_idc_m
        assign idc_line = idc_meip_i[h];
      end else if (AplicDirect) begin : gen_idc_s
        assign idc_line = idc_seip_i[h];
      end else begin : gen_idc_none
        assign idc_line = 1'b0;
      end

      for (genvar r = 0; r < NumRows; r++) begin : gen_row
        localparam int unsigned Bank = esk_pkg::row_bank(Cfg, esk_pkg::row_key(Cfg, h, f, r));
        assign slot_hit[r] = evt_hart_oh[Bank][h] && evt_file_oh[Bank][f] && evt_row_oh[Bank][r];
        assign slot_nonempty[r] = evt_nonempty[Bank];
        assign slot_first[r] = evt_first[Bank];
        assign slot_rescan[r] = evt_rescan[Bank];
        assign slot_csr[r] = evt_csr[Bank];
      end

      esk_top_identity_file #(
          .Cfg        (Cfg),
          .AplicDirect(AplicDirect)
      ) i_file (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .evt_hit_i      (slot_hit),
          .evt_nonempty_i (slot_nonempty),
          .evt_first_i    (slot_first),
          .evt_rescan_i   (slot_rescan),
          .evt_csr_i      (slot_csr),
          .claim_i        (claim_hart_oh[h] && claim_file_oh[f]),
          .del_we_i       (ireg_del_we && ireg_hart_oh[h] && ireg_file_oh[f]),
          .del_wdata_i    (ireg_req_i.wdata),
          .thr_we_i       (ireg_thr_we && ireg_hart_oh[h] && ireg_file_oh[f]),
          .thr_wdata_i    (ireg_req_i.wdata[IdW-1:0]),
          .del_o          (file_del[h][f]),
          .apl_o          (file_apl[h][f]),
          .thr_o          (file_thr[h][f]),
          .rescan_req_o   (file_rescan_req[h][f]),
          .rescan_row_o   (file_rescan_row[h][f]),
          .rescan_issue_i (file_rescan_issue[h][f]),
          .rescan_active_o(file_rescan_active[h][f]),
          .idc_line_i     (idc_line),
          .top_id_o       (top_id_o[h][f]),
          .top_busy_o     (top_busy_o[h][f]),
          .line_o         (file_line[h][f])
      );
    end

    assign meip_o[h] = file_line[h][esk_pkg::FileM];
    assign seip_o[h] = file_line[h][esk_pkg::FileS];
    for (genvar g = 0; g < NumGuests; g++) begin : gen_guest
      assign geip_o[h][g] = file_line[h][esk_pkg::FileS+1+g];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Rescan issue path
  // ---------------------------------------------------------------------------------------------
  esk_top_identity_rescan #(
      .Cfg         (Cfg),
      .rescan_req_t(rescan_req_t)
  ) i_rescan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (file_rescan_req),
      .row_i         (file_rescan_row),
      .issue_o       (file_rescan_issue),
      .rescan_req_o  (rescan_req_o),
      .rescan_valid_o(rescan_valid_o),
      .rescan_ready_i(rescan_ready_i),
      .bank_ready_i  (rescan_free_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt-register response: the old value, registered
  // ---------------------------------------------------------------------------------------------
  // Control: the valid flag, reset. Datapath: the response, no reset, loaded with a request.
  logic      ireg_rsp_valid_d;
  logic      ireg_rsp_valid_q;
  ireg_rsp_t ireg_rsp_d;
  ireg_rsp_t ireg_rsp_q;

  always_comb begin : p_ireg_rsp_next
    ireg_rsp_valid_d = ireg_valid_i;
    ireg_rsp_d       = ireg_rsp_q;
    ireg_rsp_d.hart  = ireg_req_i.hart;
    if (ireg_req_i.sel == esk_pkg::IregEidelivery) begin
      ireg_rsp_d.rdata = {
        1'b0,
        file_apl[ireg_req_i.hart][ireg_req_i.file],
        29'd0,
        file_del[ireg_req_i.hart][ireg_req_i.file]
      };
    end else begin
      ireg_rsp_d.rdata = IregDataW'(file_thr[ireg_req_i.hart][ireg_req_i.file]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------------------------
  // A search starts only from an event with nonempty clear; such an event this cycle, a file's
  // search or read, or a full issue register makes the next cycle not idle.
  logic idle_d;
  logic idle_q;

  always_comb begin : p_idle_next
    idle_d = (file_rescan_active == '0) && !rescan_valid_o
             && ((row_evt_valid_i & ~evt_nonempty) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      ireg_rsp_valid_q <= 1'b0;
      idle_q           <= 1'b1;
    end else begin
      ireg_rsp_valid_q <= ireg_rsp_valid_d;
      idle_q           <= idle_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_ireg_rsp_reg
    if (ireg_valid_i) begin
      ireg_rsp_q <= ireg_rsp_d;
    end
  end

  assign ireg_rsp_o       = ireg_rsp_q;
  assign ireg_rsp_valid_o = ireg_rsp_valid_q;
  assign idle_o           = idle_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_top_identity %m: illegal configuration: %s", CfgError);
    end
    if ($bits(row_evt_t) != HartW + FileW + RowW + 3 + FirstW) begin
      $fatal(1, "esk_top_identity %m: row_evt_t must be esk_row_evt_t of Cfg");
    end
    if ($bits(ireg_req_t) != HartW + FileW + 2 + IregDataW) begin
      $fatal(1, "esk_top_identity %m: ireg_req_t must be esk_ireg_req_t of Cfg");
    end
    if ($bits(ireg_rsp_t) != HartW + IregDataW) begin
      $fatal(1, "esk_top_identity %m: ireg_rsp_t must be esk_ireg_rsp_t of Cfg");
    end
    if (IregDataW != 32) begin
      $fatal(1, "esk_top_identity %m: eidelivery 0x40000000 needs 32-bit register data");
    end
    if (IdW > IregDataW) begin
      $fatal(1, "esk_top_identity %m: eithreshold wider than the interrupt-register data");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Interface checks on the inputs: each bank's event names a row of that bank; claim notices
  // and interrupt-register requests name an existing file; a claim is answered only while the
  // file is not busy (the CSR engine waits while top_busy is high).
  logic [NumBanks-1:0] evt_in_bank;
  always_comb begin : p_evt_in_bank
    for (int unsigned b = 0; b < NumBanks; b++) begin
      evt_in_bank[b] = (32'(row_evt_i[b].hart) < NumHarts)
          && (32'(row_evt_i[b].file) < FilesPerHart) && (32'(row_evt_i[b].row) < NumRows)
          && (esk_pkg::row_bank(
        Cfg,
        esk_pkg::row_key(
          Cfg, 32'(row_evt_i[b].hart), 32'(row_evt_i[b].file), 32'(row_evt_i[b].row))
      ) == b);
    end
  end

  a_evt_in_bank :
  assert property ((row_evt_valid_i & ~evt_in_bank) == '0);
  a_claim_in_range :
  assert property (claim_valid_i |-> (32'(claim_hart_i) < NumHarts)
                   && (32'(claim_file_i) < FilesPerHart));
  a_claim_not_busy :
  assert property (claim_valid_i |-> !top_busy_o[claim_hart_i][claim_file_i]);
  a_ireg_in_range :
  assert property (ireg_valid_i |-> (32'(ireg_req_i.hart) < NumHarts)
                   && (32'(ireg_req_i.file) < FilesPerHart));

  // Rescan port: valid and payload held until ready; at most one read per file outstanding
  // (from the handshake to its answer, the file's next row event with rescan set).
  a_rescan_stable :
  assert property (rescan_valid_o && !rescan_ready_i |=> rescan_valid_o && $stable(rescan_req_o));

  logic [NumHarts-1:0][FilesPerHart-1:0] chk_out_d;
  logic [NumHarts-1:0][FilesPerHart-1:0] chk_out_q;
  logic [NumHarts-1:0][FilesPerHart-1:0] chk_taken;
  logic [NumHarts-1:0][FilesPerHart-1:0] chk_answer;

  always_comb begin : p_chk_out
    for (int unsigned h = 0; h < NumHarts; h++) begin
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        chk_taken[h][f] = rescan_valid_o && rescan_ready_i
            && (rescan_req_o.hart == HartW'(h)) && (rescan_req_o.file == FileW'(f));
        chk_answer[h][f] = 1'b0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          chk_answer[h][f] = chk_answer[h][f]
              || (evt_hart_oh[b][h] && evt_file_oh[b][f] && evt_rescan[b]);
        end
        chk_out_d[h][f] = chk_taken[h][f] || (chk_out_q[h][f] && !chk_answer[h][f]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_out_reg
    if (!rst_ni) begin
      chk_out_q <= '0;
    end else begin
      chk_out_q <= chk_out_d;
    end
  end

  a_one_rescan_per_file :
  assert property ((chk_taken & chk_out_q) == '0);
  a_answer_has_read :
  assert property ((chk_answer & ~chk_out_q) == '0);
  a_idle_no_read :
  assert property (idle_o |-> (chk_out_q == '0) && !rescan_valid_o);

  a_known_after_reset :
  assert property (!$isunknown(
      {top_id_o, top_busy_o, meip_o, seip_o, geip_o, idle_o, rescan_valid_o, ireg_rsp_valid_o}
  ));
  a_rescan_req_known :
  assert property (rescan_valid_o |-> !$isunknown(rescan_req_o));
  a_ireg_rsp_known :
  assert property (ireg_rsp_valid_o |-> !$isunknown(ireg_rsp_o));
`endif

endmodule
`default_nettype wire
