`default_nettype none
// esk_msi_notifier_ext: external message entries of the MSI notifier.
// Function: AxiMstOutstanding entries, one per external MSI write handed to the router and not
// yet ended; the entry index is the message's tag and the AXI master's write slot. An entry
// holds the source, the domain, the genmsi flag, the address and a stale flag. It is taken at
// the issue stage (alloc_i, lowest entry neither busy nor blocked by the master) and ends with
// the master's completion (cpl_valid_i) or retirement after a B time-out (to_valid_i). The
// stale flag is set by a src_cfg_wr of its source or a dom_cfg_wr of its domain after the
// issue. An error completion (SLVERR, DECERR) or a retirement gives one msi_err record; for a
// source message that is not stale at its end, also one msi_repend {src, dom} and a hold of the
// source (err_hold_*); a stale end neither re-pends nor holds. genmsi: when the issue stage
// ends the genmsi of domain d (gm_end_i), d's entries taken before it and its own entry are
// recorded; gm_pending_o[d] stays high until all of them have ended.
// Latency: an end in cycle t: msi_err and msi_repend in t + 1 (registered), err_hold in t; the
// entry can be taken in t + 1. room_o (an entry free and not blocked) is registered from the
// next state.
// Handshakes: alloc_i only while room_o; cpl_valid_i and to_valid_i only for entries in use,
// never both in one cycle. All outputs are valid-only.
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
    output logic room_next_o,  // room_o of the next cycle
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
    // APLIC: configuration-change pulses (make an entry stale)
    input logic src_cfg_wr_valid_i,
    input logic [SrcW-1:0] src_cfg_wr_src_i,
    input logic [NumDomains-1:0] dom_cfg_wr_i,
    // AXI master: per slot both AXI IDs held by retired writes (registered)
    input logic [NumExt-1:0] blocked_i,
    // AXI master: completion (B) and retirement after a B time-out of an entry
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
    output logic [DomW-1:0] msi_repend_dom_o,
    output logic err_hold_valid_o,
    output logic [SrcW-1:0] err_hold_src_o,
    output logic freed_o,  // an entry ends (completion or retirement) in this cycle
    // Status
    output logic idle_o  // no entry in use, no record pending
);

  localparam int unsigned IdxW = esk_pkg::bits_for(NumExt);

  logic               [    NumExt-1:0]             busy_d;
  logic               [    NumExt-1:0]             busy_q;
  logic               [    NumExt-1:0]             stale_d;
  logic               [    NumExt-1:0]             stale_q;
  logic               [    NumExt-1:0]             gm_q;  // datapath
  logic               [    NumExt-1:0][  DomW-1:0] dom_q;  // datapath
  logic               [    NumExt-1:0][  SrcW-1:0] src_q;  // datapath
  esk_pkg::axi_addr_t                              addr_q             [NumExt];  // datapath
  logic               [    NumExt-1:0]             free_onehot;
  logic               [      IdxW-1:0]             free_idx;
  logic                                            free_any;
  logic               [    NumExt-1:0]             alloc_sel;
  logic               [    NumExt-1:0]             cpl_sel;
  logic               [    NumExt-1:0]             to_sel;
  logic               [    NumExt-1:0]             end_sel;
  logic               [    NumExt-1:0]             hit;
  logic                                            room_q;
  logic               [NumDomains-1:0][NumExt-1:0] gm_wait_d;
  logic               [NumDomains-1:0][NumExt-1:0] gm_wait_q;

  // An entry whose slot has both AXI IDs held by retired writes is not taken; the master
  // unblocks a slot only while its entry is free, so the registered room stays true.
  esk_first_set #(
      .Width(NumExt)
  ) i_free (
      .in_i    (~busy_q & ~blocked_i),
      .valid_o (free_any),
      .idx_o   (free_idx),
      .onehot_o(free_onehot)
  );

  assign free_tag_o = TagW'(free_idx);
  assign alloc_sel  = alloc_i ? free_onehot : '0;

  always_comb begin : p_end_sel
    cpl_sel = '0;
    to_sel  = '0;
    if (cpl_valid_i) begin
      cpl_sel[IdxW'(cpl_tag_i)] = 1'b1;
    end
    if (to_valid_i) begin
      to_sel[IdxW'(to_tag_i)] = 1'b1;
    end
    end_sel = cpl_sel | to_sel;
  end

  // A configuration write of the entry's source or domain after its issue makes it stale (the
  // issue stage sends nothing in a cycle with such a write, so a new entry starts with its stale
  // flag clear).
  always_comb begin : p_hit
    for (int unsigned e = 0; e < NumExt; e++) begin
      hit[e] = ~gm_q[e] & ((src_cfg_wr_valid_i & (src_cfg_wr_src_i == src_q[e])) |
                           dom_cfg_wr_i[dom_q[e]]);
    end
  end

  always_comb begin : p_busy_next
    busy_d  = (busy_q & ~end_sel) | alloc_sel;
    stale_d = (stale_q | (busy_q & hit)) & ~alloc_sel;
  end

  // genmsi completion: the domain's entries in use at the end of its genmsi, then its own.
  always_comb begin : p_gm_next
    for (int unsigned d = 0; d < NumDomains; d++) begin
      gm_wait_d[d] = gm_wait_q[d] & ~end_sel;
    end
    if (gm_end_i) begin
      for (int unsigned e = 0; e < NumExt; e++) begin
        gm_wait_d[gm_end_dom_i][e] = (busy_q[e] & ~end_sel[e] & (dom_q[e] == gm_end_dom_i)) |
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
  logic                rec_not_stale;
  logic                err_valid_q;
  msi_err_t            err_d;
  msi_err_t            err_q;
  logic                repend_valid_q;
  logic     [SrcW-1:0] repend_src_q;
  logic     [DomW-1:0] repend_dom_q;

  assign cpl_err       = cpl_valid_i & cpl_resp_i[1];  // SLVERR (10) or DECERR (11)
  assign rec_valid     = cpl_err | to_valid_i;
  assign rec_idx       = cpl_err ? IdxW'(cpl_tag_i) : IdxW'(to_tag_i);
  // Not stale at its end: no configuration write of its source or domain from the cycle after
  // its issue up to this cycle.
  assign rec_not_stale = ~stale_q[rec_idx] & ~hit[rec_idx];

  always_comb begin : p_err_next
    err_d         = '0;
    err_d.src     = src_q[rec_idx];
    err_d.dom     = dom_q[rec_idx];
    err_d.genmsi  = gm_q[rec_idx];
    err_d.timeout = ~cpl_err;
    err_d.resp    = cpl_err ? cpl_resp_i : 2'b00;
    err_d.addr    = addr_q[rec_idx];
  end

  assign err_hold_valid_o = rec_valid & ~gm_q[rec_idx] & rec_not_stale;
  assign err_hold_src_o   = src_q[rec_idx];
  assign freed_o          = cpl_valid_i | to_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      busy_q         <= '0;
      stale_q        <= '0;
      room_q         <= 1'b1;
      gm_wait_q      <= '0;
      err_valid_q    <= 1'b0;
      repend_valid_q <= 1'b0;
    end else begin
      busy_q         <= busy_d;
      stale_q        <= stale_d;
      room_q         <= |(~busy_d & ~blocked_i);
      gm_wait_q      <= gm_wait_d;
      err_valid_q    <= rec_valid;
      repend_valid_q <= err_hold_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin : p_rec_data_reg
    if (rec_valid) begin
      err_q        <= err_d;
      repend_src_q <= src_q[rec_idx];
      repend_dom_q <= dom_q[rec_idx];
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
  assign room_next_o        = |(~busy_d & ~blocked_i);
  assign msi_err_valid_o    = err_valid_q;
  assign msi_err_o          = err_q;
  assign msi_repend_valid_o = repend_valid_q;
  assign msi_repend_src_o   = repend_src_q;
  assign msi_repend_dom_o   = repend_dom_q;
  assign idle_o             = ~|busy_q & ~err_valid_q & ~repend_valid_q & ~|gm_wait_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_ext %m: illegal configuration: %s", CfgError);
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

  // Checker of the re-pend rule: per entry, its source and domain at the issue and whether a
  // configuration write of either has come since, kept apart from the entry registers.
  logic [NumExt-1:0] chk_cfg_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_stale
    if (!rst_ni) begin
      chk_cfg_seen_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumExt; e++) begin
        if (alloc_sel[e]) begin
          chk_cfg_seen_q[e] <= 1'b0;
        end else if (busy_q[e] && !gm_q[e] && ((src_cfg_wr_valid_i &&
                     src_cfg_wr_src_i == src_q[e]) || dom_cfg_wr_i[dom_q[e]])) begin
          chk_cfg_seen_q[e] <= 1'b1;
        end
      end
    end
  end

  // Entries: a take only with room, of a free entry that is not blocked; completions and
  // retirements only for entries in use, never both in one cycle, so an entry ends once.
  a_alloc_room :
  assert property (alloc_i |-> room_q && free_any && !busy_q[free_idx] && !blocked_i[free_idx]);
  a_room_matches :
  assert property (room_q |-> free_any);
  a_cpl_in_use :
  assert property (cpl_valid_i |-> 32'(cpl_tag_i) < NumExt && busy_q[IdxW'(cpl_tag_i)]);
  a_to_in_use :
  assert property (to_valid_i |-> 32'(to_tag_i) < NumExt && busy_q[IdxW'(to_tag_i)]);
  a_cpl_to_excl :
  assert property (!(cpl_valid_i && to_valid_i));
  a_alloc_onehot0 :
  assert property ($onehot0(alloc_sel));
  // A retired entry is never completed: it is free after its retirement, and a completion or a
  // second retirement needs an entry in use.
  a_retired_free :
  assert property (to_valid_i |-> !busy_d[IdxW'(to_tag_i)]);
  // The error path: every error end gives one record; a source end that is not stale one
  // re-pend and hold, in the next cycle, with the entry's source and domain; a stale end none.
  a_err_record :
  assert property (cpl_err |=> msi_err_valid_o && !msi_err_o.timeout && msi_err_o.resp[1]);
  a_to_record :
  assert property (to_valid_i |=> msi_err_valid_o && msi_err_o.timeout);
  a_err_repend :
  assert property (rec_valid && !gm_q[rec_idx] && !chk_cfg_seen_q[rec_idx] && !hit[rec_idx]
                   |=> msi_repend_valid_o && msi_repend_src_o == msi_err_o.src &&
                   msi_repend_dom_o == msi_err_o.dom);
  a_stale_no_repend :
  assert property (rec_valid && (chk_cfg_seen_q[rec_idx] || hit[rec_idx]) |->
                   !err_hold_valid_o ##1 !msi_repend_valid_o);
  a_record_cause :
  assert property (msi_err_valid_o |-> $past(rec_valid));
  a_repend_cause :
  assert property (msi_repend_valid_o |-> $past(rec_valid) && msi_err_valid_o);
  for (genvar d = 0; d < NumDomains; d++) begin : gen_gm_check
    a_gm_wait_busy :
    assert property ((gm_wait_q[d] & ~busy_q) == '0);
  end
  a_known :
  assert property (!$isunknown(
      {
        room_o,
        gm_pending_o,
        msi_err_valid_o,
        msi_repend_valid_o,
        err_hold_valid_o,
        freed_o,
        idle_o,
        stale_q
      }
  ));
  a_err_known :
  assert property (msi_err_valid_o |-> !$isunknown(msi_err_o));
  a_repend_known :
  assert property (msi_repend_valid_o |-> !$isunknown({msi_repend_src_o, msi_repend_dom_o}));
`endif

endmodule
`default_nettype wire
