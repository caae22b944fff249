`default_nettype none
// tb_esk_first_set: self-checking unit test of esk_first_set.
//
// Widths 1, 2, 3, 5, 8, 13, 64, 65 and 256 are checked side by side: every input value for
// widths up to 13, and random inputs (sparse, dense, single-bit and zero) for the wider ones.
// The expected index, one-hot vector and valid come from a loop in the testbench. The design is
// combinational; the testbench steps one input per 1 ns and its watchdog counts those steps.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_first_set;

  localparam int unsigned NumCfg = 9;
  localparam int unsigned CfgWidth[NumCfg] = '{1, 2, 3, 5, 8, 13, 64, 65, 256};
  localparam int unsigned ExhaustiveMaxWidth = 13;
  localparam int unsigned RandomVectors = 20000;
  localparam int unsigned WatchdogSteps = 100000;

  int unsigned              step;
  logic        [NumCfg-1:0] cfg_done;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  initial begin : p_main
    step     = 0;
    cfg_done = '0;
    wait (cfg_done == '1);
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    forever begin
      #1ns;
      step++;
      if (step > WatchdogSteps) begin
        fail("watchdog: step limit reached");
      end
    end
  end

  for (genvar g = 0; g < NumCfg; g++) begin : gen_cfg
    localparam int unsigned Width = CfgWidth[g];
    localparam int unsigned IdxW = (Width > 1) ? $clog2(Width) : 1;

    logic [Width-1:0] in;
    logic             valid;
    logic [ IdxW-1:0] idx;
    logic [Width-1:0] onehot;

    esk_first_set #(
        .Width(Width)
    ) i_dut (
        .in_i    (in),
        .valid_o (valid),
        .idx_o   (idx),
        .onehot_o(onehot)
    );

    // Compare the design against a loop for the current input.
    task automatic check();
      int               expected_idx;
      logic [Width-1:0] expected_onehot;
      expected_idx    = -1;
      expected_onehot = '0;
      for (int unsigned i = 0; i < Width; i++) begin
        if (expected_idx < 0 && in[i]) begin
          expected_idx       = int'(i);
          expected_onehot[i] = 1'b1;
        end
      end
      if (valid != (expected_idx >= 0) || onehot != expected_onehot
          || (expected_idx >= 0 && 32'(idx) != expected_idx)
          || (expected_idx < 0 && idx != '0)) begin
        fail($sformatf(
             "Width %0d: in %h gave valid %0d idx %0d onehot %h, expected idx %0d",
             Width,
             in,
             valid,
             idx,
             onehot,
             expected_idx
             ));
      end
    endtask

    // Random vector with a random density: zero, one bit, sparse or dense.
    function automatic logic [Width-1:0] random_vector();
      logic        [Width-1:0] v;
      int unsigned             kind;
      kind = $urandom_range(3);
      v    = '0;
      for (int unsigned i = 0; i < Width; i++) begin
        case (kind)
          0:       v[i] = 1'b0;
          1:       v[i] = ($urandom_range(Width - 1) == 0);
          2:       v[i] = ($urandom_range(15) == 0);
          default: v[i] = ($urandom_range(1) == 0);
        endcase
      end
      if (kind == 1 && v == '0) begin
        v[$urandom_range(Width-1)] = 1'b1;
      end
      return v;
    endfunction

    if (Width <= ExhaustiveMaxWidth) begin : gen_exhaustive
      initial begin : p_stimulus
        in = '0;
        #0.5ns;
        for (int unsigned value = 0; value < (1 << Width); value++) begin
          in = Width'(value);
          #1ns;
          check();
        end
        cfg_done[g] = 1'b1;
      end
    end else begin : gen_random
      initial begin : p_stimulus
        in = '0;
        #0.5ns;
        for (int unsigned n = 0; n < RandomVectors; n++) begin
          in = random_vector();
          #1ns;
          check();
        end
        cfg_done[g] = 1'b1;
      end
    end
  end

endmodule
`default_nettype wire
