// esk_fsm_cov_csr_quiesce: state and transition coverage of the per-cluster quiesce of the CSR
// crossings (esk_csr_quiesce, state_q), bound into every instance of that module (bind at the
// end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of the cluster quiesce (hart CSR
//   channel unit page): run, drain, stop, settle, reset, acknowledge, release.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_csr_quiesce (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 7;
  localparam int unsigned Run = 0;
  localparam int unsigned Drain = 1;
  localparam int unsigned Stop = 2;
  localparam int unsigned Settle = 3;
  localparam int unsigned Reset = 4;
  localparam int unsigned Ack = 5;
  localparam int unsigned Release = 6;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_csr_quiesce with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins run = {Run};
      bins drain = {Drain};
      bins stop = {Stop};
      bins settle = {Settle};
      bins reset = {Reset};
      bins ack = {Ack};
      bins release_ = {Release};
    }
    cp_arc: coverpoint f_arc {
      bins run_drain = {Run * 16 + Drain};
      bins drain_stop = {Drain * 16 + Stop};
      bins stop_settle = {Stop * 16 + Settle};
      bins settle_reset = {Settle * 16 + Reset};
      bins reset_ack = {Reset * 16 + Ack};
      bins ack_release = {Ack * 16 + Release};
      bins release_run = {Release * 16 + Run};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_csr_quiesce cg = new();

  always_comb begin : p_index
    state = NumStates;
    for (int unsigned k = 0; k < NumStates; k++) begin
      if (state_oh_i[k]) state = k;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sample
    if (!rst_ni) begin
      prev_q       <= 0;
      prev_valid_q <= 1'b0;
    end else begin
      cg.sample(state, (prev_valid_q && prev_q != state) ? prev_q * 16 + state : NoArc);
      prev_q       <= state;
      prev_valid_q <= 1'b1;
    end
  end

endmodule

bind esk_csr_quiesce esk_fsm_cov_csr_quiesce i_fsm_cov_csr_quiesce (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == QsRelease,
      state_q == QsAck,
      state_q == QsReset,
      state_q == QsSettle,
      state_q == QsStop,
      state_q == QsDrain,
      state_q == QsRun
    })
);
