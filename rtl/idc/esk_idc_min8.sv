`default_nettype none
// esk_idc_min8: minimum over eight (priority, position) candidates.
//
// Function: of the valid inputs, selects the one with the lowest priority number; among equal
// priorities the lowest position wins, so with inputs in increasing source order the result is
// the (priority, source) minimum of the direct-mode rule. Outputs the winner's priority, its
// position (3 bits) and its payload (the lower part of its source number, carried from an
// earlier tree stage). valid_o is low when no input is valid; the other outputs are then zero.
// Structure: a balanced tree of three levels of two-input nodes; a node compares PrioW bits and
// keeps its lower input unless the upper one is valid with a strictly lower priority.
// Latency: combinational, no clock. Depth: three PrioW-bit compares and 2:1 multiplexers.
// Handshakes: none.
module esk_idc_min8 #(
    parameter int unsigned PrioW = 4,
    parameter int unsigned PayW  = 1
) (
    // Candidates, position 0 first
    input  logic [      7:0]            valid_i,
    input  logic [      7:0][PrioW-1:0] prio_i,
    input  logic [      7:0][ PayW-1:0] pay_i,
    // Winner
    output logic                        valid_o,
    output logic [PrioW-1:0]            prio_o,
    output logic [      2:0]            pos_o,
    output logic [ PayW-1:0]            pay_o
);

  // Candidate width through the tree: valid, priority, position so far, payload.
  localparam int unsigned PosW = 3;

  typedef struct packed {
    logic             valid;
    logic [PrioW-1:0] prio;
    logic [PosW-1:0]  pos;
    logic [PayW-1:0]  pay;
  } cand_t;

  // The upper candidate wins only when it is valid and strictly better; ties keep the lower one.
  function automatic cand_t pick(cand_t lo, cand_t hi);
    return (hi.valid && (!lo.valid || (hi.prio < lo.prio))) ? hi : lo;
  endfunction

  cand_t [7:0] lvl0;
  cand_t [3:0] lvl1;
  cand_t [1:0] lvl2;
  cand_t       win;

  always_comb begin : p_leaves
    for (int unsigned i = 0; i < 8; i++) begin
      lvl0[i].valid = valid_i[i];
      lvl0[i].prio  = valid_i[i] ? prio_i[i] : '0;
      lvl0[i].pos   = PosW'(i);
      lvl0[i].pay   = valid_i[i] ? pay_i[i] : '0;
    end
  end

  always_comb begin : p_tree
    for (int unsigned i = 0; i < 4; i++) begin
      lvl1[i] = pick(lvl0[2*i], lvl0[2*i+1]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      lvl2[i] = pick(lvl1[2*i], lvl1[2*i+1]);
    end
    win = pick(lvl2[0], lvl2[1]);
  end

  assign valid_o = win.valid;
  assign prio_o  = win.valid ? win.prio : '0;
  assign pos_o   = win.valid ? win.pos : '0;
  assign pay_o   = win.valid ? win.pay : '0;

  initial begin : p_param_check
    if (PrioW < 1 || PrioW > 8) begin
      $fatal(1, "esk_idc_min8 %m: PrioW must be 1..8");
    end
    if (PayW < 1) begin
      $fatal(1, "esk_idc_min8 %m: PayW must be at least 1");
    end
  end

`ifndef SYNTHESIS
  // The winner is a valid input, and no valid input beats it (lower priority, or equal priority
  // at a lower position).
  logic [7:0] beats;

  always_comb begin : p_check
    for (int unsigned i = 0; i < 8; i++) begin
      beats[i] = valid_i[i] && ((prio_i[i] < prio_o) || ((prio_i[i] == prio_o) && (3'(i) < pos_o)));
    end
    if (valid_o) begin
      assert (valid_i[pos_o] && (prio_i[pos_o] == prio_o));
      assert (beats == '0);
    end else begin
      assert (valid_i == '0);
    end
  end
`endif

endmodule
`default_nettype wire
