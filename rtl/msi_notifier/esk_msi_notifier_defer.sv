`default_nettype none
// esk_msi_notifier_defer: the MSI notifier's deferred set and its round-robin release.
// Function: one register bit per source whose external message found no free external entry
// (defer_i). A deferred source is released when it is eligible in no domain or its src_cfg_wr
// comes (keep_i low), by a dom_cfg_wr of any domain (clear_all_i), and one at a time per ended
// external entry (freed_i): each end owes one release, and the owed releases take the deferred
// sources in round-robin order after the last one released, so a freed entry costs one launch
// and not one per deferred source. A release is also owed after RetryCycles cycles with an
// entry free (room_i), a source deferred and no release owed, so no source stays deferred while
// room is left unused (a released source that left the scan without taking the entry).
// Structure: a three-stage picker over the registered set: P1 per 64-bit word the lowest set
// bit and the lowest set bit above the pointer, registered; P2 the first word after the pointer
// in cyclic order, the source registered; P3 its one-hot decode and its pointer mask,
// registered. A release clears the P3 source if it is still deferred and moves the pointer;
// the picker then refills for three cycles.
// Latency: a release in cycle t changes defer_o in t + 1; releases are at least four cycles
// apart.
// Handshakes: none; every input is a one-cycle event or a level.
module esk_msi_notifier_defer #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources,
    localparam int unsigned       NumExt     = Cfg.AxiMstOutstanding
) (
    input  logic                clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue stage: defer the source selected by defer_onehot_i
    input  logic                defer_i,
    input  logic [NumSources:0] defer_onehot_i,
    // Release events: keep_i low releases the source; clear_all_i releases every source
    input  logic [NumSources:0] keep_i,
    input  logic                clear_all_i,
    // External entries: one ended in this cycle; an entry is free (registered)
    input  logic                freed_i,
    input  logic                room_i,
    // The deferred set
    output logic [NumSources:0] defer_o,
    output logic                release_o        // a source is released by the round robin
);

  localparam int unsigned WordBits = esk_pkg::RowBits;
  localparam int unsigned BitW = $clog2(WordBits);
  localparam int unsigned NumWords = esk_pkg::src_words(Cfg);
  localparam int unsigned WordW = esk_pkg::src_word_w(Cfg);
  localparam int unsigned PadW = NumWords * WordBits;
  localparam int unsigned SrcW = esk_pkg::src_w(Cfg);
  localparam int unsigned OwedW = $clog2(NumExt + 1);
  localparam int unsigned RetryCycles = 16;
  localparam int unsigned RetryW = $clog2(RetryCycles);

  logic [NumSources:0]           defer_d;
  logic [NumSources:0]           defer_q;
  logic [NumSources:0]           above_d;  // sources above the pointer
  logic [NumSources:0]           above_q;
  logic                          release_now;

  // ---------------------------------------------------------------------------------------------
  // P1: per word the lowest deferred source, and the lowest above the pointer
  // ---------------------------------------------------------------------------------------------
  logic [    PadW-1:0]           all_pad;
  logic [    PadW-1:0]           hi_pad;
  logic [NumWords-1:0]           all_any_d;
  logic [NumWords-1:0]           all_any_q;
  logic [NumWords-1:0][BitW-1:0] all_first_d;
  logic [NumWords-1:0][BitW-1:0] all_first_q;
  logic [NumWords-1:0]           hi_any_d;
  logic [NumWords-1:0]           hi_any_q;
  logic [NumWords-1:0][BitW-1:0] hi_first_d;
  logic [NumWords-1:0][BitW-1:0] hi_first_q;

  always_comb begin : p_pad
    all_pad               = '0;
    hi_pad                = '0;
    all_pad[NumSources:0] = defer_q;
    hi_pad[NumSources:0]  = defer_q & above_q;
  end

  for (genvar w = 0; w < NumWords; w++) begin : gen_word
    logic [WordBits-1:0] unused_all_onehot;
    logic [WordBits-1:0] unused_hi_onehot;
    esk_first_set #(
        .Width(WordBits)
    ) i_first_all (
        .in_i    (all_pad[w*WordBits+:WordBits]),
        .valid_o (all_any_d[w]),
        .idx_o   (all_first_d[w]),
        .onehot_o(unused_all_onehot)
    );
    esk_first_set #(
        .Width(WordBits)
    ) i_first_hi (
        .in_i    (hi_pad[w*WordBits+:WordBits]),
        .valid_o (hi_any_d[w]),
        .idx_o   (hi_first_d[w]),
        .onehot_o(unused_hi_onehot)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // P2: the first word with a source above the pointer, else the first word with one
  // ---------------------------------------------------------------------------------------------
  logic                hi_word_valid;
  logic [   WordW-1:0] hi_word;
  logic                all_word_valid;
  logic [   WordW-1:0] all_word;
  logic [NumWords-1:0] unused_hi_word_onehot;
  logic [NumWords-1:0] unused_all_word_onehot;
  logic                pick_valid_d;
  logic                pick_valid_q;
  logic [    SrcW-1:0] pick_src_d;
  logic [    SrcW-1:0] pick_src_q;

  esk_first_set #(
      .Width(NumWords)
  ) i_hi_word (
      .in_i    (hi_any_q),
      .valid_o (hi_word_valid),
      .idx_o   (hi_word),
      .onehot_o(unused_hi_word_onehot)
  );

  esk_first_set #(
      .Width(NumWords)
  ) i_all_word (
      .in_i    (all_any_q),
      .valid_o (all_word_valid),
      .idx_o   (all_word),
      .onehot_o(unused_all_word_onehot)
  );

  always_comb begin : p_pick
    pick_valid_d = hi_word_valid | all_word_valid;
    if (hi_word_valid) begin
      pick_src_d = SrcW'({hi_word, hi_first_q[hi_word]});
    end else begin
      pick_src_d = SrcW'({all_word, all_first_q[all_word]});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P3: one-hot of the picked source and the pointer mask it would leave
  // ---------------------------------------------------------------------------------------------
  logic                cand_valid_q;
  logic [NumSources:0] cand_onehot_d;
  logic [NumSources:0] cand_onehot_q;
  logic [NumSources:0] cand_above_d;
  logic [NumSources:0] cand_above_q;

  always_comb begin : p_decode
    for (int unsigned i = 0; i <= NumSources; i++) begin
      cand_onehot_d[i] = pick_src_q == SrcW'(i);
      cand_above_d[i]  = SrcW'(i) > pick_src_q;
    end
  end

  // A release makes the three picker stages stale: each holds a value computed before it, so
  // each stage's value is valid again only once it has been recomputed after the release.
  logic [2:0] stage_valid_d;
  logic [2:0] stage_valid_q;

  always_comb begin : p_stage_valid
    stage_valid_d[0] = ~release_now;
    stage_valid_d[1] = stage_valid_q[0] & ~release_now;
    stage_valid_d[2] = stage_valid_q[1] & ~release_now;
  end

  // ---------------------------------------------------------------------------------------------
  // Owed releases and the retry timer
  // ---------------------------------------------------------------------------------------------
  logic [ OwedW-1:0] owed_d;
  logic [ OwedW-1:0] owed_q;
  logic [RetryW-1:0] retry_d;
  logic [RetryW-1:0] retry_q;
  logic              retry_due;
  logic              any_deferred;
  logic              cand_deferred;

  assign any_deferred  = |defer_q;
  assign cand_deferred = |(defer_q & cand_onehot_q);
  assign release_now   = (owed_q != '0) & stage_valid_q[2] & cand_valid_q & cand_deferred;
  assign retry_due     = room_i & any_deferred & (owed_q == '0);

  always_comb begin : p_owed_next
    logic [OwedW:0] sum;
    sum = (OwedW + 1)'(owed_q) + (OwedW + 1)'(freed_i) + (OwedW + 1)'(retry_q ==
                                                                    RetryW'(RetryCycles - 1));
    sum = sum - (OwedW + 1)'(release_now);
    owed_d = (sum > (OwedW + 1)'(NumExt)) ? OwedW'(NumExt) : OwedW'(sum);
    // Nothing left to release: the owed count ends (a later deferral finds every entry busy).
    if (!any_deferred && !defer_i) begin
      owed_d = '0;
    end
    retry_d = (retry_due && !release_now) ? retry_q + RetryW'(1) : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // The deferred set and the pointer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_defer_next
    defer_d = clear_all_i ? '0 : (defer_q & keep_i);
    above_d = above_q;
    if (release_now) begin
      defer_d = defer_d & ~cand_onehot_q;
      above_d = cand_above_q;
    end
    if (defer_i) begin
      defer_d = defer_d | defer_onehot_i;
    end
    defer_d[0] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      defer_q       <= '0;
      above_q       <= '0;
      all_any_q     <= '0;
      hi_any_q      <= '0;
      pick_valid_q  <= 1'b0;
      cand_valid_q  <= 1'b0;
      stage_valid_q <= '0;
      owed_q        <= '0;
      retry_q       <= '0;
    end else begin
      defer_q       <= defer_d;
      above_q       <= above_d;
      all_any_q     <= all_any_d;
      hi_any_q      <= hi_any_d;
      pick_valid_q  <= pick_valid_d;
      cand_valid_q  <= pick_valid_q;
      stage_valid_q <= stage_valid_d;
      owed_q        <= owed_d;
      retry_q       <= retry_d;
    end
  end

  // Datapath: the picker's indices and the candidate, loaded every cycle (their valid flags
  // are reset).
  always_ff @(posedge clk_i) begin : p_data_reg
    all_first_q   <= all_first_d;
    hi_first_q    <= hi_first_d;
    pick_src_q    <= pick_src_d;
    cand_onehot_q <= cand_onehot_d;
    cand_above_q  <= cand_above_d;
  end

  assign defer_o   = defer_q;
  assign release_o = release_now;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_defer %m: illegal configuration: %s", CfgError);
    end
    if (PadW < NumSources + 1 || (1 << SrcW) < PadW) begin
      $fatal(1, "esk_msi_notifier_defer %m: source words do not cover the sources");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A release names one deferred source; the owed count stays within the entries.
  a_release_deferred :
  assert property (release_now |-> $onehot(cand_onehot_q) && (cand_onehot_q & ~defer_q) == '0);
  a_owed_bound :
  assert property (32'(owed_q) <= NumExt);
  // One release per owed end: no release while none is owed.
  a_release_owed :
  assert property (release_now |-> owed_q != '0);
  // A free entry and a deferred source lead to a release or to the deferred set emptying
  // within a bound (the retry timer), so no source waits for room that is there.
  a_no_stranding :
  assert property (room_i && any_deferred |-> ##[0:RetryCycles + 8]
                   (release_now || !any_deferred || !room_i));
  a_known :
  assert property (!$isunknown({defer_o, release_o, owed_q}));
`endif

endmodule
`default_nettype wire
