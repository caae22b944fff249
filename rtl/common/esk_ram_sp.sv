`default_nettype none
// esk_ram_sp: synchronous single-port RAM technology wrapper.
//
// Function: one access per cycle while req_i is high: a write (we_i = 1) stores wdata_i at
// addr_i, a read (we_i = 0) fetches the word at addr_i. No write mask, no reset, no read-write
// collision (one port). Contents are undefined until written.
// Latency: read data is on rdata_o in the cycle directly after the read request and only then.
// In every other cycle rdata_o is undefined: the behavioural model drives all-X there (random
// values under Verilator with --x-assign unique), so a client that uses stale read data fails
// in simulation. Clients that need the word longer register it themselves.
// Handshakes: none; the RAM accepts an access every cycle.
// Implementation: a behavioural model by default. With ESK_ASAP7_MACROS defined (layout flow
// only) an array over 4,096 bits is tiled onto the ASAP7 platform's one-port macros (32- or
// 64-bit words, 128 or 256 deep) and a smaller one stays in flops.
module esk_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    // Derived, do not override: address width, at least one bit.
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    // Clock (no reset: the array and read register are datapath)
    input  logic             clk_i,
    // Access request
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    // Read data, valid in the cycle after a read request
    output logic [Width-1:0] rdata_o
);

`ifndef ESK_ASAP7_MACROS

  logic [Width-1:0] mem_q       [Depth];
  logic [Width-1:0] rdata_q;
  // Datapath flag without reset: it only selects between the read register and X.
  logic             read_done_q;
  logic             write_en;
  logic             read_en;

  assign write_en = req_i & we_i;
  assign read_en  = req_i & ~we_i;

  always_ff @(posedge clk_i) begin : p_mem_write
    if (write_en) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_mem_read
    if (read_en) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  always_ff @(posedge clk_i) begin : p_read_done
    read_done_q <= read_en;
  end

  assign rdata_o = read_done_q ? rdata_q : 'x;

`else

  // Layout mapping. The flow refuses an inferred memory over MaxFlopBits bits, so a larger
  // array is tiled onto the platform's one-port macros: words of 32 bits for Width <= 32
  // (fakeram7_256x32), else of 64 bits, 128 deep for Depth <= 128 (fakeram7_128x64) and 256 deep
  // otherwise (fakeram_256x64). Columns cover Width (unused macro bits are written as zero),
  // rows cover Depth; the row of an access enables only its macros, and the row of the last
  // read, held one cycle, selects the read data. The macros have the same timing contract as
  // the model: read data in the cycle after the read, no write mask.
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (Depth * Width) > MaxFlopBits;
  localparam int unsigned MacroW = (Width <= 32) ? 32 : 64;
  localparam int unsigned MacroD = ((MacroW == 64) && (Depth <= 128)) ? 128 : 256;
  localparam int unsigned MacroAW = $clog2(MacroD);
  localparam int unsigned NumCols = (Width + MacroW - 1) / MacroW;
  localparam int unsigned NumRows = (Depth + MacroD - 1) / MacroD;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;

  if (!UseMacros) begin : gen_flops

    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin : p_mem_write
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin : p_mem_read
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    // Outside the cycle after a read the contract leaves rdata_o undefined: no X select here.
    assign rdata_o = rdata_q;

  end else begin : gen_macros

    logic [       MacroAW-1:0] macro_addr;
    logic [          RowW-1:0] row_sel;
    logic [       NumRows-1:0] row_ce;
    logic [NumCols*MacroW-1:0] macro_wdata;
    logic [NumCols*MacroW-1:0] row_rdata   [NumRows];
    // Datapath register without reset: it is loaded by every read and only used after one.
    logic [          RowW-1:0] rd_row_q;

    // A row has at most MacroD words, so the low address bits address the macro and the high
    // bits (none with one row) select the row.
    assign macro_addr  = MacroAW'(addr_i);
    assign row_sel     = (NumRows > 1) ? RowW'(addr_i >> MacroAW) : '0;
    assign macro_wdata = (NumCols * MacroW)'(wdata_i);

    for (genvar r = 0; r < NumRows; r++) begin : gen_row
      assign row_ce[r] = req_i & (row_sel == RowW'(r));
      for (genvar c = 0; c < NumCols; c++) begin : gen_col
        if (MacroW == 32) begin : gen_256x32
          fakeram7_256x32 i_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroW+:MacroW]),
              .rd_out (row_rdata[r][c*MacroW+:MacroW])
          );
        end else if (MacroD == 128) begin : gen_128x64
          fakeram7_128x64 i_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroW+:MacroW]),
              .rd_out (row_rdata[r][c*MacroW+:MacroW])
          );
        end else begin : gen_256x64
          fakeram_256x64 i_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroW+:MacroW]),
              .rd_out (row_rdata[r][c*MacroW+:MacroW])
          );
        end
      end
    end

    always_ff @(posedge clk_i) begin : p_rd_row
      if (req_i && !we_i) begin
        rd_row_q <= row_sel;
      end
    end

    assign rdata_o = row_rdata[rd_row_q][Width-1:0];

  end

`endif

  initial begin : p_param_check
    if (Depth < 1) begin
      $fatal(1, "esk_ram_sp %m: Depth must be at least 1");
    end
    if (Width < 1) begin
      $fatal(1, "esk_ram_sp %m: Width must be at least 1");
    end
  end

`ifndef SYNTHESIS
  // There is no reset, so req_i itself must never be unknown: clients drive it from reset flops.
  a_req_known :
  assert property (@(posedge clk_i) !$isunknown(req_i));
  a_we_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown(we_i));
  a_addr_in_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth));
`endif

endmodule
`default_nettype wire
