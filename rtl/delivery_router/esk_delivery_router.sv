`default_nettype none
// esk_delivery_router: delivery router between the MSI notifier, the file bank's direct channel
// and the AXI MSI master.
//
// Function: an internal message (msg_i.internal) becomes a set request {hart, file, id, tag} on
// file-bank port 1, the message tag (a notifier tag, below MsiInFlight) as the set tag; it is
// accepted only while the router holds a direct-channel credit (esk_credit_cnt,
// Cfg.DirectDepth credits, one spent per accepted message, one returned per set_credit_i
// pulse). An external message (its tag is its external entry and AXI ID) goes into a two-entry
// FIFO towards the AXI master. The two paths share no queue, credit or register, so a message
// of one path never waits on the other. Completion: the done mask of port 1 (its low
// MsiInFlight bits) is registered into msg_done_o; external messages complete at the AXI
// master, which reports to the notifier directly.
// Latency: a message accepted in cycle t has set_valid_o high in t + 1 (set register), or
// ext_valid_o high in t + 1 (registered FIFO). A done bit at set_done_i in cycle t is on
// msg_done_o in t + 1.
// Handshakes: msg valid/ready with one ready per path, both from registers: msg_int_ready_o
// (a credit held) for an internal message, msg_ext_ready_o (FIFO room) for an external one; the
// notifier applies the one of its message's path. No input reaches an output in the same
// cycle. Port 1 is credited (no ready). ext valid/ready with ext_valid_o and ext_msg_o
// from registers, held until ext_ready_i; the AXI master takes one per cycle, so the FIFO never
// fills. All done masks are valid-only and always taken.
module esk_delivery_router #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray,
    parameter type msg_t = logic,  // esk_msg_t of `ESK_TYPEDEF_ALL(Cfg)
    parameter type set_req_t = logic,  // esk_set_req_t of `ESK_TYPEDEF_ALL(Cfg)
    // Derived, do not override: tag spaces of the notifier and of a set port.
    localparam int unsigned MsiInFlight = Cfg.MsiInFlight,
    localparam int unsigned SetTags = esk_pkg::set_tags(Cfg)
) (
    input  logic                       clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Messages from the notifier and their completion
    input  msg_t                       msg_i,
    input  logic                       msg_valid_i,
    output logic                       msg_int_ready_o,  // a credit held (register)
    output logic                       msg_ext_ready_o,  // external FIFO room (register)
    output logic     [MsiInFlight-1:0] msg_done_o,       // bit t: message tagged t committed
    // Direct channel: file-bank set port 1, credited
    output set_req_t                   set_req_o,
    output logic                       set_valid_o,
    input  logic                       set_credit_i,     // one pulse per credit returned
    input  logic     [    SetTags-1:0] set_done_i,       // bit t: set request tagged t committed
    // External messages to the AXI master
    output msg_t                       ext_msg_o,
    output logic                       ext_valid_o,
    input  logic                       ext_ready_i,
    // Status
    output logic                       idle_o            // no message accepted and not yet done
);

  localparam int unsigned DirectDepth = Cfg.DirectDepth;
  localparam int unsigned CreditW = $clog2(DirectDepth + 1);
  localparam int unsigned SetTagW = esk_pkg::set_tag_w(Cfg);
  localparam int unsigned MsgTagW = esk_pkg::msi_tag_w(Cfg);
  localparam int unsigned IntTagW = esk_pkg::bits_for(MsiInFlight);
  // External FIFO: two entries keep one message per cycle with a registered ready.
  localparam int unsigned ExtDepth = 2;
  localparam int unsigned ExtCntW = $clog2(ExtDepth + 1);
  // The external FIFO's head is registered (ext_valid_o from a flop); it is never flushed.
  localparam bit ExtFallThrough = 1'b0;
  localparam logic ExtFlush = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Path choice: the presented message's own path decides its acceptance
  // ---------------------------------------------------------------------------------------------
  logic               credit_avail;
  logic               credit_full;
  logic [CreditW-1:0] credit_count;
  logic               ext_push_ready;
  logic               accept_int;
  logic               accept_ext;
  logic               ext_request;
  logic [IntTagW-1:0] int_tag;  // an internal message's tag, below MsiInFlight

  assign int_tag     = IntTagW'(msg_i.tag);

  // Acceptance per path (ext_request: an external message presented). An external message never
  // sees the credit count, an internal one never sees the external FIFO.
  assign ext_request = msg_valid_i & ~msg_i.internal;
  assign accept_int  = msg_valid_i & msg_i.internal & credit_avail;
  assign accept_ext  = msg_valid_i & ~msg_i.internal & ext_push_ready;

  // ---------------------------------------------------------------------------------------------
  // Direct channel: credit counter and the set register
  // ---------------------------------------------------------------------------------------------
  // A credit is spent when the message is accepted, one cycle before the request reaches the
  // file bank, so the count is the file bank's view of the sender's credits minus the request in
  // the set register. Credits and direct-FIFO entries together never exceed DirectDepth, so the
  // file bank's FIFO cannot overflow.
  esk_credit_cnt #(
      .MaxCredits (DirectDepth),
      .InitCredits(DirectDepth)
  ) i_credits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (accept_int),
      .give_i (set_credit_i),
      .avail_o(credit_avail),
      .full_o (credit_full),
      .count_o(credit_count)
  );

  logic     set_valid_d;
  logic     set_valid_q;
  set_req_t set_req_d;
  set_req_t set_req_q;

  always_comb begin : p_set_valid_next
    set_valid_d = accept_int;
  end

  // Datapath: loaded only on an accepted internal message.
  always_comb begin : p_set_req_next
    set_req_d = set_req_q;
    if (accept_int) begin
      set_req_d      = '0;
      set_req_d.hart = msg_i.hart;
      set_req_d.file = msg_i.file;
      set_req_d.id   = msg_i.id;
      set_req_d.tag  = SetTagW'(int_tag);
    end
  end

  assign set_valid_o = set_valid_q;
  assign set_req_o   = set_req_q;

  // ---------------------------------------------------------------------------------------------
  // External path: registered FIFO towards the AXI master
  // ---------------------------------------------------------------------------------------------
  logic [ExtCntW-1:0] ext_count;

  esk_fifo #(
      .Depth      (ExtDepth),
      .data_t     (msg_t),
      .FallThrough(ExtFallThrough)
  ) i_ext_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ExtFlush),
      .push_valid_i(ext_request),
      .push_ready_o(ext_push_ready),
      .push_data_i (msg_i),
      .pop_valid_o (ext_valid_o),
      .pop_ready_i (ext_ready_i),
      .pop_data_o  (ext_msg_o),
      .count_o     (ext_count)
  );

  // Each path's ready is a register output (the credit counter's, the FIFO's fill); the notifier
  // selects the one of its message's path from its own registers, so msg_i reaches registers
  // only and no input reaches an output in the same cycle.
  always_comb begin : p_ready
    msg_int_ready_o = credit_avail;
    msg_ext_ready_o = ext_push_ready;
  end

  // ---------------------------------------------------------------------------------------------
  // Completion and in-flight tracking
  // ---------------------------------------------------------------------------------------------
  // Only tags below MsiInFlight are ever sent on port 1; the upper done bits stay zero.
  logic [MsiInFlight-1:0] set_done_low;
  logic [MsiInFlight-1:0] msg_done_d;
  logic [MsiInFlight-1:0] msg_done_q;
  // Per notifier tag: accepted on the internal path and its done not yet seen.
  logic [MsiInFlight-1:0] int_busy_d;
  logic [MsiInFlight-1:0] int_busy_q;
  logic [MsiInFlight-1:0] accept_tag;

  assign set_done_low = set_done_i[MsiInFlight-1:0];

  if (SetTags > MsiInFlight) begin : gen_unused_done
    logic unused_set_done;
    assign unused_set_done = ^set_done_i[SetTags-1:MsiInFlight];
  end

  always_comb begin : p_accept_tag
    accept_tag          = '0;
    accept_tag[int_tag] = 1'b1;
  end

  always_comb begin : p_done_next
    msg_done_d = set_done_low;
  end

  always_comb begin : p_busy_next
    int_busy_d = int_busy_q & ~set_done_low;
    if (accept_int) begin
      int_busy_d = int_busy_d | accept_tag;
    end
  end

  assign msg_done_o = msg_done_q;
  // Registers only. A message in the set register has its busy bit set.
  assign idle_o     = ~|int_busy_q & ~|msg_done_q & (ext_count == '0);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      set_valid_q <= 1'b0;
      msg_done_q  <= '0;
      int_busy_q  <= '0;
    end else begin
      set_valid_q <= set_valid_d;
      msg_done_q  <= msg_done_d;
      int_busy_q  <= int_busy_d;
    end
  end

  // Datapath register: holds unless an internal message is accepted (see p_set_req_next).
  always_ff @(posedge clk_i) begin : p_data_regs
    set_req_q <= set_req_d;
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_delivery_router %m: illegal configuration: %s", CfgError);
    end
    if (SetTags < MsiInFlight) begin
      $fatal(1, "esk_delivery_router %m: the set tag space must cover the message tags");
    end
    if ($bits(msg_i.tag) != MsgTagW || $bits(set_req_o.tag) != SetTagW) begin
      $fatal(1, "esk_delivery_router %m: msg_t or set_req_t tag does not match the configuration");
    end
    if ($bits(
            msg_i.hart
        ) != $bits(
            set_req_o.hart
        ) || $bits(
            msg_i.file
        ) != $bits(
            set_req_o.file
        ) || $bits(
            msg_i.id
        ) != $bits(
            set_req_o.id
        )) begin
      $fatal(1, "esk_delivery_router %m: msg_t and set_req_t hart, file or id widths differ");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // Checker state: requests written to the file bank's direct FIFO and not yet credited back,
  // that is the sender's spent credits as the file bank counts them.
  logic [CreditW-1:0] credits_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_credits_out
    if (!rst_ni) begin
      credits_out_q <= '0;
    end else begin
      credits_out_q <= credits_out_q + CreditW'(set_valid_o) - CreditW'(set_credit_i);
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Notifier handshake: valid held and payload stable until ready; tags in range and not reused
  // before their done.
  a_msg_stable :
  assert property (msg_valid_i && !(msg_i.internal ? msg_int_ready_o : msg_ext_ready_o)
                   |=> msg_valid_i && $stable(msg_i));
  a_int_tag_range :
  assert property (msg_valid_i && msg_i.internal |-> 32'(msg_i.tag) < MsiInFlight);
  a_ext_tag_range :
  assert property (msg_valid_i && !msg_i.internal |-> 32'(msg_i.tag) < Cfg.AxiMstOutstanding);
  a_msg_tag_free :
  assert property (msg_valid_i && msg_i.internal |-> !int_busy_q[int_tag]);
  // An internal message carries an identity 1..NumIds (the notifier's route check).
  a_internal_id_nonzero :
  assert property (msg_valid_i && msg_i.internal |-> msg_i.id != '0);
  if (Cfg.NumIds + 1 < (1 << $bits(msg_i.id))) begin : gen_id_range
    a_internal_id_range :
    assert property (msg_valid_i && msg_i.internal |-> 32'(msg_i.id) <= Cfg.NumIds);
  end
  // Path selection: ready follows the presented message's own path only.
  a_ready_internal :
  assert property (msg_valid_i && msg_i.internal |-> accept_int == msg_int_ready_o);
  a_ready_external :
  assert property (msg_valid_i && !msg_i.internal |-> accept_ext == msg_ext_ready_o);
  a_accept_onehot0 :
  assert property (!(accept_int && accept_ext));
  // Credits: a send only with a credit, spent credits plus held credits are DirectDepth, and a
  // credit returns only for a request sent.
  a_send_needs_credit :
  assert property (accept_int |-> credit_avail);
  a_credit_return_room :
  assert property (set_credit_i |-> !credit_full && credits_out_q != '0);
  a_credits_conserved :
  assert property (32'(credit_count) + 32'(set_valid_q) + 32'(credits_out_q) == DirectDepth);
  // The set request is the accepted message, one cycle later.
  a_set_follows_accept :
  assert property (accept_int |=> set_valid_o && set_req_o.hart == $past(msg_i.hart)
                   && set_req_o.file == $past(msg_i.file) && set_req_o.id == $past(msg_i.id)
                   && 32'(set_req_o.tag) == 32'($past(msg_i.tag)));
  a_set_in_flight :
  assert property (set_valid_o |-> int_busy_q[IntTagW'(set_req_o.tag)]);
  // External path: only external messages, held until taken (the FIFO checks its pointers).
  a_ext_external :
  assert property (ext_valid_o |-> !ext_msg_o.internal);
  a_ext_stable :
  assert property (ext_valid_o && !ext_ready_i |=> ext_valid_o && $stable(ext_msg_o));
  a_ext_never_full :
  assert property (msg_valid_i && !msg_i.internal |-> ext_push_ready);
  a_ext_count :
  assert property (32'(ext_count) <= ExtDepth);
  // Completion: done only for a tag in flight on that path, never from both paths.
  a_set_done_in_flight :
  assert property ((set_done_low & ~int_busy_q) == '0);
  if (SetTags > MsiInFlight) begin : gen_upper_done
    a_set_done_upper_zero :
    assert property (set_done_i[SetTags-1:MsiInFlight] == '0);
  end
  a_known_after_reset :
  assert property (!$isunknown({set_valid_o, ext_valid_o, msg_done_o, idle_o, credit_avail,
                                ext_push_ready}));
  a_known_ready :
  assert property (!$isunknown({msg_int_ready_o, msg_ext_ready_o}));
  a_known_set :
  assert property (set_valid_o |-> !$isunknown(set_req_o));
  a_known_ext :
  assert property (ext_valid_o |-> !$isunknown(ext_msg_o));
`endif
  // verilog_format: on

endmodule
`default_nettype wire
