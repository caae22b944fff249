`default_nettype none
// esk_idc_dom: the interrupt delivery controllers of one direct-mode domain.
//
// Function: per IDC hart k of the domain a cached top, the (IPRIO, source) minimum over the
// sources eligible for k (idc_pend set and idc_hart = k), independent of ithreshold; idelivery,
// iforce, ithreshold; topi, the topi/claimi read wait and the next value of k's line. A word
// engine feeds the caches, one 64-bit source word per cycle through a three-stage min-tree
// (esk_idc_tree): words with a rising eligibility bit (against the eligibility of the previous
// cycle in any direct-mode domain) are merged into every cache by a minimum; a trigger of k (claim,
// loss of the cached top, configuration pulse) empties k's cache, and a circular walk over the
// words refills it: k is exact once NumWords words issued after its trigger have merged. A read
// that finds merge work outstanding refreshes k by the same walk without emptying the cache. No
// walk restarts another IDC's, and while a topi/claimi read of k waits, k's triggers are held.
// Latency: eligibility rise to the cache 5 cycles at an idle engine; a trigger in cycle T makes
// k's cache exact in T + NumWords + 4; a read of k is accepted at most NumWords + 4 cycles after
// its first cycle. topi, line_d_o are combinational from registers and the live inputs.
// Handshakes: the engine takes every input pulse in its cycle. rd_ready_o[k] is from registers,
// the claim pulse and the configuration pulse; rd_start_i marks a read's first cycle and
// rd_accept_i its acceptance; a read of k must hold until rd_ready_o[k] (checked in esk_idc).
module esk_idc_dom #(
    parameter  esk_pkg::esk_cfg_t Cfg      = esk_pkg::EskCfgTensorArray,
    // The domain these IDCs serve (its hart set selects which IDCs exist).
    parameter  int unsigned       Dom      = 0,
    // Derived, do not override.
    localparam int unsigned       NumSrc   = Cfg.NumSources,
    localparam int unsigned       NumIdc   = Cfg.NumIdcHarts,
    localparam int unsigned       PrioW    = Cfg.IprioBits,
    localparam int unsigned       IdcW     = esk_pkg::idc_hart_w(Cfg),
    localparam int unsigned       SrcW     = esk_pkg::src_w(Cfg),
    localparam int unsigned       NumWords = esk_pkg::src_words(Cfg)
) (
    input  logic                         clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Eligibility, target hart and IPRIO of every source (registered in the APLIC)
    input  logic [  NumSrc:0]            pend_i,
    input  logic [  NumSrc:0][ IdcW-1:0] hart_i,
    input  logic [  NumSrc:0][PrioW-1:0] prio_i,
    // Eligibility of every source in any direct-mode domain in the previous cycle (registered in
    // esk_idc): a source eligible here now and not in this vector is a rise
    input  logic [  NumSrc:0]            pend_prev_i,
    // domaincfg.IE of the domain (and not DM)
    input  logic                         ie_i,
    // Rescan of every IDC: a source's configuration or the domain's configuration changed
    input  logic                         rescan_all_i,
    // A claimi read of IDC k was answered this cycle (its source leaves pend_i next cycle)
    input  logic [NumIdc-1:0]            claim_i,
    // IDC register writes (bit 0, or the IPRIO bits for ithreshold); a claimi read of 0 clears
    // iforce
    input  logic [NumIdc-1:0]            idel_we_i,
    input  logic [NumIdc-1:0]            iforce_we_i,
    input  logic [NumIdc-1:0]            ithr_we_i,
    input  logic [NumIdc-1:0]            iforce_clr_i,
    input  logic [ PrioW-1:0]            wdata_i,
    // IDC register values
    output logic [NumIdc-1:0]            idel_o,
    output logic [NumIdc-1:0]            iforce_o,
    output logic [NumIdc-1:0][PrioW-1:0] ithr_o,
    // topi of each IDC (0 when topi_valid_o is low), from the cache and ithreshold
    output logic [NumIdc-1:0]            topi_valid_o,
    output logic [NumIdc-1:0][ SrcW-1:0] topi_src_o,
    output logic [NumIdc-1:0][PrioW-1:0] topi_prio_o,
    // topi/claimi read of IDC k: its first cycle, its acceptance, and "may be accepted now"
    input  logic [NumIdc-1:0]            rd_start_i,
    input  logic [NumIdc-1:0]            rd_accept_i,
    output logic [NumIdc-1:0]            rd_ready_o,
    // Next value of each IDC's line (registered in the top)
    output logic [NumIdc-1:0]            line_d_o,
    // No rescan, merge or trigger outstanding
    output logic                         idle_o
);

  localparam int unsigned WordBits = esk_pkg::RowBits;
  localparam int unsigned PosW = $clog2(WordBits);
  localparam int unsigned WordW = esk_pkg::src_word_w(Cfg);
  localparam int unsigned PadW = NumWords * WordBits;
  // Source number inside the padded word space: {word, position}.
  localparam int unsigned SrcIdxW = WordW + PosW;
  localparam int unsigned PadIdxW = $clog2(PadW);
  // Words still to issue for a rescan: 0..NumWords.
  localparam int unsigned RemW = $clog2(NumWords + 1);
  localparam logic [RemW-1:0] RemFull = RemW'(NumWords);
  localparam logic [WordW-1:0] LastWord = WordW'(NumWords - 1);
  // The IDC harts of the domain; the others are never eligible and never accessed.
  localparam logic [NumIdc-1:0] InDom = NumIdc'(Cfg.DomainHarts[Dom]);

  // ---------------------------------------------------------------------------------------------
  // Source words: padded with never-eligible sources above NumSources
  // ---------------------------------------------------------------------------------------------
  logic [NumWords-1:0][WordBits-1:0]            pend_w;
  logic [NumWords-1:0][WordBits-1:0][ IdcW-1:0] hart_w;
  logic [NumWords-1:0][WordBits-1:0][PrioW-1:0] prio_w;
  logic [    PadW-1:0]                          pend_pad;

  assign pend_pad = PadW'(pend_i);

  always_comb begin : p_words
    for (int unsigned w = 0; w < NumWords; w++) begin
      for (int unsigned i = 0; i < WordBits; i++) begin
        if (w * WordBits + i <= NumSrc) begin
          pend_w[w][i] = pend_i[w*WordBits+i];
          hart_w[w][i] = hart_i[w*WordBits+i];
          prio_w[w][i] = prio_i[w*WordBits+i];
        end else begin
          pend_w[w][i] = 1'b0;
          hart_w[w][i] = '0;
          prio_w[w][i] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Rises and dirty words
  // ---------------------------------------------------------------------------------------------
  // A rise is a source eligible now that was eligible in no direct-mode domain in the previous
  // cycle. A source that moves from another domain's eligibility to this one's in one cycle has
  // a new owner, whose configuration pulse comes in that cycle or the one before and rescans
  // every IDC, so the walk finds it. Control state, reset: the words with an unmerged rise. A
  // word is clean again when issued: its issue reads the live pending bits.
  logic [NumWords-1:0] rise_word;
  logic [NumWords-1:0] dirty_d;
  logic [NumWords-1:0] dirty_q;
  logic [NumWords-1:0] dirty_all;
  logic                any_rise;

  logic [    NumSrc:0] rise_src;
  logic [    PadW-1:0] rise;
  assign rise_src = pend_i & ~pend_prev_i;
  assign rise     = PadW'(rise_src);

  always_comb begin : p_rise
    for (int unsigned w = 0; w < NumWords; w++) begin
      rise_word[w] = rise[w*WordBits+:WordBits] != '0;
    end
    any_rise = rise_word != '0;
  end

  assign dirty_all = dirty_q | rise_word;

  // ---------------------------------------------------------------------------------------------
  // Triggers, held triggers of a waiting read, and the per-IDC rescan counts
  // ---------------------------------------------------------------------------------------------
  // Cached top of each IDC: control state, reset.
  logic [NumIdc-1:0]              cache_v_d;
  logic [NumIdc-1:0]              cache_v_q;
  logic [NumIdc-1:0][  PrioW-1:0] cache_prio_d;
  logic [NumIdc-1:0][  PrioW-1:0] cache_prio_q;
  logic [NumIdc-1:0][SrcIdxW-1:0] cache_src_d;
  logic [NumIdc-1:0][SrcIdxW-1:0] cache_src_q;
  // IDCs whose emptied cache a rescan is rebuilding (scan_set), IDCs with a walk of their own in
  // progress, a rescan or a read's refresh (walk_set), and the words still to issue for each.
  logic [NumIdc-1:0]              scan_set_d;
  logic [NumIdc-1:0]              scan_set_q;
  logic [NumIdc-1:0]              walk_set_d;
  logic [NumIdc-1:0]              walk_set_q;
  logic [NumIdc-1:0][   RemW-1:0] rem_d;
  logic [NumIdc-1:0][   RemW-1:0] rem_q;
  // A rise anywhere in the domain since k's walk started (the walk may have passed it).
  logic [NumIdc-1:0]              rise_in_walk_d;
  logic [NumIdc-1:0]              rise_in_walk_q;
  // A topi/claimi read of k waits (from its second cycle to its acceptance), and a trigger of k
  // that arrived meanwhile, to be applied after the answer.
  logic [NumIdc-1:0]              hold_d;
  logic [NumIdc-1:0]              hold_q;
  logic [NumIdc-1:0]              defer_d;
  logic [NumIdc-1:0]              defer_q;
  // The cached top is no longer eligible (a 1-of-PadW multiplexer on the live pending bits).
  logic [NumIdc-1:0]              lost;
  logic [NumIdc-1:0]              refresh;
  logic [NumIdc-1:0]              raw_trig;
  logic [NumIdc-1:0]              trig;
  logic [NumIdc-1:0]              restart;

  // A trigger empties the cache and walks every word. A read that cannot be answered in its first
  // cycle refreshes its IDC: a walk over every word that merges into the cache as it is (its
  // sources are eligible), so that every rise before the read reaches it; the walk in progress
  // is enough when no source has become eligible since it started.
  always_comb begin : p_trig
    for (int unsigned k = 0; k < NumIdc; k++) begin
      lost[k] = cache_v_q[k] && !pend_pad[PadIdxW'(cache_src_q[k])];
      refresh[k]  = InDom[k] && rd_start_i[k] && !rd_ready_o[k]
          && (!walk_set_q[k] || rise_in_walk_q[k]);
      raw_trig[k] = InDom[k] && (rescan_all_i || claim_i[k] || lost[k]);
      trig[k] = !hold_q[k] && (raw_trig[k] || defer_q[k]);
      restart[k] = trig[k] || refresh[k];
    end
  end

  always_comb begin : p_hold_next
    for (int unsigned k = 0; k < NumIdc; k++) begin
      hold_d[k]  = InDom[k] && (rd_start_i[k] || hold_q[k]) && !rd_accept_i[k];
      defer_d[k] = hold_q[k] && (raw_trig[k] || defer_q[k]);
    end
  end

  // Issue: the walk has the slot while any IDC has words left; otherwise the dirty words in
  // round-robin order. The walk is circular and never restarts: a trigger of k only resets k's
  // count, so the other IDCs' rescans go on.
  logic [NumWords-1:0] rr_gnt;
  logic [   WordW-1:0] rr_idx;
  logic                rr_valid;
  logic                walk_active;
  logic [   WordW-1:0] walk_ptr_d;
  logic [   WordW-1:0] walk_ptr_q;
  logic                issue_valid;
  logic [   WordW-1:0] issue_word;
  logic [NumWords-1:0] issue_onehot;
  logic [  NumIdc-1:0] issue_last;

  esk_rr_arb #(
      .N(NumWords)
  ) i_dirty_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (dirty_q),
      .ack_i      (rr_valid && !walk_active),
      .gnt_o      (rr_gnt),
      .gnt_idx_o  (rr_idx),
      .gnt_valid_o(rr_valid)
  );

  always_comb begin : p_issue
    walk_active = 1'b0;
    for (int unsigned k = 0; k < NumIdc; k++) begin
      walk_active = walk_active || (rem_q[k] != '0);
    end
    issue_valid = walk_active || rr_valid;
    issue_word  = walk_active ? walk_ptr_q : rr_idx;
    for (int unsigned w = 0; w < NumWords; w++) begin
      issue_onehot[w] = issue_valid && (issue_word == WordW'(w));
    end
    // The word that ends k's walk: the last of its count, unless k's walk starts again now.
    for (int unsigned k = 0; k < NumIdc; k++) begin
      issue_last[k] = walk_active && (rem_q[k] == RemW'(1)) && !restart[k];
    end
  end

  always_comb begin : p_walk_next
    walk_ptr_d = walk_ptr_q;
    if (walk_active) begin
      walk_ptr_d = (walk_ptr_q == LastWord) ? '0 : walk_ptr_q + WordW'(1);
    end
    for (int unsigned k = 0; k < NumIdc; k++) begin
      rem_d[k] = rem_q[k];
      if (restart[k]) begin
        rem_d[k] = RemFull;
      end else if (walk_active && (rem_q[k] != '0)) begin
        rem_d[k] = rem_q[k] - RemW'(1);
      end
      rise_in_walk_d[k] = !restart[k] && (rise_in_walk_q[k] || any_rise);
    end
  end

  always_comb begin : p_dirty_next
    dirty_d = dirty_all & ~issue_onehot;
  end

  // ---------------------------------------------------------------------------------------------
  // Issue stage: word multiplexer and the hart compare of every leaf; the minimum pipeline
  // ---------------------------------------------------------------------------------------------
  logic [NumIdc-1:0][WordBits-1:0] issue_leaf;
  logic [       2:0]               ent_valid;
  logic [       2:0][  NumIdc-1:0] ent_last;
  logic                            res_valid;
  logic [ WordW-1:0]               res_word;
  logic [NumIdc-1:0]               res_acc;
  logic [NumIdc-1:0]               res_last;
  logic [NumIdc-1:0]               res_found;
  logic [NumIdc-1:0][   PrioW-1:0] res_prio;
  logic [NumIdc-1:0][    PosW-1:0] res_pos;

  always_comb begin : p_leaves
    for (int unsigned k = 0; k < NumIdc; k++) begin
      for (int unsigned i = 0; i < WordBits; i++) begin
        issue_leaf[k][i] = pend_w[issue_word][i] && (hart_w[issue_word][i] == IdcW'(k)) && InDom[k];
      end
    end
  end

  esk_idc_tree #(
      .NumIdc(NumIdc),
      .PrioW (PrioW),
      .WordW (WordW)
  ) i_tree (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid),
      .issue_word_i (issue_word),
      .issue_last_i (issue_last),
      .issue_leaf_i (issue_leaf),
      .issue_prio_i (prio_w[issue_word]),
      .trig_i       (trig),
      .restart_i    (restart),
      .ent_valid_o  (ent_valid),
      .ent_last_o   (ent_last),
      .res_valid_o  (res_valid),
      .res_word_o   (res_word),
      .res_acc_o    (res_acc),
      .res_last_o   (res_last),
      .res_found_o  (res_found),
      .res_prio_o   (res_prio),
      .res_pos_o    (res_pos)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage 3: merge into the caches
  // ---------------------------------------------------------------------------------------------
  // The word's minimum replaces the cache when it is strictly better: a lower IPRIO, or the
  // same IPRIO and a lower source number. A trigger empties the cache (the rescan refills it);
  // a held trigger leaves it as it is until the waiting read has its answer.
  always_comb begin : p_cache_next
    for (int unsigned k = 0; k < NumIdc; k++) begin
      logic [SrcIdxW-1:0] new_src;
      logic               better;
      new_src = {res_word, res_pos[k]};
      better = res_valid && res_acc[k] && res_found[k]
          && (!cache_v_q[k] || (res_prio[k] < cache_prio_q[k])
              || ((res_prio[k] == cache_prio_q[k]) && (new_src < cache_src_q[k])));
      cache_v_d[k] = cache_v_q[k];
      cache_prio_d[k] = cache_prio_q[k];
      cache_src_d[k] = cache_src_q[k];
      if (trig[k]) begin
        cache_v_d[k] = 1'b0;
      end else if (better) begin
        cache_v_d[k]    = 1'b1;
        cache_prio_d[k] = res_prio[k];
        cache_src_d[k]  = new_src;
      end
    end
  end

  // k's walk ends when its last word has merged with no new trigger or refresh of k; an emptying
  // rescan ends with it.
  logic [NumIdc-1:0] walk_done;

  always_comb begin : p_scan_set_next
    for (int unsigned k = 0; k < NumIdc; k++) begin
      walk_done[k]  = res_valid && res_last[k] && !restart[k];
      walk_set_d[k] = restart[k] || (walk_set_q[k] && !walk_done[k]);
      scan_set_d[k] = trig[k] || (scan_set_q[k] && !walk_done[k]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read wait: ready from registers
  // ---------------------------------------------------------------------------------------------
  // rdy_q[k]: a topi/claimi read of k may be accepted in this cycle. While a read waits (hold),
  // that is when k's walk has ended; otherwise it needs a quiet domain in the previous cycle
  // (no dirty word, no entry in flight, no walk: every cache is exact for that cycle's
  // eligibility), no walk of k and no trigger of k held in that cycle (defer_d: a read accepted
  // then leaves it to be applied in this cycle, after the cache was read). A claim or
  // configuration pulse of this cycle, which would make the cache stale in the next, also stops
  // a read in its first cycle.
  logic              quiet_now;
  logic [NumIdc-1:0] rdy_d;
  logic [NumIdc-1:0] rdy_q;

  assign quiet_now = (dirty_all == '0) && (ent_valid == '0) && !walk_active;

  always_comb begin : p_rdy_next
    for (int unsigned k = 0; k < NumIdc; k++) begin
      rdy_d[k] = InDom[k] && !walk_set_d[k] && (hold_d[k] || (quiet_now && !defer_d[k]));
    end
  end

  always_comb begin : p_rd_ready
    for (int unsigned k = 0; k < NumIdc; k++) begin
      rd_ready_o[k] = rdy_q[k] && (hold_q[k] || (!claim_i[k] && !rescan_all_i));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // IDC registers, topi, line
  // ---------------------------------------------------------------------------------------------
  logic [NumIdc-1:0]            idel_d;
  logic [NumIdc-1:0]            idel_q;
  logic [NumIdc-1:0]            iforce_d;
  logic [NumIdc-1:0]            iforce_q;
  logic [NumIdc-1:0][PrioW-1:0] ithr_d;
  logic [NumIdc-1:0][PrioW-1:0] ithr_q;

  always_comb begin : p_regs_next
    for (int unsigned k = 0; k < NumIdc; k++) begin
      idel_d[k]   = idel_we_i[k] ? wdata_i[0] : idel_q[k];
      iforce_d[k] = iforce_we_i[k] ? wdata_i[0] : (iforce_q[k] && !iforce_clr_i[k]);
      ithr_d[k]   = ithr_we_i[k] ? wdata_i[PrioW-1:0] : ithr_q[k];
    end
  end

  // topi: the cache when ithreshold is 0 or its IPRIO is below it. The cache is the minimum, so
  // when it fails the threshold every eligible source does: a threshold write needs no rescan.
  logic [NumIdc-1:0] thr_pass;

  always_comb begin : p_topi
    for (int unsigned k = 0; k < NumIdc; k++) begin
      thr_pass[k]     = (ithr_q[k] == '0) || (cache_prio_q[k] < ithr_q[k]);
      topi_valid_o[k] = cache_v_q[k] && thr_pass[k];
      topi_src_o[k]   = topi_valid_o[k] ? SrcW'(cache_src_q[k]) : '0;
      topi_prio_o[k]  = topi_valid_o[k] ? cache_prio_q[k] : '0;
    end
  end

  // Some source is eligible for k (two cycles ago): while none is, the line needs no rescan or
  // drain to end before it falls.
  logic [NumIdc-1:0] any_elig;

  esk_idc_any #(
      .NumWords(NumWords),
      .NumIdc  (NumIdc),
      .IdcW    (IdcW),
      .InDom   (InDom)
  ) i_any (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pend_i(pend_w),
      .hart_i(hart_w),
      .any_o (any_elig)
  );

  // Stable "topi != 0" term of the line (deliv). It rises only from a cache that passes and is
  // still eligible and current (no trigger, held or not); while the IDC is rescanned it holds;
  // when the cache stops passing outside a rescan it falls only after the merge work outstanding
  // at that cycle has drained (a drain snapshot), so a source that was eligible then is never
  // missed. Every hold ends as soon as the summary shows no eligible source for k. The line
  // itself rises from low only on pass_now or iforce: deliv may still be high from a source that
  // is gone (the summary is two cycles late), so it keeps the line up but never raises it.
  logic [NumIdc-1:0] deliv_d;
  logic [NumIdc-1:0] deliv_q;
  logic [NumIdc-1:0] deliv_fall_req;
  logic [NumIdc-1:0] fall_wait_d;
  logic [NumIdc-1:0] fall_wait_q;
  logic [NumIdc-1:0] fall_busy;
  logic [NumIdc-1:0] pass_now;
  logic [NumIdc-1:0] line_hold;
  logic [NumIdc-1:0] deliv_stay;
  logic [NumIdc-1:0] line_up;
  logic [NumIdc-1:0] line_q;

  for (genvar k = 0; k < NumIdc; k++) begin : gen_fall
    esk_idc_snap #(
        .NumWords(NumWords)
    ) i_fall_snap (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .load_i        (deliv_fall_req[k] && !fall_wait_q[k]),
        .issue_valid_i (issue_valid),
        .issue_onehot_i(issue_onehot),
        .dirty_i       (dirty_all),
        .ent_valid_i   (ent_valid),
        .busy_o        (fall_busy[k])
    );
  end

  always_comb begin : p_deliv_fall_req
    for (int unsigned k = 0; k < NumIdc; k++) begin
      pass_now[k]       = topi_valid_o[k] && !raw_trig[k] && !defer_q[k];
      line_hold[k]      = scan_set_q[k] || raw_trig[k] || defer_q[k];
      deliv_fall_req[k] = deliv_q[k] && !pass_now[k] && !line_hold[k];
    end
  end

  always_comb begin : p_deliv_next
    for (int unsigned k = 0; k < NumIdc; k++) begin
      fall_wait_d[k] = deliv_fall_req[k] && fall_busy[k];
      deliv_stay[k]  = deliv_q[k] && any_elig[k] && (line_hold[k] || fall_busy[k]);
      deliv_d[k]     = pass_now[k] || deliv_stay[k];
      line_up[k]     = iforce_q[k] || pass_now[k] || (line_q[k] && deliv_d[k]);
      line_d_o[k]    = InDom[k] && ie_i && idel_q[k] && line_up[k];
    end
  end

  assign idle_o = !walk_active && (walk_set_q == '0) && (dirty_all == '0) && (ent_valid == '0)
                  && (raw_trig == '0) && (defer_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      dirty_q        <= '0;
      walk_ptr_q     <= '0;
      rem_q          <= '0;
      scan_set_q     <= '0;
      walk_set_q     <= '0;
      rise_in_walk_q <= '0;
      hold_q         <= '0;
      defer_q        <= '0;
      rdy_q          <= '0;
      cache_v_q      <= '0;
      cache_prio_q   <= '0;
      cache_src_q    <= '0;
      idel_q         <= '0;
      iforce_q       <= '0;
      ithr_q         <= '0;
      deliv_q        <= '0;
      fall_wait_q    <= '0;
      line_q         <= '0;
    end else begin
      dirty_q        <= dirty_d;
      walk_ptr_q     <= walk_ptr_d;
      rem_q          <= rem_d;
      scan_set_q     <= scan_set_d;
      walk_set_q     <= walk_set_d;
      rise_in_walk_q <= rise_in_walk_d;
      hold_q         <= hold_d;
      defer_q        <= defer_d;
      rdy_q          <= rdy_d;
      cache_v_q      <= cache_v_d;
      cache_prio_q   <= cache_prio_d;
      cache_src_q    <= cache_src_d;
      idel_q         <= idel_d;
      iforce_q       <= iforce_d;
      ithr_q         <= ithr_d;
      deliv_q        <= deliv_d;
      fall_wait_q    <= fall_wait_d;
      line_q         <= line_d_o;
    end
  end

  assign idel_o   = idel_q;
  assign iforce_o = iforce_q;
  assign ithr_o   = ithr_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_idc_dom %m: illegal configuration: %s", CfgError);
    end
    if (NumIdc < 1 || Dom >= Cfg.NumDomains || InDom == '0) begin
      $fatal(1, "esk_idc_dom %m: the domain must exist and have at least one IDC hart");
    end
    if (SrcIdxW < SrcW || (1 << WordW) < NumWords) begin
      $fatal(1, "esk_idc_dom %m: source index wider than the padded word space");
    end
    if (WordBits != 64) begin
      $fatal(1, "esk_idc_dom %m: the min-tree is built for 64-bit words (8 groups of 8)");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Issue and rescan walk: one word at a time, in range; the walk advances one word per cycle
  // while active; a rescan always has words left or its last word in flight; a rescan with no
  // new trigger ends NumWords + 4 cycles after its trigger; a held read's IDC is never triggered.
  a_issue_onehot0 :
  assert property ($onehot0(issue_onehot));
  a_issue_in_range :
  assert property (issue_valid |-> 32'(issue_word) < NumWords);
  a_rr_onehot0 :
  assert property ($onehot0(rr_gnt));
  a_walk_in_range :
  assert property (32'(walk_ptr_q) < NumWords);
  a_walk_advance :
  assert property (walk_active |=> walk_ptr_q == (($past(
      walk_ptr_q
  ) == LastWord) ? '0 : $past(
      walk_ptr_q
  ) + WordW'(1)));
  for (genvar k = 0; k < NumIdc; k++) begin : gen_chk_scan
    a_rem_in_range :
    assert property (32'(rem_q[k]) <= NumWords);
    a_trig_restarts :
    assert property (restart[k] |=> walk_set_q[k] && (rem_q[k] == RemFull));
    a_trig_empties :
    assert property (trig[k] |=> scan_set_q[k] && !cache_v_q[k]);
    a_scan_in_walk :
    assert property (scan_set_q[k] |-> walk_set_q[k]);
    a_refresh_keeps :
    assert property (refresh[k] && !trig[k] && cache_v_q[k] && !lost[k] |=> cache_v_q[k]);
    a_scan_set_served :
    assert property (walk_set_q[k] |-> (rem_q[k] != '0) || (ent_valid[0] && ent_last[0][k])
                     || (ent_valid[1] && ent_last[1][k]) || (ent_valid[2] && ent_last[2][k]));
    a_scan_ends :
    assert property (restart[k] ##1 (!restart[k]) [* (NumWords + 3)] |=> !walk_set_q[k]);
    a_hold_defers :
    assert property (hold_q[k] |-> !trig[k]);
    a_hold_ready :
    assert property (hold_q[k] && !walk_set_q[k] |-> rd_ready_o[k]);
    a_ready_exact :
    assert property (rd_ready_o[k] |-> !walk_set_q[k]);
    // A read accepted in its first cycle finds no trigger of k left over from a read before it.
    a_ready_no_defer :
    assert property (rd_ready_o[k] && !hold_q[k] |-> !defer_q[k]);
  end
  // Caches: a cached source is a real source; IDCs outside the hart set stay empty and idle.
  a_cache_in_range :
  assert property ((cache_v_q & ~InDom) == '0);
  for (genvar k = 0; k < NumIdc; k++) begin : gen_chk_idc
    a_cache_src :
    assert property (cache_v_q[k] |-> (cache_src_q[k] != '0) && (32'(cache_src_q[k]) <= NumSrc));
  end
  a_known_after_reset :
  assert property (!$isunknown(
      {topi_valid_o, rd_ready_o, line_d_o, idle_o, idel_o, iforce_o, ithr_o}
  ));

  // Reference: the exact (IPRIO, source) minimum per IDC over the live inputs, by a loop that
  // exists only in simulation. In a cycle with no rescan, trigger or merge work outstanding, the
  // cache must equal it; deliv never falls while a passing source exists then, never rises
  // without one, and is exact whenever the IDC has no rescan and no drain in progress. The
  // eligibility summary is the same loop's "any source", two cycles late.
  logic [NumIdc-1:0]              shd_v;
  logic [NumIdc-1:0][  PrioW-1:0] shd_prio;
  logic [NumIdc-1:0][SrcIdxW-1:0] shd_src;
  logic [NumIdc-1:0]              shd_pass;
  logic [NumIdc-1:0]              shd_any;
  logic [NumIdc-1:0]              shd_any_q1;
  logic [NumIdc-1:0]              shd_any_q2;
  logic [       1:0]              shd_age_q;

  always_comb begin : p_shadow
    for (int unsigned k = 0; k < NumIdc; k++) begin
      shd_v[k]    = 1'b0;
      shd_prio[k] = '0;
      shd_src[k]  = '0;
      shd_any[k]  = 1'b0;
      for (int unsigned s = 1; s <= NumSrc; s++) begin
        if (InDom[k] && pend_i[s] && (32'(hart_i[s]) == k)) begin
          shd_any[k] = 1'b1;
          if (!shd_v[k] || (prio_i[s] < shd_prio[k])) begin
            shd_v[k]    = 1'b1;
            shd_prio[k] = prio_i[s];
            shd_src[k]  = SrcIdxW'(s);
          end
        end
      end
      shd_pass[k] = shd_v[k] && ((ithr_q[k] == '0) || (shd_prio[k] < ithr_q[k]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_shadow_regs
    if (!rst_ni) begin
      shd_any_q1 <= '0;
      shd_any_q2 <= '0;
      shd_age_q  <= '0;
    end else begin
      shd_any_q1 <= shd_any;
      shd_any_q2 <= shd_any_q1;
      shd_age_q  <= (shd_age_q == 2'd2) ? shd_age_q : shd_age_q + 2'd1;
    end
  end

  logic quiet;
  assign quiet = quiet_now;

  a_any_summary :
  assert property ((shd_age_q == 2'd2) |-> any_elig == shd_any_q2);
  for (genvar k = 0; k < NumIdc; k++) begin : gen_chk_shadow
    a_cache_exact :
    assert property (quiet && !scan_set_q[k] && !raw_trig[k] && !defer_q[k]
                     |-> (cache_v_q[k] == shd_v[k])
                     && (!shd_v[k] || ((cache_prio_q[k] == shd_prio[k])
                                       && (cache_src_q[k] == shd_src[k]))));
    a_deliv_rise_real :
    assert property (!deliv_q[k] && deliv_d[k] |-> shd_pass[k]);
    a_line_rise_real :
    assert property (!line_q[k] && line_d_o[k] |-> (iforce_q[k] || shd_pass[k]));
    a_line_keeps :
    assert property (line_q[k] && ie_i && idel_q[k] && deliv_d[k] |-> line_d_o[k]);
    a_deliv_no_drop_quiet :
    assert property (quiet && deliv_q[k] && shd_pass[k] |-> deliv_d[k]);
    a_deliv_exact_quiet :
    assert property (quiet && !scan_set_q[k] && !raw_trig[k] && !defer_q[k]
                     |-> deliv_d[k] == shd_pass[k]);
  end
`endif

endmodule
`default_nettype wire
