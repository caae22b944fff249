// esk_fsm_cov_power_fab: state and transition coverage of the fabric half of the quiesce
// handshake (esk_power_fab, state_q), bound into every instance of that module (bind at the end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of the fabric half's handshake
//   (power controller unit page, quiesce handshake): idle, ports held, decided, resume, wait for
//   the gateway's done.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_power_fab (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 5;
  localparam int unsigned Idle = 0;
  localparam int unsigned Hold = 1;
  localparam int unsigned Decided = 2;
  localparam int unsigned Resume = 3;
  localparam int unsigned WaitDone = 4;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_power_fab with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins idle = {Idle};
      bins hold = {Hold};
      bins decided = {Decided};
      bins resume = {Resume};
      bins wait_done = {WaitDone};
    }
    cp_arc: coverpoint f_arc {
      bins idle_hold = {Idle * 16 + Hold};
      bins hold_resume = {Hold * 16 + Resume};
      bins hold_decided = {Hold * 16 + Decided};
      bins decided_resume = {Decided * 16 + Resume};
      bins resume_wait_done = {Resume * 16 + WaitDone};
      bins wait_done_idle = {WaitDone * 16 + Idle};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_power_fab cg = new();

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

bind esk_power_fab esk_fsm_cov_power_fab i_fsm_cov_power_fab (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == PWaitDone,
      state_q == PResume,
      state_q == PDecided,
      state_q == PHold,
      state_q == PIdle
    })
);
