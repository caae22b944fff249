// esk_cfg_default.svh: the configuration that esk_aia_top elaborates with by default.
//
// esk_aia_top declares its configuration parameter as
//   parameter esk_pkg::esk_cfg_t Cfg = `ESK_DEFAULT_CFG
// A build selects a shipped configuration by defining ESK_DEFAULT_CFG on the command line, for
// example +define+ESK_DEFAULT_CFG=esk_pkg::EskCfgBringUp (Verilator) or
// -D ESK_DEFAULT_CFG=esk_pkg::EskCfgBringUp (slang, Yosys read_slang). This keeps every port of
// the real top level at the top of elaboration, which a wrapper module or a parameter override
// (a struct cannot be set from the command line) would not. Without the define, the block
// elaborates in the tensor-array configuration.
`ifndef ESK_CFG_DEFAULT_SVH
`define ESK_CFG_DEFAULT_SVH

`ifndef ESK_DEFAULT_CFG
`define ESK_DEFAULT_CFG esk_pkg::EskCfgTensorArray
`endif

`endif
