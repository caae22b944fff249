`default_nettype none
// esk_csr_if: one hart's CSR request/response port of the block, in the hart's cluster clock.
//
// Function: carries esk_pkg::csr_req_t with its valid/ready pair from the hart to the block and
// esk_pkg::csr_rsp_t with its valid/ready pair back. One access is outstanding at a time.
// Timing: the driver drives at the rising edge of clk_i with nonblocking assignments; a
// handshake is the rising edge at which valid and ready were both high.
// Handshakes: valid/ready both ways; the hart raises req_valid and holds req stable until
// req_ready, the block raises rsp_valid and holds rsp stable until rsp_ready.
interface esk_csr_if (
    input logic clk_i,  // the hart's cluster clock
    input logic rst_ni  // the cluster's reset as applied to the block, active low
);

  esk_pkg::csr_req_t req;
  logic              req_valid;
  logic              req_ready;
  esk_pkg::csr_rsp_t rsp;
  logic              rsp_valid;
  logic              rsp_ready;

endinterface

`default_nettype wire
