`default_nettype none
// esk_clk_gate_checker: checker of one clock gate (esk_clk_gate), bound to every instance by the
// testbench (bind), beside the cell's own assertion.
//
// Function: the latched enable changes only while the ungated clock is low (it is stable
// while the clock is high), and the gated clock changes only together with the ungated clock,
// in the same direction: no cut or extra pulse.
// Timing: event-driven on the latched enable and the gated clock; an edge of the gated clock
// must come in the same time step as the ungated clock's edge.
module esk_clk_gate_checker (
    input logic clk_i,        // ungated clock
    input logic clk_o,        // gated clock
    input logic en_latched_i  // the gate's latched enable
);

  longint unsigned rise_time;
  longint unsigned fall_time;

  initial begin : p_init
    rise_time = 0;
    fall_time = 0;
  end

  always @(posedge clk_i) rise_time = $time;
  always @(negedge clk_i) fall_time = $time;

  always @(en_latched_i) begin : p_en_stable
    if ($time != 0 && clk_i === 1'b1) begin
      $error("%m: the latched enable changed while the clock is high");
    end
  end

  always @(clk_o) begin : p_pulse
    #0;
    if ($time != 0) begin
      if (clk_o === 1'b1 && !(clk_i === 1'b1 && rise_time == $time)) begin
        $error("%m: the gated clock rose without a rising edge of the clock");
      end
      if (clk_o === 1'b0 && !(clk_i === 1'b0 && fall_time == $time)) begin
        $error("%m: the gated clock fell without a falling edge of the clock");
      end
    end
  end

endmodule

`default_nettype wire
