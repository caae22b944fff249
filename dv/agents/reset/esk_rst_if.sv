`default_nettype none
// esk_rst_if: reset requests of the environment to the testbench, for resets under traffic.
//
// Function: each signal, when low, holds the corresponding reset input of the block low on top
// of the testbench's power-on reset: fabric_n (rst_fabric_ni), aon_n (rst_aon_ni) and
// hart_n[c] (rst_hart_ni[c]). All are high except while esk_rst_driver asserts them.
// Timing: asynchronous; the driver changes them at times that are not aligned to any clock.
// Handshakes: none.
interface esk_rst_if;

  logic                         fabric_n;
  logic                         aon_n;
  logic [esk_pkg::MaxHarts-1:0] hart_n;  // per cluster

endinterface

`default_nettype wire
