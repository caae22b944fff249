// esk_fsm_cov_csr_engine: state and transition coverage of the per-hart CSR access engine
// (esk_csr_engine, state_q), bound into every instance of that module (bind at the end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of an access's execution (hart
//   CSR channel unit page): decode, execute, claim request and response, row request, response
//   and the wait for the file's top identity, interrupt-register request and response, the
//   second pass of a read-modify-write of an interrupt register.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_csr_engine (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 9;
  localparam int unsigned Idle = 0;
  localparam int unsigned Exec = 1;
  localparam int unsigned ClaimReq = 2;
  localparam int unsigned ClaimRsp = 3;
  localparam int unsigned BankReq = 4;
  localparam int unsigned BankRsp = 5;
  localparam int unsigned BankDone = 6;
  localparam int unsigned IregReq = 7;
  localparam int unsigned IregRsp = 8;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_csr_engine with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins idle = {Idle};
      bins exec = {Exec};
      bins claim_req = {ClaimReq};
      bins claim_rsp = {ClaimRsp};
      bins bank_req = {BankReq};
      bins bank_rsp = {BankRsp};
      bins bank_done = {BankDone};
      bins ireg_req = {IregReq};
      bins ireg_rsp = {IregRsp};
    }
    cp_arc: coverpoint f_arc {
      bins idle_bank_req = {Idle * 16 + BankReq};
      bins idle_ireg_req = {Idle * 16 + IregReq};
      bins idle_exec = {Idle * 16 + Exec};
      bins exec_idle = {Exec * 16 + Idle};
      bins exec_claim_req = {Exec * 16 + ClaimReq};
      bins claim_req_claim_rsp = {ClaimReq * 16 + ClaimRsp};
      bins claim_rsp_bank_done = {ClaimRsp * 16 + BankDone};
      bins bank_req_bank_rsp = {BankReq * 16 + BankRsp};
      bins bank_rsp_bank_done = {BankRsp * 16 + BankDone};
      bins bank_rsp_idle = {BankRsp * 16 + Idle};
      bins bank_done_idle = {BankDone * 16 + Idle};
      bins ireg_req_ireg_rsp = {IregReq * 16 + IregRsp};
      bins ireg_rsp_ireg_req = {IregRsp * 16 + IregReq};
      bins ireg_rsp_idle = {IregRsp * 16 + Idle};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_csr_engine cg = new();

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

bind esk_csr_engine esk_fsm_cov_csr_engine i_fsm_cov_csr_engine (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == StIregRsp,
      state_q == StIregReq,
      state_q == StBankDone,
      state_q == StBankRsp,
      state_q == StBankReq,
      state_q == StClaimRsp,
      state_q == StClaimReq,
      state_q == StExec,
      state_q == StIdle
    })
);
