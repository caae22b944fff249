`default_nettype none
// esk_axi_slice: AXI4 register slice, one esk_axi_slice_chan per channel (AW, W, B, AR, R).
//
// Function: sits at an AXI4 port boundary. The slv side faces the manager, the mst side the
// subordinate. Every output of both sides comes from a flop: each channel is a two-entry skid
// buffer, so no combinational path runs from any input to any output, ready included. hold_i
// (power controller) stops new AW and AR from being taken at the slv side from the next cycle
// on; W beats of a write whose AW was taken, B and R still pass, so a write or read already
// taken always completes, and no W beat ahead of a held AW is taken.
// req_pending_o (registered) tells that an AW or AR was waiting at the slv side while held.
// ReadChannels = 0 leaves AR and R out (a write-only manager): the mst side drives ar_valid 0 and
// r_ready 1, the slv side ar_ready 0 and r_valid 0.
// Latency: one cycle per channel (AW, W and AR to the mst side; B and R to the slv side).
// Throughput: one transfer per cycle on every channel.
// Handshakes: AXI4 valid/ready on both sides ("AMBA AXI and ACE Protocol Specification",
// handshake process); ordering is kept per channel; the slice never reorders or merges.
module esk_axi_slice #(
    parameter type axi_req_t    = esk_pkg::axi_req_t,
    parameter type axi_rsp_t    = esk_pkg::axi_rsp_t,
    parameter type aw_chan_t    = esk_pkg::axi_ax_chan_t,
    parameter type w_chan_t     = esk_pkg::axi_w_chan_t,
    parameter type b_chan_t     = esk_pkg::axi_b_chan_t,
    parameter type ar_chan_t    = esk_pkg::axi_ax_chan_t,
    parameter type r_chan_t     = esk_pkg::axi_r_chan_t,
    parameter bit  ReadChannels = 1'b1
) (
    input  logic     clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Subordinate side: faces the manager
    input  axi_req_t slv_req_i,
    output axi_rsp_t slv_rsp_o,
    // Manager side: faces the subordinate
    output axi_req_t mst_req_o,
    input  axi_rsp_t mst_rsp_i,
    // Power controller
    input  logic     hold_i,         // take no new AW or AR from the next cycle on
    output logic     req_pending_o,  // an AW or AR waited at the slv side while held
    output logic     idle_o          // no transfer held in any channel
);

  // Width of the owed-W count: more AW ahead of their W beats (or W ahead of AW) than this can
  // count is outside the subordinates' limits (the ingress takes at most WriteBufDepth writes).
  localparam int unsigned WOwedW = 8;

  logic aw_idle;
  logic w_idle;
  logic w_hold;  // hold of the W channel: held, and no W owed to a taken AW
  logic b_idle;
  logic ar_idle;
  logic r_idle;

  // ---------------------------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------------------------
  esk_axi_slice_chan #(
      .data_t(aw_chan_t)
  ) i_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (hold_i),
      .in_valid_i (slv_req_i.aw_valid),
      .in_ready_o (slv_rsp_o.aw_ready),
      .in_data_i  (slv_req_i.aw),
      .out_valid_o(mst_req_o.aw_valid),
      .out_ready_i(mst_rsp_i.aw_ready),
      .out_data_o (mst_req_o.aw),
      .idle_o     (aw_idle)
  );

  esk_axi_slice_chan #(
      .data_t(w_chan_t)
  ) i_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (w_hold),
      .in_valid_i (slv_req_i.w_valid),
      .in_ready_o (slv_rsp_o.w_ready),
      .in_data_i  (slv_req_i.w),
      .out_valid_o(mst_req_o.w_valid),
      .out_ready_i(mst_rsp_i.w_ready),
      .out_data_o (mst_req_o.w),
      .idle_o     (w_idle)
  );

  esk_axi_slice_chan #(
      .data_t(b_chan_t)
  ) i_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (1'b0),
      .in_valid_i (mst_rsp_i.b_valid),
      .in_ready_o (mst_req_o.b_ready),
      .in_data_i  (mst_rsp_i.b),
      .out_valid_o(slv_rsp_o.b_valid),
      .out_ready_i(slv_req_i.b_ready),
      .out_data_o (slv_rsp_o.b),
      .idle_o     (b_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Read channels
  // ---------------------------------------------------------------------------------------------
  if (ReadChannels) begin : gen_read
    esk_axi_slice_chan #(
        .data_t(ar_chan_t)
    ) i_ar (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .hold_i     (hold_i),
        .in_valid_i (slv_req_i.ar_valid),
        .in_ready_o (slv_rsp_o.ar_ready),
        .in_data_i  (slv_req_i.ar),
        .out_valid_o(mst_req_o.ar_valid),
        .out_ready_i(mst_rsp_i.ar_ready),
        .out_data_o (mst_req_o.ar),
        .idle_o     (ar_idle)
    );

    esk_axi_slice_chan #(
        .data_t(r_chan_t)
    ) i_r (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .hold_i     (1'b0),
        .in_valid_i (mst_rsp_i.r_valid),
        .in_ready_o (mst_req_o.r_ready),
        .in_data_i  (mst_rsp_i.r),
        .out_valid_o(slv_rsp_o.r_valid),
        .out_ready_i(slv_req_i.r_ready),
        .out_data_o (slv_rsp_o.r),
        .idle_o     (r_idle)
    );
  end else begin : gen_no_read
    // Constant ties: no read is ever issued, and a stray R beat is drained.
    assign mst_req_o.ar_valid = 1'b0;
    assign mst_req_o.ar       = '0;
    assign mst_req_o.r_ready  = 1'b1;
    assign slv_rsp_o.ar_ready = 1'b0;
    assign slv_rsp_o.r_valid  = 1'b0;
    assign slv_rsp_o.r        = '0;
    assign ar_idle            = 1'b1;
    assign r_idle             = 1'b1;
    // The read channels of both sides are not used.
    logic unused_read;
    assign unused_read = ^{slv_req_i.ar, slv_req_i.ar_valid, slv_req_i.r_ready, mst_rsp_i.ar_ready,
                           mst_rsp_i.r, mst_rsp_i.r_valid};
  end

  // ---------------------------------------------------------------------------------------------
  // Hold status
  // ---------------------------------------------------------------------------------------------
  // While hold is in effect (its ready registers are low) an AW or AR valid at the slv side is a
  // request waiting for the hold to end. Registered, so the port's valids reach only a flop.
  logic hold_q;
  logic req_pending_d;
  logic req_pending_q;

  assign req_pending_d = hold_q && hold_i
      && (slv_req_i.aw_valid || (ReadChannels && slv_req_i.ar_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hold_regs
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      req_pending_q <= 1'b0;
    end else begin
      hold_q        <= hold_i;
      req_pending_q <= req_pending_d;
    end
  end

  // W beats owed: AW taken at the slv side minus WLAST beats taken there (negative while a
  // manager sends W ahead of its AW). While held, W is taken only for a write whose AW was taken:
  // a quiesced block must not take a W beat whose AW it will not take, because the manager's
  // handshake would complete against a stopped clock and the beat would be lost.
  logic signed [WOwedW-1:0] w_owed_d;
  logic signed [WOwedW-1:0] w_owed_q;

  always_comb begin : p_w_owed
    w_owed_d = w_owed_q;
    if (slv_req_i.aw_valid && slv_rsp_o.aw_ready) begin
      w_owed_d = w_owed_d + WOwedW'(1);
    end
    if (slv_req_i.w_valid && slv_rsp_o.w_ready && slv_req_i.w.last) begin
      w_owed_d = w_owed_d - WOwedW'(1);
    end
  end

  assign w_hold = hold_i && (w_owed_d <= 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_w_owed_regs
    if (!rst_ni) begin
      w_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_d;
    end
  end

  assign req_pending_o = req_pending_q;
  assign idle_o        = aw_idle && w_idle && b_idle && ar_idle && r_idle;

  initial begin : p_param_check
    if ($bits(
            aw_chan_t
        ) != $bits(
            slv_req_i.aw
        ) || $bits(
            w_chan_t
        ) != $bits(
            slv_req_i.w
        ) || $bits(
            b_chan_t
        ) != $bits(
            slv_rsp_o.b
        ) || $bits(
            ar_chan_t
        ) != $bits(
            slv_req_i.ar
        ) || $bits(
            r_chan_t
        ) != $bits(
            slv_rsp_o.r
        )) begin
      $fatal(1, "esk_axi_slice %m: a channel type does not match the request/response structs");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AXI handshake rules on both sides: what the slice drives and what it is given.
  esk_axi_handshake_chk #(
      .axi_req_t       (axi_req_t),
      .axi_rsp_t       (axi_rsp_t),
      .CheckManager    (1'b1),
      .CheckSubordinate(1'b1),
      .ReadChannels    (ReadChannels)
  ) i_slv_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(slv_req_i),
      .axi_rsp_i(slv_rsp_o)
  );

  esk_axi_handshake_chk #(
      .axi_req_t       (axi_req_t),
      .axi_rsp_t       (axi_rsp_t),
      .CheckManager    (1'b1),
      .CheckSubordinate(1'b1),
      .ReadChannels    (ReadChannels)
  ) i_mst_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(mst_req_o),
      .axi_rsp_i(mst_rsp_i)
  );

  // Held: no AW or AR is taken in a cycle after hold_i was high.
  a_hold_blocks_aw :
  assert property (hold_q |-> !slv_rsp_o.aw_ready);
  a_hold_blocks_ar :
  assert property (hold_q |-> !slv_rsp_o.ar_ready);
  // Held: W is taken only for a write whose AW was taken; the owed count never wraps.
  a_hold_blocks_w :
  assert property ($past(w_hold) |-> !slv_rsp_o.w_ready);
  a_w_owed_in_range :
  assert property (w_owed_q != {1'b0, {(WOwedW - 1) {1'b1}}}
      && w_owed_q != {1'b1, {(WOwedW - 1) {1'b0}}});
  a_pending_only_held :
  assert property (req_pending_o |-> $past(hold_q));
  a_known_after_reset :
  assert property (!$isunknown(
      {
        slv_rsp_o.aw_ready,
        slv_rsp_o.w_ready,
        slv_rsp_o.b_valid,
        slv_rsp_o.ar_ready,
        slv_rsp_o.r_valid,
        mst_req_o.aw_valid,
        mst_req_o.w_valid,
        mst_req_o.b_ready,
        mst_req_o.ar_valid,
        mst_req_o.r_ready,
        req_pending_o,
        idle_o
      }
  ));
`endif

endmodule
`default_nettype wire
