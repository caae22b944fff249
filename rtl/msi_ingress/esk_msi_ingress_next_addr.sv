`default_nettype none
// esk_msi_ingress_next_addr: address of the next beat of an AXI burst.
//
// Function: INCR (incr_i high): the beat address aligned to the beat size (1 << size_i) plus the
// beat size; otherwise the address unchanged (WRAP, FIXED and reserved bursts are decoded at the
// start address). The sum is split at the 4 KiB page boundary: a 13-bit add of the page offset
// and, in parallel, a 52-bit increment of the page number, selected by the offset's carry (a
// carry-select adder). A carry means the burst crosses into the next page, which AXI forbids but
// the ingress still decodes correctly.
// Timing: one adder level plus one 2:1 multiplexer; the callers feed it from registers only.
// Latency: combinational, no clock.
// Handshakes: none.
module esk_msi_ingress_next_addr (
    // Current beat
    input  esk_pkg::axi_addr_t       addr_i,
    input  logic               [2:0] size_i,
    input  logic                     incr_i,
    // Next beat
    output esk_pkg::axi_addr_t       addr_o
);

  localparam int unsigned AddrW = esk_pkg::AxiAddrW;
  localparam int unsigned PageW = 12;

  logic [    PageW-1:0] size_bytes;  // at most 128 bytes: AxSIZE is three bits
  logic [    PageW-1:0] offset_aligned;
  logic [      PageW:0] offset_sum;  // with the carry into the page number
  logic [AddrW-1:PageW] page_plus1;

  assign size_bytes     = PageW'(1) << size_i;
  assign offset_aligned = addr_i[PageW-1:0] & ~(size_bytes - PageW'(1));
  assign offset_sum     = {1'b0, offset_aligned} + {1'b0, size_bytes};
  assign page_plus1     = addr_i[AddrW-1:PageW] + (AddrW - PageW)'(1);

  always_comb begin : p_next
    addr_o = addr_i;
    if (incr_i) begin
      addr_o[PageW-1:0]     = offset_sum[PageW-1:0];
      addr_o[AddrW-1:PageW] = offset_sum[PageW] ? page_plus1 : addr_i[AddrW-1:PageW];
    end
  end

`ifndef SYNTHESIS
  // The carry-select sum equals the plain 64-bit sum.
  always_comb begin : p_assert
    if (!$isunknown({addr_i, size_i, incr_i}) && incr_i) begin
      a_sum :
      assert final (addr_o == (addr_i & ~((AddrW'(1) << size_i) - AddrW'(1)))
          + (AddrW'(1) << size_i));
    end
  end
`endif

endmodule

`default_nettype wire
