`default_nettype none
// esk_pwr_if: signals of the power and quiesce controller read by hierarchical reference,
// for coverage only (never for a check of the design; a test may fail when a point it has to
// reach was never reached).
//
// Function: the denial cause as the always-on half records it, the enables of the light-idle
// clock gates (file bank, notifier, each cluster), the pwrctrl light-idle enable, each
// cluster's ASLEEP and cluster quiesce request, and each cluster's hart-port enable of the CSR
// channel (low while a quiesce holds the hart ports closed). MaxHarts bits per cluster vector;
// the testbench connects the NumClusters low bits.
// Timing: clk_i is the block's (gated) fabric clock; the cause is an always-on flop; the
// hart-port enable is a flop in the cluster's hart clock.
// Handshakes: none.
interface esk_pwr_if (
    input logic clk_i  // the block's fabric clock
);

  esk_pkg::esk_qdeny_e                         cause;  // always-on record of the last denial cause
  logic                                        light_idle_en;  // pwrctrl bit 0
  logic                                        bank_en;  // file bank clock gate enable
  logic                                        notifier_en;  // notifier clock gate enable
  logic                [esk_pkg::MaxHarts-1:0] cluster_en;  // cluster clock gate enables
  logic                [esk_pkg::MaxHarts-1:0] asleep;  // clstatus ASLEEP per cluster
  logic                [esk_pkg::MaxHarts-1:0] quiesce_req;  // cluster quiesce request per cluster
  logic                [esk_pkg::MaxHarts-1:0] port_en;  // hart-port enable per cluster

endinterface

`default_nettype wire
