`default_nettype none
// esk_csr_claim_port: the claim port of the hart CSR channel: round-robin over the harts' claim
// requests, one capture per cycle, and the registered claim notice.
//
// Function: each hart's request takes part in the round robin (esk_rr_arb) only while its
// claim's bank is ready (claim_ready_i, registers in the bank, selected by the request's bank,
// an XOR of the engine's registers), so every grant is sent to the file bank and captured there
// in its cycle: the hart sees req_taken_o and releases the claim's answer. A hart whose bank is
// busy does not hold up the claims of the other banks; within its bank's claimants the round
// robin is fair. The claim's identity and bank are the request's in the grant cycle (the engine
// keeps them current with the file's top identity while it waits). The notice {valid, hart,
// file} is registered: it leaves in the cycle after the capture, one per cycle, and the bank
// issues the claim from the cycle after the capture, so the notice comes at least two cycles
// before the claim's row event.
// Latency: a request held in cycle t is captured in t when it wins and its bank is ready;
// notice in t + 1. One capture per cycle while any requesting hart's bank is ready.
// Handshakes: requests held until req_taken_o (one-hot0), identity and bank may follow the top
// identity while waiting; claim_valid_o implies the claim's bank is ready; notice valid only.
module esk_csr_claim_port #(
    parameter  esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgTensorArray,
    parameter  type               claim_req_t = logic,
    // Derived, do not override.
    localparam int unsigned       NumHarts    = Cfg.NumHarts,
    localparam int unsigned       NumBanks    = Cfg.NumBanks,
    localparam int unsigned       HartW       = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW       = esk_pkg::file_w(Cfg),
    localparam int unsigned       IdW         = esk_pkg::id_w(Cfg),
    localparam int unsigned       BankW       = $clog2(Cfg.NumBanks)
) (
    input  logic                                 clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Claim requests of the harts' engines (from their registers)
    input  logic       [NumHarts-1:0]            req_valid_i,
    input  logic       [NumHarts-1:0][  IdW-1:0] req_id_i,
    input  logic       [NumHarts-1:0][FileW-1:0] req_file_i,
    input  logic       [NumHarts-1:0][BankW-1:0] req_bank_i,
    output logic       [NumHarts-1:0]            req_taken_o,
    // Claim to the file bank
    output claim_req_t                           claim_req_o,
    output logic                                 claim_valid_o,
    input  logic       [NumBanks-1:0]            claim_ready_i,
    // Claim notice to the top-identity engine (registered)
    output logic                                 notice_valid_o,
    output logic       [   HartW-1:0]            notice_hart_o,
    output logic       [   FileW-1:0]            notice_file_o
);

  // A bank's claim holding register is ready again at most this many cycles after a capture:
  // the claim issues within four cycles, and a starvation guard owed in the bank lasts at most
  // one held claim, two reserved slots and the guarded operation's slot (file bank unit page).
  localparam int unsigned ClaimReadyWait = 10;

  logic [NumHarts-1:0] gnt;
  logic [   HartW-1:0] gnt_idx;
  logic                gnt_valid;
  logic [NumHarts-1:0] hart_bank_ready;
  logic [NumHarts-1:0] req_ok;
  logic                capture;
  logic [   FileW-1:0] sel_file;
  logic [     IdW-1:0] sel_id;
  logic                notice_valid_q;
  logic [   HartW-1:0] notice_hart_q;
  logic [   FileW-1:0] notice_file_q;

  esk_rr_arb #(
      .N(NumHarts)
  ) i_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_ok),
      .ack_i      (capture),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // Each hart's bank readiness is a NumBanks:1 multiplexer of registers in front of the arbiter:
  // a request competes only when its claim can be captured in this cycle.
  always_comb begin : p_hart_bank_ready
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_bank_ready[h] = claim_ready_i[req_bank_i[h]];
      req_ok[h]          = req_valid_i[h] && hart_bank_ready[h];
    end
  end

  assign capture     = gnt_valid;
  assign req_taken_o = capture ? gnt : '0;

  // One-hot AND-OR multiplexer of the granted claim.
  always_comb begin : p_sel
    sel_file = '0;
    sel_id   = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      sel_file = sel_file | ({FileW{gnt[h]}} & req_file_i[h]);
      sel_id   = sel_id | ({IdW{gnt[h]}} & req_id_i[h]);
    end
  end

  always_comb begin : p_claim_req
    claim_req_o      = '0;
    claim_req_o.hart = gnt_idx;
    claim_req_o.file = sel_file;
    claim_req_o.id   = sel_id;
  end

  assign claim_valid_o = capture;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_notice_regs
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      notice_hart_q  <= '0;
      notice_file_q  <= '0;
    end else begin
      notice_valid_q <= capture;
      if (capture) begin
        notice_hart_q <= gnt_idx;
        notice_file_q <= sel_file;
      end
    end
  end

  assign notice_valid_o = notice_valid_q;
  assign notice_hart_o  = notice_hart_q;
  assign notice_file_o  = notice_file_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_csr_claim_port %m: illegal configuration: %s", CfgError);
    end
    if ($bits(claim_req_t) != HartW + FileW + IdW) begin
      $fatal(1, "esk_csr_claim_port %m: claim_req_t is not esk_claim_req_t of Cfg");
    end
  end

`ifndef SYNTHESIS
  // Checker state per hart: cycles its request has waited.
  localparam int unsigned WaitBound = (NumHarts - 1) * (ClaimReadyWait + 1) + ClaimReadyWait;
  localparam int unsigned AgeW = $clog2(WaitBound + 2);
  logic [NumHarts-1:0][AgeW-1:0] age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_age
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (!req_valid_i[h] || req_taken_o[h]) begin
          age_q[h] <= '0;
        end else if (age_q[h] != '1) begin
          age_q[h] <= age_q[h] + AgeW'(1);
        end
      end
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_taken_onehot0 :
  assert property ($onehot0(req_taken_o));
  a_taken_requested :
  assert property ((req_taken_o & ~req_valid_i) == '0);
  // A claim is sent only to a bank that is ready for it, so it is captured in the same cycle.
  a_send_to_ready_bank :
  assert property (claim_valid_o |-> claim_ready_i[req_bank_i[gnt_idx]]);
  // The grant is one-hot and goes to a requesting hart whose bank is ready; no cycle with such
  // a request passes without a capture.
  a_gnt_onehot :
  assert property ($onehot0(gnt) && ((gnt & ~req_ok) == '0));
  a_capture_when_ready :
  assert property ((req_ok != '0) |-> capture);
  // The stated bound of a claim's wait at the claim port.
  for (genvar h = 0; h < NumHarts; h++) begin : gen_wait
    a_claim_wait_bounded :
    assert property (32'(age_q[h]) <= WaitBound);
    a_req_held :
    assert property (req_valid_i[h] && !req_taken_o[h] |=> req_valid_i[h]);
  end
  a_notice_after_capture :
  assert property (claim_valid_o |=> notice_valid_o && notice_hart_o == $past(gnt_idx));
  a_known_after_reset :
  assert property (!$isunknown(
      {req_taken_o, claim_valid_o, notice_valid_o, notice_hart_o, notice_file_o}
  ));
  a_known_claim :
  assert property (claim_valid_o |-> !$isunknown(claim_req_o));
`endif

endmodule
`default_nettype wire
