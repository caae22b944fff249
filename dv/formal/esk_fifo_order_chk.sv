`default_nettype none
// esk_fifo_order_chk: ordering and no-loss checker of esk_fifo, bound to its ports.
//
// Function: follows one pushed entry, chosen by track_i (a free input in the formal harness, a
// random bit in simulation), from its push to its pop: at the push it records the data and the
// number of stored entries ahead of it; every pop before it counts one down; flush drops it.
// While it is followed it is still stored (count above the entries ahead of it) and, once at
// the head, offered (pop_valid_i); the pop that takes it delivers its data. With one entry
// followed at a time and track_i free, the proof covers every entry: none is lost, none
// overtakes another, none is changed. A push that leaves in its own cycle (FallThrough while
// empty) and a push in a flush cycle are not followed.
// Latency and handshakes: those of esk_fifo; the checker has no outputs.
// ESK_FORMAL: the properties as single clocked expressions (SymbiYosys through read_slang);
// otherwise the same properties as concurrent SVA (Verilator), with cover points in both.
module esk_fifo_order_chk #(
    parameter  int unsigned Depth  = 4,
    parameter  type         data_t = logic,
    // Derived, do not override: count width.
    localparam int unsigned CntW   = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    // The FIFO's ports
    input logic             flush_i,
    input logic             push_valid_i,
    input logic             push_ready_i,
    input data_t            push_data_i,
    input logic             pop_valid_i,
    input logic             pop_ready_i,
    input data_t            pop_data_i,
    input logic  [CntW-1:0] count_i,
    // Choice of the entry to follow: a push in a cycle with track_i high, when none is followed
    input logic             track_i
);

  logic             push_accept;
  logic             pop_accept;
  // A pop that takes a stored entry (not the push of the same cycle passing through).
  logic             pop_stored;
  logic             start;
  logic             tracked_pop;
  logic             armed_d;
  logic             armed_q;
  logic  [CntW-1:0] ahead_d;
  logic  [CntW-1:0] ahead_q;
  data_t            data_q;

  assign push_accept = push_valid_i && push_ready_i;
  assign pop_accept = pop_valid_i && pop_ready_i;
  assign pop_stored = pop_accept && (count_i != '0);
  assign start = push_accept && track_i && !armed_q && !flush_i && !(pop_accept && count_i == '0);
  assign tracked_pop = armed_q && pop_accept && (ahead_q == '0);

  always_comb begin : p_track_next
    armed_d = armed_q;
    ahead_d = ahead_q;
    if (start) begin
      armed_d = 1'b1;
      ahead_d = count_i - CntW'(pop_stored);
    end else if (armed_q) begin
      if (tracked_pop || flush_i) begin
        armed_d = 1'b0;
      end else if (pop_accept) begin
        ahead_d = ahead_q - CntW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_track_regs
    if (!rst_ni) begin
      armed_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      armed_q <= armed_d;
      ahead_q <= ahead_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_track_data
    if (start) begin
      data_q <= push_data_i;
    end
  end

  // verilog_format: off
`ifdef ESK_FORMAL
  a_fv_order_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracked_pop || pop_data_i == data_q);
  a_fv_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !armed_q || count_i > ahead_q);
  a_fv_head_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(armed_q && ahead_q == '0) || pop_valid_i);
  c_fv_tracked_pop_behind_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_pop && !start && 32'(count_i) == Depth);
  c_fv_flushed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) armed_q && flush_i && !tracked_pop);
`else
  default clocking cb_chk @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  a_order_data :
  assert property (tracked_pop |-> pop_data_i == data_q);
  a_stored :
  assert property (armed_q |-> count_i > ahead_q);
  a_head_offered :
  assert property (armed_q && ahead_q == '0 |-> pop_valid_i);
  // The followed entry leaves within Depth pops of its push unless flushed: every pop before
  // it counts ahead_q down by one.
  a_ahead_counts_down :
  assert property (armed_q && pop_accept && !tracked_pop && !flush_i |=> ahead_q ==
                   $past(ahead_q) - CntW'(1));
  c_tracked_pop_behind_full :
  cover property (tracked_pop && 32'(count_i) == Depth);
  c_flushed :
  cover property (armed_q && flush_i && !tracked_pop);
`endif
  // verilog_format: on

endmodule
`default_nettype wire
