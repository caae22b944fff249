`default_nettype none
// tb_esk_ram_sp: self-checking unit test of the esk_ram_sp behavioural model.
//
// Two instances (256 x 64, the default, and 13 x 7, a depth that is not a power of two) get
// random reads, writes and idle cycles, with bursts on a few addresses so that reads often
// follow writes to the same word. A word array in the testbench, with a written flag per word,
// gives the expected read data in the cycle after each read of a written word.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_ram_sp;

  localparam int unsigned NumCfg = 2;
  localparam int unsigned CfgDepth[NumCfg] = '{256, 13};
  localparam int unsigned CfgWidth[NumCfg] = '{64, 7};
  localparam int unsigned NumCycles = 30000;
  localparam int unsigned WatchdogCycles = NumCycles + 1000;

  logic                     clk;
  int unsigned              cycle;
  logic        [NumCfg-1:0] cfg_ok;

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

  for (genvar g = 0; g < NumCfg; g++) begin : gen_cfg
    localparam int unsigned Depth = CfgDepth[g];
    localparam int unsigned Width = CfgWidth[g];
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

    logic                    req;
    logic                    we;
    logic        [AddrW-1:0] addr;
    logic        [Width-1:0] wdata;
    logic        [Width-1:0] rdata;

    logic        [Width-1:0] model_mem     [Depth];
    logic                    model_written [Depth];
    // Expected read data for the cycle after a read of a written word.
    logic                    check_next;
    logic        [Width-1:0] expected;
    int unsigned             checked_reads;
    logic        [AddrW-1:0] hot_addr;

    esk_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) i_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    initial begin : p_init
      req           = 1'b0;
      we            = 1'b0;
      addr          = '0;
      wdata         = '0;
      check_next    = 1'b0;
      checked_reads = 0;
      hot_addr      = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        model_written[i] = 1'b0;
      end
    end

    initial
      forever begin : p_check_and_drive
        @(posedge clk);
        // Read data of the previous cycle's read is on rdata now.
        if (check_next) begin
          if (rdata != expected) begin
            fail($sformatf("RAM %0dx%0d: read data %h, expected %h", Depth, Width, rdata, expected
                 ));
          end
          checked_reads++;
        end
        check_next = 1'b0;
        if (req && we) begin
          model_mem[addr]     = wdata;
          model_written[addr] = 1'b1;
        end else if (req && model_written[addr]) begin
          check_next = 1'b1;
          expected   = model_mem[addr];
        end
        if (cycle % 64 == 0) begin
          hot_addr = AddrW'($urandom_range(Depth - 1));
        end
        req   <= $urandom_range(99) < 80;
        we    <= $urandom_range(1) == 0;
        addr  <= ($urandom_range(1) == 0) ? hot_addr : AddrW'($urandom_range(Depth - 1));
        wdata <= Width'({$urandom, $urandom});
      end

    initial
      forever begin : p_goals
        @(posedge clk);
        if (cycle == NumCycles) begin
          $display("RAM %0dx%0d: %0d reads checked", Depth, Width, checked_reads);
          cfg_ok[g] <= checked_reads > NumCycles / 5;
        end
      end
  end

endmodule
`default_nettype wire
