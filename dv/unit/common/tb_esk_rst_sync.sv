`default_nettype none
// tb_esk_rst_sync: self-checking unit test of esk_rst_sync.
//
// Two instances (2 and 3 stages) get reset pulses at random times, some while the clock is
// stopped. The testbench checks that rst_no falls within 10 ps of rst_ni, also without a clock
// edge, and rises exactly at the Stages-th rising clock edge after rst_ni rises.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_rst_sync;

  // Random delays are never zero here: each has a constant offset.
  /* verilator lint_off ZERODLY */

  localparam int unsigned NumPulses = 400;
  localparam int unsigned WatchdogCycles = 200000;

  logic        clk;
  logic        clk_run;
  // Drives the design's asynchronous reset and is sampled by the testbench's checks.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int unsigned cycle;
  int unsigned pulses;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  // The clock can be stopped to check that assertion needs no clock edge.
  initial begin : p_clock
    clk = 1'b0;
    forever begin
      #1ns;
      clk = clk_run ? ~clk : 1'b0;
    end
  end

  initial
    forever begin : p_cycle
      @(posedge clk);
      cycle <= cycle + 1;
    end

  initial begin : p_main
    cycle   = 0;
    pulses  = 0;
    clk_run = 1'b1;
    rst_n   = 1'b1;
    // Every change is 0.3 ns or 0.5 ns after a whole nanosecond, where the clock toggles.
    #0.3ns;
    for (int unsigned n = 0; n < NumPulses; n++) begin
      #($urandom_range(40, 1) * 1ns);
      clk_run = $urandom_range(3) != 0;
      #0.2ns;
      rst_n = 1'b0;
      #($urandom_range(10, 1) * 1ns);
      clk_run = 1'b1;
      #($urandom_range(10, 1) * 1ns);
      rst_n = 1'b1;
      pulses++;
      #0.8ns;
    end
    #100ns;
    if (gen_cfg[0].releases_checked < NumPulses / 2
        || gen_cfg[1].releases_checked < NumPulses / 2) begin
      fail($sformatf(
           "too few releases checked: %0d and %0d",
           gen_cfg[0].releases_checked,
           gen_cfg[1].releases_checked
           ));
    end
    $display("%0d and %0d releases checked", gen_cfg[0].releases_checked,
             gen_cfg[1].releases_checked);
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  for (genvar g = 0; g < 2; g++) begin : gen_cfg
    localparam int unsigned Stages = g + 2;

    logic        rst_sync_n;
    int unsigned edges_since_release;
    int unsigned releases_checked = 0;

    esk_rst_sync #(
        .Stages(Stages)
    ) i_dut (
        .clk_i (clk),
        .rst_ni(rst_n),
        .rst_no(rst_sync_n)
    );

    // Assertion: rst_no is low within 10 ps of rst_ni, clock running or not.
    initial
      forever begin : p_check_assert
        @(negedge rst_n);
        // After the flops' asynchronous reset has taken effect in this time step.
        #10ps;
        if (rst_sync_n !== 1'b0) begin
          fail($sformatf("Stages %0d: rst_no did not follow rst_ni low", Stages));
        end
      end

    // Release: rst_no rises at the Stages-th rising edge after rst_ni rose, not before.
    initial
      forever begin : p_check_release
        @(posedge rst_n);
        edges_since_release = 0;
        while (rst_n) begin
          @(posedge clk or negedge rst_n);
          if (!rst_n) begin
            break;
          end
          edges_since_release++;
          #0.1ns;
          if (rst_sync_n != (edges_since_release >= Stages)) begin
            fail($sformatf(
                 "Stages %0d: rst_no %0d after %0d edges", Stages, rst_sync_n, edges_since_release
                 ));
          end
          if (edges_since_release > Stages) begin
            releases_checked++;
            break;
          end
        end
      end
  end

  /* verilator lint_on ZERODLY */

endmodule
`default_nettype wire
