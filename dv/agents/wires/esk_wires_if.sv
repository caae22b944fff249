`default_nettype none
// esk_wires_if: the wired interrupt sources of the block as the testbench sees them.
//
// Function: irq[k] is source k + 1 (the block's irq_i[k]); the vector has MaxSources bits and
// the testbench connects the configuration's NumSources low bits. The driver times its changes
// against the fabric clock or the always-on clock; the monitor samples at the fabric clock.
// Timing: changes are made with nonblocking assignments at a rising edge of the chosen clock.
// Handshakes: none; the inputs are asynchronous to the block.
interface esk_wires_if (
    input logic clk_fabric_i,  // fabric clock
    input logic clk_aon_i      // always-on clock
);

  logic [esk_pkg::MaxSources-1:0] irq;  // irq[k] is source k + 1

endinterface

`default_nettype wire
