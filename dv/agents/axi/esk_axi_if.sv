`default_nettype none
// esk_axi_if: one AXI4 port of the block as the testbench sees it: 64-bit data, 64-bit address,
// 8-bit IDs, in the request and response structs of esk_pkg.
//
// Function: carries the port's request (manager to subordinate) and response (subordinate to
// manager) between the design and the agent classes, which reach it through a virtual
// interface. For a subordinate port of the design the manager driver writes req and the design
// drives rsp; for the design's manager port the design drives req and the responder writes rsp.
// Timing: every agent drives on the rising edge of clk_i with nonblocking assignments and
// samples at the rising edge (the values of the cycle that ends there).
// Handshakes: AXI4, "AMBA AXI and ACE Protocol Specification", section on the handshake process.
interface esk_axi_if (
    input logic clk_i,  // fabric clock
    input logic rst_ni  // fabric reset as applied to the design, active low
);

  esk_pkg::axi_req_t req;  // manager to subordinate
  esk_pkg::axi_rsp_t rsp;  // subordinate to manager

endinterface

`default_nettype wire
