// esk_fsm_cov_power_wake: state and transition coverage of each cluster's wake request/acknowledge
// handshake (esk_power_wake, state_q[c]), bound into every instance of that module (bind at the
// end).
//
// Function: at each edge of the state register's clock out of reset, samples each cluster's
//   state held in the cycle that ends there and, when it differs from that cluster's state of
//   the cycle before, that transition; the clusters share the bins. The bins are every state and
//   every transition of the four-phase wake pair (power controller unit page, wake): idle,
//   request high, acknowledge seen.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The state encodings are those of the unit page's state table
//   (WIdle 0, WReq 1, WAck 2).
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_power_wake #(
    parameter int unsigned NumClusters = 1
) (
    // Clock and reset of the state registers
    input logic       clk_i,
    input logic       rst_ni,
    // State of each cluster
    input logic [1:0] state_i[NumClusters]
);

  localparam int unsigned Idle = 0;
  localparam int unsigned Req = 1;
  localparam int unsigned Ack = 2;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned prev_q       [NumClusters];
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_power_wake with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {bins idle = {Idle}; bins req = {Req}; bins ack = {Ack};}
    cp_arc: coverpoint f_arc {
      bins idle_req = {Idle * 16 + Req};
      bins req_ack = {Req * 16 + Ack};
      bins ack_idle = {Ack * 16 + Idle};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_power_wake cg = new();

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sample
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClusters; c++) prev_q[c] <= 0;
      prev_valid_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumClusters; c++) begin
        cg.sample(32'(state_i[c]),
                  (prev_valid_q && prev_q[c] != 32'(state_i[c])) ?
                  prev_q[c] * 16 + 32'(state_i[c]) : NoArc);
        prev_q[c] <= 32'(state_i[c]);
      end
      prev_valid_q <= 1'b1;
    end
  end

endmodule

bind esk_power_wake esk_fsm_cov_power_wake #(
    .NumClusters(NumClusters)
) i_fsm_cov_power_wake (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_i(state_q)
);
