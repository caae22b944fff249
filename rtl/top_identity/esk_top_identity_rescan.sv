`default_nettype none
// esk_top_identity_rescan: shared issue path of the rescan reads of all interrupt files.
//
// Function: two-level round-robin arbitration over the files' registered rescan requests: per
// hart an esk_rr_arb over its files (and a select of the granted file's row), then one esk_rr_arb
// over the harts. A request takes part only while the file bank's rescan holding register of
// its row's bank is free (bank_ready_i, registers of the file bank) and the issue register does
// not hold a read for that bank; so the issue register only ever holds a read that its bank
// takes in the next cycle, and a busy bank holds up only the rescans of its own rows. The
// winner is loaded into the issue register, which drives the rescan port. A file is told in
// the cycle its request is loaded (issue_o); it then requests nothing until its read has been
// answered, so each file has at most one rescan read outstanding.
// Latency: request to rescan_valid_o 1 cycle when the issue register is free or being emptied
// and the row's bank is free; one read issued per cycle, two cycles apart for one bank. A
// request held high is loaded within NumHarts * FilesPerHart loads once its bank is free.
// Handshakes: rescan_valid_o / rescan_ready_i valid/ready; rescan_valid_o never waits for
// rescan_ready_i, and while rescan_valid_o is high and rescan_ready_i low, rescan_valid_o and
// rescan_req_o hold (with the file bank's readies this does not happen; the port still follows
// the rule). The issue register reloads in the cycle it is emptied.
module esk_top_identity_rescan #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               rescan_req_t = logic,
    // Derived, do not override: harts, files per hart and the field widths of a request.
    localparam int unsigned       NumHarts     = Cfg.NumHarts,
    localparam int unsigned       FilesPerHart = esk_pkg::files_per_hart(Cfg),
    localparam int unsigned       HartW        = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW        = esk_pkg::file_w(Cfg),
    localparam int unsigned       RowW         = esk_pkg::row_w(Cfg),
    localparam int unsigned       NumBanks     = Cfg.NumBanks
) (
    input  logic                                                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Registered rescan requests of the files and the row each asks to have read
    input  logic        [NumHarts-1:0][FilesPerHart-1:0]           req_i,
    input  logic        [NumHarts-1:0][FilesPerHart-1:0][RowW-1:0] row_i,
    // The file's request was loaded into the issue register this cycle (one-hot or zero)
    output logic        [NumHarts-1:0][FilesPerHart-1:0]           issue_o,
    // Rescan reads to the file bank
    output rescan_req_t                                            rescan_req_o,
    output logic                                                   rescan_valid_o,
    input  logic                                                   rescan_ready_i,
    // Per bank: the file bank's rescan holding register is free (registers)
    input  logic        [NumBanks-1:0]                             bank_ready_i
);

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned KeyW = esk_pkg::row_key_w(Cfg);
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);

  // Bank of row r of file f of hart h (esk_pkg::row_bank): XORs of the row bits and constants.
  function automatic logic [BankW-1:0] bank_of(int unsigned hart, int unsigned file,
                                               logic [RowW-1:0] row);
    int unsigned key;
    // A file of one row has no row field in the key (its row is always 0).
    key = esk_pkg::row_key(Cfg, hart, file, (RowPadW == 0) ? 32'd0 : 32'(row));
    return BankW'(esk_pkg::row_bank(Cfg, key & ((32'd1 << KeyW) - 32'd1)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bank qualification: a request competes only when its bank can take a read next cycle
  // ---------------------------------------------------------------------------------------------
  logic [NumHarts-1:0][FilesPerHart-1:0][BankW-1:0] req_bank;
  logic [NumHarts-1:0][FilesPerHart-1:0]            req_ok;
  logic [NumBanks-1:0]                              bank_free;
  logic                                             valid_q;
  logic [   BankW-1:0]                              bank_q;

  // The issue register's read for a bank is taken in its cycle (the bank was free when it was
  // loaded) and may fill that bank's holding register, so the bank counts as busy meanwhile.
  always_comb begin : p_bank_free
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_free[b] = bank_ready_i[b] && !(valid_q && (bank_q == BankW'(b)));
    end
  end

  always_comb begin : p_req_ok
    for (int unsigned h = 0; h < NumHarts; h++) begin
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        req_bank[h][f] = bank_of(h, f, row_i[h][f]);
        req_ok[h][f]   = req_i[h][f] && bank_free[req_bank[h][f]];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per hart: round robin over its files, the granted file's index and row
  // ---------------------------------------------------------------------------------------------
  logic [NumHarts-1:0][FilesPerHart-1:0] local_gnt;
  logic [NumHarts-1:0][       FileW-1:0] local_file;
  logic [NumHarts-1:0][        RowW-1:0] local_row;
  logic [NumHarts-1:0]                   local_valid;
  logic [NumHarts-1:0]                   hart_gnt;
  logic [   HartW-1:0]                   hart_idx;
  logic                                  hart_valid;
  // The winner is taken into the issue register this cycle.
  logic                                  load;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    esk_rr_arb #(
        .N(FilesPerHart)
    ) i_file_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_ok[h]),
        .ack_i      (load && hart_gnt[h]),
        .gnt_o      (local_gnt[h]),
        .gnt_idx_o  (local_file[h]),
        .gnt_valid_o(local_valid[h])
    );

    always_comb begin : p_local_row
      local_row[h] = '0;
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        local_row[h] = local_row[h] | (row_i[h][f] & {RowW{local_gnt[h][f]}});
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Over the harts: round robin, then the winner's file and row (one-hot AND-OR select)
  // ---------------------------------------------------------------------------------------------
  esk_rr_arb #(
      .N(NumHarts)
  ) i_hart_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (local_valid),
      .ack_i      (load),
      .gnt_o      (hart_gnt),
      .gnt_idx_o  (hart_idx),
      .gnt_valid_o(hart_valid)
  );

  logic [   FileW-1:0]            sel_file;
  logic [    RowW-1:0]            sel_row;
  logic [   BankW-1:0]            sel_bank;
  logic [NumHarts-1:0][BankW-1:0] local_bank;

  always_comb begin : p_local_bank
    for (int unsigned h = 0; h < NumHarts; h++) begin
      local_bank[h] = '0;
      for (int unsigned f = 0; f < FilesPerHart; f++) begin
        local_bank[h] = local_bank[h] | (req_bank[h][f] & {BankW{local_gnt[h][f]}});
      end
    end
  end

  always_comb begin : p_select
    sel_file = '0;
    sel_row  = '0;
    sel_bank = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      sel_file = sel_file | (local_file[h] & {FileW{hart_gnt[h]}});
      sel_row  = sel_row | (local_row[h] & {RowW{hart_gnt[h]}});
      sel_bank = sel_bank | (local_bank[h] & {BankW{hart_gnt[h]}});
    end
  end

  always_comb begin : p_issue
    for (int unsigned h = 0; h < NumHarts; h++) begin
      issue_o[h] = local_gnt[h] & {FilesPerHart{load && hart_gnt[h]}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------------------------
  // Control: valid, reset. Datapath: the request and its bank, no reset, loaded only with load.
  logic        valid_d;
  rescan_req_t req_d;
  rescan_req_t req_q;

  assign load = hart_valid && (!valid_q || rescan_ready_i);

  always_comb begin : p_valid_next
    valid_d = load || (valid_q && !rescan_ready_i);
  end

  always_comb begin : p_req_next
    req_d      = req_q;
    req_d.hart = hart_idx;
    req_d.file = sel_file;
    req_d.row  = sel_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_req_reg
    if (load) begin
      req_q  <= req_d;
      bank_q <= sel_bank;
    end
  end

  assign rescan_valid_o = valid_q;
  assign rescan_req_o   = req_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_top_identity_rescan %m: illegal configuration: %s", CfgError);
    end
    if ($bits(rescan_req_t) != HartW + FileW + RowW) begin
      $fatal(1, "esk_top_identity_rescan %m: rescan_req_t must be esk_rescan_req_t of Cfg");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_rescan_stable :
  assert property (rescan_valid_o && !rescan_ready_i |=> rescan_valid_o && $stable(rescan_req_o));
  a_issue_onehot0 :
  assert property ($onehot0(issue_o));
  a_issue_to_requester :
  assert property ((issue_o & ~req_i) == '0);
  a_issue_is_load :
  assert property ((issue_o != '0) == load);
  // Bank qualification: the loaded read's bank was free, and the register names its bank.
  a_load_bank_free :
  assert property (load |-> bank_free[sel_bank]);
  a_issue_bank :
  assert property (valid_q |-> bank_q == bank_of(32'(req_q.hart), 32'(req_q.file), req_q.row));
  a_req_ok_requested :
  assert property ((req_ok & ~req_i) == '0);
  a_known_after_reset :
  assert property (!$isunknown({rescan_valid_o, issue_o}));
  a_request_known :
  assert property (rescan_valid_o |-> !$isunknown(rescan_req_o));
`endif

endmodule
`default_nettype wire
