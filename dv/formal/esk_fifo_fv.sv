`default_nettype none
// esk_fifo_fv: formal harness for esk_fifo.
//
// Function: instantiates esk_fifo with free inputs and assumes reset in the first cycle, so the
// properties inside esk_fifo (its ESK_FORMAL block) are proved from the reset state. No other
// assumption: every push, pop and flush pattern is allowed. esk_fifo_order_chk follows the
// entry that the free input track_i picks, so its ordering and no-loss properties hold for
// every entry.
// Latency and handshakes: those of esk_fifo.
module esk_fifo_fv #(
    parameter int unsigned Depth       = 3,
    parameter bit          FallThrough = 1'b0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       push_valid_i,
    input logic [1:0] push_data_i,
    input logic       pop_ready_i,
    input logic       track_i
);

  typedef logic [1:0] data_t;

  localparam int unsigned CntW = $clog2(Depth + 1);

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic             first_cycle_q = 1'b1;
  logic             push_ready;
  logic             pop_valid;
  data_t            pop_data;
  logic  [CntW-1:0] count;

  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end

  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  esk_fifo #(
      .Depth      (Depth),
      .data_t     (data_t),
      .FallThrough(FallThrough)
  ) i_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  esk_fifo_order_chk #(
      .Depth (Depth),
      .data_t(data_t)
  ) i_order_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_i(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_i (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_i  (pop_data),
      .count_i     (count),
      .track_i     (track_i)
  );

endmodule
`default_nettype wire
