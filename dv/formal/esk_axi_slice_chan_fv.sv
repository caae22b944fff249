`default_nettype none
// esk_axi_slice_chan_fv: formal harness for esk_axi_slice_chan, judged at its ports.
//
// Function: instantiates esk_axi_slice_chan with free inputs and assumes reset in the first cycle
// only (a reset may come again at any time); no other assumption, so the input valid may drop
// without a handshake and the hold may toggle every cycle. A two-entry model of the channel's
// content, written from the slice's unit page and moved only by the port handshakes, gives the
// properties: the output valid follows the fill level (nothing lost or duplicated), the offered
// payload is the oldest one held (order, payload unchanged), a stalled output stays stable, the
// input ready is low exactly while two transfers are held or the hold was high in the previous
// cycle (and in the first cycle after reset), and idle_o means empty. Each property is one
// clocked expression (the form the proof flow reads); tb_esk_axi_slice_chan runs this harness in
// simulation and checks the same properties as concurrent SVA.
// Latency and handshakes: those of esk_axi_slice_chan.
module esk_axi_slice_chan_fv #(
    parameter int unsigned DataW = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             hold_i,
    input logic             in_valid_i,
    input logic [DataW-1:0] in_data_i,
    input logic             out_ready_i
);

  typedef logic [DataW-1:0] data_t;

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic        first_cycle_q = 1'b1;
  logic        in_ready;
  logic        out_valid;
  data_t       out_data;
  logic        idle;
  logic        in_hs;
  logic        out_hs;
  // Model: fill level, the oldest and the second entry, the previous cycle's hold and stall.
  logic  [1:0] mdl_fill_d;
  logic  [1:0] mdl_fill_q;
  data_t       mdl_head_d;
  data_t       mdl_head_q;
  data_t       mdl_next_d;
  data_t       mdl_next_q;
  logic        mdl_live_q;
  logic        mdl_hold_q;
  logic        mdl_stall_q;
  data_t       mdl_out_data_q;

  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end

  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  esk_axi_slice_chan #(
      .data_t(data_t)
  ) i_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (hold_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .idle_o     (idle)
  );

  assign in_hs  = in_valid_i && in_ready;
  assign out_hs = out_valid && out_ready_i;

  // Queue of at most two: a taken output removes the head, a taken input joins at the tail.
  // A push into a full model saturates the level at 3, which the range property rejects.
  always_comb begin : p_model_next
    mdl_fill_d = mdl_fill_q;
    mdl_head_d = mdl_head_q;
    mdl_next_d = mdl_next_q;
    if (out_hs) begin
      mdl_fill_d = mdl_fill_q - 2'd1;
      mdl_head_d = mdl_next_q;
    end
    if (in_hs) begin
      if (mdl_fill_d == 2'd0) begin
        mdl_head_d = in_data_i;
      end else begin
        mdl_next_d = in_data_i;
      end
      if (mdl_fill_d != 2'd3) begin
        mdl_fill_d = mdl_fill_d + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_model_regs
    if (!rst_ni) begin
      mdl_fill_q     <= 2'd0;
      mdl_head_q     <= '0;
      mdl_next_q     <= '0;
      mdl_live_q     <= 1'b0;
      mdl_hold_q     <= 1'b0;
      mdl_stall_q    <= 1'b0;
      mdl_out_data_q <= '0;
    end else begin
      mdl_fill_q     <= mdl_fill_d;
      mdl_head_q     <= mdl_head_d;
      mdl_next_q     <= mdl_next_d;
      mdl_live_q     <= 1'b1;
      mdl_hold_q     <= hold_i;
      mdl_stall_q    <= out_valid && !out_ready_i;
      mdl_out_data_q <= out_data;
    end
  end

  // verilog_format: off
  // No loss or duplication: the fill level moved by the handshakes stays within two entries and
  // is what the output valid and idle_o show.
  a_fv_fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdl_fill_q <= 2'd2);
  a_fv_valid_is_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (mdl_fill_q != 2'd0));
  a_fv_idle_is_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle == (mdl_fill_q == 2'd0));
  // Order: the payload offered is the oldest one held, unchanged.
  a_fv_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || out_data == mdl_head_q);
  // Output stable while stalled.
  a_fv_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mdl_stall_q || (out_valid && out_data == mdl_out_data_q));
  // Ready rule.
  a_fv_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready == (mdl_live_q && mdl_fill_q != 2'd2 && !mdl_hold_q));
  // verilog_format: on

endmodule
`default_nettype wire
