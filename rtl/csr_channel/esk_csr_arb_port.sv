`default_nettype none
// esk_csr_arb_port: round-robin arbitration of N requesters onto one registered output port.
//
// Function: esk_rr_arb picks one of the requesters with req_valid_i set; its request is moved
// through a one-hot AND-OR multiplexer into the output register whenever that register is empty
// or being taken. The requester sees req_taken_o in that cycle and drops its request.
// Latency: one cycle from a request to out_valid_o (when the register is free); one request per
// cycle when out_ready_i stays high. A requester holding its request is taken within N loads.
// out_new_o (registered) is high in the first cycle of each request in the output register.
// Handshakes: each requester holds req_valid_i and req_i until req_taken_o (one-hot0), or
// withdraws it before it is taken (the grant is formed from the cycle's requests). Output
// valid/ready: out_valid_o and out_req_o come from registers and hold until out_ready_i; for a
// valid-only port tie out_ready_i high.
module esk_csr_arb_port #(
    parameter int unsigned N     = 4,
    parameter type         req_t = logic
) (
    input  logic         clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Requesters
    input  logic [N-1:0] req_valid_i,
    input  req_t         req_i      [N],
    output logic [N-1:0] req_taken_o,
    // Output port
    output req_t         out_req_o,
    output logic         out_valid_o,
    output logic         out_new_o,
    input  logic         out_ready_i
);

  localparam int unsigned ReqW = $bits(req_t);

  logic [   N-1:0] gnt;
  logic            gnt_valid;
  logic            load;
  logic [ReqW-1:0] req_bits    [N];
  logic [ReqW-1:0] mux_bits;
  logic            out_valid_d;
  logic            out_valid_q;
  logic            out_new_q;
  req_t            out_req_q;

  // The output register takes a new request when it is empty or its request leaves now.
  assign load = !out_valid_q || out_ready_i;

  // The one-hot grant drives the multiplexer; the index output is not needed and, as the house
  // style asks, left open.
  /* verilator lint_off PINCONNECTEMPTY */
  esk_rr_arb #(
      .N(N)
  ) i_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid_i),
      .ack_i      (gnt_valid && load),
      .gnt_o      (gnt),
      .gnt_idx_o  (),
      .gnt_valid_o(gnt_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign req_taken_o = load ? gnt : '0;

  // One-hot AND-OR multiplexer: log2(N) OR levels after the grant.
  for (genvar i = 0; i < N; i++) begin : gen_req_bits
    assign req_bits[i] = req_i[i];
  end

  always_comb begin : p_mux
    mux_bits = '0;
    for (int unsigned i = 0; i < N; i++) begin
      mux_bits = mux_bits | ({ReqW{gnt[i]}} & req_bits[i]);
    end
  end

  always_comb begin : p_out_valid_next
    out_valid_d = out_valid_q;
    if (load) begin
      out_valid_d = gnt_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_new_q   <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
      out_new_q   <= load && gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin : p_out_req_reg
    if (load && gnt_valid) begin
      out_req_q <= req_t'(mux_bits);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_new_o   = out_new_q;
  assign out_req_o   = out_req_q;

  initial begin : p_param_check
    if (N < 1) begin
      $fatal(1, "esk_csr_arb_port %m: N must be at least 1");
    end
  end

`ifndef SYNTHESIS
  // Previous output payload for the hold check (an explicit register instead of $stable).
  req_t out_req_prev_q;
  always_ff @(posedge clk_i) begin : p_out_prev_reg
    out_req_prev_q <= out_req_q;
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_out_valid_held :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o);
  a_out_req_held :
  assert property (out_valid_o && !out_ready_i |=> out_req_o == out_req_prev_q);
  a_taken_onehot0 :
  assert property ($onehot0(req_taken_o));
  a_taken_requested :
  assert property ((req_taken_o & ~req_valid_i) == '0);
  // A requester may withdraw a request that has not been taken (the grant is formed from the
  // requests of the cycle), so the hold rule of each requester is checked where it is made: in
  // the CSR engine, which withdraws only an access abandoned by a crossing reset.
  a_new_is_valid :
  assert property (out_new_o |-> out_valid_o);
  a_new_after_load :
  assert property (out_valid_o && !out_ready_i |=> !out_new_o);
  a_known_after_reset :
  assert property (!$isunknown({out_valid_o, out_new_o, req_taken_o}));
`endif

endmodule
`default_nettype wire
