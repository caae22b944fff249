// State and transition coverage of every state machine of the design (one module per state
// register, each bound into its design module). Paths are relative to the repository root.
dv/coverage/fsm/esk_fsm_cov_gateway_fab.sv
dv/coverage/fsm/esk_fsm_cov_gateway_aon.sv
dv/coverage/fsm/esk_fsm_cov_csr_quiesce.sv
dv/coverage/fsm/esk_fsm_cov_csr_engine.sv
dv/coverage/fsm/esk_fsm_cov_aplic_regs.sv
dv/coverage/fsm/esk_fsm_cov_aplic_axi.sv
dv/coverage/fsm/esk_fsm_cov_power_aon.sv
dv/coverage/fsm/esk_fsm_cov_power_fab.sv
dv/coverage/fsm/esk_fsm_cov_power_sleep.sv
dv/coverage/fsm/esk_fsm_cov_power_wake.sv
