`default_nettype none
// esk_axi_slice_chan: register slice of one valid/ready channel, a two-entry skid buffer.
//
// Function: a transfer taken at the input is offered at the output from the output register
// (main); when the output stalls, the next transfer waits in the skid register and moves to main
// when main is taken. Transfers leave in the order they came. hold_i stops new transfers from
// being taken (the input ready falls in the next cycle); what is held still leaves.
// Timing: out_valid_o, out_data_o and in_ready_o each come straight from a flop; no input
// reaches an output through logic. in_data_i goes to the two data registers through one 2:1
// multiplexer; out_ready_i and in_valid_i reach only register enables.
// Latency: one cycle from an input handshake to valid at the output. Throughput: one transfer
// per cycle in and out; in_ready_o falls only while the skid register is full or hold_i was high
// in the previous cycle.
// Handshakes: valid/ready on both sides, AXI rules: out_valid_o never waits for out_ready_i and
// out_data_o holds while out_valid_o is high and out_ready_i low.
module esk_axi_slice_chan #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Hold: while high, no new transfer is taken from the next cycle on
    input  logic  hold_i,
    // Input side (from the channel's source)
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    // Output side (to the channel's destination)
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o,
    // Status
    output logic  idle_o        // no transfer held in the slice
);

  // Control
  logic  main_valid_d;
  logic  main_valid_q;
  logic  skid_valid_d;
  logic  skid_valid_q;
  logic  in_ready_d;
  logic  in_ready_q;
  // Datapath
  logic  main_load;
  logic  skid_load;
  data_t main_d;
  data_t main_q;
  data_t skid_q;

  logic  in_hs;
  logic  out_hs;

  assign in_hs  = in_valid_i && in_ready_q;
  assign out_hs = main_valid_q && out_ready_i;

  // A full skid register means main is full too, so in_ready_q is low and in_hs cannot happen:
  // main then refills from skid. Otherwise the input goes to main when main is empty or being
  // taken, and to skid when main stays.
  always_comb begin : p_load
    main_load = skid_valid_q ? out_hs : (in_hs && (!main_valid_q || out_hs));
    skid_load = !skid_valid_q && in_hs && main_valid_q && !out_hs;
    main_d    = skid_valid_q ? skid_q : in_data_i;
  end

  always_comb begin : p_valid_next
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (skid_valid_q) begin
      skid_valid_d = !out_hs;
    end else if (main_valid_q && !out_hs) begin
      skid_valid_d = in_hs;
    end else begin
      main_valid_d = in_hs;
    end
  end

  // The ready register: room for a transfer next cycle whatever happens at the output.
  assign in_ready_d = !skid_valid_d && !hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= in_ready_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_data_regs
    if (main_load) begin
      main_q <= main_d;
    end
    if (skid_load) begin
      skid_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_q;
  assign idle_o      = !main_valid_q;

  // verilog_format: off
`ifndef SYNTHESIS
`ifndef ESK_FORMAL
  // Checker state: the previous cycle's hold input.
  logic chk_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_regs
    if (!rst_ni) begin
      chk_hold_q <= 1'b1;
    end else begin
      chk_hold_q <= hold_i;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Output handshake: valid holds and the payload is stable until taken.
  a_out_stable :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  // Occupancy: skid only behind main.
  a_skid_behind_main :
  assert property (skid_valid_q |-> main_valid_q);
  // Ready falls only for a full skid register or a hold in the previous cycle.
  a_ready_rule :
  assert property (in_ready_q == (!skid_valid_q && !chk_hold_q));
  // Nothing lost or duplicated: the fill level moves by the handshakes.
  a_fill_step :
  assert property (1'b1 |=> 32'(main_valid_q) + 32'(skid_valid_q) == 32'($past(main_valid_q))
      + 32'($past(skid_valid_q)) + 32'($past(in_hs)) - 32'($past(out_hs)));
  // Ordering: a stalled output with a full skid moves the skid entry up when taken.
  a_skid_moves_up :
  assert property (skid_valid_q && out_hs |=> out_valid_o && out_data_o == $past(skid_q));
  a_in_to_main :
  assert property (in_hs && (!main_valid_q || out_hs) && !skid_valid_q |=> out_valid_o
      && out_data_o == $past(in_data_i));
  a_known_after_reset :
  assert property (!$isunknown({in_ready_o, out_valid_o, idle_o}));
`else
  // The same properties as single clocked expressions for the formal flow.
  a_fv_skid_behind_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !skid_valid_q || main_valid_q);
  a_fv_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(rst_ni) || !$past(out_valid_o && !out_ready_i)
    || (out_valid_o && out_data_o == $past(out_data_o)));
  a_fv_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(rst_ni) || in_ready_q == (!skid_valid_q && !$past(hold_i)));
`endif
`endif
  // verilog_format: on

endmodule
`default_nettype wire
