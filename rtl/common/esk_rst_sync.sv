`default_nettype none
// esk_rst_sync: reset synchronizer, asynchronous assertion and synchronous release.
//
// Function: rst_no goes low as soon as rst_ni goes low, without a clock. After rst_ni goes high,
// rst_no stays low for Stages rising edges of clk_i and then goes high on a clock edge, so the
// release meets recovery and removal timing in the clk_i domain. A one is shifted through an
// esk_sync chain that rst_ni clears asynchronously.
// Latency: assertion is combinational through the flop reset (no clock needed); release takes
// Stages rising edges of clk_i after rst_ni rises (Stages + 1 if the first flop resolves late).
// Constraints: rst_ni to the reset pins of the chain is a false path (asynchronous assertion);
// rst_no is timed as recovery/removal to every flop it resets.
// Handshakes: none. rst_no is the reset for every flop of the clk_i domain.
module esk_rst_sync #(
    parameter int unsigned Stages = 2
) (
    // Clock of the domain being reset
    input  logic clk_i,
    // Asynchronous reset request, active low. Also sampled by the assertions, which Verilator
    // counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Synchronized reset, active low
    output logic rst_no
);

  esk_sync #(
      .Width     (1),
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) i_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (rst_no)
  );

  initial begin : p_param_check
    if (Stages < 2) begin
      $fatal(1, "esk_rst_sync %m: Stages must be at least 2");
    end
  end

`ifndef SYNTHESIS
  // Sequences start with rst_ni already low at one edge, so that a reset held low from time
  // zero (no falling edge in a two-state simulation) is not checked before it took effect.
  // While rst_ni stays low, rst_no is low.
  a_reset_held :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !rst_no);
  // After rst_ni rises, rst_no stays low for at least Stages - 1 more edges: Stages edges when
  // rst_ni rises between two edges, one less when it rises at an edge, where the first flop may
  // already take the one (in silicon it may go metastable there). That rst_no then rises is not
  // asserted: a short rst_ni pulse between two edges restarts the delay without being sampled.
  a_release_delay :
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> !rst_no [* Stages - 1]);
`endif

endmodule
`default_nettype wire
