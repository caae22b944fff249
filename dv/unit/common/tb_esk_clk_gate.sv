`default_nettype none
// tb_esk_clk_gate: self-checking unit test of esk_clk_gate.
//
// en_i and test_en_i change at random times in both clock phases, including the high phase,
// where a change must not reach clk_o. The testbench keeps the enable it sampled at each
// rising edge of clk_i and checks every 100 ps that clk_o equals clk_i and that enable, so a
// cut, stretched or extra pulse fails. It also counts the gated pulses.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_clk_gate;

  // Random delays are never zero here: each has a constant offset.
  /* verilator lint_off ZERODLY */

  localparam int unsigned NumCycles = 20000;
  localparam int unsigned WatchdogCycles = NumCycles + 1000;

  logic        clk;
  logic        en;
  logic        test_en;
  logic        clk_gated;
  logic        en_at_rise;
  int unsigned cycle;
  int unsigned pulses_expected;
  int unsigned pulses_seen;
  int unsigned high_phase_changes;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  esk_clk_gate i_dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (clk_gated)
  );

  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Enable changes at 50 ps steps, never at a clock edge.
  initial begin : p_enable
    en                 = 1'b0;
    test_en            = 1'b0;
    high_phase_changes = 0;
    #0.05ns;
    forever begin
      #($urandom_range(40, 1) * 100ps);
      if (clk) begin
        high_phase_changes++;
      end
      if ($urandom_range(9) == 0) begin
        test_en = ~test_en;
      end else begin
        en = ~en;
      end
    end
  end

  initial begin : p_reference
    cycle           = 0;
    pulses_expected = 0;
    en_at_rise      = 1'b0;
    forever begin
      @(posedge clk);
      en_at_rise = en | test_en;
      cycle++;
      if (en_at_rise) begin
        pulses_expected++;
      end
    end
  end

  initial begin : p_count
    pulses_seen = 0;
    forever begin
      @(posedge clk_gated);
      pulses_seen++;
    end
  end

  // Sampled between the 50 ps enable steps and away from the clock edges.
  initial begin : p_check
    #0.125ns;
    forever begin
      #100ps;
      if (cycle > 0 && clk_gated != (clk && en_at_rise)) begin
        fail($sformatf("clk_o %0d with clk_i %0d and latched enable %0d", clk_gated, clk, en_at_rise
             ));
      end
    end
  end

  initial begin : p_main
    wait (cycle == NumCycles);
    #0.5ns;
    if (pulses_seen != pulses_expected) begin
      fail($sformatf("%0d gated pulses, expected %0d", pulses_seen, pulses_expected));
    end
    if (high_phase_changes < NumCycles / 20 || pulses_seen < NumCycles / 4) begin
      fail("too few enable changes in the high phase or too few pulses");
    end
    $display("%0d gated pulses, %0d enable changes in the high phase", pulses_seen,
             high_phase_changes);
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  /* verilator lint_on ZERODLY */

endmodule
`default_nettype wire
