`default_nettype none
// esk_msi_notifier_ext: external message entries of the MSI notifier.
//
// Function: AxiMstOutstanding entries, one per external MSI write that the issue stage has
// handed to the router and the AXI master has not yet answered; the entry index is the
// message's tag and its AXI ID. An entry holds the source, the domain, the genmsi flag and the
// address for the error record. It is taken at the issue stage (alloc_i, lowest free entry)
// and freed by the AXI master's completion (cpl_valid_i). A completion answered SLVERR or
// DECERR produces one msi_err record and, for a source message, one msi_repend pulse and a hold
// request for the source (err_hold_*); a timeout report (to_valid_i) produces one msi_err
// record with timeout set and leaves the entry outstanding. genmsi: when the issue stage ends
// the genmsi of domain d (gm_end_i), the entries of d taken before it, and its own entry if it
// was issued as an external message, are recorded; gm_pending_o[d] stays high until all of
// them have completed.
// Latency: a completion or a timeout in cycle t: msi_err_valid_o and msi_repend_valid_o in
// t + 1 (registered), err_hold_valid_o in t; an entry freed in t can be taken in t + 1.
// room_o (an entry free) is registered from the next state.
// Handshakes: alloc_i only while room_o; cpl_valid_i and to_valid_i only for entries in use,
// never both in one cycle (the AXI master reports a timeout only in a cycle without a
// completion). All outputs are valid-only.
module esk_msi_notifier_ext #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    parameter  type               msi_err_t  = logic,
    // Derived, do not override.
    localparam int unsigned       NumExt     = Cfg.AxiMstOutstanding,
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg),
    localparam int unsigned       TagW       = esk_pkg::msi_tag_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue stage: take an entry for an external message
    output logic room_o,  // an entry is free (registered)
    output logic [TagW-1:0] free_tag_o,  // the lowest free entry
    input logic alloc_i,
    input logic alloc_gm_i,
    input logic [DomW-1:0] alloc_dom_i,
    input logic [SrcW-1:0] alloc_src_i,
    input esk_pkg::axi_addr_t alloc_addr_i,
    // Issue stage: the genmsi of gm_end_dom_i ends (issued or dropped)
    input logic gm_end_i,
    input logic [DomW-1:0] gm_end_dom_i,
    output logic [NumDomains-1:0] gm_pending_o,
    // AXI master: completion (B) and timeout of an entry
    input logic cpl_valid_i,
    input logic [TagW-1:0] cpl_tag_i,
    input logic [1:0] cpl_resp_i,
    input logic to_valid_i,
    input logic [TagW-1:0] to_tag_i,
    // Error record, re-pend and hold of the source
    output logic msi_err_valid_o,
    output msi_err_t msi_err_o,
    output logic msi_repend_valid_o,
    output logic [SrcW-1:0] msi_repend_src_o,
    output logic err_hold_valid_o,
    output logic [SrcW-1:0] err_hold_src_o,
    output logic freed_o,  // an entry completes in this cycle
    // Status
    output logic idle_o  // no entry in use, no record pending
);

  localparam int unsigned IdxW = esk_pkg::bits_for(NumExt);

  logic               [    NumExt-1:0]             busy_d;
  logic               [    NumExt-1:0]             busy_q;
  logic               [    NumExt-1:0]             gm_q;  // datapath
  logic               [    NumExt-1:0][  DomW-1:0] dom_q;  // datapath
  logic               [    NumExt-1:0][  SrcW-1:0] src_q;  // datapath
  esk_pkg::axi_addr_t                              addr_q             [NumExt];  // datapath
  logic               [    NumExt-1:0]             free_onehot;
  logic               [      IdxW-1:0]             free_idx;
  logic                                            free_any;
  logic               [    NumExt-1:0]             alloc_sel;
  logic               [    NumExt-1:0]             cpl_sel;
  logic                                            room_q;
  logic               [NumDomains-1:0][NumExt-1:0] gm_wait_d;
  logic               [NumDomains-1:0][NumExt-1:0] gm_wait_q;

  esk_first_set #(
      .Width(NumExt)
  ) i_free (
      .in_i    (~busy_q),
      .valid_o (free_any),
      .idx_o   (free_idx),
      .onehot_o(free_onehot)
  );

  assign free_tag_o = TagW'(free_idx);
  assign alloc_sel  = alloc_i ? free_onehot : '0;

  always_comb begin : p_cpl_sel
    cpl_sel = '0;
    if (cpl_valid_i) begin
      cpl_sel[IdxW'(cpl_tag_i)] = 1'b1;
    end
  end

  always_comb begin : p_busy_next
    busy_d = (busy_q & ~cpl_sel) | alloc_sel;
  end

  // genmsi completion: the domain's entries in use at the end of its genmsi, then its own.
  always_comb begin : p_gm_next
    for (int unsigned d = 0; d < NumDomains; d++) begin
      gm_wait_d[d] = gm_wait_q[d] & ~cpl_sel;
    end
    if (gm_end_i) begin
      for (int unsigned e = 0; e < NumExt; e++) begin
        gm_wait_d[gm_end_dom_i][e] = (busy_q[e] & ~cpl_sel[e] & (dom_q[e] == gm_end_dom_i)) |
            (alloc_sel[e] & alloc_gm_i);
      end
    end
  end

  always_comb begin : p_gm_pending
    for (int unsigned d = 0; d < NumDomains; d++) begin
      gm_pending_o[d] = |gm_wait_q[d];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error and timeout records
  // ---------------------------------------------------------------------------------------------
  logic                cpl_err;
  logic     [IdxW-1:0] rec_idx;
  logic                rec_valid;
  logic                err_valid_q;
  msi_err_t            err_d;
  msi_err_t            err_q;
  logic                repend_valid_q;
  logic     [SrcW-1:0] repend_src_q;

  assign cpl_err   = cpl_valid_i & cpl_resp_i[1];  // SLVERR (10) or DECERR (11)
  assign rec_valid = cpl_err | to_valid_i;
  assign rec_idx   = cpl_err ? IdxW'(cpl_tag_i) : IdxW'(to_tag_i);

  always_comb begin : p_err_next
    err_d         = '0;
    err_d.src     = src_q[rec_idx];
    err_d.dom     = dom_q[rec_idx];
    err_d.genmsi  = gm_q[rec_idx];
    err_d.timeout = ~cpl_err;
    err_d.resp    = cpl_err ? cpl_resp_i : 2'b00;
    err_d.addr    = addr_q[rec_idx];
  end

  assign err_hold_valid_o = cpl_err & ~gm_q[rec_idx];
  assign err_hold_src_o   = src_q[rec_idx];
  assign freed_o          = cpl_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      busy_q         <= '0;
      room_q         <= 1'b1;
      gm_wait_q      <= '0;
      err_valid_q    <= 1'b0;
      repend_valid_q <= 1'b0;
    end else begin
      busy_q         <= busy_d;
      room_q         <= ~&busy_d;
      gm_wait_q      <= gm_wait_d;
      err_valid_q    <= rec_valid;
      repend_valid_q <= err_hold_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin : p_rec_data_reg
    if (rec_valid) begin
      err_q        <= err_d;
      repend_src_q <= src_q[rec_idx];
    end
  end

  // Datapath: what an entry carries, loaded when it is taken.
  for (genvar e = 0; e < NumExt; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin : p_entry_reg
      if (alloc_sel[e]) begin
        gm_q[e]   <= alloc_gm_i;
        dom_q[e]  <= alloc_dom_i;
        src_q[e]  <= alloc_src_i;
        addr_q[e] <= alloc_addr_i;
      end
    end
  end

  assign room_o             = room_q;
  assign msi_err_valid_o    = err_valid_q;
  assign msi_err_o          = err_q;
  assign msi_repend_valid_o = repend_valid_q;
  assign msi_repend_src_o   = repend_src_q;
  assign idle_o             = ~|busy_q & ~err_valid_q & ~repend_valid_q & ~|gm_wait_q;

  initial begin : p_param_check
    if (esk_pkg::cfg_error(Cfg) != "") begin
      $fatal(1, "esk_msi_notifier_ext %m: illegal configuration: %s", esk_pkg::cfg_error(Cfg));
    end
    if ($bits(
            msi_err_o.src
        ) != SrcW || $bits(
            msi_err_o.dom
        ) != DomW || $bits(
            msi_err_o.addr
        ) != esk_pkg::AxiAddrW) begin
      $fatal(1, "esk_msi_notifier_ext %m: msi_err_t does not match the configuration");
    end
    if ((1 << TagW) < NumExt) begin
      $fatal(1, "esk_msi_notifier_ext %m: the message tag cannot name every external entry");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Entries: a take only with room, of a free entry; completions and timeouts only for entries
  // in use, never both in one cycle; at most NumExt outstanding by construction.
  a_alloc_room :
  assert property (alloc_i |-> room_q && free_any && !busy_q[free_idx]);
  a_room_matches :
  assert property (room_q == free_any);
  a_cpl_in_use :
  assert property (cpl_valid_i |-> 32'(cpl_tag_i) < NumExt && busy_q[IdxW'(cpl_tag_i)]);
  a_to_in_use :
  assert property (to_valid_i |-> 32'(to_tag_i) < NumExt && busy_q[IdxW'(to_tag_i)]);
  a_cpl_to_excl :
  assert property (!(cpl_valid_i && to_valid_i));
  a_alloc_onehot0 :
  assert property ($onehot0(alloc_sel));
  // The error path: every error completion gives one record and, for a source, one re-pend,
  // in the next cycle; a timeout gives one record and no re-pend.
  a_err_record :
  assert property (cpl_err |=> msi_err_valid_o && !msi_err_o.timeout && msi_err_o.resp[1]);
  a_err_repend :
  assert property (cpl_err && !gm_q[rec_idx] |=> msi_repend_valid_o && msi_repend_src_o == $past(
      err_hold_src_o
  ));
  a_to_record :
  assert property (to_valid_i |=> msi_err_valid_o && msi_err_o.timeout && !msi_repend_valid_o);
  a_record_cause :
  assert property (msi_err_valid_o |-> $past(rec_valid));
  a_repend_cause :
  assert property (msi_repend_valid_o |-> $past(cpl_err) && msi_err_valid_o);
  for (genvar d = 0; d < NumDomains; d++) begin : gen_gm_check
    a_gm_wait_busy :
    assert property ((gm_wait_q[d] & ~busy_q) == '0);
  end
  a_known :
  assert property (!$isunknown(
      {room_o, gm_pending_o, msi_err_valid_o, msi_repend_valid_o, err_hold_valid_o, freed_o, idle_o}
  ));
  a_err_known :
  assert property (msi_err_valid_o |-> !$isunknown(msi_err_o));
  a_repend_known :
  assert property (msi_repend_valid_o |-> !$isunknown(msi_repend_src_o));
`endif

endmodule
`default_nettype wire
