`default_nettype none
// esk_msi_notifier_tags: message tags of the MSI notifier and genmsi completion.
//
// Function: MsiInFlight tags. A tag is taken when a message is launched (a target read, or a
// genmsi entering the pipeline: alloc_i, lowest free tag) and holds its domain, its source and
// a staleness flag; it is released when the issue stage drops the message (drop_i) or, once
// issued (issue_i, internal messages only), when its destination commits it (msg_done_i); an
// external message releases its tag at the issue stage (drop_i), where its external entry
// takes over. While a launched message is not yet issued, src_cfg_wr of its source or
// dom_cfg_wr of its domain clears its ok flag; the issue stage cancels a message whose flag is
// clear. genmsi: when the issue stage ends the genmsi of domain d (issued or dropped,
// gm_end_i), the tags of d issued before it are recorded together with the genmsi's own tag if
// it was issued as an internal message; genmsi_done_o[d] pulses in the cycle after the last of
// them has committed and no external message of d recorded by gm_ext_pending_i is left.
// Latency: alloc, issue, drop and done take effect at the end of their cycle; a released tag
// can be taken in the next cycle. free_next_o is the next state: a tag is free next cycle.
// Handshakes: alloc_i only while free_valid_o; issue_i and drop_i name a tag in use and not
// issued; msg_done_i only for issued tags.
module esk_msi_notifier_tags #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       InFlight   = Cfg.MsiInFlight,
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg),
    localparam int unsigned       TagW       = esk_pkg::msi_tag_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Allocation at launch
    output logic free_valid_o,
    output logic [TagW-1:0] free_tag_o,
    input logic alloc_i,
    input logic alloc_gm_i,  // a genmsi: no source
    input logic [DomW-1:0] alloc_dom_i,
    input logic [SrcW-1:0] alloc_src_i,
    input logic alloc_ok_i,  // not stale so far
    // Configuration-change pulses
    input logic src_cfg_wr_valid_i,
    input logic [SrcW-1:0] src_cfg_wr_src_i,
    input logic [NumDomains-1:0] dom_cfg_wr_i,
    // Issue stage
    input logic issue_i,
    input logic [TagW-1:0] issue_tag_i,
    input logic drop_i,
    input logic [TagW-1:0] drop_tag_i,
    input logic gm_end_i,  // the genmsi of gm_end_dom_i is issued or dropped
    input logic gm_end_issued_i,
    input logic [DomW-1:0] gm_end_dom_i,
    input logic [TagW-1:0] gm_end_tag_i,
    // Destination commits
    input logic [InFlight-1:0] msg_done_i,
    // External messages of each domain that a finished genmsi waits for (external entries)
    input logic [NumDomains-1:0] gm_ext_pending_i,
    // State
    output logic free_next_o,  // a tag is free in the next cycle
    output logic [InFlight-1:0] ok_o,  // per tag: no configuration change seen
    output logic [InFlight-1:0] ok_next_o,  // ok_o of the next cycle
    output logic [InFlight-1:0] in_use_o,
    output logic [InFlight-1:0] live_o,  // per tag: in use by a source message
    output logic [InFlight-1:0][SrcW-1:0] src_o,  // per tag: its source
    output logic [NumDomains-1:0] gm_armed_o,  // a genmsi waits for its completion
    output logic [NumDomains-1:0] genmsi_done_o
);

  logic [  InFlight-1:0]               in_use_d;
  logic [  InFlight-1:0]               in_use_q;
  logic [  InFlight-1:0]               issued_d;
  logic [  InFlight-1:0]               issued_q;
  logic [  InFlight-1:0]               ok_d;
  logic [  InFlight-1:0]               ok_q;
  logic [  InFlight-1:0]               gm_q;  // datapath: the tag carries a genmsi
  logic [  InFlight-1:0][    DomW-1:0] dom_q;  // datapath
  logic [  InFlight-1:0][    SrcW-1:0] src_q;  // datapath
  logic [  InFlight-1:0]               hit;
  logic [  InFlight-1:0]               alloc_sel;
  logic [  InFlight-1:0]               free_onehot;
  logic                                alloc_hit;
  logic [NumDomains-1:0]               gm_armed_d;
  logic [NumDomains-1:0]               gm_armed_q;
  logic [NumDomains-1:0][InFlight-1:0] gm_wait_d;
  logic [NumDomains-1:0][InFlight-1:0] gm_wait_q;

  esk_first_set #(
      .Width(InFlight)
  ) i_free (
      .in_i    (~in_use_q),
      .valid_o (free_valid_o),
      .idx_o   (free_tag_o),
      .onehot_o(free_onehot)
  );

  assign alloc_sel = alloc_i ? free_onehot : '0;

  // A configuration change hits a launched message of that source or domain (genmsi has no
  // source; it is never cancelled).
  always_comb begin : p_hit
    for (int unsigned t = 0; t < InFlight; t++) begin
      hit[t] = ~gm_q[t] & ((src_cfg_wr_valid_i & (src_cfg_wr_src_i == src_q[t])) |
                           dom_cfg_wr_i[dom_q[t]]);
    end
    alloc_hit = ~alloc_gm_i & ((src_cfg_wr_valid_i & (src_cfg_wr_src_i == alloc_src_i)) |
                               dom_cfg_wr_i[alloc_dom_i]);
  end

  always_comb begin : p_tag_next
    in_use_d = in_use_q & ~msg_done_i;
    issued_d = issued_q & ~msg_done_i;
    ok_d     = ok_q & ~hit;
    if (issue_i) begin
      issued_d[issue_tag_i] = 1'b1;
    end
    if (drop_i) begin
      in_use_d[drop_tag_i] = 1'b0;
    end
    for (int unsigned t = 0; t < InFlight; t++) begin
      if (alloc_sel[t]) begin
        in_use_d[t] = 1'b1;
        issued_d[t] = 1'b0;
        ok_d[t]     = alloc_ok_i & ~alloc_hit;
      end
    end
  end

  // genmsi completion: the domain's issued messages at the end of its genmsi, then its own tag.
  always_comb begin : p_gm_next
    logic [InFlight-1:0] dom_issued;
    gm_armed_d = gm_armed_q & ~genmsi_done_o;
    gm_wait_d  = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      gm_wait_d[d] = gm_wait_q[d] & ~msg_done_i;
    end
    for (int unsigned t = 0; t < InFlight; t++) begin
      dom_issued[t] = issued_q[t] & ~gm_q[t] & (dom_q[t] == gm_end_dom_i);
    end
    if (gm_end_i) begin
      gm_wait_d[gm_end_dom_i] = dom_issued & ~msg_done_i;
      if (gm_end_issued_i) begin
        gm_wait_d[gm_end_dom_i][gm_end_tag_i] = 1'b1;
      end
      gm_armed_d[gm_end_dom_i] = 1'b1;
    end
  end

  always_comb begin : p_genmsi_done
    for (int unsigned d = 0; d < NumDomains; d++) begin
      genmsi_done_o[d] = gm_armed_q[d] & (gm_wait_q[d] == '0) & ~gm_ext_pending_i[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      in_use_q   <= '0;
      issued_q   <= '0;
      ok_q       <= '0;
      gm_armed_q <= '0;
      gm_wait_q  <= '0;
    end else begin
      in_use_q   <= in_use_d;
      issued_q   <= issued_d;
      ok_q       <= ok_d;
      gm_armed_q <= gm_armed_d;
      gm_wait_q  <= gm_wait_d;
    end
  end

  // Datapath: what a tag carries, loaded when it is taken.
  for (genvar t = 0; t < InFlight; t++) begin : gen_tag_data
    always_ff @(posedge clk_i) begin : p_tag_data_reg
      if (alloc_sel[t]) begin
        gm_q[t]  <= alloc_gm_i;
        dom_q[t] <= alloc_dom_i;
        src_q[t] <= alloc_src_i;
      end
    end
  end

  // Per tag its source; the notifier keeps the busy sources in a register of its own, so no
  // per-source comparator sits in front of the scan.
  assign live_o      = in_use_q & ~gm_q;
  assign src_o       = src_q;
  assign free_next_o = ~&in_use_d;

  assign ok_o        = ok_q;
  assign ok_next_o   = ok_d;
  assign gm_armed_o  = gm_armed_q;
  assign in_use_o    = in_use_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_tags %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  // Checker: tags per source among the tags in use (for the one-message-per-source rule).
  logic [InFlight-1:0] chk_dup;

  always_comb begin : p_chk_dup
    chk_dup = '0;
    for (int unsigned t = 0; t < InFlight; t++) begin
      for (int unsigned u = t + 1; u < InFlight; u++) begin
        if (in_use_q[t] && in_use_q[u] && !gm_q[t] && !gm_q[u] && (src_q[t] == src_q[u])) begin
          chk_dup[t] = 1'b1;
        end
      end
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Tag bounds and the allocation rules.
  a_alloc_needs_free :
  assert property (alloc_i |-> free_valid_o);
  a_alloc_free_tag :
  assert property (alloc_i |-> !in_use_q[free_tag_o]);
  a_tag_range :
  assert property (32'(free_tag_o) < InFlight);
  a_issue_tag :
  assert property (issue_i |-> 32'(issue_tag_i) < InFlight && in_use_q[issue_tag_i] &&
                   !issued_q[issue_tag_i]);
  a_drop_tag :
  assert property (drop_i |-> 32'(drop_tag_i) < InFlight && in_use_q[drop_tag_i] &&
                   !issued_q[drop_tag_i]);
  a_issue_drop_excl :
  assert property (!(issue_i && drop_i));
  a_done_issued :
  assert property ((msg_done_i & ~issued_q) == '0);
  a_issued_in_use :
  assert property ((issued_q & ~in_use_q) == '0);
  // A source is in the pipeline or in flight once at most.
  a_one_per_source :
  assert property (chk_dup == '0);
  // One genmsi per domain until its done.
  a_gm_end_once :
  assert property (gm_end_i |-> !gm_armed_q[gm_end_dom_i]);
  a_gm_end_dom :
  assert property (gm_end_i |-> 32'(gm_end_dom_i) < NumDomains);
  a_known :
  assert property (!$isunknown(
      {free_valid_o, free_next_o, ok_o, in_use_o, live_o, gm_armed_o, genmsi_done_o}
  ));
`endif

endmodule
`default_nettype wire
