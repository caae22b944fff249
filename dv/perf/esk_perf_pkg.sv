`default_nettype none
// esk_perf_pkg: the classes of the performance testbench tb_aia_perf: a hart port (CSR access
// and line watch with edge times) and an AXI4 write manager (single writes and back-to-back
// streams with handshake times).
package esk_perf_pkg;

  `include "esk_perf_hart_port.svh"
  `include "esk_perf_axi_port.svh"

endpackage

`default_nettype wire
