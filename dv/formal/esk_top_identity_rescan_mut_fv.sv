`default_nettype none
// esk_top_identity_rescan_mut_fv: equivalence miter of the rescan issue of the top-identity
// engine and its copy with the deliberate test bug m10 of the mutant table.
//
// Function: both copies, at the configuration Cfg, see the same free inputs; reset is assumed
// in the first cycle, and the file bank's rule at the rescan port is assumed: it takes every
// read offered (a read is loaded only for a bank whose rescan register is free, so
// rescan_ready_i is high whenever rescan_valid_o is; the top level asserts the same rule as
// a_rescan_taken in every top-level simulation, and tb_esk_top_identity's file-bank model keeps
// it). Under it every output of the two copies is equal in every cycle: the guard the fault
// removes is never false while a request wins.
// Latency and handshakes: those of esk_top_identity_rescan.
`include "esk_typedef.svh"

module esk_top_identity_rescan_mut_fv #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgBringUp,
    // Derived, do not override.
    localparam int unsigned       NumHarts     = Cfg.NumHarts,
    localparam int unsigned       FilesPerHart = esk_pkg::files_per_hart(Cfg),
    localparam int unsigned       RowW         = esk_pkg::row_w(Cfg),
    localparam int unsigned       NumBanks     = Cfg.NumBanks
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic [NumHarts-1:0][FilesPerHart-1:0]           req_i,
    input logic [NumHarts-1:0][FilesPerHart-1:0][RowW-1:0] row_i,
    input logic                                            rescan_ready_i,
    input logic [NumBanks-1:0]                             bank_ready_i
);

  `ESK_TYPEDEF_ALL(Cfg)

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic                                             first_cycle_q = 1'b1;
  logic            [NumHarts-1:0][FilesPerHart-1:0] gold_issue;
  logic            [NumHarts-1:0][FilesPerHart-1:0] mut_issue;
  esk_rescan_req_t                                  gold_req;
  esk_rescan_req_t                                  mut_req;
  logic                                             gold_valid;
  logic                                             mut_valid;

  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end

  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  m_bank_takes_read :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !gold_valid || rescan_ready_i);

  esk_top_identity_rescan #(
      .Cfg         (Cfg),
      .rescan_req_t(esk_rescan_req_t)
  ) i_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .row_i         (row_i),
      .issue_o       (gold_issue),
      .rescan_req_o  (gold_req),
      .rescan_valid_o(gold_valid),
      .rescan_ready_i(rescan_ready_i),
      .bank_ready_i  (bank_ready_i)
  );

  esk_top_identity_rescan_mutant #(
      .Cfg         (Cfg),
      .rescan_req_t(esk_rescan_req_t)
  ) i_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .row_i         (row_i),
      .issue_o       (mut_issue),
      .rescan_req_o  (mut_req),
      .rescan_valid_o(mut_valid),
      .rescan_ready_i(rescan_ready_i),
      .bank_ready_i  (bank_ready_i)
  );

  a_fv_issue_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gold_issue == mut_issue);
  a_fv_valid_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gold_valid == mut_valid);
  a_fv_req_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gold_valid || gold_req == mut_req);

endmodule
`default_nettype wire
