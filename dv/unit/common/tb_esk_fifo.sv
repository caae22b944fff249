`default_nettype none
// tb_esk_fifo: self-checking unit test of esk_fifo.
//
// Eight configurations run side by side (Depth 1 to 5, registered and fall-through), each with
// random push, pop and flush, a reset under traffic, and a queue model in the testbench that
// gives the expected pop data, count, push_ready_o and pop_valid_o every cycle; the formal
// proof's ordering and no-loss checker (esk_fifo_order_chk) watches the same ports.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_fifo;

  localparam int unsigned NumCfg = 8;
  localparam int unsigned CfgDepth[NumCfg] = '{1, 1, 2, 3, 3, 4, 4, 5};
  localparam bit CfgFallThrough[NumCfg] = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
  localparam int unsigned NumCycles = 40000;
  localparam int unsigned WatchdogCycles = NumCycles + 1000;
  // A non-empty FIFO whose consumer is ready half of the time pops well within this bound.
  localparam int unsigned StallLimit = 200;
  localparam int unsigned ResetCycle = NumCycles / 2;

  typedef struct packed {
    logic [7:0]  tag;
    logic [15:0] value;
  } data_t;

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

  always @(posedge clk) begin : p_cycle
    cycle <= cycle + 1;
  end

  initial begin : p_main
    cycle  = 0;
    cfg_ok = '0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == ResetCycle);
    // Reset under traffic: the model is cleared in the configuration blocks.
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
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
    localparam int unsigned Depth = CfgDepth[g];
    localparam bit FallThrough = CfgFallThrough[g];
    localparam int unsigned CntW = $clog2(Depth + 1);

    logic                   flush;
    logic                   push_valid;
    logic                   push_ready;
    data_t                  push_data;
    logic                   pop_valid;
    logic                   pop_ready;
    data_t                  pop_data;
    logic        [CntW-1:0] count;

    // Reference model and statistics.
    data_t                  model_q    [$];
    data_t                  expected;
    logic        [     7:0] next_tag;
    int unsigned            stall;
    int unsigned            pops;
    int unsigned            fulls;
    int unsigned            bypasses;
    int unsigned            flushes;
    // Push and pop probability in percent; changed every 512 cycles to sweep the fill level.
    int unsigned            push_pct;
    int unsigned            pop_pct;

    esk_fifo #(
        .Depth      (Depth),
        .data_t     (data_t),
        .FallThrough(FallThrough)
    ) i_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .flush_i     (flush),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );

    // The ordering and no-loss checker of the formal proof, on the same ports, following the
    // pushes that a random bit picks (its properties in both forms: concurrent SVA by default,
    // the proof's single clocked expressions with ESK_FORMAL).
    logic track;
    always @(negedge clk) begin : p_track_pick
      track <= 1'($urandom_range(1));
    end

    esk_fifo_order_chk #(
        .Depth (Depth),
        .data_t(data_t)
    ) i_order_chk (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .flush_i     (flush),
        .push_valid_i(push_valid),
        .push_ready_i(push_ready),
        .push_data_i (push_data),
        .pop_valid_i (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_i  (pop_data),
        .count_i     (count),
        .track_i     (track)
    );

    initial begin : p_init
      flush      = 1'b0;
      push_valid = 1'b0;
      push_data  = '0;
      pop_ready  = 1'b0;
      next_tag   = '0;
      stall      = 0;
      pops       = 0;
      fulls      = 0;
      bypasses   = 0;
      flushes    = 0;
      push_pct   = 50;
      pop_pct    = 50;
    end

    // Check the outputs against the model at each edge, then update the model and drive the next
    // random inputs.
    initial
      forever begin : p_check_and_drive
        @(posedge clk);
        if (!rst_n) begin
          model_q.delete();
          stall = 0;
        end else begin
          if (32'(count) != model_q.size()) begin
            fail($sformatf("cfg %0d: count %0d, model %0d", g, count, model_q.size()));
          end
          if (push_ready != (model_q.size() < Depth)) begin
            fail($sformatf("cfg %0d: push_ready %0d with %0d entries", g, push_ready, model_q.size()
                 ));
          end
          if (pop_valid != (model_q.size() > 0 || (FallThrough && push_valid))) begin
            fail($sformatf("cfg %0d: pop_valid %0d with %0d entries", g, pop_valid, model_q.size()
                 ));
          end
          if (model_q.size() == Depth) begin
            fulls++;
          end
          if (push_valid && push_ready) begin
            model_q.push_back(push_data);
          end
          if (pop_valid && pop_ready) begin
            if (model_q.size() == 0) begin
              fail($sformatf("cfg %0d: pop from an empty model", g));
            end
            if (FallThrough && 32'(count) == 0) begin
              bypasses++;
            end
            expected = model_q.pop_front();
            if (pop_data != expected) begin
              fail($sformatf("cfg %0d: pop data %h, expected %h", g, pop_data, expected));
            end
            pops++;
          end
          if (flush) begin
            model_q.delete();
            flushes++;
          end
          if (model_q.size() > 0 && !(pop_valid && pop_ready)) begin
            stall++;
            if (stall > StallLimit) begin
              fail($sformatf("cfg %0d: no pop for %0d cycles", g, stall));
            end
          end else begin
            stall = 0;
          end
        end
        if (cycle % 512 == 0) begin
          push_pct = 10 + $urandom_range(80);
          pop_pct  = 10 + $urandom_range(80);
        end
        push_valid <= $urandom_range(99) < push_pct;
        push_data  <= '{tag: next_tag, value: 16'($urandom)};
        next_tag = next_tag + 8'd1;
        pop_ready <= ($urandom_range(99) < pop_pct) || (stall > StallLimit / 2);
        flush     <= $urandom_range(127) == 0;
      end

    initial
      forever begin : p_goals
        @(posedge clk);
        if (cycle == NumCycles) begin
          $display("cfg %0d (Depth %0d, FallThrough %0d): %0d pops, %0d full cycles,", g, Depth,
                   FallThrough, pops, fulls, " %0d bypasses, %0d flushes", bypasses, flushes);
          cfg_ok[g] <= pops > NumCycles / 10 && fulls > 0 && flushes > 0
              && (!FallThrough || bypasses > 0);
        end
      end
  end

endmodule
`default_nettype wire
