// esk_fsm_cov_power_aon: state and transition coverage of the Q-channel device state machine
// (esk_power_aon, state_q), bound into every instance of that module (bind at the end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of the Q-channel state diagram
//   (power controller unit page; "AMBA Low Power Interface Specification", Q-channel device
//   states).
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_power_aon (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 6;
  localparam int unsigned Run = 0;
  localparam int unsigned Request = 1;
  localparam int unsigned Stopped = 2;
  localparam int unsigned Exit = 3;
  localparam int unsigned Denied = 4;
  localparam int unsigned Continue = 5;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_power_aon with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins run = {Run};
      bins request = {Request};
      bins stopped = {Stopped};
      bins exit_ = {Exit};
      bins denied = {Denied};
      bins continue_ = {Continue};
    }
    cp_arc: coverpoint f_arc {
      bins run_request = {Run * 16 + Request};
      bins request_stopped = {Request * 16 + Stopped};
      bins request_denied = {Request * 16 + Denied};
      bins stopped_exit = {Stopped * 16 + Exit};
      bins exit_run = {Exit * 16 + Run};
      bins denied_continue = {Denied * 16 + Continue};
      bins continue_run = {Continue * 16 + Run};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_power_aon cg = new();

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

bind esk_power_aon esk_fsm_cov_power_aon i_fsm_cov_power_aon (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == esk_pkg::QContinue,
      state_q == esk_pkg::QDenied,
      state_q == esk_pkg::QExit,
      state_q == esk_pkg::QStopped,
      state_q == esk_pkg::QRequest,
      state_q == esk_pkg::QRun
    })
);
