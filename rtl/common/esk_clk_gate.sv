`default_nettype none
// esk_clk_gate: clock gate technology wrapper (integrated clock gate behaviour).
//
// Function: clk_o follows clk_i while the enable (en_i | test_en_i) is high and stays low while
// it is low. The enable is captured by a latch that is transparent while clk_i is low and holds
// while clk_i is high, so a change of en_i during the high phase cannot cut or stretch a pulse:
// clk_o = clk_i & enable latched at the last rising edge of clk_i.
// Implementation: a behavioural latch and AND by default; this latch is the only intended latch
// in the design, a latch found anywhere else is a defect. With ESK_ASAP7_MACROS defined (layout
// flow only) the ASAP7 platform's integrated clock-gate cell ICGx2 (ENA, SE, CLK, GCLK) is
// instantiated, so that the clock tree and the timer see a real clock gate.
// Latency: en_i set up before a rising edge of clk_i gates that edge (the same setup rule as a
// flop's D input); clk_o has no clock cycle of delay.
// test_en_i: forces the clock on in scan test; tie to zero outside test.
// Constraints: en_i and test_en_i are timed like flop inputs: setup to the rising edge of clk_i,
// where the latch closes, and hold after it (the clock-gating check of an ICG cell).
// Handshakes: none.
module esk_clk_gate (
    // Free-running clock
    input  logic clk_i,
    // Functional enable, from the clk_i domain
    input  logic en_i,
    // Scan test enable, forces the clock on
    input  logic test_en_i,
    // Gated clock
    output logic clk_o
);

`ifndef ESK_ASAP7_MACROS

  logic en_latched;

  // Transparent while clk_i is low: the enable is stable during the whole high phase.
  always_latch begin : p_en_latch
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;

`else

  // The platform cell: GCLK = CLK & (ENA | SE) latched while CLK is low.
  ICGx2_ASAP7_75t_R i_icg (
      .GCLK(clk_o),
      .ENA (en_i),
      .SE  (test_en_i),
      .CLK (clk_i)
  );

`endif

`ifndef SYNTHESIS
  // The enable is known at every rising edge: an unknown enable would give an unknown clock.
  a_enable_known :
  assert property (@(posedge clk_i) !$isunknown(en_i | test_en_i));
`endif

endmodule
`default_nettype wire
