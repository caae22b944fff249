`default_nettype none
// esk_rr_arb_fv: formal harness for esk_rr_arb.
//
// Function: instantiates esk_rr_arb with free requests and acknowledges, assumes reset in the
// first cycle and assumes the interface rule that ack_i comes only with a grant. The properties
// inside esk_rr_arb (its ESK_FORMAL block, including the starvation bound) are proved from there.
// Latency and handshakes: those of esk_rr_arb.
module esk_rr_arb_fv #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         ack_i
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic            first_cycle_q = 1'b1;
  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            gnt_valid;

  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end

  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  m_ack_needs_gnt :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !ack_i || gnt_valid);

  esk_rr_arb #(
      .N(N)
  ) i_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .ack_i      (ack_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

endmodule
`default_nettype wire
