// esk_fsm_cov_aplic_regs: state and transition coverage of the APLIC register engine
// (esk_aplic_regs, state_q), bound into every instance of that module (bind at the end).
//
// Function: at each edge of the state register's clock out of reset, samples the state held in
//   the cycle that ends there and, when it differs from the state of the cycle before, that
//   transition. The bins are every state and every transition of a register access (APLIC unit
//   page, register engine): fetch, select, execute; the target RAM access with its read data or
//   the sourcecfg operation after its target clear; the IDC access and its response; the
//   response.
// Latency: a cycle's state is sampled at the edge that ends it.
// Handshakes: none; inputs only. The bind gives the state one-hot, compared in the design's scope
//   with the design's own state names, so the bins do not depend on the encoding.
// Read the bins from the coverage database (make coverage), not from get_coverage().
module esk_fsm_cov_aplic_regs (
    // Clock and reset of the state register
    input logic                 clk_i,
    input logic                 rst_ni,
    // One-hot state: bit k is set in state k of the list below
    input logic [NumStates-1:0] state_oh_i
);

  localparam int unsigned NumStates = 10;
  localparam int unsigned Idle = 0;
  localparam int unsigned Fetch = 1;
  localparam int unsigned Select = 2;
  localparam int unsigned Exec = 3;
  localparam int unsigned Ram = 4;
  localparam int unsigned RamData = 5;
  localparam int unsigned CfgOp = 6;
  localparam int unsigned Idc = 7;
  localparam int unsigned IdcData = 8;
  localparam int unsigned Rsp = 9;
  localparam int unsigned NoArc = 'hFFFF;  // matches no bin

  int unsigned state;
  int unsigned prev_q;
  logic        prev_valid_q;

  // The simulator also declares each covergroup's sample arguments in the enclosing module.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_fsm_aplic_regs with function sample (int unsigned f_state, int unsigned f_arc);
    cp_state: coverpoint f_state {
      bins idle = {Idle};
      bins fetch = {Fetch};
      bins select = {Select};
      bins exec = {Exec};
      bins ram = {Ram};
      bins ram_data = {RamData};
      bins cfg_op = {CfgOp};
      bins idc = {Idc};
      bins idc_data = {IdcData};
      bins rsp = {Rsp};
    }
    cp_arc: coverpoint f_arc {
      bins idle_fetch = {Idle * 16 + Fetch};
      bins fetch_select = {Fetch * 16 + Select};
      bins select_exec = {Select * 16 + Exec};
      bins exec_rsp = {Exec * 16 + Rsp};
      bins exec_ram = {Exec * 16 + Ram};
      bins exec_idc = {Exec * 16 + Idc};
      bins idc_idc_data = {Idc * 16 + IdcData};
      bins idc_data_rsp = {IdcData * 16 + Rsp};
      bins ram_rsp = {Ram * 16 + Rsp};
      bins ram_ram_data = {Ram * 16 + RamData};
      bins ram_cfg_op = {Ram * 16 + CfgOp};
      bins ram_data_rsp = {RamData * 16 + Rsp};
      bins cfg_op_rsp = {CfgOp * 16 + Rsp};
      bins rsp_idle = {Rsp * 16 + Idle};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_fsm_aplic_regs cg = new();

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

bind esk_aplic_regs esk_fsm_cov_aplic_regs i_fsm_cov_aplic_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_oh_i({
      state_q == StRsp,
      state_q == StIdcData,
      state_q == StIdc,
      state_q == StCfgOp,
      state_q == StRamData,
      state_q == StRam,
      state_q == StExec,
      state_q == StSelect,
      state_q == StFetch,
      state_q == StIdle
    })
);
