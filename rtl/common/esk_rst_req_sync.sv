`default_nettype none
// esk_rst_req_sync: reset-request synchronizer, for a reset that comes from another reset domain.
//
// Function: rst_no resets flops of the clk_i domain on behalf of an asynchronous reset request of
// another domain (req_rst_ni), and both asserts and releases on rising edges of clk_i, so logic of
// the clk_i domain that reads those flops never sees them change between two edges. The request
// is caught by an esk_rst_sync (asserted at once, released after CatchStages edges), which
// stretches a pulse of any length to at least CatchStages - 1 edges, and that level passes an
// esk_sync into rst_no. The domain's own reset (rst_ni) asserts rst_no at once (it clears the
// synchronizer and gates its output), as it does every flop of the domain.
// Latency: assertion Stages rising edges of clk_i after req_rst_ni falls (one more when the first
// synchronizer flop resolves late), also for a pulse shorter than a period; release CatchStages
// plus Stages edges after req_rst_ni rises (one fewer or more at a metastable edge).
// Constraints: req_rst_ni to the reset pins of the catch chain is a false path; the catch output
// into the first flop of the synchronizer is asynchronous (a false path, or one clk_i period);
// rst_no (an AND of two clk_i flops) is timed as recovery/removal to every flop it resets.
// Handshakes: none. The clk_i clock must run for the request to take effect.
module esk_rst_req_sync #(
    parameter int unsigned Stages      = 2,
    // Edges the caught request stays asserted after its release (at least Stages + 2, so that
    // the synchronized reset is asserted while the caught level is still low).
    parameter int unsigned CatchStages = 4
) (
    // Clock and own reset of the domain being reset (rst_ni released in clk_i)
    input  logic clk_i,
    // Also sampled by the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    // Reset request of another domain, asynchronous, active low
    input  logic req_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The request caught (asserted at once, released after CatchStages edges): a level of the
    // requesting domain, only for the synchronizer below and for other synchronizers
    output logic caught_no,
    // Reset of the clk_i domain: asserted by rst_ni at once, by the request on a clk_i edge
    output logic rst_no
);

  esk_rst_sync #(
      .Stages(CatchStages)
  ) i_catch (
      .clk_i (clk_i),
      .rst_ni(req_rst_ni),
      .rst_no(caught_no)
  );

  logic synced_n;

  esk_sync #(
      .Width     (1),
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) i_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (caught_no),
      .q_o   (synced_n)
  );

  // The own reset also gates the output directly: an AND of two flops of clk_i (rst_ni is
  // released on a clk_i edge, before the synchronizer's flops can rise), so it stays glitch-free,
  // and the output is low whenever rst_ni is, whatever state the chain's flops start in.
  assign rst_no = rst_ni && synced_n;

  initial begin : p_param_check
    if (Stages < 2) begin
      $fatal(1, "esk_rst_req_sync %m: Stages must be at least 2");
    end
    if (CatchStages < Stages + 2) begin
      $fatal(1, "esk_rst_req_sync %m: CatchStages must be at least Stages + 2");
    end
  end

`ifndef SYNTHESIS
  // rst_no changes only in the time step of a rising edge of clk_i (it is a flop of clk_i), except
  // when the domain's own reset asserts it.
  longint unsigned rise_time;
  // A checker's time stamp: blocking, so the checks below read it in the same time step.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin : p_rise_time
    rise_time = $time;
  end
  /* verilator lint_on BLKSEQ */
  always @(rst_no) begin : p_chk_edge
    if (rst_ni) begin
      a_rst_on_edge : assert ($time == rise_time);
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking

  // A request caught is not lost: once the caught level has been low at one edge, rst_no is low
  // Stages edges later (the edge in between may resolve either way).
  a_request_asserts :
  assert property (disable iff (!rst_ni) !caught_no ##1 !caught_no |-> ##[0:Stages-1] !rst_no);
  // The caught level is released only after the reset is asserted.
  a_caught_covers_reset :
  assert property (disable iff (!rst_ni) $rose(caught_no) |-> !rst_no);
`endif

endmodule
`default_nettype wire
