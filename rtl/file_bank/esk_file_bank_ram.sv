`default_nettype none
// esk_file_bank_ram: the eip and eie arrays of one interrupt-file bank on NumRams single-port
// RAMs (esk_ram_sp), laid out so that every RAM row holds a row of a file.
// Function: bank address a lies in group g = a / GroupRows (GroupRows a power of two, so g is
// the address's top bits). RAM i holds the eip rows of group i in rows 0..GroupRows-1 and the
// eie rows of group i + 1 (group 0 for the last RAM) in rows GroupRows..2 GroupRows-1, so the
// eip and eie rows of one address are always in two different RAMs. A read (rd_i) reads both
// rows of rd_addr_i in one cycle; a write writes the eip row, the eie row or both of
// wr_addr_i, one RAM each; the sweep (init_i) writes zero to row init_addr_i of every RAM.
// Layout: esk_pkg::bank_group_rows and esk_pkg::bank_rams; at tensor-array three RAMs of
// 128 x 64 per bank (192 addresses in use), at bring-up two of 4 x 64.
// Latency: eip_rdata_o and eie_rdata_o hold the rows read in the cycle after rd_i, and are
// undefined otherwise (the RAM contract). The group decode is a compare of the address's top
// bits with constants; the read data pass one AND-OR of NumRams inputs per array.
// Handshakes: none. The caller never reads and writes in one cycle, and never writes during
// the sweep.
module esk_file_bank_ram #(
    parameter  esk_pkg::esk_cfg_t Cfg      = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       Depth    = esk_pkg::bank_depth(Cfg),
    localparam int unsigned       AddrW    = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned       RamRows  = esk_pkg::bank_ram_rows(Cfg),
    localparam int unsigned       RamAddrW = $clog2(RamRows),
    localparam int unsigned       RowBits  = esk_pkg::RowBits
) (
    input  logic                clk_i,
    // Read by the assertions' disable iff only.
    /* verilator lint_off SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on SYNCASYNCNET */
    // Post-reset clear sweep: zero into row init_addr_i of every RAM
    input  logic                init_i,
    input  logic [RamAddrW-1:0] init_addr_i,
    // Read of the eip and eie rows of a bank address
    input  logic                rd_i,
    input  logic [   AddrW-1:0] rd_addr_i,
    // Write of the eip row, the eie row or both of a bank address
    input  logic                wr_eip_i,
    input  logic                wr_eie_i,
    input  logic [   AddrW-1:0] wr_addr_i,
    input  logic [ RowBits-1:0] wr_eip_data_i,
    input  logic [ RowBits-1:0] wr_eie_data_i,
    // Rows read, in the cycle after rd_i
    output logic [ RowBits-1:0] eip_rdata_o,
    output logic [ RowBits-1:0] eie_rdata_o
);

  localparam int unsigned GroupRows = esk_pkg::bank_group_rows(Cfg);
  localparam int unsigned NumRams = esk_pkg::bank_rams(Cfg);
  localparam int unsigned UsedRows = esk_pkg::bank_rows(Cfg);
  // Bits of a row offset within a group (none for groups of one row).
  localparam int unsigned OffsetW = $clog2(GroupRows);
  localparam int unsigned GroupW = esk_pkg::bits_for(NumRams);

  // Group of a bank address: its bits above the offset.
  function automatic logic [GroupW-1:0] group_of(logic [AddrW-1:0] addr);
    return GroupW'(32'(addr) >> OffsetW);
  endfunction

  // RAM row of a bank address: the offset in the group, in the lower half for the eip row and
  // the upper half for the eie row.
  function automatic logic [RamAddrW-1:0] ram_row(logic [AddrW-1:0] addr, logic eie_half);
    return RamAddrW'((32'(eie_half) << OffsetW) | (32'(addr) & (GroupRows - 1)));
  endfunction

  logic [GroupW-1:0] rd_group;
  logic [GroupW-1:0] wr_group;

  assign rd_group = group_of(rd_addr_i);
  assign wr_group = group_of(wr_addr_i);

  // Per RAM: does it hold the eip or the eie row of the read or of the write.
  logic [ NumRams-1:0] rd_eip_hit;
  logic [ NumRams-1:0] rd_eie_hit;
  logic [ NumRams-1:0] wr_eip_hit;
  logic [ NumRams-1:0] wr_eie_hit;
  logic [ NumRams-1:0] ram_req;
  logic [ NumRams-1:0] ram_we;
  logic [RamAddrW-1:0] ram_addr     [NumRams];
  logic [ RowBits-1:0] ram_wdata    [NumRams];
  logic [ RowBits-1:0] ram_rdata    [NumRams];
  // Datapath registers without reset, loaded by every read: the RAMs the read data come from.
  logic [ NumRams-1:0] rd_eip_sel_q;
  logic [ NumRams-1:0] rd_eie_sel_q;

  for (genvar i = 0; i < NumRams; i++) begin : gen_ram
    // RAM i holds the eie rows of this group.
    localparam int unsigned EieGroup = (i + 1 == NumRams) ? 0 : i + 1;

    assign rd_eip_hit[i] = rd_group == GroupW'(i);
    assign rd_eie_hit[i] = rd_group == GroupW'(EieGroup);
    assign wr_eip_hit[i] = wr_eip_i & (wr_group == GroupW'(i));
    assign wr_eie_hit[i] = wr_eie_i & (wr_group == GroupW'(EieGroup));

    // One access per cycle and RAM: the sweep, else a read, else a write.
    always_comb begin : p_ram_ctrl
      ram_we[i]    = init_i | wr_eip_hit[i] | wr_eie_hit[i];
      ram_req[i]   = ram_we[i] | (rd_i & (rd_eip_hit[i] | rd_eie_hit[i]));
      ram_addr[i]  = ram_row(wr_addr_i, wr_eie_hit[i]);
      ram_wdata[i] = wr_eie_hit[i] ? wr_eie_data_i : wr_eip_data_i;
      if (init_i) begin
        ram_addr[i]  = init_addr_i;
        ram_wdata[i] = '0;
      end else if (rd_i) begin
        ram_addr[i] = ram_row(rd_addr_i, rd_eie_hit[i]);
      end
    end

    esk_ram_sp #(
        .Depth(RamRows),
        .Width(RowBits)
    ) i_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[i]),
        .we_i   (ram_we[i]),
        .addr_i (ram_addr[i]),
        .wdata_i(ram_wdata[i]),
        .rdata_o(ram_rdata[i])
    );
  end

  always_ff @(posedge clk_i) begin : p_rd_sel_regs
    if (rd_i) begin
      rd_eip_sel_q <= rd_eip_hit;
      rd_eie_sel_q <= rd_eie_hit;
    end
  end

  // The unselected RAMs' outputs are undefined (not read in the previous cycle); the AND
  // removes them.
  always_comb begin : p_rdata
    eip_rdata_o = '0;
    eie_rdata_o = '0;
    for (int unsigned i = 0; i < NumRams; i++) begin
      eip_rdata_o = eip_rdata_o | (ram_rdata[i] & {RowBits{rd_eip_sel_q[i]}});
      eie_rdata_o = eie_rdata_o | (ram_rdata[i] & {RowBits{rd_eie_sel_q[i]}});
    end
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_file_bank_ram %m: illegal configuration: %s", CfgError);
    end
    if (NumRams < 2 || (1 << OffsetW) != GroupRows || NumRams * GroupRows < UsedRows) begin
      $fatal(1, "esk_file_bank_ram %m: RAM layout does not cover the bank's rows");
    end
    if (UsedRows > Depth || RamRows != 2 * GroupRows) begin
      $fatal(1, "esk_file_bank_ram %m: RAM layout does not match the bank address");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The caller's rules: no read with a write or in the sweep, no write in the sweep.
  a_no_read_and_write :
  assert property (rd_i |-> !wr_eip_i && !wr_eie_i && !init_i);
  a_no_write_in_sweep :
  assert property (init_i |-> !wr_eip_i && !wr_eie_i);
  // Every address accessed is one in use, so its group has a RAM for each array.
  a_rd_addr_used :
  assert property (rd_i |-> 32'(rd_addr_i) < UsedRows);
  a_wr_addr_used :
  assert property (wr_eip_i || wr_eie_i |-> 32'(wr_addr_i) < UsedRows);
  // A read reads exactly two RAMs, the eip row from one and the eie row from another.
  a_rd_two_rams :
  assert property (rd_i |-> $onehot(
      rd_eip_hit
  ) && $onehot(
      rd_eie_hit
  ) && ((rd_eip_hit & rd_eie_hit) == '0));
  // A write reaches exactly one RAM per written array.
  a_wr_one_ram :
  assert property ((wr_eip_i |-> $onehot(
      wr_eip_hit
  )) and(wr_eie_i |-> $onehot(
      wr_eie_hit
  )) and((wr_eip_hit & wr_eie_hit) == '0));
  a_known_ram_ctrl :
  assert property (!$isunknown({rd_i, wr_eip_i, wr_eie_i, init_i}));
  a_known_rd_addr :
  assert property (rd_i |-> !$isunknown(rd_addr_i));
  a_known_wr_addr :
  assert property (wr_eip_i || wr_eie_i |-> !$isunknown(wr_addr_i));
`endif

endmodule
`default_nettype wire
