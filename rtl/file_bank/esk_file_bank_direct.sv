`default_nettype none
// esk_file_bank_direct: the direct-channel FIFO in front of the file bank's port-1 queues.
//
// Function: a FIFO of DirectDepth set requests, written by the credited direct channel (no
// ready: the sender holds DirectDepth credits after reset and sends only with a credit). Its head
// moves into the port-1 queue of the head's bank when that queue has room; each entry popped from
// the FIFO returns one credit (credit_o, one pulse per entry). Since the FIFO has as many
// entries as the sender has credits, it never overflows; entries sent during the post-reset
// sweep wait here until the banks accept them.
// Latency: a request written in cycle t is at the head in cycle t + 1 (registered FIFO); its
// credit returns in the cycle it is popped.
// Handshakes: set1_valid_i is a credited push; head_valid_o/head_ready_i is valid/ready, with
// head_valid_o and head_req_o from registers.
module esk_file_bank_direct #(
    parameter esk_pkg::esk_cfg_t Cfg       = esk_pkg::EskCfgTensorArray,
    parameter type               set_req_t = logic
) (
    input  logic     clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Direct channel (credited)
    input  logic     set1_valid_i,
    input  set_req_t set1_req_i,
    output logic     credit_o,
    // Head, towards the port-1 queue of its bank
    output logic     head_valid_o,
    output set_req_t head_req_o,
    input  logic     head_ready_i,
    // Status
    output logic     empty_o
);

  localparam int unsigned DirectDepth = Cfg.DirectDepth;
  localparam int unsigned CntW = $clog2(DirectDepth + 1);

  // Registered outputs, so the head's bank decode starts from flops; never flushed (every
  // request sent with a credit is applied).
  localparam bit DirectBypass = 1'b0;
  logic            fifo_flush;
  logic            push_ready;
  logic [CntW-1:0] count;

  esk_fifo #(
      .Depth      (DirectDepth),
      .data_t     (set_req_t),
      .FallThrough(DirectBypass)
  ) i_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fifo_flush),
      .push_valid_i(set1_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (set1_req_i),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (head_ready_i),
      .pop_data_o  (head_req_o),
      .count_o     (count)
  );

  assign fifo_flush = 1'b0;
  assign credit_o   = head_valid_o & head_ready_i;
  assign empty_o    = count == '0;

  initial begin : p_param_check
    if (DirectDepth < 1) begin
      $fatal(1, "esk_file_bank_direct %m: DirectDepth must be at least 1");
    end
  end

`ifndef SYNTHESIS
  // Checker state: the credits the sender holds, as the credit protocol defines them
  // (DirectDepth after reset, one spent per push, one returned per credit pulse).
  logic [CntW-1:0] sender_credits_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sender_credits
    if (!rst_ni) begin
      sender_credits_q <= CntW'(DirectDepth);
    end else begin
      sender_credits_q <= sender_credits_q - CntW'(set1_valid_i) + CntW'(credit_o);
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The sender sends only with a credit; then the FIFO always has room.
  a_send_needs_credit :
  assert property (set1_valid_i |-> sender_credits_q != '0);
  a_no_overflow :
  assert property (set1_valid_i |-> push_ready);
  // Credits never exceed DirectDepth, and held credits plus stored entries are DirectDepth.
  a_credits_in_range :
  assert property (32'(sender_credits_q) <= DirectDepth);
  a_credits_conserved :
  assert property (32'(sender_credits_q) + 32'(count) == DirectDepth);
  a_credit_pulse_per_pop :
  assert property (credit_o |-> head_valid_o);
  a_head_stable :
  assert property (head_valid_o && !head_ready_i |=> head_valid_o && $stable(head_req_o));
  a_known_after_reset :
  assert property (!$isunknown({credit_o, head_valid_o, empty_o}));
  a_known_head :
  assert property (head_valid_o |-> !$isunknown(head_req_o));
`endif

endmodule
`default_nettype wire
