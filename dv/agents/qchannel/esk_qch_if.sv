`default_nettype none
// esk_qch_if: the block's Q-channel as the testbench sees it ("AMBA Low Power Interface
// Specification", chapter "Q-Channel"; the block is the device, the testbench the controller).
//
// Function: qreqn from the controller (esk_qch_driver); qacceptn, qdeny and qactive from the
// block.
// Timing: qreqn is asynchronous to the block; the driver changes it at times not aligned to any
// clock. The block's outputs are always-on flops; clk_aon_i is here for the monitor and for
// counting always-on cycles.
// Handshakes: the Q-channel four-phase handshakes (QREQn/QACCEPTn, QREQn/QDENY).
interface esk_qch_if (
    input logic clk_aon_i,  // always-on clock
    input logic rst_aon_ni  // always-on reset as applied to the design, active low
);

  logic qreqn;  // controller to device
  logic qacceptn;  // device to controller
  logic qdeny;  // device to controller
  logic qactive;  // device to controller

endinterface

`default_nettype wire
