`default_nettype none
// esk_lines_if: the interrupt outputs of one hart, in the hart's cluster clock: meip, seip, the
// guest external interrupt lines (hgeip bits 1..NumGuests as geip[0..NumGuests-1]) and sgeip.
//
// Function: the testbench connects the block's outputs of that hart; geip has MaxGuests bits
// and the configuration's NumGuests low bits are connected, the others are zero.
// Timing: sampled at the rising edge of clk_i, the clock of the block's line synchronizers.
// Handshakes: none; levels.
interface esk_lines_if (
    input logic clk_i,  // the hart's cluster clock
    input logic rst_ni  // the cluster's reset as applied to the block, active low
);

  logic                          meip;
  logic                          seip;
  logic [esk_pkg::MaxGuests-1:0] geip;
  logic                          sgeip;

endinterface

`default_nettype wire
