`default_nettype none
// esk_power_wake: the per-cluster wake request state machines of the power and quiesce
// controller, in the always-on clock.
// Function: for each cluster c, on the wake condition (wake_cond_i: the cluster ASLEEP and
// an interrupt deliverable to one of its harts, from esk_power_sleep) runs four-phase handshakes
// on wake_req_o[c] / wake_ack_i[c] (ack_s_i synchronized): WIdle, WReq (request high until the
// acknowledge is high), WAck (until it is low), then WIdle again, so that a new request follows
// each acknowledge's fall for as long as the condition holds. wake_busy_o: a wake is in
// progress or about to start.
// Latency: wake_req_o[c] is a flop loaded from the next state: it rises one cycle after wake_cond_i
// is high with the acknowledge low.
// Handshakes: four-phase; the request rises only while the acknowledge is seen low, falls only
// after it was seen high, and does not rise again before the acknowledge was seen low.
module esk_power_wake #(
    parameter int unsigned NumClusters = 1
) (
    // Always-on clock and reset
    input  logic                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Sleep state machines: wake condition
    input  logic [NumClusters-1:0] wake_cond_i,
    // Wake pairs: acknowledge (synchronized) and request (flops)
    input  logic [NumClusters-1:0] ack_s_i,
    output logic [NumClusters-1:0] wake_req_o,
    // Q-channel: a wake is in progress or about to start
    output logic                   wake_busy_o
);

  typedef enum logic [1:0] {
    WIdle = 2'd0,  // no handshake: a request starts on the condition
    WReq  = 2'd1,  // request high, waiting for the acknowledge
    WAck  = 2'd2   // request low, waiting for the acknowledge to fall
  } wake_state_e;

  wake_state_e                   state_d[NumClusters];
  wake_state_e                   state_q[NumClusters];
  logic        [NumClusters-1:0] req_d;
  logic        [NumClusters-1:0] req_q;
  logic        [NumClusters-1:0] busy;

  always_comb begin : p_state_next
    for (int unsigned c = 0; c < NumClusters; c++) begin
      state_d[c] = state_q[c];
      unique case (state_q[c])
        WIdle:   if (wake_cond_i[c] && !ack_s_i[c]) state_d[c] = WReq;
        WReq:    if (ack_s_i[c]) state_d[c] = WAck;
        WAck:    if (!ack_s_i[c]) state_d[c] = WIdle;
        default: state_d[c] = WIdle;
      endcase
      req_d[c] = state_d[c] == WReq;
      busy[c]  = (state_q[c] == WReq) || (state_q[c] == WAck) ||
                 ((state_q[c] == WIdle) && wake_cond_i[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClusters; c++) state_q[c] <= WIdle;
      req_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClusters; c++) state_q[c] <= state_d[c];
      req_q <= req_d;
    end
  end

  assign wake_req_o  = req_q;
  assign wake_busy_o = |busy;

  initial begin : p_param_check
    if (NumClusters < 1 || NumClusters > 32) begin
      $fatal(1, "esk_power_wake %m: NumClusters must be 1..32");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < NumClusters; c++) begin : gen_chk
    // Four-phase order: rise while the acknowledge is low, stay until it is high, then fall.
    a_req_rise :
    assert property ($rose(wake_req_o[c]) |-> $past(!ack_s_i[c]));
    a_req_hold :
    assert property (wake_req_o[c] && !ack_s_i[c] |=> wake_req_o[c]);
    a_req_fall :
    assert property ($fell(wake_req_o[c]) |-> $past(ack_s_i[c]));
    a_no_rise_before_ack_low :
    assert property (state_q[c] == WAck |-> !wake_req_o[c]);
    // A request only on the wake condition; the condition with the acknowledge low starts one.
    a_req_on_wake_cond :
    assert property ($rose(wake_req_o[c]) |-> $past(wake_cond_i[c]));
    a_wake_cond_served :
    assert property (wake_cond_i[c] && state_q[c] == WIdle && !ack_s_i[c] |=> wake_req_o[c]);
  end

  a_known :
  assert property (!$isunknown({wake_req_o, wake_busy_o}));
`endif

endmodule
`default_nettype wire
