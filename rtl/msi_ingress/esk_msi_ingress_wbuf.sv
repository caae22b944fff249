`default_nettype none
// esk_msi_ingress_wbuf: MSI ingress write buffer, set-request tags and B response.
//
// Function: WriteBufDepth entries, one per write between its AW handshake and its B. An entry is
// allocated at the AW handshake (lowest free entry) with a dependency mask naming every older
// entry of the same AXI ID still in the buffer; a bit clears when that entry leaves. The set
// stage retires the write's beats in order, each with its response, which the entry merges
// (the encodings order DECERR over SLVERR over OKAY, so the merge is an OR). Set-request tags
// come from a pool of set_tags tags: each tag handed out is recorded in the owning entry's tag
// mask and cleared by the file bank's done bit, so any number of completions in one cycle is
// counted exactly. An entry is complete when its last beat has retired and its tag mask is
// empty; B takes one complete entry without dependencies per cycle (round-robin), and the entry
// is free again in the next cycle.
// Latency: alloc_ready_o, tag_o and tag_avail_o come from registers. A done bit in cycle t
// makes its entry eligible in t + 1; B is valid from t + 2.
// Handshakes: alloc_valid_i only while alloc_ready_o; tag_take_i only while tag_avail_o; B is
// AXI valid/ready from a register, payload stable until taken.
module esk_msi_ingress_wbuf #(
    parameter  esk_pkg::esk_cfg_t Cfg     = esk_pkg::EskCfgTensorArray,
    // Derived, do not override: entries, tags and their index widths.
    localparam int unsigned       Entries = Cfg.WriteBufDepth,
    localparam int unsigned       Tags    = esk_pkg::set_tags(Cfg),
    localparam int unsigned       EntryW  = esk_pkg::bits_for(Entries),
    localparam int unsigned       TagW    = esk_pkg::set_tag_w(Cfg)
) (
    input  logic                              clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Allocation at the AW handshake
    output logic                              alloc_ready_o,   // a free entry exists
    output logic                 [EntryW-1:0] alloc_entry_o,   // the entry taken by alloc_valid_i
    input  logic                              alloc_valid_i,
    input  esk_pkg::axi_id_t                  alloc_id_i,
    // Set-request tags, handed to the set stage's head request
    output logic                              tag_avail_o,
    output logic                 [  TagW-1:0] tag_o,
    input  logic                              tag_take_i,
    input  logic                 [EntryW-1:0] tag_entry_i,     // entry owning the tag taken
    // Beats that complete the set stage, in order
    input  logic                              retire_valid_i,
    input  logic                 [EntryW-1:0] retire_entry_i,
    input  logic                              retire_last_i,   // last beat of the write
    input  logic                 [       1:0] retire_resp_i,
    // File bank: bit t high for one cycle when the request tagged t has committed
    input  logic                 [  Tags-1:0] set_done_i,
    // AXI B channel
    output logic                              b_valid_o,
    output esk_pkg::axi_b_chan_t              b_o,
    input  logic                              b_ready_i,
    // Status
    output logic                              empty_o          // no entry used, no B waiting
);

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] valid_q;
  // dep_q[e][j]: entry j holds an older write of entry e's ID.
  logic [Entries-1:0][Entries-1:0] dep_d;
  logic [Entries-1:0][Entries-1:0] dep_q;
  // The last beat of the write has retired from the set stage.
  logic [Entries-1:0] last_d;
  logic [Entries-1:0] last_q;
  logic [Entries-1:0][1:0] resp_d;
  logic [Entries-1:0][1:0] resp_q;
  // owned_q[e][t]: tag t was handed out for a request of entry e and has not committed.
  logic [Entries-1:0][Tags-1:0] owned_d;
  logic [Entries-1:0][Tags-1:0] owned_q;
  // AXI ID of each entry: datapath, written at allocation.
  esk_pkg::axi_id_t id_q[Entries];
  logic [Tags-1:0] tag_free_d;
  logic [Tags-1:0] tag_free_q;
  // B register
  logic b_valid_d;
  logic b_valid_q;
  esk_pkg::axi_b_chan_t b_q;

  // ---------------------------------------------------------------------------------------------
  // Selections: free entry, free tag, B candidate
  // ---------------------------------------------------------------------------------------------
  logic [Entries-1:0] alloc_onehot;
  logic [Entries-1:0] alloc_sel;  // entry allocated this cycle
  logic [Entries-1:0] same_id;  // valid entries with the ID of the allocation
  logic [Entries-1:0] eligible;  // complete, no older entry of its ID in the buffer
  logic [Entries-1:0] b_gnt;
  logic [EntryW-1:0] b_gnt_idx;
  logic b_gnt_valid;
  logic b_load;  // the B register takes the granted entry
  logic [Entries-1:0] b_take;  // entry released from the buffer this cycle
  logic [Tags-1:0] tag_onehot;
  logic [Tags-1:0] tag_take_sel;  // tag handed out this cycle
  logic [Entries-1:0] retire_sel;

  esk_first_set #(
      .Width(Entries)
  ) i_free_entry (
      .in_i    (~valid_q),
      .valid_o (alloc_ready_o),
      .idx_o   (alloc_entry_o),
      .onehot_o(alloc_onehot)
  );

  esk_first_set #(
      .Width(Tags)
  ) i_free_tag (
      .in_i    (tag_free_q),
      .valid_o (tag_avail_o),
      .idx_o   (tag_o),
      .onehot_o(tag_onehot)
  );

  always_comb begin : p_eligible
    for (int unsigned e = 0; e < Entries; e++) begin
      eligible[e] = valid_q[e] && last_q[e] && (owned_q[e] == '0) && (dep_q[e] == '0);
    end
  end

  esk_rr_arb #(
      .N(Entries)
  ) i_b_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .ack_i      (b_load),
      .gnt_o      (b_gnt),
      .gnt_idx_o  (b_gnt_idx),
      .gnt_valid_o(b_gnt_valid)
  );

  assign b_load       = b_gnt_valid && (!b_valid_q || b_ready_i);
  assign b_take       = b_load ? b_gnt : '0;
  assign alloc_sel    = alloc_valid_i ? alloc_onehot : '0;
  assign tag_take_sel = tag_take_i ? tag_onehot : '0;

  always_comb begin : p_select_decode
    for (int unsigned e = 0; e < Entries; e++) begin
      // An entry released this cycle is no dependency: its bit would never be cleared.
      same_id[e]    = valid_q[e] && !b_take[e] && (id_q[e] == alloc_id_i);
      retire_sel[e] = retire_valid_i && (retire_entry_i == EntryW'(e));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_valid_next
    valid_d = (valid_q | alloc_sel) & ~b_take;
  end

  always_comb begin : p_dep_next
    for (int unsigned e = 0; e < Entries; e++) begin
      dep_d[e] = alloc_sel[e] ? same_id : (dep_q[e] & ~b_take);
    end
  end

  always_comb begin : p_beats_next
    for (int unsigned e = 0; e < Entries; e++) begin
      last_d[e] = last_q[e];
      resp_d[e] = resp_q[e];
      if (alloc_sel[e]) begin
        last_d[e] = 1'b0;
        resp_d[e] = esk_pkg::AxiRespOkay;
      end else if (retire_sel[e]) begin
        last_d[e] = last_q[e] || retire_last_i;
        resp_d[e] = resp_q[e] | retire_resp_i;
      end
    end
  end

  always_comb begin : p_tags_next
    tag_free_d = (tag_free_q & ~tag_take_sel) | set_done_i;
    for (int unsigned e = 0; e < Entries; e++) begin
      owned_d[e] = owned_q[e] & ~set_done_i;
      if (tag_entry_i == EntryW'(e)) begin
        owned_d[e] = owned_d[e] | tag_take_sel;
      end
    end
  end

  always_comb begin : p_b_next
    b_valid_d = b_valid_q;
    if (b_load) begin
      b_valid_d = 1'b1;
    end else if (b_ready_i) begin
      b_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      valid_q    <= '0;
      dep_q      <= '0;
      last_q     <= '0;
      resp_q     <= '0;
      owned_q    <= '0;
      tag_free_q <= '1;
      b_valid_q  <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      dep_q      <= dep_d;
      last_q     <= last_d;
      resp_q     <= resp_d;
      owned_q    <= owned_d;
      tag_free_q <= tag_free_d;
      b_valid_q  <= b_valid_d;
    end
  end

  // Datapath: the ID is written at allocation, the B payload when the register loads.
  for (genvar e = 0; e < Entries; e++) begin : gen_id_regs
    always_ff @(posedge clk_i) begin : p_id_reg
      if (alloc_sel[e]) begin
        id_q[e] <= alloc_id_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_b_reg
    if (b_load) begin
      b_q.id   <= id_q[b_gnt_idx];
      b_q.resp <= resp_q[b_gnt_idx];
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;
  assign empty_o   = (valid_q == '0) && !b_valid_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_ingress_wbuf %m: illegal configuration: %s", CfgError);
    end
    if (Tags < Entries) begin
      $fatal(1, "esk_msi_ingress_wbuf %m: fewer set tags than write-buffer entries");
    end
  end

`ifndef SYNTHESIS
  // -----------------------------------------------------------------------------------------------
  // Checker state, kept apart from the design's own bookkeeping:
  // per tag, handed out and not yet committed, and its entry; per entry, its allocation order.
  // -----------------------------------------------------------------------------------------------
  logic [   Tags-1:0]             chk_tag_busy_q;
  logic [   Tags-1:0][EntryW-1:0] chk_tag_entry_q;
  logic [       31:0]             chk_seq_q;
  logic [Entries-1:0][      31:0] chk_entry_seq_q;
  logic [   Tags-1:0]             chk_tag_of_gnt;  // tags still outstanding for the B grant
  logic [Entries-1:0]             chk_older_of_gnt;  // older same-ID entries of the B grant
  logic [Entries-1:0]             chk_dep_bad;  // a dependency on a free entry or another ID

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_regs
    if (!rst_ni) begin
      chk_tag_busy_q  <= '0;
      chk_tag_entry_q <= '0;
      chk_seq_q       <= '0;
      chk_entry_seq_q <= '0;
    end else begin
      chk_tag_busy_q <= (chk_tag_busy_q & ~set_done_i) | tag_take_sel;
      if (tag_take_i) begin
        chk_tag_entry_q[tag_o] <= tag_entry_i;
      end
      if (alloc_valid_i) begin
        chk_seq_q                      <= chk_seq_q + 32'd1;
        chk_entry_seq_q[alloc_entry_o] <= chk_seq_q;
      end
    end
  end

  always_comb begin : p_chk_gnt
    for (int unsigned t = 0; t < Tags; t++) begin
      chk_tag_of_gnt[t] = chk_tag_busy_q[t] && (chk_tag_entry_q[t] == b_gnt_idx);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      chk_dep_bad[e] = 1'b0;
      for (int unsigned j = 0; j < Entries; j++) begin
        if (valid_q[e] && dep_q[e][j] && (!valid_q[j] || id_q[j] != id_q[e] || j == e)) begin
          chk_dep_bad[e] = 1'b1;
        end
      end
    end
    for (int unsigned j = 0; j < Entries; j++) begin
      chk_older_of_gnt[j] = valid_q[j] && (EntryW'(j) != b_gnt_idx)
          && (id_q[j] == id_q[b_gnt_idx])
          && $signed(chk_entry_seq_q[j] - chk_entry_seq_q[b_gnt_idx]) < 0;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Requests of the set stage
  a_alloc_needs_free :
  assert property (alloc_valid_i |-> alloc_ready_o);
  a_tag_take_needs_free :
  assert property (tag_take_i |-> tag_avail_o);
  // The entry may be allocated in the same cycle (AW and W pass their queues together).
  a_tag_take_to_valid_entry :
  assert property (tag_take_i |-> valid_q[tag_entry_i] || alloc_sel[tag_entry_i]);
  a_retire_to_valid_entry :
  assert property (retire_valid_i |-> valid_q[retire_entry_i] && !last_q[retire_entry_i]);
  // File bank: a done bit only for a tag that is outstanding
  a_done_for_outstanding_tag :
  assert property ((set_done_i & tag_free_q) == '0);
  // Write-buffer bounds and the tag pool
  a_tag_free_matches_owned :
  assert property (tag_free_q == ~owned_or(owned_q));
  a_tag_owned_once :
  assert property (owned_once(owned_q));
  a_owned_only_valid :
  assert property (owned_only_valid(owned_q, valid_q));
  a_dep_only_older_same_id :
  assert property (chk_dep_bad == '0);
  // One-hot selects
  a_alloc_onehot :
  assert property ($onehot0(alloc_sel));
  a_b_take_onehot :
  assert property ($onehot0(b_take));
  a_tag_onehot :
  assert property ($onehot0(tag_take_sel));
  // B only after every request of the write has committed, in AW order per ID
  a_b_after_commit :
  assert property (b_load |-> chk_tag_of_gnt == '0);
  a_b_in_id_order :
  assert property (b_load |-> chk_older_of_gnt == '0);
  a_b_complete :
  assert property (b_load |-> valid_q[b_gnt_idx] && last_q[b_gnt_idx]);
  // AXI B handshake
  a_b_stable :
  assert property (b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o));
  a_known_after_reset :
  assert property (!$isunknown(
      {alloc_ready_o, alloc_entry_o, tag_avail_o, tag_o, b_valid_o, empty_o}
  ));
  a_b_known :
  assert property (b_valid_o |-> !$isunknown(b_o));

  // Checker functions over the entry arrays.
  function automatic logic [Tags-1:0] owned_or(logic [Entries-1:0][Tags-1:0] owned);
    owned_or = '0;
    for (int unsigned e = 0; e < Entries; e++) owned_or = owned_or | owned[e];
  endfunction
  function automatic logic owned_once(logic [Entries-1:0][Tags-1:0] owned);
    logic [Tags-1:0] seen;
    seen       = '0;
    owned_once = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      if ((seen & owned[e]) != '0) owned_once = 1'b0;
      seen = seen | owned[e];
    end
  endfunction
  function automatic logic owned_only_valid(logic [Entries-1:0][Tags-1:0] owned,
                                            logic [Entries-1:0] valid);
    owned_only_valid = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (!valid[e] && owned[e] != '0) owned_only_valid = 1'b0;
    end
  endfunction
`endif

endmodule

`default_nettype wire
