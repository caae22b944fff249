`default_nettype none
// esk_idc_any: per IDC of one direct-mode domain, "some source is eligible for this IDC".
//
// Function: any_o[k] is the OR over every source s of (pend[s] and hart[s] = k), independent of
// IPRIO and ithreshold. The domain's line uses it to let its stable "topi != 0" term fall as soon
// as nothing at all is eligible for the IDC, without waiting for a rescan or a drain to end.
// Structure: stage 1 ORs the leaves of each 64-bit source word per IDC (hart compare, AND, a
// 64-input OR) into a register; stage 2 ORs the NumWords word results per IDC into any_o.
// Latency: 2 cycles: any_o in cycle t reflects pend_i and hart_i of cycle t - 2.
// Handshakes: none; inputs are levels.
module esk_idc_any #(
    parameter int unsigned              NumWords = 9,
    parameter int unsigned              NumIdc   = 4,
    parameter int unsigned              IdcW     = 2,
    // The IDC harts of the domain; the others never see a source.
    parameter logic        [NumIdc-1:0] InDom    = '1
) (
    input  logic                                clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Eligibility and target hart of every source, in 64-bit words (padding never eligible)
    input  logic [NumWords-1:0][63:0]           pend_i,
    input  logic [NumWords-1:0][63:0][IdcW-1:0] hart_i,
    // Some source was eligible for IDC k two cycles ago (registered)
    output logic [  NumIdc-1:0]                 any_o
);

  localparam int unsigned WordBits = 64;

  // Stage 1: per word and IDC, any eligible leaf. Control state, reset.
  logic [NumWords-1:0][NumIdc-1:0] word_any_d;
  logic [NumWords-1:0][NumIdc-1:0] word_any_q;
  logic [  NumIdc-1:0]             any_d;
  logic [  NumIdc-1:0]             any_q;

  always_comb begin : p_word_any
    for (int unsigned w = 0; w < NumWords; w++) begin
      for (int unsigned k = 0; k < NumIdc; k++) begin
        logic [WordBits-1:0] leaf;
        for (int unsigned i = 0; i < WordBits; i++) begin
          leaf[i] = pend_i[w][i] && (hart_i[w][i] == IdcW'(k));
        end
        word_any_d[w][k] = InDom[k] && (leaf != '0);
      end
    end
  end

  // Stage 2: OR over the words.
  always_comb begin : p_any
    any_d = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      any_d = any_d | word_any_q[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      word_any_q <= '0;
      any_q      <= '0;
    end else begin
      word_any_q <= word_any_d;
      any_q      <= any_d;
    end
  end

  assign any_o = any_q;

  initial begin : p_param_check
    if (NumWords < 1 || NumIdc < 1 || (32'd1 << IdcW) < NumIdc) begin
      $fatal(1, "esk_idc_any %m: NumWords and NumIdc must be at least 1, IdcW must index NumIdc");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // IDCs outside the hart set never see a source (the domain checks the summary itself against a
  // loop over the sources).
  a_any_in_dom :
  assert property ((any_o & ~InDom) == '0);
  a_known_after_reset :
  assert property (!$isunknown(any_o));
`endif

endmodule
`default_nettype wire
