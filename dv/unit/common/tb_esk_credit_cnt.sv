`default_nettype none
// tb_esk_credit_cnt: self-checking unit test of esk_credit_cnt.
//
// Six configurations (MaxCredits, InitCredits) run side by side with random legal takes and
// gives, chosen from the testbench's own count (not from the design's outputs), including
// simultaneous take and give, and a reset under traffic. The model count gives the expected
// count_o, avail_o and full_o every cycle.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_credit_cnt;

  localparam int unsigned NumCfg = 6;
  localparam int unsigned CfgMax[NumCfg] = '{1, 1, 4, 5, 8, 16};
  localparam int unsigned CfgInit[NumCfg] = '{1, 0, 4, 2, 0, 16};
  localparam int unsigned NumCycles = 20000;
  localparam int unsigned WatchdogCycles = NumCycles + 1000;
  localparam int unsigned ResetCycle = NumCycles / 2;

  logic                     clk;
  logic                     rst_n;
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
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == ResetCycle);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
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
    localparam int unsigned MaxCredits = CfgMax[g];
    localparam int unsigned InitCredits = CfgInit[g];
    localparam int unsigned CntW = $clog2(MaxCredits + 1);

    logic                   take;
    logic                   give;
    logic                   avail;
    logic                   full;
    logic        [CntW-1:0] count;

    int unsigned            model_count;
    int unsigned            empties;
    int unsigned            fulls;
    int unsigned            both;
    // Take and give probability in percent; changed every 256 cycles to sweep the count.
    int unsigned            take_pct;
    int unsigned            give_pct;
    logic                   take_next;
    logic                   give_next;

    esk_credit_cnt #(
        .MaxCredits (MaxCredits),
        .InitCredits(InitCredits)
    ) i_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .take_i (take),
        .give_i (give),
        .avail_o(avail),
        .full_o (full),
        .count_o(count)
    );

    initial begin : p_init
      take        = 1'b0;
      give        = 1'b0;
      model_count = InitCredits;
      empties     = 0;
      fulls       = 0;
      both        = 0;
      take_pct    = 50;
      give_pct    = 50;
    end

    initial
      forever begin : p_check_and_drive
        @(posedge clk);
        if (!rst_n) begin
          model_count = InitCredits;
        end else begin
          if (32'(count) != model_count || avail != (model_count > 0)
            || full != (model_count == MaxCredits)) begin
            fail($sformatf(
                 "Max=%0d Init=%0d: count %0d avail %0d full %0d, model count %0d",
                 MaxCredits,
                 InitCredits,
                 count,
                 avail,
                 full,
                 model_count
                 ));
          end
          if (model_count == 0) begin
            empties++;
          end
          if (model_count == MaxCredits) begin
            fulls++;
          end
          if (take && give) begin
            both++;
          end
          if (take && !give) begin
            model_count--;
          end else if (give && !take) begin
            model_count++;
          end
        end
        if (cycle % 256 == 0) begin
          take_pct = 10 + $urandom_range(80);
          give_pct = 10 + $urandom_range(80);
        end
        // Legal by the model's count after this edge: a take needs a credit, a give needs room.
        take_next = (model_count > 0) && ($urandom_range(99) < take_pct);
        give_next = (model_count < MaxCredits) && ($urandom_range(99) < give_pct);
        take <= rst_n && take_next;
        give <= rst_n && give_next;
      end

    // Credit conservation, the formal harness's property as concurrent SVA: the credits the
    // receiver holds (MaxCredits - InitCredits at reset, one more per take, one fewer per give)
    // and the counter's always add up to MaxCredits.
    int unsigned held;
    always_ff @(posedge clk or negedge rst_n) begin : p_held
      if (!rst_n) begin
        held <= MaxCredits - InitCredits;
      end else begin
        held <= held + 32'(take && !give) - 32'(give && !take);
      end
    end

    a_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + held == MaxCredits)
    else
      fail($sformatf(
           "Max=%0d Init=%0d: credits not conserved: count %0d, receiver %0d",
           MaxCredits,
           InitCredits,
           count,
           held
           ));

    initial
      forever begin : p_goals
        @(posedge clk);
        if (cycle == NumCycles) begin
          $display("Max=%0d Init=%0d: %0d empty, %0d full, %0d take+give cycles", MaxCredits,
                   InitCredits, empties, fulls, both);
          cfg_ok[g] <= empties > 0 && fulls > 0 && (MaxCredits < 2 || both > 0);
        end
      end
  end

endmodule
`default_nettype wire
