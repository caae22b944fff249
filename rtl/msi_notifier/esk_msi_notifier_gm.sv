`default_nettype none
// esk_msi_notifier_gm: the MSI notifier's genmsi holding registers, one per domain.
// Function: a genmsi request of domain d is taken into d's register (genmsi_ready_o: d's
// register empty and d's genmsi not in the pipeline) and offered to the launch arbiter, round
// robin over the domains' waiting requests. A launched genmsi leaves its register; when the
// issue stage sends or refuses it (gm_leave_i) the domain's register is free again. An
// external genmsi that found no free external entry comes back (gm_back_i) and waits for room:
// it is offered again only while an external entry is free (ext_room_i) or after a dom_cfg_wr
// of any domain (its address may have changed). An internal genmsi never comes back, so it
// never waits for external room, and one domain's waiting genmsi never holds another domain's.
// Latency: a request is taken in its second cycle at the earliest; taken in cycle t it is
// offered from t + 1; a launch in t frees nothing until the issue stage's decision.
// Handshakes: genmsi valid/ready; ready is a register, high from the second cycle of a request
// whose domain's register is free (the request is held stable until ready);
// launch_req_o/launch_i (launch_i only with launch_req_o, for the offered domain).
module esk_msi_notifier_gm #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               genmsi_req_t = logic,
    // Derived, do not override.
    localparam int unsigned       NumDomains   = Cfg.NumDomains,
    localparam int unsigned       DomW         = esk_pkg::dom_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // APLIC: genmsi requests
    input genmsi_req_t genmsi_req_i,
    input logic genmsi_valid_i,
    output logic genmsi_ready_o,
    // Launch arbiter: the offered genmsi and its launch
    output logic launch_req_o,
    output logic [DomW-1:0] launch_dom_o,
    output logic [esk_pkg::HartIndexW-1:0] launch_hart_index_o,
    output logic [esk_pkg::EiidW-1:0] launch_eiid_o,
    input logic launch_i,
    // Issue stage: the genmsi of issue_dom_i comes back (no free external entry) or leaves
    input logic gm_back_i,
    input logic gm_leave_i,
    input logic [DomW-1:0] issue_dom_i,
    // External room (registered) and configuration pulses
    input logic ext_room_i,
    input logic [NumDomains-1:0] dom_cfg_wr_i,
    // Status
    output logic [NumDomains-1:0] in_pipe_o,
    output logic idle_o  // no genmsi held or in the pipeline
);

  localparam int unsigned HartIndexW = esk_pkg::HartIndexW;
  localparam int unsigned EiidW = esk_pkg::EiidW;

  logic [NumDomains-1:0]                 hold_valid_d;
  logic [NumDomains-1:0]                 hold_valid_q;
  logic [NumDomains-1:0]                 in_pipe_d;
  logic [NumDomains-1:0]                 in_pipe_q;
  logic [NumDomains-1:0]                 wait_room_d;
  logic [NumDomains-1:0]                 wait_room_q;
  logic [NumDomains-1:0][HartIndexW-1:0] hart_index_q;  // datapath
  logic [NumDomains-1:0][     EiidW-1:0] eiid_q;  // datapath
  logic [NumDomains-1:0]                 accept_sel;
  logic [NumDomains-1:0]                 back_sel;
  logic [NumDomains-1:0]                 leave_sel;
  logic [NumDomains-1:0]                 launch_sel;
  logic [NumDomains-1:0]                 offer;
  logic [NumDomains-1:0]                 gnt;
  logic [      DomW-1:0]                 gnt_idx;
  logic                                  gnt_valid;
  logic [NumDomains-1:0]                 req_dom_onehot;

  always_comb begin : p_req_dom
    for (int unsigned d = 0; d < NumDomains; d++) begin
      req_dom_onehot[d] = genmsi_req_i.dom == DomW'(d);
    end
  end

  // Ready from a register, so the request's domain does not reach the output in its cycle: it
  // is set for the request of this cycle when it is not taken now and its domain's register is
  // free after this cycle. The request is held with a stable payload until ready, so a ready
  // high in the next cycle belongs to the same request. The APLIC holds one request per domain
  // until its genmsi_done, so the domain's register is always free for it.
  logic ready_d;
  logic ready_q;

  assign genmsi_ready_o = ready_q;

  always_comb begin : p_ready_next
    ready_d = genmsi_valid_i & ~ready_q & ~|(req_dom_onehot & (hold_valid_d | in_pipe_d));
  end

  always_comb begin : p_events
    for (int unsigned d = 0; d < NumDomains; d++) begin
      accept_sel[d] = genmsi_valid_i & ready_q & req_dom_onehot[d];
      back_sel[d]   = gm_back_i & (issue_dom_i == DomW'(d));
      leave_sel[d]  = gm_leave_i & (issue_dom_i == DomW'(d));
      launch_sel[d] = launch_i & gnt[d];
      offer[d]      = hold_valid_q[d] & (~wait_room_q[d] | ext_room_i);
    end
  end

  esk_rr_arb #(
      .N(NumDomains)
  ) i_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (offer),
      .ack_i      (launch_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  always_comb begin : p_next
    hold_valid_d = (hold_valid_q & ~launch_sel) | accept_sel | back_sel;
    in_pipe_d    = (in_pipe_q | launch_sel) & ~back_sel & ~leave_sel;
    wait_room_d  = (wait_room_q & ~launch_sel & ~{NumDomains{|dom_cfg_wr_i}}) | back_sel;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      hold_valid_q <= '0;
      in_pipe_q    <= '0;
      wait_room_q  <= '0;
      ready_q      <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      in_pipe_q    <= in_pipe_d;
      wait_room_q  <= wait_room_d;
      ready_q      <= ready_d;
    end
  end

  // A genmsi that comes back keeps its payload: the register is not loaded again.
  for (genvar d = 0; d < NumDomains; d++) begin : gen_data
    always_ff @(posedge clk_i) begin : p_data_reg
      if (accept_sel[d]) begin
        hart_index_q[d] <= genmsi_req_i.hart_index;
        eiid_q[d]       <= genmsi_req_i.eiid;
      end
    end
  end

  assign launch_req_o        = gnt_valid;
  assign launch_dom_o        = gnt_idx;
  assign launch_hart_index_o = hart_index_q[gnt_idx];
  assign launch_eiid_o       = eiid_q[gnt_idx];
  assign in_pipe_o           = in_pipe_q;
  assign idle_o              = ~|hold_valid_q & ~|in_pipe_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_gm %m: illegal configuration: %s", CfgError);
    end
    if ($bits(
            genmsi_req_i.dom
        ) != DomW || $bits(
            genmsi_req_i.hart_index
        ) != HartIndexW || $bits(
            genmsi_req_i.eiid
        ) != EiidW) begin
      $fatal(1, "esk_msi_notifier_gm %m: genmsi_req_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // One genmsi per domain: held or in the pipeline, never both; a launch only of an offered
  // domain; back and leave only for a domain in the pipeline.
  a_one_per_domain :
  assert property ((hold_valid_q & in_pipe_q) == '0);
  a_launch_offered :
  assert property (launch_i |-> gnt_valid && $onehot(gnt) && (gnt & offer) == gnt);
  a_back_in_pipe :
  assert property (gm_back_i || gm_leave_i |-> in_pipe_q[issue_dom_i]);
  a_back_leave_excl :
  assert property (!(gm_back_i && gm_leave_i));
  a_req_dom_range :
  assert property (genmsi_valid_i |-> 32'(genmsi_req_i.dom) < NumDomains);
  // A request is taken only into a free domain register, and a ready only follows a request.
  a_accept_free :
  assert property (genmsi_valid_i && ready_q |-> ~|(req_dom_onehot & (hold_valid_q | in_pipe_q)));
  a_ready_follows_req :
  assert property (ready_q |-> $past(genmsi_valid_i && !ready_q));
  // A genmsi waits for external room only after it came back, so an internal genmsi, which
  // never comes back, never waits for it.
  a_wait_room_held :
  assert property ((wait_room_q & ~hold_valid_q) == '0);
  a_known :
  assert property (!$isunknown({genmsi_ready_o, launch_req_o, in_pipe_o, idle_o}));
  a_launch_known :
  assert property (launch_req_o |-> !$isunknown(
      {launch_dom_o, launch_hart_index_o, launch_eiid_o}
  ));
`endif

endmodule
`default_nettype wire
