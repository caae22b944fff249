`default_nettype none
// esk_rr_arb: round-robin arbiter.
//
// Function: grants the first requester at or above the priority pointer, wrapping around to the
// lowest requester when there is none above it. The pointer is held as a thermometer mask of the
// requesters above the last acknowledged grant; two esk_first_set trees (masked requests and all
// requests) pick the grant, so the depth grows with log2(N).
// Latency: gnt_o, gnt_idx_o and gnt_valid_o are combinational from req_i and the pointer. The
// pointer moves past the granted requester at the clock edge of a cycle with ack_i high.
// Handshakes: gnt_o is one-hot (zero when nobody requests); gnt_valid_o = |req_i. ack_i says the
// granted request was taken this cycle and is only allowed while gnt_valid_o is high. Without
// ack_i the pointer stays, so the grant may move to another requester if req_i changes.
// Fairness: a request held high is granted before N - 1 acknowledges to other requesters have
// passed, i.e. within N acknowledges including its own.
module esk_rr_arb #(
    parameter  int unsigned N    = 4,
    // Derived, do not override: index width, at least one bit.
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Requests
    input  logic [   N-1:0] req_i,
    // The granted request was taken this cycle
    input  logic            ack_i,
    // Grant
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  // Bit i is set when requester i is above the last acknowledged grant (it has priority).
  logic [   N-1:0] mask_d;
  logic [   N-1:0] mask_q;
  logic [   N-1:0] req_masked;
  logic            masked_valid;
  logic [IdxW-1:0] masked_idx;
  logic [   N-1:0] masked_onehot;
  logic            any_valid;
  logic [IdxW-1:0] any_idx;
  logic [   N-1:0] any_onehot;

  assign req_masked = req_i & mask_q;

  esk_first_set #(
      .Width(N)
  ) i_first_masked (
      .in_i    (req_masked),
      .valid_o (masked_valid),
      .idx_o   (masked_idx),
      .onehot_o(masked_onehot)
  );

  esk_first_set #(
      .Width(N)
  ) i_first_any (
      .in_i    (req_i),
      .valid_o (any_valid),
      .idx_o   (any_idx),
      .onehot_o(any_onehot)
  );

  assign gnt_valid_o = any_valid;
  assign gnt_o       = masked_valid ? masked_onehot : any_onehot;
  assign gnt_idx_o   = masked_valid ? masked_idx : any_idx;

  // On an acknowledge, priority goes to the requesters above the granted one. After the top
  // requester the mask is empty, so the unmasked finder wraps around to requester 0.
  always_comb begin : p_mask_next
    mask_d = mask_q;
    if (ack_i && gnt_valid_o) begin
      for (int unsigned i = 0; i < N; i++) begin
        mask_d[i] = IdxW'(i) > gnt_idx_o;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_mask_reg
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_d;
    end
  end

  initial begin : p_param_check
    if (N < 1) begin
      $fatal(1, "esk_rr_arb %m: N must be at least 1");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // Checker state: per requester, the acknowledges to other requesters while its request has
  // been held high without being acknowledged itself (saturates at N).
  localparam int unsigned WaitW = $clog2(N + 1);
  logic [N-1:0][WaitW-1:0] wait_d;
  logic [N-1:0][WaitW-1:0] wait_q;

  always_comb begin : p_wait_next
    for (int unsigned i = 0; i < N; i++) begin
      wait_d[i] = wait_q[i];
      if (!req_i[i] || (ack_i && gnt_o[i])) begin
        wait_d[i] = '0;
      end else if (ack_i && gnt_valid_o && (32'(wait_q[i]) < N)) begin
        wait_d[i] = wait_q[i] + WaitW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wait_reg
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

`ifndef ESK_FORMAL
  default clocking cb_assert @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  a_gnt_onehot0 :
  assert property ($onehot0(gnt_o));
  a_gnt_to_requester :
  assert property ((gnt_o & ~req_i) == '0);
  a_gnt_valid :
  assert property (gnt_valid_o == (gnt_o != '0));
  a_gnt_idx :
  assert property (gnt_valid_o |-> gnt_o[gnt_idx_o]);
  a_ack_needs_gnt :
  assert property (ack_i |-> gnt_valid_o);
  a_known_after_reset :
  assert property (!$isunknown({gnt_o, gnt_idx_o, gnt_valid_o}));
  for (genvar i = 0; i < N; i++) begin : gen_no_starvation
    a_no_starvation :
    assert property (32'(wait_q[i]) < N);
  end
`else
  // The same properties as single clocked expressions for the formal flow. a_fv_ack_needs_gnt
  // checks the environment; a stand-alone proof assumes it.
  a_fv_gnt_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & (gnt_o - N'(1))) == '0);
  a_fv_gnt_to_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_fv_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o == (gnt_o != '0));
  a_fv_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gnt_valid_o || gnt_o[gnt_idx_o]);
  a_fv_ack_needs_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_i || gnt_valid_o);
  for (genvar i = 0; i < N; i++) begin : gen_fv_no_starvation
    a_fv_no_starvation :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[i]) < N);
  end
`endif
`endif
// verilog_format: on

endmodule
`default_nettype wire
