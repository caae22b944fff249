// esk_fsm_cov_aplic_axi: state and transition coverage of the APLIC port's beat engine
// (esk_aplic_axi, state_q), bound into every instance of that module (bind at the end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of a burst's beats (APLIC unit
//   page, AXI port): idle, W beat, register writes, B; read decode, register reads, R; the next
//   beat of a write and of a read.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_aplic_axi (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 7;
  localparam int unsigned Idle = 0;
  localparam int unsigned WrData = 1;
  localparam int unsigned WrAccess = 2;
  localparam int unsigned WrResp = 3;
  localparam int unsigned RdDecode = 4;
  localparam int unsigned RdAccess = 5;
  localparam int unsigned RdData = 6;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_aplic_axi with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins idle = {Idle};
      bins wr_data = {WrData};
      bins wr_access = {WrAccess};
      bins wr_resp = {WrResp};
      bins rd_decode = {RdDecode};
      bins rd_access = {RdAccess};
      bins rd_data = {RdData};
    }
    cp_arc: coverpoint f_arc {
      bins idle_wr_data = {Idle * 16 + WrData};
      bins idle_rd_decode = {Idle * 16 + RdDecode};
      bins wr_data_wr_access = {WrData * 16 + WrAccess};
      bins wr_data_wr_resp = {WrData * 16 + WrResp};
      bins wr_access_wr_resp = {WrAccess * 16 + WrResp};
      bins wr_access_wr_data = {WrAccess * 16 + WrData};
      bins wr_resp_idle = {WrResp * 16 + Idle};
      bins rd_decode_rd_access = {RdDecode * 16 + RdAccess};
      bins rd_decode_rd_data = {RdDecode * 16 + RdData};
      bins rd_access_rd_data = {RdAccess * 16 + RdData};
      bins rd_data_idle = {RdData * 16 + Idle};
      bins rd_data_rd_decode = {RdData * 16 + RdDecode};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_aplic_axi cg = new();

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

bind esk_aplic_axi esk_fsm_cov_aplic_axi i_fsm_cov_aplic_axi (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == StRdData,
      state_q == StRdAccess,
      state_q == StRdDecode,
      state_q == StWrResp,
      state_q == StWrAccess,
      state_q == StWrData,
      state_q == StIdle
    })
);
