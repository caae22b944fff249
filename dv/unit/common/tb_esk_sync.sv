`default_nettype none
// tb_esk_sync: self-checking unit test of esk_sync.
//
// Two instances (1 bit, 2 stages, reset value 0; 4 bits, 3 stages, reset value 4'b1010) see a
// random input that changes away from the clock edges, and resets at random times. The
// testbench keeps the input value sampled at each edge; q_o must equal the value sampled Stages
// edges earlier, and ResetValue during reset and until Stages edges after it.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_sync;


  localparam int unsigned NumCycles = 20000;
  localparam int unsigned WatchdogCycles = NumCycles + 1000;

  logic              clk;
  // Drives the design's asynchronous reset and is sampled by the testbench's checks.
  /* verilator lint_off SYNCASYNCNET */
  logic              rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int unsigned       cycle;
  logic        [1:0] cfg_ok;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  initial begin : p_clock
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial
    forever begin : p_cycle
      @(posedge clk);
      cycle <= cycle + 1;
    end

  // Reset pulses at random times, asserted and released 0.4 ns and 0.3 ns after a rising edge,
  // away from every clock edge.
  initial begin : p_reset
    rst_n = 1'b1;
    #0.4ns;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3ns;
    rst_n = 1'b1;
    forever begin
      repeat ($urandom_range(1000, 100)) @(posedge clk);
      #0.4ns;
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      #0.3ns;
      rst_n = 1'b1;
    end
  end

  initial begin : p_main
    cycle  = 0;
    cfg_ok = '0;
    wait (cycle == NumCycles);
    repeat (2) @(posedge clk);
    if (cfg_ok != '1) begin
      fail($sformatf("a configuration missed its coverage goals: %b", cfg_ok));
    end
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  for (genvar g = 0; g < 2; g++) begin : gen_cfg
    localparam int unsigned Width = (g == 0) ? 1 : 4;
    localparam int unsigned Stages = (g == 0) ? 2 : 3;
    localparam logic [Width-1:0] ResetValue = (g == 0) ? Width'(0) : Width'(4'b1010);

    logic        [Width-1:0] d;
    logic        [Width-1:0] q;
    // Input values sampled at the last edges, newest first; ResetValue fills in after reset.
    logic        [Width-1:0] history      [Stages];
    int unsigned             changes_seen;

    esk_sync #(
        .Width     (Width),
        .Stages    (Stages),
        .ResetValue(ResetValue)
    ) i_dut (
        .clk_i (clk),
        .rst_ni(rst_n),
        .d_i   (d),
        .q_o   (q)
    );

    initial begin : p_drive
      d = '0;
      forever begin
        @(posedge clk);
        #0.5ns;
        if ($urandom_range(3) == 0) begin
          d = Width'($urandom);
        end
      end
    end

    initial begin : p_check
      changes_seen = 0;
      for (int unsigned i = 0; i < Stages; i++) begin
        history[i] = ResetValue;
      end
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          for (int unsigned i = 0; i < Stages; i++) begin
            history[i] = ResetValue;
          end
        end else begin
          for (int unsigned i = Stages - 1; i > 0; i--) begin
            history[i] = history[i-1];
          end
          history[0] = d;
        end
        // Compare once the flops have updated in this time step.
        #0.1ns;
        if (q != history[Stages-1]) begin
          fail($sformatf(
               "Width %0d Stages %0d: q %h, expected %h", Width, Stages, q, history[Stages-1]));
        end
        if (history[Stages-1] != ResetValue) begin
          changes_seen++;
        end
      end
    end

    initial
      forever begin : p_goals
        @(posedge clk);
        if (cycle == NumCycles) begin
          cfg_ok[g] <= changes_seen > NumCycles / 4;
        end
      end
  end

endmodule
`default_nettype wire
