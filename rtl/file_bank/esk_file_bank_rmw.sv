`default_nettype none
// esk_file_bank_rmw: read-modify-write pipeline of one interrupt-file bank, with its eip and eie
// RAMs.
//
// Function: S1 (issue_i) reads the eip and eie rows of the operation. S2 takes the read data, or
// the row held in the write-back register when it holds the same address (forwarding), applies
// the operation (a set of one eip bit, a claim that clears one eip bit, a CSR Read, Write, Set or
// Clear under mask on eip or eie, or a rescan read that changes nothing) and finds the lowest
// pending-and-enabled bit. S3 drives the row event, the set's done, the claim's done and the CSR
// response. Every operation that writes leaves its new rows in the write-back register (the
// last stage's row); successive updates of one row are combined there and the RAM is written
// only when the register is needed for another row (eviction, in the S2 cycle of a writing
// operation of another row) or in a cycle in which nothing issues. An eviction owns the port:
// slot_free_o is low then (and during the sweep), and the issuer must not issue.
// Latency: issue in cycle t, S2 in t + 1, S3 outputs in t + 2, the update in the write-back
// register from t + 2, where every later read of the row takes it. No stall: every stage moves
// each cycle.
// Handshakes: none; issue_i only while slot_free_o is high. csr_func_i, csr_data_i and
// csr_mask_i are read in the S2 cycle of a CSR operation (csr_in_s2_o) and must hold until then.
module esk_file_bank_rmw #(
    parameter  esk_pkg::esk_cfg_t Cfg       = esk_pkg::EskCfgTensorArray,
    parameter  type               row_evt_t = logic,
    // Derived, do not override.
    localparam int unsigned       Depth     = esk_pkg::bank_depth(Cfg),
    localparam int unsigned       AddrW     = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned       RamAddrW  = $clog2(esk_pkg::bank_ram_rows(Cfg)),
    localparam int unsigned       HartW     = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW     = esk_pkg::file_w(Cfg),
    localparam int unsigned       RowW      = esk_pkg::row_w(Cfg),
    localparam int unsigned       TagW      = esk_pkg::set_tag_w(Cfg),
    localparam int unsigned       RowBits   = esk_pkg::RowBits,
    localparam int unsigned       BitW      = $clog2(RowBits)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Post-reset clear sweep: write zero to row init_addr_i of every RAM of the bank
    input logic init_i,
    input logic [RamAddrW-1:0] init_addr_i,
    // S1: the operation issued this cycle
    input logic issue_i,
    input logic issue_csr_i,  // CSR row operation
    input logic issue_claim_i,  // claim: clear eip bit issue_bit_i
    input logic issue_rescan_i,  // rescan read (else a set)
    input logic issue_we_i,  // writes back (set, CSR but Read)
    input logic issue_eie_i,  // CSR operation on eie
    input logic issue_port_i,  // set port
    input logic [HartW-1:0] issue_hart_i,
    input logic [FileW-1:0] issue_file_i,
    input logic [RowW-1:0] issue_row_i,
    input logic [BitW-1:0] issue_bit_i,  // set or claim: bit in the row
    input logic [TagW-1:0] issue_tag_i,  // set: tag
    output logic slot_free_o,
    // S2: operand of a CSR operation
    output logic csr_in_s2_o,
    input esk_pkg::esk_bank_func_e csr_func_i,
    input logic [RowBits-1:0] csr_data_i,
    input logic [RowBits-1:0] csr_mask_i,
    // S3: row event
    output row_evt_t row_evt_o,
    output logic row_evt_valid_o,
    // S3: set completion
    output logic done_valid_o,
    output logic done_port_o,
    output logic [TagW-1:0] done_tag_o,
    // S3: claim completion (the hart is rsp_hart_o)
    output logic claim_done_o,
    // S3: CSR response
    output logic rsp_valid_o,
    output logic [HartW-1:0] rsp_hart_o,
    output logic [RowBits-1:0] rsp_rdata_o,
    // An operation is in S2 or S3
    output logic busy_o
);

  localparam int unsigned KeyW = esk_pkg::row_key_w(Cfg);
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);

  // Kind of the operation in a pipeline stage.
  typedef enum logic [1:0] {
    OpSet    = 2'd0,
    OpCsr    = 2'd1,
    OpRescan = 2'd2,
    OpClaim  = 2'd3
  } op_kind_e;

  // Bank address of a row: the row key without its bank bits.
  function automatic logic [AddrW-1:0] addr_of(logic [HartW-1:0] hart, logic [FileW-1:0] file,
                                               logic [RowW-1:0] row);
    int unsigned key;
    // A file of one row has no row field in the key (its row is always 0).
    key = esk_pkg::row_key(Cfg, 32'(hart), 32'(file), (RowPadW == 0) ? 32'd0 : 32'(row));
    return AddrW'(esk_pkg::row_addr(Cfg, key & ((32'd1 << KeyW) - 32'd1)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // S1: issue
  // ---------------------------------------------------------------------------------------------
  logic     [AddrW-1:0] s1_addr;
  op_kind_e             s1_kind;
  logic                 s3_valid_q;
  // Write-back register: the last row written by an operation (control reset, data with enables)
  logic                 wb_valid_q;
  logic                 wb_dirty_eip_q;
  logic                 wb_dirty_eie_q;
  logic     [AddrW-1:0] wb_addr_q;
  logic                 wb_dirty;
  logic                 s2_loads_wb;
  logic                 wb_next_valid;
  logic                 wb_next_dirty;
  logic     [AddrW-1:0] wb_next_addr;

  assign s1_addr = addr_of(issue_hart_i, issue_file_i, issue_row_i);
  always_comb begin : p_s1_kind
    s1_kind = OpSet;
    if (issue_csr_i) begin
      s1_kind = OpCsr;
    end else if (issue_claim_i) begin
      s1_kind = OpClaim;
    end else if (issue_rescan_i) begin
      s1_kind = OpRescan;
    end
  end

  // Control (reset)
  logic                 s2_valid_d;
  logic                 s2_valid_q;
  op_kind_e             s2_kind_d;
  op_kind_e             s2_kind_q;
  logic                 s2_we_d;
  logic                 s2_we_q;
  logic                 s2_fwd_d;
  logic                 s2_fwd_q;
  logic                 s2_evict_d;
  logic                 s2_evict_q;
  // Datapath (loaded on issue)
  logic                 s2_tgt_eie_d;
  logic                 s2_tgt_eie_q;
  logic                 s2_port_d;
  logic                 s2_port_q;
  logic     [HartW-1:0] s2_hart_d;
  logic     [HartW-1:0] s2_hart_q;
  logic     [FileW-1:0] s2_file_d;
  logic     [FileW-1:0] s2_file_q;
  logic     [ RowW-1:0] s2_row_d;
  logic     [ RowW-1:0] s2_row_q;
  logic     [ BitW-1:0] s2_bit_d;
  logic     [ BitW-1:0] s2_bit_q;
  logic     [ TagW-1:0] s2_tag_d;
  logic     [ TagW-1:0] s2_tag_q;
  logic     [AddrW-1:0] s2_addr_d;
  logic     [AddrW-1:0] s2_addr_q;

  // The write-back register after this cycle: the row of a writing operation now in S2, else
  // its present row. An issue excludes a write-back in its cycle, so an issuing operation sees
  // the register dirty after this cycle when it is dirty now or S2 writes into it.
  assign wb_dirty      = wb_dirty_eip_q | wb_dirty_eie_q;
  assign s2_loads_wb   = s2_valid_q & s2_we_q;
  assign wb_next_valid = s2_loads_wb | wb_valid_q;
  assign wb_next_dirty = s2_loads_wb | wb_dirty;
  assign wb_next_addr  = s2_loads_wb ? s2_addr_q : wb_addr_q;
  // The port is free unless the sweep runs or the operation in S2 evicts the register's dirty
  // row (registered when that operation issued, so the slot is known from flops).
  assign slot_free_o   = ~init_i & ~s2_evict_q;

  always_comb begin : p_s2_ctrl_next
    s2_valid_d = issue_i;
    s2_kind_d  = s2_kind_q;
    s2_we_d    = 1'b0;
    s2_fwd_d   = 1'b0;
    s2_evict_d = 1'b0;
    if (issue_i) begin
      s2_kind_d  = s1_kind;
      s2_we_d    = issue_we_i;
      // When this operation is in S2, the write-back register holds wb_next (no stage stalls).
      s2_fwd_d   = wb_next_valid & (s1_addr == wb_next_addr);
      // A writing operation of another row than a dirty register evicts it in its S2 cycle.
      s2_evict_d = issue_we_i & wb_next_dirty & (s1_addr != wb_next_addr);
    end
  end

  always_comb begin : p_s2_data_next
    s2_tgt_eie_d = s2_tgt_eie_q;
    s2_port_d    = s2_port_q;
    s2_hart_d    = s2_hart_q;
    s2_file_d    = s2_file_q;
    s2_row_d     = s2_row_q;
    s2_bit_d     = s2_bit_q;
    s2_tag_d     = s2_tag_q;
    s2_addr_d    = s2_addr_q;
    if (issue_i) begin
      s2_tgt_eie_d = issue_eie_i;
      s2_port_d    = issue_port_i;
      s2_hart_d    = issue_hart_i;
      s2_file_d    = issue_file_i;
      s2_row_d     = issue_row_i;
      s2_bit_d     = issue_bit_i;
      s2_tag_d     = issue_tag_i;
      s2_addr_d    = s1_addr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S2: data, forwarding, modify, lowest pending-and-enabled bit
  // ---------------------------------------------------------------------------------------------
  logic [RowBits-1:0] eip_rdata;
  logic [RowBits-1:0] eie_rdata;
  logic [RowBits-1:0] wb_eip_q;
  logic [RowBits-1:0] wb_eie_q;
  logic               s2_row_first;
  logic [RowBits-1:0] s2_data_masked;
  logic [RowBits-1:0] s2_clr;
  logic [RowBits-1:0] s2_set;
  logic [RowBits-1:0] eip_clr;
  logic [RowBits-1:0] eip_set;
  logic [RowBits-1:0] eie_clr;
  logic [RowBits-1:0] eie_set;
  logic [RowBits-1:0] eip_old;
  logic [RowBits-1:0] eie_old;
  logic [RowBits-1:0] eip_new;
  logic [RowBits-1:0] eie_new;
  logic [RowBits-1:0] pend_en;
  logic               pend_any;
  logic [   BitW-1:0] pend_first;

  assign csr_in_s2_o    = s2_valid_q & (s2_kind_q == OpCsr);

  // Where the latest value of a row is: in S2 (a writing operation), then in the write-back
  // register, else in the RAM. A row leaves the register only by a RAM write of it: the
  // eviction in the S2 cycle of a writing operation of another row (no issue in that cycle)
  // or a write-back in a cycle without an issue. So an operation issued in cycle t finds its
  // row in the register in t + 1 when it is the row of wb_next (the compare, made in S1 and
  // registered as s2_fwd_q), and otherwise in the RAM as read in t, since no row then waits in
  // the register or in S2 for its write. The register's rows are forwarded clean or dirty; the
  // operand decode below uses registers only and settles while the RAMs are read.
  assign s2_data_masked = csr_data_i & csr_mask_i;
  // Row 0 of its file (a file of one row has no row field).
  assign s2_row_first   = (RowPadW == 0) || (s2_row_q == '0);

  // The operation as a clear mask and a set mask: new = (old & ~clr) | set.
  always_comb begin : p_s2_operand
    s2_clr = '0;
    s2_set = '0;
    unique case (s2_kind_q)
      OpSet: begin
        s2_set = RowBits'(1) << s2_bit_q;
      end
      OpClaim: begin
        s2_clr = RowBits'(1) << s2_bit_q;
      end
      OpCsr: begin
        unique case (csr_func_i)
          esk_pkg::BankFuncWrite: begin
            s2_clr = csr_mask_i;
            s2_set = s2_data_masked;
          end
          esk_pkg::BankFuncSet: begin
            s2_set = s2_data_masked;
          end
          esk_pkg::BankFuncClear: begin
            s2_clr = s2_data_masked;
          end
          default: begin
            // BankFuncRead: no change.
          end
        endcase
      end
      default: begin
        // OpRescan: no change.
      end
    endcase
    // Identity 0 does not exist: bit 0 of row 0 is never set in either array.
    if (s2_row_first) begin
      s2_set[0] = 1'b0;
    end
  end

  always_comb begin : p_s2_target
    eip_clr = s2_tgt_eie_q ? '0 : s2_clr;
    eip_set = s2_tgt_eie_q ? '0 : s2_set;
    eie_clr = s2_tgt_eie_q ? s2_clr : '0;
    eie_set = s2_tgt_eie_q ? s2_set : '0;
  end

  // The critical path of the stage: RAM data, forwarding multiplexer, AND-OR, the first-set tree.
  always_comb begin : p_s2_modify
    eip_old = s2_fwd_q ? wb_eip_q : eip_rdata;
    eie_old = s2_fwd_q ? wb_eie_q : eie_rdata;
    eip_new = (eip_old & ~eip_clr) | eip_set;
    eie_new = (eie_old & ~eie_clr) | eie_set;
    pend_en = eip_new & eie_new;
  end

  // The one-hot form is not needed; the house style leaves unused outputs open.
  /* verilator lint_off PINCONNECTEMPTY */
  esk_first_set #(
      .Width(RowBits)
  ) i_first_pending (
      .in_i    (pend_en),
      .valid_o (pend_any),
      .idx_o   (pend_first),
      .onehot_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // S2 to S3 registers
  // ---------------------------------------------------------------------------------------------
  logic                   s3_valid_d;
  op_kind_e               s3_kind_d;
  op_kind_e               s3_kind_q;
  logic                   s3_port_d;
  logic                   s3_port_q;
  logic     [  HartW-1:0] s3_hart_d;
  logic     [  HartW-1:0] s3_hart_q;
  logic     [  FileW-1:0] s3_file_d;
  logic     [  FileW-1:0] s3_file_q;
  logic     [   RowW-1:0] s3_row_d;
  logic     [   RowW-1:0] s3_row_q;
  logic     [   TagW-1:0] s3_tag_d;
  logic     [   TagW-1:0] s3_tag_q;
  logic     [RowBits-1:0] s3_rdata_d;
  logic     [RowBits-1:0] s3_rdata_q;
  logic                   s3_nonempty_d;
  logic                   s3_nonempty_q;
  logic     [   BitW-1:0] s3_first_d;
  logic     [   BitW-1:0] s3_first_q;

  always_comb begin : p_s3_ctrl_next
    s3_valid_d = s2_valid_q;
    s3_kind_d  = s3_kind_q;
    if (s2_valid_q) begin
      s3_kind_d = s2_kind_q;
    end
  end

  always_comb begin : p_s3_data_next
    s3_port_d     = s3_port_q;
    s3_hart_d     = s3_hart_q;
    s3_file_d     = s3_file_q;
    s3_row_d      = s3_row_q;
    s3_tag_d      = s3_tag_q;
    s3_rdata_d    = s3_rdata_q;
    s3_nonempty_d = s3_nonempty_q;
    s3_first_d    = s3_first_q;
    if (s2_valid_q) begin
      s3_port_d     = s2_port_q;
      s3_hart_d     = s2_hart_q;
      s3_file_d     = s2_file_q;
      s3_row_d      = s2_row_q;
      s3_tag_d      = s2_tag_q;
      // The row before the operation, of the array the operation addresses.
      s3_rdata_d    = s2_tgt_eie_q ? eie_old : eip_old;
      s3_nonempty_d = pend_any;
      s3_first_d    = pend_first;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write-back register and the RAM port
  // ---------------------------------------------------------------------------------------------
  logic wb_valid_d;
  logic wb_dirty_eip_d;
  logic wb_dirty_eie_d;
  logic wb_write;
  logic wr_eip;
  logic wr_eie;

  // The dirty row is written in every cycle without an issue: an eviction (slot_free_o low) or an
  // idle cycle of the port. Only the arrays that an operation changed since the last write are
  // written.
  assign wb_write = ~init_i & ~issue_i & wb_dirty;
  assign wr_eip   = wb_write & wb_dirty_eip_q;
  assign wr_eie   = wb_write & wb_dirty_eie_q;

  // A writing operation at the end of S2 replaces the register (its row, or the same row combined).
  // When it is another row, that row is written in this cycle (s2_evict_q, no issue).
  always_comb begin : p_wb_next
    wb_valid_d     = wb_valid_q;
    wb_dirty_eip_d = wb_dirty_eip_q & ~wb_write;
    wb_dirty_eie_d = wb_dirty_eie_q & ~wb_write;
    if (init_i) begin
      wb_valid_d     = 1'b0;
      wb_dirty_eip_d = 1'b0;
      wb_dirty_eie_d = 1'b0;
    end else if (s2_loads_wb) begin
      wb_valid_d     = 1'b1;
      wb_dirty_eip_d = wb_dirty_eip_d | ~s2_tgt_eie_q;
      wb_dirty_eie_d = wb_dirty_eie_d | s2_tgt_eie_q;
    end
  end

  // One access per cycle on the bank's RAMs: the sweep, else the S1 read of both rows, else the
  // write-back of the register's dirty arrays.
  esk_file_bank_ram #(
      .Cfg(Cfg)
  ) i_ram (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (init_i),
      .init_addr_i  (init_addr_i),
      .rd_i         (issue_i),
      .rd_addr_i    (s1_addr),
      .wr_eip_i     (wr_eip),
      .wr_eie_i     (wr_eie),
      .wr_addr_i    (wb_addr_q),
      .wr_eip_data_i(wb_eip_q),
      .wr_eie_data_i(wb_eie_q),
      .eip_rdata_o  (eip_rdata),
      .eie_rdata_o  (eie_rdata)
  );

  always_comb begin : p_row_evt
    row_evt_o          = '0;
    row_evt_o.hart     = s3_hart_q;
    row_evt_o.file     = s3_file_q;
    row_evt_o.row      = s3_row_q;
    row_evt_o.rescan   = s3_kind_q == OpRescan;
    // A claim is an operation of the hart's CSR path: its event carries csr, which ends the
    // top-identity engine's claim wait.
    row_evt_o.csr      = (s3_kind_q == OpCsr) || (s3_kind_q == OpClaim);
    row_evt_o.nonempty = s3_nonempty_q;
    row_evt_o.first    = s3_first_q;
  end

  assign row_evt_valid_o = s3_valid_q;
  assign done_valid_o    = s3_valid_q & (s3_kind_q == OpSet);
  assign done_port_o     = s3_port_q;
  assign done_tag_o      = s3_tag_q;
  assign claim_done_o    = s3_valid_q & (s3_kind_q == OpClaim);
  assign rsp_valid_o     = s3_valid_q & (s3_kind_q == OpCsr);
  assign rsp_hart_o      = s3_hart_q;
  assign rsp_rdata_o     = s3_rdata_q;
  assign busy_o          = s2_valid_q | s3_valid_q | wb_dirty;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_kind_q      <= OpSet;
      s2_we_q        <= 1'b0;
      s2_fwd_q       <= 1'b0;
      s2_evict_q     <= 1'b0;
      s3_valid_q     <= 1'b0;
      s3_kind_q      <= OpSet;
      wb_valid_q     <= 1'b0;
      wb_dirty_eip_q <= 1'b0;
      wb_dirty_eie_q <= 1'b0;
    end else begin
      s2_valid_q     <= s2_valid_d;
      s2_kind_q      <= s2_kind_d;
      s2_we_q        <= s2_we_d;
      s2_fwd_q       <= s2_fwd_d;
      s2_evict_q     <= s2_evict_d;
      s3_valid_q     <= s3_valid_d;
      s3_kind_q      <= s3_kind_d;
      wb_valid_q     <= wb_valid_d;
      wb_dirty_eip_q <= wb_dirty_eip_d;
      wb_dirty_eie_q <= wb_dirty_eie_d;
    end
  end

  // Datapath registers: no reset; each holds unless its stage loads (see the _d blocks).
  // The write-back row, loaded by a writing operation at the end of S2.
  always_ff @(posedge clk_i) begin : p_wb_regs
    if (s2_loads_wb) begin
      wb_addr_q <= s2_addr_q;
      wb_eip_q  <= eip_new;
      wb_eie_q  <= eie_new;
    end
  end

  always_ff @(posedge clk_i) begin : p_data_regs
    s2_tgt_eie_q  <= s2_tgt_eie_d;
    s2_port_q     <= s2_port_d;
    s2_hart_q     <= s2_hart_d;
    s2_file_q     <= s2_file_d;
    s2_row_q      <= s2_row_d;
    s2_bit_q      <= s2_bit_d;
    s2_tag_q      <= s2_tag_d;
    s2_addr_q     <= s2_addr_d;
    s3_port_q     <= s3_port_d;
    s3_hart_q     <= s3_hart_d;
    s3_file_q     <= s3_file_d;
    s3_row_q      <= s3_row_d;
    s3_tag_q      <= s3_tag_d;
    s3_rdata_q    <= s3_rdata_d;
    s3_nonempty_q <= s3_nonempty_d;
    s3_first_q    <= s3_first_d;
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_file_bank_rmw %m: illegal configuration: %s", CfgError);
    end
    if ($bits(row_evt_o.first) != BitW) begin
      $fatal(1, "esk_file_bank_rmw %m: row_evt_t.first must be %0d bits", BitW);
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // One access per cycle on the bank port: no read while the sweep or an eviction writes.
  a_no_read_and_write :
  assert property (!(issue_i && (init_i || wr_eip || wr_eie)));
  // An eviction is a write of the dirty row in the S2 cycle of a writing operation of another
  // row, and such an operation always evicts: a dirty row is never replaced unwritten.
  a_evict_is_write :
  assert property (s2_evict_q |-> s2_valid_q && s2_we_q && wb_dirty && (s2_addr_q != wb_addr_q)
                   && wb_write);
  a_no_dirty_row_lost :
  assert property (s2_loads_wb && wb_dirty && (s2_addr_q != wb_addr_q) |-> wb_write);
  // A dirty row is a valid one; a write-back writes a changed array.
  a_dirty_valid :
  assert property (wb_dirty |-> wb_valid_q);
  a_write_back_changed :
  assert property (wb_write |-> wr_eip || wr_eie);
  // Forwarding: S2 takes the register exactly when the register holds S2's row.
  a_forward_select :
  assert property (s2_valid_q |-> s2_fwd_q == (wb_valid_q && (wb_addr_q == s2_addr_q)));
  // Operations that do not write never evict and never change the register.
  a_read_frees_slot :
  assert property (issue_i && !issue_we_i |=> !s2_evict_q);
  a_read_keeps_wb :
  assert property (s2_valid_q && !s2_we_q && !init_i |=> $stable(
      wb_addr_q
  ) && $stable(
      wb_eip_q
  ) && $stable(
      wb_eie_q
  ));
  a_issue_kind_onehot0 :
  assert property (issue_i |-> $onehot0({issue_csr_i, issue_claim_i, issue_rescan_i}));
  a_claim_writes :
  assert property (issue_i && issue_claim_i |-> issue_we_i && !issue_eie_i);
  // Atomic claim: the bit a claim clears is pending and enabled in the row it reads (after
  // forwarding). Only the claiming hart's CSR path clears an eip bit or an eie bit, and it has
  // nothing else in flight, so the identity read from the top identity is still there.
  a_claim_bit_pending :
  assert property (s2_valid_q && s2_kind_q == OpClaim |-> eip_old[s2_bit_q] && eie_old[s2_bit_q]);
  a_issue_write_kind :
  assert property (issue_i && issue_rescan_i |-> !issue_we_i);
  a_nothing_in_sweep :
  assert property (init_i |-> !issue_i && !s2_valid_q && !s3_valid_q && !wb_dirty);
  // Identity 0 is never pending or enabled.
  a_identity0_clear :
  assert property (s2_valid_q && s2_row_first |-> !eip_new[0] && !eie_new[0]);
  // Known outputs after reset, known payloads with their valid.
  a_known_after_reset :
  assert property (!$isunknown(
      {slot_free_o, csr_in_s2_o, row_evt_valid_o, done_valid_o, claim_done_o, rsp_valid_o, busy_o}
  ));
  a_known_ram_ctrl :
  assert property (!$isunknown({wr_eip, wr_eie}));
  a_known_ram_addr :
  assert property (issue_i |-> !$isunknown(s1_addr));
  a_known_evt :
  assert property (row_evt_valid_o |-> !$isunknown(row_evt_o));
  a_known_done :
  assert property (done_valid_o |-> !$isunknown({done_port_o, done_tag_o}));
  a_known_rsp :
  assert property (rsp_valid_o |-> !$isunknown({rsp_hart_o, rsp_rdata_o}));
`endif

endmodule
`default_nettype wire
