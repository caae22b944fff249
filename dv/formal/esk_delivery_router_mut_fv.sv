`default_nettype none
// esk_delivery_router_mut_fv: equivalence miter of the delivery router and its copy with one
// deliberate test bug (esk_delivery_router_mutant, written by mutant.py from the spec
// esk_delivery_router_mut.txt into the proof's work folder, never into rtl/).
// Function: both copies, in the bring-up configuration, take the same free inputs every cycle;
// reset is assumed in the first cycle (the only assumption: the equality holds for any input
// sequence, so none of the router's handshake rules is needed). Proved: every control output is
// equal in every cycle, and the set request and the external message are equal while valid
// (their payload registers have no reset and may start apart).
// Latency and handshakes: those of esk_delivery_router.
`include "esk_typedef.svh"
module esk_delivery_router_mut_fv #(
    // Derived, do not override: the bring-up configuration and its message and tag widths.
    localparam esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgBringUp,
    localparam int unsigned       MsiInFlight = Cfg.MsiInFlight,
    localparam int unsigned       SetTags     = esk_pkg::set_tags(Cfg),
    // Wide enough for esk_msg_t of the configuration (checked below)
    localparam int unsigned       MsgW        = 128
) (
    input logic               clk_i,
    input logic               rst_ni,
    // Free inputs, the same for both copies
    input logic [   MsgW-1:0] msg_i,
    input logic               msg_valid_i,
    input logic               set_credit_i,
    input logic [SetTags-1:0] set_done_i,
    input logic               ext_ready_i
);

  `ESK_TYPEDEF_ALL(Cfg)

  esk_msg_t               msg;
  logic                   msg_valid;
  logic                   set_credit;
  logic     [SetTags-1:0] set_done;
  logic                   ext_ready;

  assign msg        = esk_msg_t'(msg_i[$bits(esk_msg_t)-1:0]);
  assign msg_valid  = msg_valid_i;
  assign set_credit = set_credit_i;
  assign set_done   = set_done_i;
  assign ext_ready  = ext_ready_i;

  // Outputs of the design (gold) and of the copy (mutant).
  logic                           gold_msg_int_ready;
  logic                           gold_msg_ext_ready;
  logic         [MsiInFlight-1:0] gold_msg_done;
  esk_set_req_t                   gold_set_req;
  logic                           gold_set_valid;
  esk_msg_t                       gold_ext_msg;
  logic                           gold_ext_valid;
  logic                           gold_idle;
  logic                           mut_msg_int_ready;
  logic                           mut_msg_ext_ready;
  logic         [MsiInFlight-1:0] mut_msg_done;
  esk_set_req_t                   mut_set_req;
  logic                           mut_set_valid;
  esk_msg_t                       mut_ext_msg;
  logic                           mut_ext_valid;
  logic                           mut_idle;

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic                           first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end

  // Assumption reset_first: the reset is asserted in the first cycle.
  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  esk_delivery_router #(
      .Cfg      (Cfg),
      .msg_t    (esk_msg_t),
      .set_req_t(esk_set_req_t)
  ) i_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .msg_i          (msg),
      .msg_valid_i    (msg_valid),
      .msg_int_ready_o(gold_msg_int_ready),
      .msg_ext_ready_o(gold_msg_ext_ready),
      .msg_done_o     (gold_msg_done),
      .set_req_o      (gold_set_req),
      .set_valid_o    (gold_set_valid),
      .set_credit_i   (set_credit),
      .set_done_i     (set_done),
      .ext_msg_o      (gold_ext_msg),
      .ext_valid_o    (gold_ext_valid),
      .ext_ready_i    (ext_ready),
      .idle_o         (gold_idle)
  );

  esk_delivery_router_mutant #(
      .Cfg      (Cfg),
      .msg_t    (esk_msg_t),
      .set_req_t(esk_set_req_t)
  ) i_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .msg_i          (msg),
      .msg_valid_i    (msg_valid),
      .msg_int_ready_o(mut_msg_int_ready),
      .msg_ext_ready_o(mut_msg_ext_ready),
      .msg_done_o     (mut_msg_done),
      .set_req_o      (mut_set_req),
      .set_valid_o    (mut_set_valid),
      .set_credit_i   (set_credit),
      .set_done_i     (set_done),
      .ext_msg_o      (mut_ext_msg),
      .ext_valid_o    (mut_ext_valid),
      .ext_ready_i    (ext_ready),
      .idle_o         (mut_idle)
  );

  initial begin : p_param_check
    if ($bits(esk_msg_t) > MsgW) begin
      $fatal(1, "esk_delivery_router_mut_fv: msg_i is narrower than esk_msg_t");
    end
  end

  // The ports are equal after reset.
  always_comb begin : p_equal
    if (!first_cycle_q && rst_ni) begin
      a_msg_int_ready_equal : assert (gold_msg_int_ready == mut_msg_int_ready);
      a_msg_ext_ready_equal : assert (gold_msg_ext_ready == mut_msg_ext_ready);
      a_msg_done_equal : assert (gold_msg_done == mut_msg_done);
      a_set_valid_equal : assert (gold_set_valid == mut_set_valid);
      a_set_req_equal : assert (!gold_set_valid || gold_set_req == mut_set_req);
      a_ext_valid_equal : assert (gold_ext_valid == mut_ext_valid);
      a_ext_msg_equal : assert (!gold_ext_valid || gold_ext_msg == mut_ext_msg);
      a_idle_equal : assert (gold_idle == mut_idle);
    end
  end

endmodule
`default_nettype wire
