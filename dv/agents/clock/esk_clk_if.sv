`default_nettype none
// esk_clk_if: clock enables of the testbench's clock generators (the SoC clock controller).
//
// Function: fabric_en low stops the fabric clock of the block (the clock controller's job in
// Q_STOPPED); hart_en[c] low stops cluster c's hart clock (the cluster is powered down). The
// testbench's generators read them only while the clock is low, so a clock stops and starts
// with whole pulses.
// Timing: asynchronous; esk_clk_ctrl changes them at any time.
// Handshakes: none.
interface esk_clk_if;

  logic                         fabric_en;  // 1: the block's fabric clock runs
  logic [esk_pkg::MaxHarts-1:0] hart_en;  // per cluster: 1 the hart clock runs

endinterface

`default_nettype wire
