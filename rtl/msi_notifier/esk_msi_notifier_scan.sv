`default_nettype none
// esk_msi_notifier_scan: round-robin scan of one domain's eligible sources.
// Function: the eligible vector is pend_i & ~mask_i (mask_i: sources in the notifier's pipeline
// or in flight, and held sources), cut into 64-bit words. Stage A registers, per word, its OR
// and its lowest set bit, and for the round-robin pointer's word the lowest set bit above the
// pointer. Stage B takes the first eligible source after the pointer in cyclic order (the
// pointer's word above the pointer, else the lowest word above the pointer's word, else the
// lowest word: wrap-around), registers it as the domain's candidate and moves the pointer to it.
// Stage A reads registers only (the mask includes the candidate register). A summary built in
// the cycle of a choice is older than that choice, so stage B makes no choice in the cycle after
// one: every summary it uses matches its pointer and mask, the scan is an exact round robin
// over sources, and a source that stays eligible is chosen before any other source of the
// domain is chosen twice. One choice per domain every two cycles at most.
// Staleness: cand_ok_o is low once a configuration change of the candidate (src_cfg of its
// source, dom_cfg of the domain) was seen from the cycle of its summary (hit_prev_*, last
// cycle's pulses) on. A stale candidate that is not locked is dropped, and its source is scanned
// again; a locked one (presented to the target read port) stays until take_i.
// Latency: pend_i rising in cycle t: summary at the end of t, candidate registered at the end
// of t + 1, cand_valid_o in t + 2.
// Handshakes: cand_valid_o/take_i (take_i only while cand_valid_o); lock_i keeps the candidate.
// choose_o/choose_src_o and drop_o report this cycle's choice and drop (combinational).
module esk_msi_notifier_scan #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources,
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg)
) (
    input  logic                clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Eligibility of the domain (APLIC) and the notifier's mask
    input  logic [NumSources:0] pend_i,
    input  logic [NumSources:0] mask_i,
    // Configuration-change pulses of this cycle and of the previous cycle
    input  logic                hit_src_valid_i,
    input  logic [    SrcW-1:0] hit_src_i,
    input  logic                hit_dom_i,
    input  logic                hit_prev_src_valid_i,
    input  logic [    SrcW-1:0] hit_prev_src_i,
    input  logic                hit_prev_dom_i,
    // Candidate
    output logic                cand_valid_o,
    output logic [    SrcW-1:0] cand_src_o,
    output logic                cand_ok_o,
    input  logic                take_i,                // launched this cycle
    input  logic                lock_i,                // presented and not yet accepted: keep it
    // Choice and drop of this cycle, for the notifier's registered mask of busy sources
    output logic                choose_o,
    output logic [    SrcW-1:0] choose_src_o,
    output logic                drop_o,
    // Status: the last summary holds an eligible source
    output logic                any_o
);

  localparam int unsigned WordBits = esk_pkg::RowBits;
  localparam int unsigned BitW = $clog2(WordBits);
  localparam int unsigned NumWords = esk_pkg::src_words(Cfg);
  localparam int unsigned WordW = esk_pkg::src_word_w(Cfg);
  localparam int unsigned PadW = NumWords * WordBits;

  // Stage B: a choice this cycle, and in the previous cycle.
  logic                              choose;
  logic                              chose_q;
  logic [   WordW-1:0]               pick_word;
  logic [    BitW-1:0]               pick_bit;
  logic [   WordW-1:0]               ptr_word_d;
  logic [   WordW-1:0]               ptr_word_q;
  logic [    BitW-1:0]               ptr_bit_d;
  logic [    BitW-1:0]               ptr_bit_q;

  // ---------------------------------------------------------------------------------------------
  // Stage A: per-word OR and lowest set bit; the pointer's word above the pointer
  // ---------------------------------------------------------------------------------------------
  logic [    PadW-1:0]               pend_pad;
  logic [    PadW-1:0]               mask_pad;
  logic [NumWords-1:0][WordBits-1:0] elig_word;
  logic [NumWords-1:0]               all_any_d;
  logic [NumWords-1:0]               all_any_q;
  logic [NumWords-1:0][    BitW-1:0] all_first_d;
  logic [NumWords-1:0][    BitW-1:0] all_first_q;
  logic                              hi_any_d;
  logic                              hi_any_q;
  logic [    BitW-1:0]               hi_first_d;
  logic [    BitW-1:0]               hi_first_q;
  logic [WordBits-1:0]               ptr_word_bits;
  logic [WordBits-1:0]               above_ptr_bit;

  always_comb begin : p_pad
    pend_pad               = '0;
    mask_pad               = '0;
    pend_pad[NumSources:0] = pend_i;
    mask_pad[NumSources:0] = mask_i;
  end

  // Eligible sources, from registers only. The source chosen in this cycle is not masked here:
  // it is the candidate from the next cycle on, and then part of mask_i; stage B does not use
  // this cycle's summary (see chose_q).
  always_comb begin : p_elig
    for (int unsigned w = 0; w < NumWords; w++) begin
      for (int unsigned b = 0; b < WordBits; b++) begin
        elig_word[w][b] = pend_pad[w*WordBits+b] & ~mask_pad[w*WordBits+b];
      end
    end
    elig_word[0][0] = 1'b0;  // no source 0
  end

  for (genvar w = 0; w < NumWords; w++) begin : gen_word
    logic [WordBits-1:0] unused_onehot;
    esk_first_set #(
        .Width(WordBits)
    ) i_first (
        .in_i    (elig_word[w]),
        .valid_o (all_any_d[w]),
        .idx_o   (all_first_d[w]),
        .onehot_o(unused_onehot)
    );
  end

  // The pointer's word above the pointer (the pointer register: a summary is used only when no
  // choice was made in its cycle, so the pointer is still the same then).
  always_comb begin : p_ptr_word
    ptr_word_bits = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (ptr_word_q == WordW'(w)) begin
        ptr_word_bits = elig_word[w];
      end
    end
    for (int unsigned b = 0; b < WordBits; b++) begin
      above_ptr_bit[b] = BitW'(b) > ptr_bit_q;
    end
  end

  logic [WordBits-1:0] unused_hi_onehot;
  esk_first_set #(
      .Width(WordBits)
  ) i_first_hi (
      .in_i    (ptr_word_bits & above_ptr_bit),
      .valid_o (hi_any_d),
      .idx_o   (hi_first_d),
      .onehot_o(unused_hi_onehot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_summary_reg
    if (!rst_ni) begin
      all_any_q <= '0;
      hi_any_q  <= 1'b0;
    end else begin
      all_any_q <= all_any_d;
      hi_any_q  <= hi_any_d;
    end
  end

  // Datapath: the lowest set bits, loaded when their word has one.
  for (genvar w = 0; w < NumWords; w++) begin : gen_first_reg
    always_ff @(posedge clk_i) begin : p_first_reg
      if (all_any_d[w]) begin
        all_first_q[w] <= all_first_d[w];
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_hi_first_reg
    if (hi_any_d) begin
      hi_first_q <= hi_first_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage B: round-robin choice, candidate register
  // ---------------------------------------------------------------------------------------------
  logic [NumWords-1:0] hi_req;
  logic                hi_valid;
  logic [   WordW-1:0] hi_word;
  logic                all_valid;
  logic [   WordW-1:0] all_word;
  logic [NumWords-1:0] unused_hi_word_onehot;
  logic [NumWords-1:0] unused_all_word_onehot;
  logic [    SrcW-1:0] pick_src;
  logic                cand_valid_d;
  logic                cand_valid_q;
  logic                cand_ok_d;
  logic                cand_ok_q;
  logic [    SrcW-1:0] cand_src_q;
  logic                cand_free;
  logic                cand_drop;

  // Words with an eligible source after the pointer.
  always_comb begin : p_hi_req
    for (int unsigned w = 0; w < NumWords; w++) begin
      hi_req[w] = ((WordW'(w) > ptr_word_q) & all_any_q[w]) |
          ((WordW'(w) == ptr_word_q) & hi_any_q);
    end
  end

  esk_first_set #(
      .Width(NumWords)
  ) i_first_hi_word (
      .in_i    (hi_req),
      .valid_o (hi_valid),
      .idx_o   (hi_word),
      .onehot_o(unused_hi_word_onehot)
  );

  esk_first_set #(
      .Width(NumWords)
  ) i_first_all_word (
      .in_i    (all_any_q),
      .valid_o (all_valid),
      .idx_o   (all_word),
      .onehot_o(unused_all_word_onehot)
  );

  always_comb begin : p_pick
    pick_word = hi_valid ? hi_word : all_word;
    pick_bit  = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (pick_word == WordW'(w)) begin
        pick_bit = all_first_q[w];
      end
    end
    if (hi_valid && (hi_word == ptr_word_q)) begin
      pick_bit = hi_first_q;
    end
    pick_src = SrcW'({pick_word, pick_bit});
  end

  // A stale candidate leaves unless it is presented to the target read port.
  assign cand_drop = cand_valid_q & ~cand_ok_q & ~lock_i & ~take_i;
  assign cand_free = ~cand_valid_q | take_i | cand_drop;
  // The summary of the cycle after a choice predates that choice: no choice then.
  assign choose    = cand_free & all_valid & ~chose_q;

  always_comb begin : p_cand_next
    cand_valid_d = cand_valid_q & ~take_i & ~cand_drop;
    cand_ok_d    = cand_ok_q & ~(hit_src_valid_i & (hit_src_i == cand_src_q)) & ~hit_dom_i;
    ptr_word_d   = ptr_word_q;
    ptr_bit_d    = ptr_bit_q;
    if (choose) begin
      cand_valid_d = 1'b1;
      cand_ok_d    = ~(hit_src_valid_i & (hit_src_i == pick_src)) & ~hit_dom_i &
          ~(hit_prev_src_valid_i & (hit_prev_src_i == pick_src)) & ~hit_prev_dom_i;
      ptr_word_d = pick_word;
      ptr_bit_d = pick_bit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      chose_q      <= 1'b0;
      cand_valid_q <= 1'b0;
      cand_ok_q    <= 1'b0;
      ptr_word_q   <= '0;
      ptr_bit_q    <= '0;
    end else begin
      chose_q      <= choose;
      cand_valid_q <= cand_valid_d;
      cand_ok_q    <= cand_ok_d;
      ptr_word_q   <= ptr_word_d;
      ptr_bit_q    <= ptr_bit_d;
    end
  end

  // Datapath: the candidate's source number, loaded with a choice.
  always_ff @(posedge clk_i) begin : p_cand_src_reg
    if (choose) begin
      cand_src_q <= pick_src;
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_src_o   = cand_src_q;
  assign cand_ok_o    = cand_ok_q;
  assign any_o        = |all_any_q;
  assign choose_o     = choose;
  assign choose_src_o = pick_src;
  assign drop_o       = cand_drop;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_scan %m: illegal configuration: %s", CfgError);
    end
    if (WordW + BitW < SrcW) begin
      $fatal(1, "esk_msi_notifier_scan %m: word and bit fields do not cover a source number");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The choice is a source of the summary: a set word, and its lowest or above-pointer bit.
  a_pick_word_set :
  assert property (choose |-> all_any_q[pick_word]);
  a_pick_in_range :
  assert property (choose |-> (pick_src != '0) && (32'(pick_src) <= NumSources));
  a_take_needs_cand :
  assert property (take_i |-> cand_valid_q);
  // A candidate stays, with its source, until taken or dropped; a locked one is not dropped.
  a_cand_stable :
  assert property (cand_valid_q && !take_i && !cand_drop |=> cand_valid_q && $stable(cand_src_q));
  a_lock_keeps :
  assert property (cand_valid_q && lock_i && !take_i |=> cand_valid_q && $stable(cand_src_q));
  // No choice from a summary older than the previous choice.
  a_no_back_to_back_choice :
  assert property (choose |=> !choose);
  a_pointer_in_range :
  assert property (32'(ptr_word_q) < NumWords);
  a_known :
  assert property (!$isunknown({cand_valid_o, cand_ok_o, any_o}));
  a_cand_known :
  assert property (cand_valid_o |-> !$isunknown(cand_src_o));
`endif

endmodule
`default_nettype wire
