`default_nettype none
// esk_idc_snap: drain tracker for the merge work of one direct-mode domain.
//
// Function: in the cycle load_i is high, takes a snapshot of the domain's outstanding merge work:
// every word with an unmerged eligibility rise (dirty_i) and every entry of the three-stage
// top-selection pipeline (ent_valid_i, stages 1 to 3, plus the word issued this cycle). busy_o
// stays high until all of that work has reached the IDC caches: a snapshot word leaves the
// snapshot when it is issued (its issue reads the live pending bits), a marked entry when it
// leaves stage 3. Work that arrives after the snapshot is not waited for, so the wait is bounded.
// Latency: busy_o is combinational: in a load cycle it is high when any work exists, afterwards
// from the snapshot registers. With no scan restart in the domain a snapshot drains within
// NumWords issue cycles plus the three pipeline stages.
// Handshakes: none; the engine's issue and pipeline signals are observed, never stalled.
module esk_idc_snap #(
    parameter int unsigned NumWords = 9
) (
    input  logic                clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Take a snapshot of the outstanding work this cycle
    input  logic                load_i,
    // The engine's issue this cycle (word one-hot), words with unmerged rises, pipeline valids
    input  logic                issue_valid_i,
    input  logic [NumWords-1:0] issue_onehot_i,
    input  logic [NumWords-1:0] dirty_i,
    input  logic [         2:0] ent_valid_i,
    // Snapshot work not yet merged
    output logic                busy_o
);

  // Control state, reset: snapshot words not yet issued; marks of the entries in stages 1..3.
  logic [NumWords-1:0] sdirty_d;
  logic [NumWords-1:0] sdirty_q;
  logic [         2:0] mark_d;
  logic [         2:0] mark_q;

  always_comb begin : p_snap_next
    sdirty_d  = (load_i ? dirty_i : sdirty_q) & ~issue_onehot_i;
    mark_d[0] = issue_valid_i && (load_i || ((sdirty_q & issue_onehot_i) != '0));
    mark_d[1] = ent_valid_i[0] && (load_i || mark_q[0]);
    mark_d[2] = ent_valid_i[1] && (load_i || mark_q[1]);
  end

  always_comb begin : p_busy
    if (load_i) begin
      busy_o = issue_valid_i || (dirty_i != '0) || (ent_valid_i != '0);
    end else begin
      busy_o = (sdirty_q != '0) || ((mark_q & ent_valid_i) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      sdirty_q <= '0;
      mark_q   <= '0;
    end else begin
      sdirty_q <= sdirty_d;
      mark_q   <= mark_d;
    end
  end

  initial begin : p_param_check
    if (NumWords < 1) begin
      $fatal(1, "esk_idc_snap %m: NumWords must be at least 1");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_issue_onehot0 :
  assert property ($onehot0(issue_onehot_i));
  a_issue_valid :
  assert property ((issue_onehot_i != '0) == issue_valid_i);
  // A mark rides on an entry: the engine's pipeline advances every cycle, as issue and stages.
  a_mark_on_entry :
  assert property ((mark_q & ~ent_valid_i) == '0);
  a_known_after_reset :
  assert property (!$isunknown({busy_o, sdirty_q, mark_q}));
`endif

endmodule
`default_nettype wire
