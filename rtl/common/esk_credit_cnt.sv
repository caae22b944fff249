`default_nettype none
// esk_credit_cnt: credit counter for a credited channel.
//
// Function: counts the credits held by the sender, from InitCredits after reset. take_i spends
// one credit, give_i returns one; both in one cycle cancel and the count stays. avail_o (at
// least one credit) and full_o (all MaxCredits credits home) come from the count register.
// Latency: count_o, avail_o and full_o change in the cycle after the take or give.
// Handshakes: take_i only while avail_o is high; give_i only while full_o is low. Both rules
// are checked by assertions (a take or give in the same cycle does not make the other legal:
// avail_o and full_o are registered and there is no same-cycle bypass).
module esk_credit_cnt #(
    parameter  int unsigned MaxCredits  = 4,
    parameter  int unsigned InitCredits = MaxCredits,
    // Derived, do not override: counter width.
    localparam int unsigned CntW        = $clog2(MaxCredits + 1)
) (
    input  logic            clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Credit events
    input  logic            take_i,
    input  logic            give_i,
    // Credit state
    output logic            avail_o,
    output logic            full_o,
    output logic [CntW-1:0] count_o
);

  logic [CntW-1:0] count_d;
  logic [CntW-1:0] count_q;

  always_comb begin : p_count_next
    count_d = count_q;
    if (take_i && !give_i) begin
      count_d = count_q - CntW'(1);
    end else if (give_i && !take_i) begin
      count_d = count_q + CntW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_count_reg
    if (!rst_ni) begin
      count_q <= CntW'(InitCredits);
    end else begin
      count_q <= count_d;
    end
  end

  assign avail_o = count_q != '0;
  assign full_o  = count_q == CntW'(MaxCredits);
  assign count_o = count_q;

  initial begin : p_param_check
    if (MaxCredits < 1) begin
      $fatal(1, "esk_credit_cnt %m: MaxCredits must be at least 1");
    end
    if (InitCredits > MaxCredits) begin
      $fatal(1, "esk_credit_cnt %m: InitCredits must not exceed MaxCredits");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
`ifndef ESK_FORMAL
  default clocking cb_assert @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  a_take_needs_credit :
  assert property (take_i |-> avail_o);
  a_give_needs_room :
  assert property (give_i |-> !full_o);
  a_count_in_range :
  assert property (32'(count_q) <= MaxCredits);
  a_count_step :
  assert property (1'b1 |=> count_q == $past(count_q) + CntW'($past(give_i && !take_i))
                                                      - CntW'($past(take_i && !give_i)));
  a_known_after_reset :
  assert property (!$isunknown({avail_o, full_o, count_o}));
`else
  // The same properties as single clocked expressions for the formal flow. The first two check
  // the environment; a stand-alone proof assumes them.
  a_fv_take_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_i || avail_o);
  a_fv_give_needs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !give_i || !full_o);
  a_fv_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= MaxCredits);
  a_fv_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(rst_ni)
    || (count_q == $past(count_q) + CntW'($past(give_i && !take_i))
                                  - CntW'($past(take_i && !give_i))));
`endif
`endif
// verilog_format: on

endmodule
`default_nettype wire
