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
// Implementation: a behavioural model by default. With ESK_ASAP7_MACROS defined the wrapper is
// meant to map to the platform's one-port SRAM macros (flow limit: arrays over 4,096 bits); that
// mapping is not built yet, and elaboration stops with an error in that configuration.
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

  // Macro mapping for the layout flow: not built yet. The elaboration-time $fatal stops slang and
  // Yosys; Verilator reports it as a warning only, so the initial block stops its simulation.
  $fatal(1, "esk_ram_sp %m: the ASAP7 macro mapping (ESK_ASAP7_MACROS) is not built");
  initial begin : p_macro_not_built
    $fatal(1, "esk_ram_sp %m: the ASAP7 macro mapping (ESK_ASAP7_MACROS) is not built");
  end
  assign rdata_o = '0;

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
