`default_nettype none
// esk_idc_tree: the three-stage minimum pipeline of one direct-mode domain's word engine.
//
// Function: takes one issued 64-source word per cycle (per IDC the eligible leaves, and the
// IPRIO of each source of the word) and gives, three cycles later, per IDC the (IPRIO, position)
// minimum over the word's eligible leaves. Stage 1 registers the leaves and IPRIOs; stage 2
// registers, per IDC and group of eight leaves, the group's minimum (esk_idc_min8); stage 3
// registers, per IDC, the minimum over the eight group minima. Every entry carries per IDC an
// accept bit and a last-word flag: a trigger of IDC k clears k's accept bit in every entry in
// flight (they were read before the trigger), and a trigger or refresh (restart) of k clears
// k's last-word flags, since k's walk starts again.
// Latency: an entry issued in cycle t is the result (res_valid_o) in t + 3. Ties in IPRIO go to
// the lowest position, that is the lowest source number of the word.
// Handshakes: none; one entry per cycle, never stalled.
module esk_idc_tree #(
    parameter  int unsigned NumIdc   = 4,
    parameter  int unsigned PrioW    = 4,
    parameter  int unsigned WordW    = 4,
    // Derived, do not override.
    localparam int unsigned WordBits = esk_pkg::RowBits,
    localparam int unsigned PosW     = $clog2(WordBits)
) (
    input  logic                              clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue: the word, its leaves per IDC and IPRIOs, the IDCs whose walk this word ends
    input  logic                              issue_valid_i,
    input  logic [   WordW-1:0]               issue_word_i,
    input  logic [  NumIdc-1:0]               issue_last_i,
    input  logic [  NumIdc-1:0][WordBits-1:0] issue_leaf_i,
    input  logic [WordBits-1:0][   PrioW-1:0] issue_prio_i,
    // Triggers (empty the cache: entries in flight are not accepted) and restarts (trigger or
    // refresh: last-word flags in flight are cleared) of this cycle
    input  logic [  NumIdc-1:0]               trig_i,
    input  logic [  NumIdc-1:0]               restart_i,
    // Entries in flight, stage 1 in bit 0; last-word flags per stage
    output logic [         2:0]               ent_valid_o,
    output logic [         2:0][  NumIdc-1:0] ent_last_o,
    // Stage 3: the word's minimum per IDC (found, IPRIO, position), accept and last-word flags
    output logic                              res_valid_o,
    output logic [   WordW-1:0]               res_word_o,
    output logic [  NumIdc-1:0]               res_acc_o,
    output logic [  NumIdc-1:0]               res_last_o,
    output logic [  NumIdc-1:0]               res_found_o,
    output logic [  NumIdc-1:0][   PrioW-1:0] res_prio_o,
    output logic [  NumIdc-1:0][    PosW-1:0] res_pos_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = WordBits / GroupSize;
  localparam int unsigned GroupPosW = $clog2(GroupSize);
  // Stage 1 carries no payload through the group tree: one constant bit.
  localparam int unsigned NoPayW = 1;
  localparam logic [GroupSize-1:0][NoPayW-1:0] NoPay = '0;

  // Stage 1 register: the issued word's eligible leaves per IDC and their IPRIO.
  logic                                             s1_v_q;
  logic [  NumIdc-1:0]                              s1_acc_q;
  logic [  NumIdc-1:0]                              s1_last_q;
  logic [   WordW-1:0]                              s1_word_q;
  logic [  NumIdc-1:0][WordBits-1:0]                s1_leaf_q;
  logic [WordBits-1:0][   PrioW-1:0]                s1_prio_q;
  // Stage 2 register: per IDC and group of eight, the group's minimum.
  logic                                             s2_v_q;
  logic [  NumIdc-1:0]                              s2_acc_q;
  logic [  NumIdc-1:0]                              s2_last_q;
  logic [   WordW-1:0]                              s2_word_q;
  logic [  NumIdc-1:0][  Groups-1:0]                s2_gv_d;
  logic [  NumIdc-1:0][  Groups-1:0]                s2_gv_q;
  logic [  NumIdc-1:0][  Groups-1:0][    PrioW-1:0] s2_gprio_d;
  logic [  NumIdc-1:0][  Groups-1:0][    PrioW-1:0] s2_gprio_q;
  logic [  NumIdc-1:0][  Groups-1:0][GroupPosW-1:0] s2_gpos_d;
  logic [  NumIdc-1:0][  Groups-1:0][GroupPosW-1:0] s2_gpos_q;
  // Stage 3 register: per IDC the word's minimum.
  logic                                             s3_v_q;
  logic [  NumIdc-1:0]                              s3_acc_q;
  logic [  NumIdc-1:0]                              s3_last_q;
  logic [   WordW-1:0]                              s3_word_q;
  logic [  NumIdc-1:0]                              s3_rv_d;
  logic [  NumIdc-1:0]                              s3_rv_q;
  logic [  NumIdc-1:0][   PrioW-1:0]                s3_rprio_d;
  logic [  NumIdc-1:0][   PrioW-1:0]                s3_rprio_q;
  logic [  NumIdc-1:0][    PosW-1:0]                s3_rpos_d;
  logic [  NumIdc-1:0][    PosW-1:0]                s3_rpos_q;

  // Stage 1: eight groups of eight leaves per IDC.
  for (genvar k = 0; k < NumIdc; k++) begin : gen_s1_idc
    for (genvar g = 0; g < Groups; g++) begin : gen_group
      logic [NoPayW-1:0] unused_pay;

      esk_idc_min8 #(
          .PrioW(PrioW),
          .PayW (NoPayW)
      ) i_min (
          .valid_i(s1_leaf_q[k][g*GroupSize+:GroupSize]),
          .prio_i (s1_prio_q[g*GroupSize+:GroupSize]),
          .pay_i  (NoPay),
          .valid_o(s2_gv_d[k][g]),
          .prio_o (s2_gprio_d[k][g]),
          .pos_o  (s2_gpos_d[k][g]),
          .pay_o  (unused_pay)
      );
    end
  end

  // Stage 2: the eight group minima per IDC; the group is the high part of the position.
  for (genvar k = 0; k < NumIdc; k++) begin : gen_s2_idc
    logic [GroupPosW-1:0] grp;
    logic [GroupPosW-1:0] low;

    esk_idc_min8 #(
        .PrioW(PrioW),
        .PayW (GroupPosW)
    ) i_min (
        .valid_i(s2_gv_q[k]),
        .prio_i (s2_gprio_q[k]),
        .pay_i  (s2_gpos_q[k]),
        .valid_o(s3_rv_d[k]),
        .prio_o (s3_rprio_d[k]),
        .pos_o  (grp),
        .pay_o  (low)
    );

    assign s3_rpos_d[k] = {grp, low};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pipe_ctrl_regs
    if (!rst_ni) begin
      s1_v_q    <= 1'b0;
      s1_acc_q  <= '0;
      s1_last_q <= '0;
      s2_v_q    <= 1'b0;
      s2_acc_q  <= '0;
      s2_last_q <= '0;
      s3_v_q    <= 1'b0;
      s3_acc_q  <= '0;
      s3_last_q <= '0;
    end else begin
      s1_v_q    <= issue_valid_i;
      s1_acc_q  <= ~trig_i;
      s1_last_q <= issue_last_i;
      s2_v_q    <= s1_v_q;
      s2_acc_q  <= s1_acc_q & ~trig_i;
      s2_last_q <= s1_last_q & ~restart_i;
      s3_v_q    <= s2_v_q;
      s3_acc_q  <= s2_acc_q & ~trig_i;
      s3_last_q <= s2_last_q & ~restart_i;
    end
  end

  // Datapath: loaded only with a valid entry.
  always_ff @(posedge clk_i) begin : p_pipe_data_regs
    if (issue_valid_i) begin
      s1_word_q <= issue_word_i;
      s1_leaf_q <= issue_leaf_i;
      s1_prio_q <= issue_prio_i;
    end
    if (s1_v_q) begin
      s2_word_q  <= s1_word_q;
      s2_gv_q    <= s2_gv_d;
      s2_gprio_q <= s2_gprio_d;
      s2_gpos_q  <= s2_gpos_d;
    end
    if (s2_v_q) begin
      s3_word_q  <= s2_word_q;
      s3_rv_q    <= s3_rv_d;
      s3_rprio_q <= s3_rprio_d;
      s3_rpos_q  <= s3_rpos_d;
    end
  end

  assign ent_valid_o = {s3_v_q, s2_v_q, s1_v_q};
  assign ent_last_o  = {s3_last_q, s2_last_q, s1_last_q};
  assign res_valid_o = s3_v_q;
  assign res_word_o  = s3_word_q;
  assign res_acc_o   = s3_acc_q;
  assign res_last_o  = s3_last_q;
  assign res_found_o = s3_rv_q;
  assign res_prio_o  = s3_rprio_q;
  assign res_pos_o   = s3_rpos_q;

  initial begin : p_param_check
    if (NumIdc < 1 || PrioW < 1 || WordW < 1) begin
      $fatal(1, "esk_idc_tree %m: NumIdc, PrioW and WordW must be at least 1");
    end
    if (WordBits != Groups * GroupSize || Groups != GroupSize) begin
      $fatal(1, "esk_idc_tree %m: the tree is built for 64-bit words (8 groups of 8)");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Flags in flight: an IDC's last-word flag is carried by one entry at most and only by a
  // valid one; a trigger leaves no accept bit of its IDC in the next cycle's entries.
  for (genvar k = 0; k < NumIdc; k++) begin : gen_chk_idc
    a_one_last_in_flight :
    assert property ($onehot0(
        {s1_v_q && s1_last_q[k], s2_v_q && s2_last_q[k], s3_v_q && s3_last_q[k]}
    ));
    a_trig_clears_acc :
    assert property (trig_i[k] |=> !s1_acc_q[k] && !s2_acc_q[k] && !s3_acc_q[k]);
  end
  a_known_after_reset :
  assert property (!$isunknown({ent_valid_o, res_valid_o}));
  a_res_known :
  assert property (res_valid_o |-> !$isunknown({res_acc_o, res_last_o, res_found_o}));
`endif

endmodule
`default_nettype wire
