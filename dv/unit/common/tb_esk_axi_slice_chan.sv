`default_nettype none
// tb_esk_axi_slice_chan: the proved properties of esk_axi_slice_chan run in simulation.
//
// One random stimulus (input valid that holds its payload until taken, or drops at random as
// the proof allows; output backpressure; hold toggling in short and long periods; a reset under
// traffic) drives the formal harness esk_axi_slice_chan_fv, whose single-expression properties
// thus run here too, and a second slice instance checked by the same properties written as
// concurrent SVA against a two-entry model of its content moved by the port handshakes.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_axi_slice_chan;

  localparam int unsigned DataW = 8;
  localparam int unsigned NumCycles = 40000;
  localparam int unsigned ResetCycle = NumCycles / 2;
  localparam int unsigned WatchdogCycles = NumCycles + 1000;

  typedef logic [DataW-1:0] data_t;

  logic              clk;
  logic              rst_n;
  int unsigned       cycle;
  logic              hold;
  logic              in_valid;
  data_t             in_data;
  logic              out_ready;
  logic              in_ready;
  logic              out_valid;
  data_t             out_data;
  logic              idle;
  // Stimulus percentages, changed every 256 cycles; the hold's remaining period.
  int unsigned       valid_pct;
  int unsigned       ready_pct;
  int unsigned       hold_left;
  // Two-entry model of the content, and the previous cycle's hold.
  logic        [1:0] fill_q;
  data_t             head_q;
  data_t             next_q;
  logic              live_q;
  logic              hold_q;
  logic              in_hs;
  logic              out_hs;
  int unsigned       transfers;
  int unsigned       full_cycles;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial
    forever begin : p_cycle
      @(posedge clk);
      cycle <= cycle + 1;
    end

  initial begin : p_main
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == ResetCycle);
    #0.4ns rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == NumCycles);
    @(posedge clk);
    $display("%0d transfers, %0d cycles with two held", transfers, full_cycles);
    // Counted since the reset under traffic.
    if (transfers < NumCycles / 10 || full_cycles == 0) begin
      fail("too few transfers or no cycle with the skid register full");
    end
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  esk_axi_slice_chan_fv #(
      .DataW(DataW)
  ) i_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hold_i     (hold),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready)
  );

  esk_axi_slice_chan #(
      .data_t(data_t)
  ) i_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hold_i     (hold),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .idle_o     (idle)
  );

  initial begin : p_init
    hold      = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    valid_pct = 50;
    ready_pct = 50;
    hold_left = 0;
  end

  // Stimulus: mostly AXI-legal (valid holds its payload until taken); one cycle in 64 a valid
  // drops or its payload changes, which the slice must tolerate as the proof's free input does.
  always @(posedge clk) begin : p_drive
    if (cycle % 256 == 0) begin
      valid_pct <= 10 + $urandom_range(90);
      ready_pct <= 10 + $urandom_range(90);
    end
    if (!(in_valid && !in_ready) || $urandom_range(63) == 0) begin
      in_valid <= $urandom_range(99) < valid_pct;
      in_data  <= data_t'($urandom);
    end
    out_ready <= $urandom_range(99) < ready_pct;
    if (hold_left > 0) begin
      hold_left <= hold_left - 1;
    end else begin
      hold      <= !hold;
      hold_left <= hold ? $urandom_range(100) : ($urandom_range(1) != 0 ? $urandom_range(2) : 30);
    end
  end

  assign in_hs  = in_valid && in_ready;
  assign out_hs = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin : p_model
    if (!rst_n) begin
      fill_q      <= 2'd0;
      live_q      <= 1'b0;
      hold_q      <= 1'b0;
      transfers   <= 0;
      full_cycles <= 0;
    end else begin
      live_q <= 1'b1;
      hold_q <= hold;
      case ({
        in_hs, out_hs
      })
        2'b10: begin
          fill_q <= fill_q + 2'd1;
          if (fill_q == 2'd0) head_q <= in_data;
          else next_q <= in_data;
        end
        2'b01: begin
          fill_q <= fill_q - 2'd1;
          head_q <= next_q;
        end
        2'b11: begin
          if (fill_q == 2'd1) head_q <= in_data;
          else begin
            head_q <= next_q;
            next_q <= in_data;
          end
        end
        default: ;
      endcase
      transfers   <= transfers + 32'(out_hs);
      full_cycles <= full_cycles + 32'(fill_q == 2'd2);
    end
  end

  default clocking cb_check @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No loss or duplication: the fill level moves by the handshakes, at most two entries.
  a_fill_step :
  assert property (live_q |=> fill_q == $past(fill_q) + 2'($past(in_hs)) - 2'($past(out_hs)));
  a_fill_in_range :
  assert property (fill_q <= 2'd2);
  a_valid_when_held :
  assert property (fill_q != 2'd0 |-> out_valid);
  a_no_valid_when_empty :
  assert property (fill_q == 2'd0 |-> !out_valid && idle);
  a_idle_only_when_empty :
  assert property (idle |-> fill_q == 2'd0);
  // Order: what is offered is the oldest transfer held; a transfer taken into an empty slice is
  // offered in the next cycle.
  a_order :
  assert property (out_valid |-> out_data == head_q);
  a_in_to_out :
  assert property (in_hs && !out_valid |=> out_valid && out_data == $past(in_data));
  // Output stable while stalled.
  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  // Ready rule: high when there is room and the hold was low in the previous cycle; low while
  // two are held or after a hold cycle.
  a_ready_when_room :
  assert property (live_q && fill_q != 2'd2 && !hold_q |-> in_ready);
  a_not_ready_full :
  assert property (fill_q == 2'd2 |-> !in_ready);
  a_not_ready_held :
  assert property (hold |=> !in_ready);

endmodule
`default_nettype wire
