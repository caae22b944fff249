`default_nettype none
// esk_top_identity_file: top-identity state of one interrupt file.
//
// Function: a summary bit per row (the row holds a pending-and-enabled identity), the cached top
// (lowest pending-and-enabled identity of the rows whose first is known, 0 when none), eidelivery
// and eithreshold. The lowest nonempty event row at or below the cache's row becomes the top; an
// event that empties the cache's row with no replacement clears the cache and, when summary bits
// remain, starts a search (rescan reads of the lowest summary row until the cache is exact).
// A claim notice holds top_busy_o until the claim's Clear has produced its row event and no
// search or read is left. The line is stable: while the cache is not exact (search, claim) it
// is high when a passing identity is certain, held when one may exist, low only when none can.
// Latency: row event to cache 1 cycle; cache, eithreshold, eidelivery or idc_line_i to top_id_o,
// top_busy_o and line_o 1 cycle; claim notice to top_busy_o 1 cycle; search start to
// rescan_req_o 1 cycle. The line is exact whenever top_busy_o is low.
// Handshakes: rescan_req_o is registered and asks for a read of rescan_row_o; rescan_issue_i is
// high in the cycle the shared issue register takes it. The answer is this file's row event with
// rescan set. AplicDirect files (M and S files of IDC harts) take eidelivery 0x40000000, which
// selects idc_line_i as the line.
module esk_top_identity_file #(
    parameter  esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgTensorArray,
    // The file takes eidelivery 0x40000000 (line from the APLIC's direct-mode domains).
    parameter  bit                AplicDirect = 1'b0,
    // Derived, do not override: rows per file, row index, identity and first-bit widths.
    localparam int unsigned       NumRows     = esk_pkg::rows_per_file(Cfg),
    localparam int unsigned       RowW        = esk_pkg::row_w(Cfg),
    localparam int unsigned       IdW         = esk_pkg::id_w(Cfg),
    localparam int unsigned       FirstW      = $clog2(esk_pkg::RowBits)
) (
    input  logic                           clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Row events of this file, one slot per row; fields are only meaningful where evt_hit_i is set
    input  logic [NumRows-1:0]             evt_hit_i,
    input  logic [NumRows-1:0]             evt_nonempty_i,
    input  logic [NumRows-1:0][FirstW-1:0] evt_first_i,
    input  logic [NumRows-1:0]             evt_rescan_i,
    input  logic [NumRows-1:0]             evt_csr_i,
    // Claim notice of this file
    input  logic                           claim_i,
    // eidelivery and eithreshold: writes (applied at the end of the cycle) and current values
    input  logic                           del_we_i,
    input  logic [       31:0]             del_wdata_i,
    input  logic                           thr_we_i,
    input  logic [    IdW-1:0]             thr_wdata_i,
    output logic                           del_o,
    output logic                           apl_o,
    output logic [    IdW-1:0]             thr_o,
    // Rescan issue: request, row to read, taken this cycle; search or read outstanding
    output logic                           rescan_req_o,
    output logic [   RowW-1:0]             rescan_row_o,
    input  logic                           rescan_issue_i,
    output logic                           rescan_active_o,
    // Line of the APLIC's direct-mode domains for this file's level (registered in the IDC)
    input  logic                           idc_line_i,
    // Threshold-filtered top identity, busy and interrupt line (registered)
    output logic [    IdW-1:0]             top_id_o,
    output logic                           top_busy_o,
    output logic                           line_o
);

  // Row bits of an identity: 0 when a file has one row. An identity is {row, first}.
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);
  // eidelivery value that hands the line to the APLIC's direct-mode domains.
  localparam logic [31:0] EidelAplic = 32'h4000_0000;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  // Control state, reset: summary, cache, search and rescan flags, claim, the interrupt registers
  // (architecturally zero after reset) and the registered outputs.
  logic [NumRows-1:0] sum_d;
  logic [NumRows-1:0] sum_q;
  logic [    IdW-1:0] top_d;
  logic [    IdW-1:0] top_q;
  // The cache may not be the lowest identity of the summary: a rescan read is needed.
  logic               search_d;
  logic               search_q;
  // Registered rescan request to the shared issue path.
  logic               req_d;
  logic               req_q;
  // A rescan read of this file is in the issue register or in the bank (answer not yet seen).
  logic               rescan_out_d;
  logic               rescan_out_q;
  // A claim was noticed and its Clear has not yet produced its row event.
  logic               claim_pend_d;
  logic               claim_pend_q;
  // eidelivery: del_q is the value 1 (the file's own line), apl_q the value 0x40000000.
  logic               del_d;
  logic               del_q;
  logic               apl_d;
  logic               apl_q;
  logic [    IdW-1:0] thr_d;
  logic [    IdW-1:0] thr_q;
  logic [    IdW-1:0] top_id_d;
  logic [    IdW-1:0] top_id_q;
  logic               busy_d;
  logic               busy_q;
  // The file's own line (eidelivery 1), kept apart from the output so that the hold rule
  // never holds a value that came from the APLIC line.
  logic               own_line_d;
  logic               own_line_q;
  logic               line_d;
  logic               line_q;

  // ---------------------------------------------------------------------------------------------
  // Cache decode (from registers, in parallel with the event decode in the top level)
  // ---------------------------------------------------------------------------------------------
  logic               top_valid;
  // The cache's row; rows strictly below it (every row when the cache is empty); both.
  logic [NumRows-1:0] row_is_top;
  logic [NumRows-1:0] row_below_top;
  logic [NumRows-1:0] row_le_top;

  assign top_valid = top_q != '0;

  if (RowPadW > 0) begin : gen_top_row
    logic [RowW-1:0] top_row;
    assign top_row = top_q[IdW-1:FirstW];

    always_comb begin : p_row_masks
      for (int unsigned r = 0; r < NumRows; r++) begin
        row_is_top[r]    = top_valid && (top_row == RowW'(r));
        row_below_top[r] = !top_valid || (top_row > RowW'(r));
      end
    end
  end else begin : gen_top_row_single
    // One row: it is the cache's row, or every row is below an empty cache.
    assign row_is_top    = top_valid;
    assign row_below_top = !top_valid;
  end

  assign row_le_top = row_is_top | row_below_top;

  // The cache is the lowest identity of the summary when no summary bit lies below its row
  // (with an empty cache: when no summary bit is set). Every event that sets a summary bit
  // carries the row's first, so outside a search this holds by construction.
  logic cache_exact;
  assign cache_exact = (sum_q & row_below_top) == '0;

  // ---------------------------------------------------------------------------------------------
  // Update stage: event combining and the cache
  // ---------------------------------------------------------------------------------------------
  // The identities of one cycle's events lie in different rows, so their minimum is the first of
  // the lowest nonempty event row: a priority select over the rows, no identity comparator.
  // Restricting it to rows at or below the cache's row is the compare with the cache.
  logic [NumRows-1:0] evt_ne;
  logic [NumRows-1:0] cand_vec;
  logic               cand_valid;
  logic [   RowW-1:0] cand_row;
  logic [NumRows-1:0] cand_onehot;
  logic [ FirstW-1:0] cand_first;
  logic [    IdW-1:0] cand_id;
  // An event empties the cache's row.
  logic               top_emptied;
  // The cache's row emptied and no event of this cycle replaces it.
  logic               rescan_cond;
  logic               rescan_answer;
  logic               csr_evt;

  assign evt_ne   = evt_hit_i & evt_nonempty_i;
  assign cand_vec = evt_ne & row_le_top;

  esk_first_set #(
      .Width(NumRows)
  ) i_cand (
      .in_i    (cand_vec),
      .valid_o (cand_valid),
      .idx_o   (cand_row),
      .onehot_o(cand_onehot)
  );

  always_comb begin : p_cand_first
    cand_first = '0;
    for (int unsigned r = 0; r < NumRows; r++) begin
      cand_first = cand_first | (evt_first_i[r] & {FirstW{cand_onehot[r]}});
    end
  end

  if (RowPadW > 0) begin : gen_cand_id
    assign cand_id = {cand_row, cand_first};
  end else begin : gen_cand_id_single
    // One row: the candidate's row index is always 0.
    logic unused_cand_row;
    assign unused_cand_row = ^cand_row;
    assign cand_id         = cand_first;
  end

  assign top_emptied   = (evt_hit_i & ~evt_nonempty_i & row_is_top) != '0;
  assign rescan_cond   = top_emptied && !cand_valid;
  assign rescan_answer = (evt_hit_i & evt_rescan_i) != '0;
  assign csr_evt       = (evt_hit_i & evt_csr_i) != '0;

  always_comb begin : p_sum_next
    for (int unsigned r = 0; r < NumRows; r++) begin
      sum_d[r] = evt_hit_i[r] ? evt_nonempty_i[r] : sum_q[r];
    end
  end

  always_comb begin : p_top_next
    top_d = top_q;
    if (cand_valid) begin
      top_d = cand_id;
    end else if (top_emptied) begin
      top_d = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Search and rescan requests
  // ---------------------------------------------------------------------------------------------
  // A search starts when the cache's row empties without replacement while other summary bits
  // remain (none left: the cache is simply 0, no read). It ends the cycle after the registers show
  // an exact cache. Exactness is checked on registers, so search_q may stay high one cycle after
  // the cache became exact; the output stage masks that cycle with the same check.
  always_comb begin : p_search_next
    search_d = (rescan_cond && (sum_d != '0)) || (search_q && !cache_exact);
  end

  // One read at a time: no request while a read is outstanding, and none in the cycle its answer
  // arrives (rescan_out_q is still high then), so the next request sees the answer's effect.
  always_comb begin : p_rescan_out_next
    rescan_out_d = rescan_issue_i || (rescan_out_q && !rescan_answer);
  end

  always_comb begin : p_req_next
    req_d = search_d && (sum_d != '0) && !rescan_issue_i && !rescan_out_q;
  end

  // The row to read: the lowest summary row.
  logic [NumRows-1:0] sum_onehot_unused;
  logic               sum_any_unused;

  esk_first_set #(
      .Width(NumRows)
  ) i_rescan_row (
      .in_i    (sum_q),
      .valid_o (sum_any_unused),
      .idx_o   (rescan_row_o),
      .onehot_o(sum_onehot_unused)
  );

  // ---------------------------------------------------------------------------------------------
  // Claim and the interrupt registers
  // ---------------------------------------------------------------------------------------------
  // The claim's Clear is the first CSR event of this file after the notice: the hart has one
  // access outstanding, so no other CSR operation of this file is in the bank then.
  always_comb begin : p_claim_next
    claim_pend_d = claim_i || (claim_pend_q && !csr_evt);
  end

  // eidelivery: exactly 0x40000000 selects the APLIC line where implemented; any other value is
  // stored as its bit 0 (so 0x40000000 reads back 0 in a file without it).
  always_comb begin : p_ireg_next
    del_d = del_q;
    apl_d = apl_q;
    if (del_we_i) begin
      del_d = del_wdata_i[0];
      apl_d = AplicDirect && (del_wdata_i == EidelAplic);
    end
    thr_d = thr_we_i ? thr_wdata_i : thr_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Output stage: threshold compare, busy
  // ---------------------------------------------------------------------------------------------
  logic thr_pass;

  always_comb begin : p_output_next
    thr_pass = (thr_q == '0) || (top_q < thr_q);
    top_id_d = thr_pass ? top_q : '0;
    busy_d   = claim_i || claim_pend_q || rescan_out_q || (search_q && !cache_exact);
  end

  // ---------------------------------------------------------------------------------------------
  // Output stage: the stable line
  // ---------------------------------------------------------------------------------------------
  // Rows whose first is not known: during a search the summary rows below the cache's row; in a
  // claim window (notice to the Clear's event) every summary row, since the claimed identity may
  // be the cache and its row's other bits are unknown until the Clear's event. A row wholly below
  // eithreshold passes for certain; the row that holds eithreshold may pass. The line rises or
  // stays high when a passing identity is certain, holds while one may exist and falls only when
  // none can: it never falls while a deliverable identity exists and falls at the latest when
  // the cache is exact again (top_busy_o low).
  logic               claim_window;
  logic [NumRows-1:0] unknown_rows;
  logic [NumRows-1:0] row_full_pass;
  logic [NumRows-1:0] row_part_pass;
  logic               pass_certain;
  logic               pass_possible;

  assign claim_window = claim_i || claim_pend_q;
  assign unknown_rows = claim_window ? sum_q : (sum_q & row_below_top);

  if (RowPadW > 0) begin : gen_thr_rows
    logic [  RowW-1:0] thr_row;
    logic [FirstW-1:0] thr_low;
    assign thr_row = thr_q[IdW-1:FirstW];
    assign thr_low = thr_q[FirstW-1:0];

    always_comb begin : p_thr_rows
      for (int unsigned r = 0; r < NumRows; r++) begin
        row_full_pass[r] = (thr_q == '0) || (RowW'(r) < thr_row);
        row_part_pass[r] = (thr_q != '0) && (RowW'(r) == thr_row) && (thr_low != '0);
      end
    end
  end else begin : gen_thr_rows_single
    // One row: it passes wholly without a threshold and partly with one.
    assign row_full_pass = thr_q == '0;
    assign row_part_pass = thr_q != '0;
  end

  always_comb begin : p_line_next
    pass_certain  = (top_valid && thr_pass && !claim_window)
                    || ((unknown_rows & row_full_pass) != '0);
    pass_possible = pass_certain || ((unknown_rows & row_part_pass) != '0);
    own_line_d = del_q && (pass_certain || (pass_possible && own_line_q));
    line_d = own_line_d || (apl_q && idc_line_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      sum_q        <= '0;
      top_q        <= '0;
      search_q     <= 1'b0;
      req_q        <= 1'b0;
      rescan_out_q <= 1'b0;
      claim_pend_q <= 1'b0;
      del_q        <= 1'b0;
      apl_q        <= 1'b0;
      thr_q        <= '0;
      top_id_q     <= '0;
      busy_q       <= 1'b0;
      own_line_q   <= 1'b0;
      line_q       <= 1'b0;
    end else begin
      sum_q        <= sum_d;
      top_q        <= top_d;
      search_q     <= search_d;
      req_q        <= req_d;
      rescan_out_q <= rescan_out_d;
      claim_pend_q <= claim_pend_d;
      del_q        <= del_d;
      apl_q        <= apl_d;
      thr_q        <= thr_d;
      top_id_q     <= top_id_d;
      busy_q       <= busy_d;
      own_line_q   <= own_line_d;
      line_q       <= line_d;
    end
  end

  assign del_o           = del_q;
  assign apl_o           = apl_q;
  assign thr_o           = thr_q;
  assign rescan_req_o    = req_q;
  assign rescan_active_o = search_q || req_q || rescan_out_q;
  assign top_id_o        = top_id_q;
  assign top_busy_o      = busy_q;
  assign line_o          = line_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_top_identity_file %m: illegal configuration: %s", CfgError);
    end
    if (IdW != RowPadW + FirstW) begin
      $fatal(1, "esk_top_identity_file %m: an identity must be {row, first} (id_w = row bits + 6)");
    end
    if (RowPadW > 0 && RowW != RowPadW) begin
      $fatal(1, "esk_top_identity_file %m: row index and identity row bits must have one width");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Cache invariants: a nonzero cache is in a summary row; outside a search it is exact.
  a_top_in_summary :
  assert property (top_valid |-> (sum_q & row_is_top) != '0);
  a_exact_outside_search :
  assert property (!search_q |-> cache_exact);
  // Rescan requests: only in a search, never with a read outstanding, one read at a time.
  a_req_in_search :
  assert property (req_q |-> search_q);
  a_req_not_outstanding :
  assert property (rescan_out_q |-> !req_q);
  a_issue_needs_req :
  assert property (rescan_issue_i |-> req_q);
  a_answer_needs_read :
  assert property (rescan_answer |-> rescan_out_q);
  a_one_answer :
  assert property ($onehot0(evt_hit_i & evt_rescan_i));
  // Busy: raised the cycle after a claim notice, held while the claim or a read is outstanding,
  // and a not-busy output was computed from an exact cache; a busy file's line is low.
  a_claim_raises_busy :
  assert property (claim_i |=> top_busy_o);
  a_busy_while_claim :
  assert property (claim_pend_q |=> top_busy_o);
  a_busy_while_read :
  assert property (rescan_out_q |=> top_busy_o);
  a_not_busy_exact :
  assert property (!claim_i && !claim_pend_q && !rescan_out_q && cache_exact |=> !top_busy_o);
  // eidelivery: the two line sources are exclusive; 0x40000000 only where implemented.
  a_del_exclusive :
  assert property (!(del_q && apl_q));
  if (!AplicDirect) begin : gen_chk_no_apl
    a_apl_implemented :
    assert property (!apl_q);
  end
  // Identity 0 is never pending: the file bank keeps bit 0 of row 0 clear.
  a_no_identity_zero :
  assert property (!(evt_hit_i[0] && evt_nonempty_i[0] && evt_first_i[0] == '0));
  a_known_after_reset :
  assert property (!$isunknown(
      {
        top_id_o,
        top_busy_o,
        line_o,
        rescan_req_o,
        rescan_row_o,
        rescan_active_o,
        del_o,
        apl_o,
        thr_o
      }
  ));

  // Line rule, checked against a shadow of every row's state built from the same events (each
  // event carries its row's nonempty and first): shadow_pass is "an identity that is pending,
  // enabled and passes eithreshold exists" as of the registers' cycle. The line never falls while
  // one exists, rises only when one exists, and is exact whenever top_busy_o will be low.
  logic [NumRows-1:0]             shadow_sum_q;
  logic [NumRows-1:0][FirstW-1:0] shadow_first_q;
  logic                           shadow_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_shadow_reg
    if (!rst_ni) begin
      shadow_sum_q   <= '0;
      shadow_first_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRows; r++) begin
        if (evt_hit_i[r]) begin
          shadow_sum_q[r]   <= evt_nonempty_i[r];
          shadow_first_q[r] <= evt_first_i[r];
        end
      end
    end
  end

  always_comb begin : p_shadow_pass
    shadow_pass = 1'b0;
    for (int unsigned r = 0; r < NumRows; r++) begin
      if (shadow_sum_q[r] && ((thr_q == '0) || ((r * esk_pkg::RowBits + 32'(shadow_first_q[r]))
                                             < 32'(thr_q)))) begin
        shadow_pass = 1'b1;
      end
    end
  end

  a_line_no_drop :
  assert property (own_line_q && del_q && shadow_pass |-> own_line_d);
  a_line_rise_real :
  assert property (!own_line_q && own_line_d |-> shadow_pass);
  a_line_exact_not_busy :
  assert property (!busy_d |-> own_line_d == (del_q && shadow_pass));
`endif

endmodule
`default_nettype wire
