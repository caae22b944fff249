`default_nettype none
// esk_fifo: synchronous FIFO with valid/ready on both sides.
//
// Function: Depth entries of data_t in a circular buffer; the storage has no reset and is written
// only on an accepted push. flush_i empties the FIFO at the end of its cycle, discarding the
// contents and a push accepted in that cycle; a pop in the flush cycle still delivers its data.
// FallThrough = 0: pop_valid_o and pop_data_o come from registers (count and storage through the
// read multiplexer); no combinational path from the push side. A push is visible one cycle later.
// FallThrough = 1: while empty, push_valid_i/push_data_i pass combinationally to the pop side; if
// popped in the same cycle the entry is never stored. Otherwise as FallThrough = 0.
// Latency: 1 cycle push to pop (0 with FallThrough while empty). Throughput: one push and one pop
// per cycle, also when full (push_ready_o depends on the count only, not on pop_ready_i).
// Handshakes: push when push_valid_i && push_ready_o; push_ready_o = not full. Pop when
// pop_valid_o && pop_ready_i; while pop_valid_o is high and pop_ready_i low, pop_valid_o and
// pop_data_o hold (unless flushed). count_o is the number of stored entries.
module esk_fifo #(
    parameter  int unsigned Depth       = 4,
    parameter  type         data_t      = logic,
    parameter  bit          FallThrough = 1'b0,
    // Derived, do not override: count width.
    localparam int unsigned CntW        = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Control
    input  logic             flush_i,
    // Push side
    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  data_t            push_data_i,
    // Pop side
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output data_t            pop_data_o,
    // Fill level
    output logic  [CntW-1:0] count_o
);

  // Pointer width, at least one bit.
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  data_t            mem_q       [Depth];
  logic  [PtrW-1:0] wr_ptr_d;
  logic  [PtrW-1:0] wr_ptr_q;
  logic  [PtrW-1:0] rd_ptr_d;
  logic  [PtrW-1:0] rd_ptr_q;
  logic  [CntW-1:0] count_d;
  logic  [CntW-1:0] count_q;
  logic             empty;
  logic             full;
  // Push handshake on the port.
  logic             push_accept;
  // Pop handshake on the port.
  logic             pop_accept;
  // FallThrough only: the pushed entry leaves in the same cycle and is not stored.
  logic             bypass;
  logic             write_en;
  logic             read_en;

  assign empty        = count_q == '0;
  assign full         = count_q == CntW'(Depth);
  assign push_ready_o = ~full;
  assign push_accept  = push_valid_i & push_ready_o;

  if (FallThrough) begin : gen_fall_through
    assign pop_valid_o = ~empty | push_valid_i;
    assign pop_data_o  = empty ? push_data_i : mem_q[rd_ptr_q];
    assign bypass      = empty & push_valid_i & pop_ready_i;
  end else begin : gen_registered
    assign pop_valid_o = ~empty;
    assign pop_data_o  = mem_q[rd_ptr_q];
    assign bypass      = 1'b0;
  end

  assign pop_accept = pop_valid_o & pop_ready_i;
  assign write_en   = push_accept & ~bypass;
  assign read_en    = pop_accept & ~bypass;

  always_comb begin : p_wr_ptr_next
    wr_ptr_d = wr_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
    end else if (write_en) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + PtrW'(1);
    end
  end

  always_comb begin : p_rd_ptr_next
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      rd_ptr_d = '0;
    end else if (read_en) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrW'(1);
    end
  end

  always_comb begin : p_count_next
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (write_en && !read_en) begin
      count_d = count_q + CntW'(1);
    end else if (read_en && !write_en) begin
      count_d = count_q - CntW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage: datapath, no reset, written only on a stored push.
  always_ff @(posedge clk_i) begin : p_storage
    if (write_en) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign count_o = count_q;

  initial begin : p_param_check
    if (Depth < 1) begin
      $fatal(1, "esk_fifo %m: Depth must be at least 1");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // Write pointer expected from the read pointer and the count (checker only).
  logic [PtrW:0] wr_ptr_expected;
  always_comb begin : p_wr_ptr_expected
    wr_ptr_expected = (PtrW + 1)'(rd_ptr_q) + (PtrW + 1)'(count_q);
    if (32'(wr_ptr_expected) >= Depth) begin
      wr_ptr_expected = wr_ptr_expected - (PtrW + 1)'(Depth);
    end
  end

`ifndef ESK_FORMAL
  default clocking cb_assert @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  a_count_in_range :
  assert property (32'(count_q) <= Depth);
  a_pop_stable :
  assert property (pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(pop_data_o));
  a_pointers_consistent :
  assert property (wr_ptr_expected == (PtrW + 1)'(wr_ptr_q));
  a_known_after_reset :
  assert property (!$isunknown({push_ready_o, pop_valid_o, count_o}));
`else
  // The same properties as single clocked expressions for the formal flow, and the cover
  // points that show the full and the wrapping states are reached.
  a_fv_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);
  a_fv_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(rst_ni) || !$past(pop_valid_o && !pop_ready_i && !flush_i)
    || (pop_valid_o && pop_data_o == $past(pop_data_o)));
  a_fv_pointers_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_ptr_expected == (PtrW + 1)'(wr_ptr_q));
  c_fv_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);
  c_fv_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_en && wr_ptr_q == LastPtr);
  c_fv_read_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_en && rd_ptr_q == LastPtr);
`endif
`endif
// verilog_format: on

endmodule
`default_nettype wire
