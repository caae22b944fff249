`default_nettype none
// esk_wake_if: the wake request / acknowledge pair of every cluster as the testbench sees it.
//
// Function: wake_req[c] from the block, wake_ack[c] from the cluster's power controller
// (esk_wake_responder); MaxHarts bits, the testbench connects the NumClusters low bits.
// Timing: wake_req is an always-on flop of the block; wake_ack is asynchronous to it.
// Handshakes: four-phase per cluster (power controller unit page, "Cluster sleep and wake").
interface esk_wake_if (
    input logic clk_aon_i,  // always-on clock
    input logic rst_aon_ni  // the block's always-on reset input (power-on and test resets)
);

  logic [esk_pkg::MaxHarts-1:0] wake_req;  // per cluster, from the block
  logic [esk_pkg::MaxHarts-1:0] wake_ack;  // per cluster, to the block

endinterface

`default_nettype wire
