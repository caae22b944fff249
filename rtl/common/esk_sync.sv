`default_nettype none
// esk_sync: multi-flop synchronizer for an asynchronous input.
//
// Function: d_i is sampled by a chain of Stages flops clocked by clk_i; q_o is the last flop.
// The first flop may go metastable; the following flops give it Stages - 1 cycles to resolve.
// Multi-bit use: every bit is synchronized on its own and may arrive one cycle apart from the
// others, so Width > 1 is only for independent bits or for quasi-static values that are stable
// for longer than Stages + 1 cycles before they are used. Counters and other coded values must
// cross with a handshake (esk_cdc_req_rsp) or a Gray code.
// Latency: a change of d_i appears on q_o after Stages rising edges of clk_i (Stages + 1 when
// the first flop misses the change or resolves late).
// Reset: rst_ni asynchronously loads ResetValue into every stage.
// Constraints: the path into the first stage (sync_q[0]) is asynchronous and is excluded from
// timing (false path, or a max delay of one clk_i period where the source is a flop).
// Handshakes: none.
module esk_sync #(
    parameter int unsigned             Width      = 1,
    parameter int unsigned             Stages     = 2,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    // Clock and reset of the receiving domain
    input  logic             clk_i,
    // Also sampled by the reset assertion, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Asynchronous input
    input  logic [Width-1:0] d_i,
    // Synchronized output
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] sync_d;
  // In esk_rst_sync this chain drives asynchronous resets that assertions also sample through
  // disable iff, which Verilator reports as a synchronous use of an asynchronous signal.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0][Width-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  if (Stages > 1) begin : gen_chain
    assign sync_d = {sync_q[Stages-2:0], d_i};
  end else begin : gen_single
    // Rejected by the parameter check; kept so that the check can report it.
    assign sync_d = d_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sync_regs
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= sync_d;
    end
  end

  assign q_o = sync_q[Stages-1];

  initial begin : p_param_check
    if (Width < 1) begin
      $fatal(1, "esk_sync %m: Width must be at least 1");
    end
    if (Stages < 2) begin
      $fatal(1, "esk_sync %m: Stages must be at least 2");
    end
  end

`ifndef SYNTHESIS
  // While rst_ni stays low, q_o is ResetValue. The sequence starts with rst_ni already low at
  // one edge, so that a reset held low from time zero (no falling edge in a two-state
  // simulation) is not checked before it took effect.
  a_reset_value :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> q_o == ResetValue);
`endif

endmodule
`default_nettype wire
