`default_nettype none
// esk_credit_cnt_fv: formal harness for esk_credit_cnt.
//
// Function: instantiates esk_credit_cnt with free take and give inputs, assumes reset in the
// first cycle and assumes the interface rules: take only with a credit, and give back only a
// credit that the receiver holds (a receiver model starts with the MaxCredits - InitCredits
// credits the counter lacks at reset, gains one per take and loses one per give). The
// properties inside esk_credit_cnt (its ESK_FORMAL block) are proved from there, and credit
// conservation here: the counter's credits and the receiver's always add up to MaxCredits.
// Latency and handshakes: those of esk_credit_cnt.
module esk_credit_cnt_fv #(
    parameter int unsigned MaxCredits  = 5,
    parameter int unsigned InitCredits = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input logic give_i
);

  localparam int unsigned CntW = $clog2(MaxCredits + 1);

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic            first_cycle_q = 1'b1;
  logic            avail;
  logic            full;
  logic [CntW-1:0] count;

  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end

  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  m_take_needs_credit :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !take_i || avail);
  // Credits held by the receiver: taken and not yet given back.
  logic [CntW-1:0] held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_held_reg
    if (!rst_ni) begin
      held_q <= CntW'(MaxCredits - InitCredits);
    end else begin
      held_q <= held_q + CntW'(take_i && !give_i) - CntW'(give_i && !take_i);
    end
  end

  m_give_only_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !give_i || held_q != '0);
  a_fv_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) + 32'(held_q) == MaxCredits);
  c_fv_all_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_q == CntW'(MaxCredits));
  c_fv_take_and_give :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && give_i && !full);

  esk_credit_cnt #(
      .MaxCredits (MaxCredits),
      .InitCredits(InitCredits)
  ) i_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail),
      .full_o (full),
      .count_o(count)
  );

endmodule
`default_nettype wire
