`default_nettype none
// esk_power_cluster: the fabric side of the per-cluster sleep state of the power and quiesce
// controller: clctrl writes towards the always-on sleep state, the clctrl.SLEEP read value, the
// interrupt line OR per cluster and the cluster handshakes' rest level for the quiesce decision.
// Function: a clctrl[c] write (wr_i[c], wdata_i) is kept as pending; when cluster c has no
// write in flight, the always-on acknowledge is low and the fabric's reset release is not
// pending, it becomes one request level (set_req_o for SLEEP = 1, clr_req_o for 0), held
// until the acknowledge is high. A later write replaces the pending value (the last write
// wins). sleep_o[c] is the pending or in-flight value while a write is in flight, else the
// always-on SLEEP as synchronized. line_o[c] registers the OR of meip, seip and sgeip of the
// cluster's harts (clstatus.PENDING, and the wake condition through esk_sync). rest_o: every
// cluster's quiesce request equals its acknowledge and no clctrl write is in flight.
// Latency: a write is requested one cycle after wr_i, at the earliest; the line register is one
// cycle. Handshakes: set_req_o/clr_req_o against wr_ack_s_i, four-phase; the value is the wire.
module esk_power_cluster #(
    parameter  esk_pkg::esk_cfg_t Cfg             = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumClusters     = Cfg.NumClusters,
    localparam int unsigned       NumHarts        = Cfg.NumHarts,
    localparam int unsigned       HartsPerCluster = Cfg.HartsPerCluster
) (
    // Fabric clock (ungated) and reset
    input  logic                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Control and status page: clctrl write (pulse per cluster, one value); SLEEP read value
    input  logic [NumClusters-1:0] wr_i,
    input  logic                   wdata_i,
    output logic [NumClusters-1:0] sleep_o,
    // Always-on sleep state: write requests (flops); acknowledge and SLEEP, synchronized
    output logic [NumClusters-1:0] set_req_o,
    output logic [NumClusters-1:0] clr_req_o,
    input  logic [NumClusters-1:0] wr_ack_s_i,
    input  logic [NumClusters-1:0] sleep_s_i,
    // The fabric half's reset release is pending (esk_power_fab)
    input  logic                   rst_release_pending_i,
    // Cluster quiesce handshake as the CSR channel sees it
    input  logic [NumClusters-1:0] quiesce_req_i,
    input  logic [NumClusters-1:0] quiesce_ack_i,
    // Interrupt lines of every hart, fabric domain; their OR per cluster (flops)
    input  logic [   NumHarts-1:0] meip_i,
    input  logic [   NumHarts-1:0] seip_i,
    input  logic [   NumHarts-1:0] sgeip_i,
    output logic [NumClusters-1:0] line_o,
    // Quiesce decision: every cluster handshake at rest, no clctrl write in flight
    output logic                   rest_o
);

  logic [NumClusters-1:0] line_any;
  logic [NumClusters-1:0] pend_d;
  logic [NumClusters-1:0] pend_q;
  logic [NumClusters-1:0] val_d;
  logic [NumClusters-1:0] val_q;
  logic [NumClusters-1:0] set_d;
  logic [NumClusters-1:0] set_q;
  logic [NumClusters-1:0] clr_d;
  logic [NumClusters-1:0] clr_q;
  logic [NumClusters-1:0] start;
  logic [NumClusters-1:0] busy;
  logic [NumClusters-1:0] line_q;

  // Hart h = c * HartsPerCluster + j is in cluster c.
  always_comb begin : p_lines
    for (int unsigned c = 0; c < NumClusters; c++) begin
      line_any[c] = |(meip_i[c*HartsPerCluster+:HartsPerCluster] |
                      seip_i[c*HartsPerCluster+:HartsPerCluster] |
                      sgeip_i[c*HartsPerCluster+:HartsPerCluster]);
    end
  end

  // A request starts only with the acknowledge of the previous one seen low and, after a fabric
  // reset, only once the always-on half has seen the reset (release no longer pending): a request level
  // cut by the reset has then been taken or dropped there, and its acknowledge has been seen.
  always_comb begin : p_write_next
    for (int unsigned c = 0; c < NumClusters; c++) begin
      start[c]  = pend_q[c] && !set_q[c] && !clr_q[c] && !wr_ack_s_i[c] && !rst_release_pending_i;
      pend_d[c] = (pend_q[c] && !start[c]) || wr_i[c];
      val_d[c]  = wr_i[c] ? wdata_i : val_q[c];
      set_d[c]  = set_q[c];
      clr_d[c]  = clr_q[c];
      if ((set_q[c] || clr_q[c]) && wr_ack_s_i[c]) begin
        set_d[c] = 1'b0;
        clr_d[c] = 1'b0;
      end
      if (start[c]) begin
        set_d[c] = val_q[c];
        clr_d[c] = !val_q[c];
      end
      busy[c] = pend_q[c] || set_q[c] || clr_q[c] || wr_ack_s_i[c];
    end
  end

  always_comb begin : p_out
    for (int unsigned c = 0; c < NumClusters; c++) begin
      sleep_o[c] = busy[c] ? val_q[c] : sleep_s_i[c];
    end
    rest_o = (quiesce_req_i == quiesce_ack_i) && !(|busy);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      pend_q <= '0;
      val_q  <= '0;
      set_q  <= '0;
      clr_q  <= '0;
      line_q <= '0;
    end else begin
      pend_q <= pend_d;
      val_q  <= val_d;
      set_q  <= set_d;
      clr_q  <= clr_d;
      line_q <= line_any;
    end
  end

  assign set_req_o = set_q;
  assign clr_req_o = clr_q;
  assign line_o    = line_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_power_cluster %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < NumClusters; c++) begin : gen_chk
    // One request wire at a time; it rises only with the acknowledge low and not while
    // the reset release is pending, stays until the acknowledge and falls only then.
    a_one_req :
    assert property (!(set_q[c] && clr_q[c]));
    a_req_rise :
    assert property ($rose(
        set_q[c] || clr_q[c]
    ) |-> $past(
        !wr_ack_s_i[c] && !rst_release_pending_i
    ));
    a_req_hold :
    assert property ((set_q[c] || clr_q[c]) && !wr_ack_s_i[c] |=> $stable({set_q[c], clr_q[c]}));
    a_req_fall :
    assert property ($fell(set_q[c] || clr_q[c]) |-> $past(wr_ack_s_i[c]));
    // A written value is never dropped: after a write the cluster is busy until it is sent.
    a_write_kept :
    assert property (wr_i[c] |=> pend_q[c] && val_q[c] == $past(wdata_i));
  end

  a_known :
  assert property (!$isunknown({set_req_o, clr_req_o, sleep_o, line_o, rest_o}));
`endif

endmodule
`default_nettype wire
