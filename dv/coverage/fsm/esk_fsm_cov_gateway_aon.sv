// esk_fsm_cov_gateway_aon: state and transition coverage of the gateway's always-on slice
// (esk_gateway_aon, state_q), bound into every instance of that module (bind at the end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of the always-on slice's
//   recording (gateway unit page): idle, wait for the fabric detector's hold, start, record,
//   frozen, and the disarm back to idle from each armed state.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_gateway_aon (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 5;
  localparam int unsigned Idle = 0;
  localparam int unsigned Wait = 1;
  localparam int unsigned Start = 2;
  localparam int unsigned Record = 3;
  localparam int unsigned Frozen = 4;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_gateway_aon with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins idle = {Idle};
      bins wait_ = {Wait};
      bins start = {Start};
      bins record = {Record};
      bins frozen = {Frozen};
    }
    cp_arc: coverpoint f_arc {
      bins idle_wait = {Idle * 16 + Wait};
      bins wait_idle = {Wait * 16 + Idle};
      bins wait_frozen = {Wait * 16 + Frozen};
      bins wait_start = {Wait * 16 + Start};
      bins start_idle = {Start * 16 + Idle};
      bins start_frozen = {Start * 16 + Frozen};
      bins start_record = {Start * 16 + Record};
      bins record_idle = {Record * 16 + Idle};
      bins record_frozen = {Record * 16 + Frozen};
      bins frozen_idle = {Frozen * 16 + Idle};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_gateway_aon cg = new();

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

bind esk_gateway_aon esk_fsm_cov_gateway_aon i_fsm_cov_gateway_aon (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == StFrozen,
      state_q == StRecord,
      state_q == StStart,
      state_q == StWait,
      state_q == StIdle
    })
);
