`default_nettype none
// esk_file_bank_sched: issue choice of one interrupt-file bank.
//
// Function: grants at most one operation per cycle into S1 (the read of the eip and eie rows)
// while the bank's port is free (slot_free_i: no init sweep and no eviction in this cycle).
// Order: a held claim; a CSR operation that has waited CsrWaitLimit cycles (its starvation
// guard); set traffic that has waited SetWaitLimit cycles (the set starvation guard); a rescan
// read; set traffic, the heads of the port-0 and port-1 queues, round-robin when both wait; a
// CSR operation when nothing above waits. No set issues while a claim is held: a claim's place
// among the sets of its row is fixed when the bank captures it (the claim issues from the next
// cycle).
// A CSR operation is eligible only while csr_allowed_i is high (the bank's response buffer is
// free); its wait counter runs while it is pending, eligible or not. guard_active_o (a guard has
// fired) tells the bank to capture no new claim until the guarded operation has issued.
// Latency: grants are combinational from the requests and three registers (the round-robin
// pointer and the two wait counters): a few gate levels from a request to the RAM address.
// Handshakes: a grant pops the granted source in the same cycle; gnt_*_o are one-hot0 and
// issue_o is their OR.
module esk_file_bank_sched #(
    parameter int unsigned CsrWaitLimit = 32,
    parameter int unsigned SetWaitLimit = 8
) (
    input  logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Bank port state
    input  logic slot_free_i,
    // Pending operations
    input  logic claim_valid_i,   // a claim is held
    input  logic rescan_valid_i,
    input  logic set0_valid_i,
    input  logic set1_valid_i,
    input  logic csr_valid_i,
    input  logic csr_allowed_i,
    // Grants
    output logic gnt_claim_o,
    output logic gnt_rescan_o,
    output logic gnt_set0_o,
    output logic gnt_set1_o,
    output logic gnt_csr_o,
    output logic issue_o,
    // A starvation guard has fired: capture no new claim
    output logic guard_active_o
);

  localparam int unsigned WaitW = $clog2(CsrWaitLimit + 1);
  localparam int unsigned NumSetPorts = 2;  // port 0 (aperture) and port 1 (direct channel)
  localparam int unsigned SetWaitW = $clog2(SetWaitLimit + 1);

  logic [      WaitW-1:0] csr_wait_d;
  logic [      WaitW-1:0] csr_wait_q;
  logic [   SetWaitW-1:0] set_wait_d;
  logic [   SetWaitW-1:0] set_wait_q;
  logic                   csr_ready;
  logic                   csr_urgent;
  logic                   set_urgent;
  logic                   set_any;
  logic                   set_eligible;
  logic                   set_issue;
  logic [NumSetPorts-1:0] set_req;
  logic [NumSetPorts-1:0] set_gnt;

  assign csr_ready      = csr_valid_i & csr_allowed_i;
  // The counters saturate at their limits, so these are compares against constants.
  assign csr_urgent     = csr_ready & (csr_wait_q == WaitW'(CsrWaitLimit));
  assign set_any        = set0_valid_i | set1_valid_i;
  // From the register alone (a set that has waited is still queued: only a grant pops it), so
  // the bank's claim ready depends on no input valid.
  assign set_urgent     = set_wait_q == SetWaitW'(SetWaitLimit);
  assign guard_active_o = set_urgent | csr_urgent;
  // Sets wait behind a held claim.
  assign set_eligible   = set_any & ~claim_valid_i;

  always_comb begin : p_grant
    gnt_claim_o = slot_free_i & claim_valid_i;
    gnt_csr_o    = slot_free_i & ~claim_valid_i & csr_ready
                 & (csr_urgent | ~(rescan_valid_i | set_eligible));
    set_issue = slot_free_i & ~claim_valid_i & ~csr_urgent & set_eligible & (set_urgent | ~rescan_valid_i);
    gnt_rescan_o = slot_free_i & ~claim_valid_i & ~csr_urgent & rescan_valid_i
                 & ~(set_eligible & set_urgent);
    gnt_set0_o = set_issue & set_gnt[0];
    gnt_set1_o = set_issue & set_gnt[1];
    issue_o = gnt_claim_o | gnt_csr_o | gnt_rescan_o | set_issue;
  end

  assign set_req = {set1_valid_i, set0_valid_i};

  // Port 0 and port 1 alternate when both wait; the pointer moves only when a set issues. The
  // index and valid outputs are not needed; the house style leaves unused outputs open.
  /* verilator lint_off PINCONNECTEMPTY */
  esk_rr_arb #(
      .N(NumSetPorts)
  ) i_set_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (set_req),
      .ack_i      (set_issue),
      .gnt_o      (set_gnt),
      .gnt_idx_o  (),
      .gnt_valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cycles the pending CSR operation has waited without a grant, saturating at the limit.
  always_comb begin : p_csr_wait_next
    csr_wait_d = csr_wait_q;
    if (!csr_valid_i || gnt_csr_o) begin
      csr_wait_d = '0;
    end else if (csr_wait_q != WaitW'(CsrWaitLimit)) begin
      csr_wait_d = csr_wait_q + WaitW'(1);
    end
  end

  // Cycles set traffic has waited without a set issuing, saturating at the limit.
  always_comb begin : p_set_wait_next
    set_wait_d = set_wait_q;
    if (!set_any || set_issue) begin
      set_wait_d = '0;
    end else if (set_wait_q != SetWaitW'(SetWaitLimit)) begin
      set_wait_d = set_wait_q + SetWaitW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      csr_wait_q <= '0;
      set_wait_q <= '0;
    end else begin
      csr_wait_q <= csr_wait_d;
      set_wait_q <= set_wait_d;
    end
  end

  initial begin : p_param_check
    if (CsrWaitLimit < 1) begin
      $fatal(1, "esk_file_bank_sched %m: CsrWaitLimit must be at least 1");
    end
    if (SetWaitLimit < 1) begin
      $fatal(1, "esk_file_bank_sched %m: SetWaitLimit must be at least 1");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_grant_onehot0 :
  assert property ($onehot0({gnt_claim_o, gnt_rescan_o, gnt_set0_o, gnt_set1_o, gnt_csr_o}));
  a_issue_is_or :
  assert property (issue_o == (gnt_claim_o | gnt_rescan_o | gnt_set0_o | gnt_set1_o | gnt_csr_o));
  a_grant_needs_slot :
  assert property (issue_o |-> slot_free_i);
  a_grant_needs_request :
  assert property ((gnt_claim_o |-> claim_valid_i) and (gnt_rescan_o |-> rescan_valid_i)
                   and (gnt_set0_o |-> set0_valid_i) and (gnt_set1_o |-> set1_valid_i)
                   and (gnt_csr_o |-> csr_valid_i && csr_allowed_i));
  // A free slot is never left unused while something eligible waits.
  a_work_conserving :
  assert property (slot_free_i && (claim_valid_i || rescan_valid_i || set_eligible || csr_ready)
                   |-> issue_o);
  // Priority: a held claim first; no set while a claim is held; the guards before a rescan;
  // a rescan before young set traffic, which goes before a young CSR operation.
  a_claim_first :
  assert property (slot_free_i && claim_valid_i |-> gnt_claim_o);
  a_no_set_while_claim_held :
  assert property (claim_valid_i |-> !gnt_set0_o && !gnt_set1_o);
  a_rescan_before_young_set :
  assert property (rescan_valid_i && !csr_urgent && !set_urgent |-> !gnt_set0_o && !gnt_set1_o);
  a_set_before_young_csr :
  assert property (set_eligible && !csr_urgent |-> !gnt_csr_o);
  a_urgent_csr_first :
  assert property (slot_free_i && csr_urgent && !claim_valid_i |-> gnt_csr_o);
  a_urgent_set_queued :
  assert property (set_urgent |-> set_any);
  a_wait_in_range :
  assert property (32'(csr_wait_q) <= CsrWaitLimit && 32'(set_wait_q) <= SetWaitLimit);
  a_known_after_reset :
  assert property (!$isunknown(
      {gnt_claim_o, gnt_rescan_o, gnt_set0_o, gnt_set1_o, gnt_csr_o, issue_o, guard_active_o}
  ));
`endif

endmodule
`default_nettype wire
