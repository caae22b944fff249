`default_nettype none
// tb_esk_rr_arb: self-checking unit test of esk_rr_arb.
//
// Configurations N = 1, 2, 3, 4, 5, 8 and 256 run side by side. Requesters raise random
// requests, mostly hold them until acknowledged and sometimes withdraw them; acknowledges come
// at random while a grant is valid; a reset hits under traffic. A round-robin model in the
// testbench (a loop from the model's pointer) gives the expected grant every cycle, and the
// testbench measures the acknowledges that a held request waits (at most N - 1).
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_rr_arb;

  localparam int unsigned NumCfg = 7;
  localparam int unsigned CfgN[NumCfg] = '{1, 2, 3, 4, 5, 8, 256};
  localparam int unsigned NumCycles = 30000;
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
    localparam int unsigned N = CfgN[g];
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

    logic        [   N-1:0] req;
    logic        [   N-1:0] req_next;
    logic                   ack;
    logic        [   N-1:0] gnt;
    logic        [IdxW-1:0] gnt_idx;
    logic                   gnt_valid;

    // Model state and statistics.
    int unsigned            model_ptr;
    int                     expected_idx;
    int unsigned            wait_acks    [N];
    int unsigned            max_wait;
    int unsigned            acks;
    // Request probability per cycle in per mille; sparse for wide arbiters.
    int unsigned            raise_pm;

    esk_rr_arb #(
        .N(N)
    ) i_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .req_i      (req),
        .ack_i      (ack),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );

    initial begin : p_init
      req       = '0;
      ack       = 1'b0;
      model_ptr = 0;
      max_wait  = 0;
      acks      = 0;
      raise_pm  = (N > 16) ? 20 : 300;
      for (int unsigned i = 0; i < N; i++) begin
        wait_acks[i] = 0;
      end
    end

    initial
      forever begin : p_check_and_drive
        @(posedge clk);
        if (!rst_n) begin
          model_ptr = 0;
          for (int unsigned i = 0; i < N; i++) begin
            wait_acks[i] = 0;
          end
        end else begin
          // Expected grant: the first requester at or after the pointer, wrapping around.
          expected_idx = -1;
          for (int unsigned k = 0; k < N; k++) begin
            if (expected_idx < 0 && req[(model_ptr+k)%N]) begin
              expected_idx = int'((model_ptr + k) % N);
            end
          end
          if (gnt_valid != (expected_idx >= 0)) begin
            fail($sformatf("N=%0d: gnt_valid %0d, expected %0d", N, gnt_valid, expected_idx >= 0));
          end
          if (expected_idx >= 0) begin
            if (32'(gnt_idx) != expected_idx || gnt != (N'(1) << expected_idx)) begin
              fail($sformatf("N=%0d: grant %0d (%h), expected %0d", N, gnt_idx, gnt, expected_idx));
            end
          end else if (gnt != '0) begin
            fail($sformatf("N=%0d: grant %h without request", N, gnt));
          end
          // Acknowledges waited by each held request.
          for (int unsigned i = 0; i < N; i++) begin
            if (!req[i] || (ack && expected_idx == int'(i))) begin
              wait_acks[i] = 0;
            end else if (ack) begin
              wait_acks[i]++;
              if (wait_acks[i] > max_wait) begin
                max_wait = wait_acks[i];
              end
              if (wait_acks[i] > N - 1) begin
                fail($sformatf("N=%0d: requester %0d waited %0d acknowledges", N, i, wait_acks[i]));
              end
            end
          end
          if (ack) begin
            model_ptr = (expected_idx + 1) % N;
            acks++;
          end
        end
        // Next requests: granted and acknowledged requests drop with 70 %, others are held, and
        // rarely withdrawn.
        for (int unsigned i = 0; i < N; i++) begin
          if (!req[i]) begin
            req_next[i] = $urandom_range(999) < raise_pm;
          end else if (ack && expected_idx == int'(i)) begin
            req_next[i] = $urandom_range(99) >= 70;
          end else begin
            req_next[i] = $urandom_range(999) >= 5;
          end
        end
        req <= req_next;
      end

    // The acknowledge follows the current grant within the cycle.
    initial
      forever begin : p_ack
        @(negedge clk);
        ack = gnt_valid && ($urandom_range(99) < 60);
      end

    initial
      forever begin : p_goals
        @(posedge clk);
        if (cycle == NumCycles) begin
          $display("N=%0d: %0d acknowledges, longest wait %0d acknowledges", N, acks, max_wait);
          cfg_ok[g] <= acks > NumCycles / 10 && (N < 3 || max_wait >= 2);
        end
      end
  end

endmodule
`default_nettype wire
