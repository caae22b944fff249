`default_nettype none
// esk_msi_ingress_bank_q: the per-bank set queues of the MSI ingress, between the set stage of
// esk_msi_ingress and the per-bank port 0 of the interrupt file bank.
//
// Function: each set request is pushed into the queue of its row's bank (esk_pkg::row_bank of
// esk_pkg::row_key); each bank's queue head is offered on that bank's port 0. A request to a
// bank whose port is not ready waits in its own queue, so requests to other banks pass it;
// the set stage stalls only when the target bank's queue is full. B order per AXI ID does not
// depend on the order of the banks: the write buffer releases B only after commit, in AW order
// per ID. Within one bank, requests leave in arrival order.
// Latency: the queues are fall-through: a request pushed into an empty queue is offered to its
// bank in the same cycle (no added cycle on the MSI path).
// Handshakes: push valid/ready; push_ready_o is the target bank's queue not full (a multiplexer
// of registers selected by the request's bank, which is an XOR of request bits). Per bank
// valid/ready; a head offered is held with a stable payload until its bank is ready.
module esk_msi_ingress_bank_q #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray,
    parameter type set_req_t = logic,  // esk_set_req_t of `ESK_TYPEDEF_ALL(Cfg)
    // Derived, do not override.
    localparam int unsigned NumBanks = Cfg.NumBanks
) (
    input  logic                    clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Set requests from the ingress's set stage
    input  set_req_t                push_req_i,
    input  logic                    push_valid_i,
    output logic                    push_ready_o,            // the request's bank queue has room
    // Per bank: the queue head to the file bank's port 0 of that bank
    output set_req_t                bank_req_o  [NumBanks],
    output logic     [NumBanks-1:0] bank_valid_o,
    input  logic     [NumBanks-1:0] bank_ready_i,
    // All queues empty
    output logic                    empty_o
);

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned Depth = Cfg.BankQueueDepth;
  localparam int unsigned CntW = $clog2(Depth + 1);
  // Each queue passes a push to the bank while empty (no cycle added to an idle bank), and is
  // never flushed.
  localparam bit QueueFallThrough = 1'b1;
  localparam logic QueueFlush = 1'b0;
  localparam int unsigned HartW = esk_pkg::hart_w(Cfg);
  localparam int unsigned FileW = esk_pkg::file_w(Cfg);
  localparam int unsigned IdW = esk_pkg::id_w(Cfg);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam int unsigned KeyW = esk_pkg::row_key_w(Cfg);
  localparam int unsigned RowPadW = esk_pkg::row_pad_w(Cfg);
  localparam int unsigned BitW = $clog2(esk_pkg::RowBits);

  // Bank of identity id of a file (esk_pkg::row_bank): XORs of request bits, no adder.
  function automatic logic [BankW-1:0] bank_of(logic [HartW-1:0] hart, logic [FileW-1:0] file,
                                               logic [IdW-1:0] id);
    int unsigned key;
    int unsigned row;
    row = 32'(RowW'(32'(id) >> BitW));
    // A file of one row has no row field in the key (its row is always 0).
    key = esk_pkg::row_key(Cfg, 32'(hart), 32'(file), (RowPadW == 0) ? 32'd0 : row);
    return BankW'(esk_pkg::row_bank(Cfg, key & ((32'd1 << KeyW) - 32'd1)));
  endfunction

  logic [   BankW-1:0]           push_bank;
  logic [NumBanks-1:0]           q_push;
  logic [NumBanks-1:0]           q_ready;
  logic [NumBanks-1:0][CntW-1:0] q_count;

  assign push_bank    = bank_of(push_req_i.hart, push_req_i.file, push_req_i.id);
  assign push_ready_o = q_ready[push_bank];

  always_comb begin : p_route
    for (int unsigned b = 0; b < NumBanks; b++) begin
      q_push[b] = push_valid_i && (push_bank == BankW'(b));
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_queue
    esk_fifo #(
        .Depth      (Depth),
        .data_t     (set_req_t),
        .FallThrough(QueueFallThrough)
    ) i_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (QueueFlush),
        .push_valid_i(q_push[b]),
        .push_ready_o(q_ready[b]),
        .push_data_i (push_req_i),
        .pop_valid_o (bank_valid_o[b]),
        .pop_ready_i (bank_ready_i[b]),
        .pop_data_o  (bank_req_o[b]),
        .count_o     (q_count[b])
    );
  end

  always_comb begin : p_empty
    empty_o = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      empty_o = empty_o & (q_count[b] == '0);
    end
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_ingress_bank_q %m: illegal configuration: %s", CfgError);
    end
    if (Depth < 1) begin
      $fatal(1, "esk_msi_ingress_bank_q %m: BankQueueDepth must be at least 1");
    end
    if ($bits(push_req_i.id) != IdW || $bits(push_req_i.hart) != HartW) begin
      $fatal(1, "esk_msi_ingress_bank_q %m: set_req_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Push handshake: the payload holds while the target queue is full (the set stage's rule).
  a_push_stable :
  assert property (push_valid_i && !push_ready_o |=> push_valid_i && $stable(push_req_i));
  // One-hot routing: a push goes to one queue, the queue of its bank.
  a_route_onehot :
  assert property ($onehot0(q_push) && (push_valid_i == (q_push != '0)));
  for (genvar b = 0; b < NumBanks; b++) begin : gen_check
    // The previous head as an explicit register: Verilator 5.052 evaluates $stable wrongly
    // inside generate loops after the first iteration.
    set_req_t head_prev_q;
    always_ff @(posedge clk_i) begin : p_head_prev_reg
      head_prev_q <= bank_req_o[b];
    end
    a_head_held :
    assert property (bank_valid_o[b] && !bank_ready_i[b] |=> bank_valid_o[b]
                     && bank_req_o[b] == head_prev_q);
    // Each bank's port carries rows of that bank only.
    a_head_in_bank :
    assert property (bank_valid_o[b] |-> bank_of(
        bank_req_o[b].hart, bank_req_o[b].file, bank_req_o[b].id
    ) == BankW'(b));
    a_count_in_range :
    assert property (32'(q_count[b]) <= Depth);
  end
  a_known_after_reset :
  assert property (!$isunknown({push_ready_o, bank_valid_o, empty_o}));
`endif

endmodule
`default_nettype wire
