`default_nettype none
// tb_esk_rst_req_sync: self-checking unit test of esk_rst_req_sync.
//
// Two instances (Stages 2 with CatchStages 4, Stages 3 with CatchStages 6) get reset-request
// pulses at random times, many shorter than a clock period, and now and then a pulse of the
// domain's own reset. A cycle model written from the cell's page (a catch chain that the request
// clears at once, a synchronizer chain that the own reset clears at once) gives rst_no after each
// rising edge; the testbench compares it there, checks between edges that rst_no only changes
// with the own reset, and counts that every request pulse, however short, asserted rst_no.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_rst_req_sync;

  // Random delays are never zero here: each has a constant offset.
  /* verilator lint_off ZERODLY */

  localparam int unsigned NumPulses = 600;
  localparam int unsigned WatchdogCycles = 400000;

  logic        clk;
  // Drive the design's asynchronous resets and are sampled by the testbench's checks.
  /* verilator lint_off SYNCASYNCNET */
  logic        req_n;
  logic        own_n;
  /* verilator lint_on SYNCASYNCNET */
  int unsigned cycle;
  int unsigned short_pulses;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  // 2 ns clock; its edges are at whole nanoseconds.
  initial begin : p_clock
    clk = 1'b0;
    forever begin
      #1ns;
      clk = ~clk;
    end
  end

  initial
    forever begin : p_cycle
      @(posedge clk);
      cycle <= cycle + 1;
    end

  initial begin : p_main
    int unsigned width;
    cycle        = 0;
    short_pulses = 0;
    req_n        = 1'b1;
    own_n        = 1'b1;
    // Power-on: the own reset falls (an edge for every flop it clears), then rises.
    #0.3ns;
    own_n = 1'b0;
    req_n = 1'b0;
    #10ns;
    own_n = 1'b1;
    req_n = 1'b1;
    #40ns;
    // Every change is 0.1 to 0.9 ns after a whole nanosecond, never at a clock edge.
    for (int unsigned n = 0; n < NumPulses; n++) begin
      #($urandom_range(30, 1) * 1ns);
      if ($urandom_range(9) == 0) begin
        own_n = 1'b0;
        #($urandom_range(8, 1) * 1ns);
        own_n = 1'b1;
        #($urandom_range(30, 1) * 1ns);
      end
      req_n = 1'b0;
      // A third of the pulses are shorter than a period (0.2 to 1.8 ns).
      width = ($urandom_range(2) == 0) ? $urandom_range(9, 1) * 200 : $urandom_range(20, 1) * 1000;
      if (width < 2000) short_pulses++;
      #(width * 1ps);
      req_n = 1'b1;
    end
    #100ns;
    if (gen_cfg[0].missed != 0 || gen_cfg[1].missed != 0) fail("a request was missed");
    if (short_pulses < NumPulses / 5 || gen_cfg[0].asserts < NumPulses / 2
        || gen_cfg[1].asserts < NumPulses / 2) begin
      fail($sformatf(
           "too few pulses: %0d short, %0d and %0d assertions seen",
           short_pulses,
           gen_cfg[0].asserts,
           gen_cfg[1].asserts
           ));
    end
    $display("%0d request pulses (%0d shorter than a period); %0d and %0d assertions checked",
             NumPulses, short_pulses, gen_cfg[0].asserts, gen_cfg[1].asserts);
    $display("PASS");
    $finish;
  end

  initial begin : p_watchdog
    wait (cycle == WatchdogCycles);
    fail("watchdog: cycle limit reached");
  end

  for (genvar g = 0; g < 2; g++) begin : gen_cfg
    localparam int unsigned Stages = g + 2;
    localparam int unsigned CatchStages = 2 * Stages;

    logic                          rst_n;
    logic                          caught_n;
    // Model: the two chains.
    logic        [CatchStages-1:0] m_catch;
    logic        [     Stages-1:0] m_sync;
    // The own reset was low at some time since the last edge (no check between edges then).
    bit                            own_was_low;
    // A request pulse not yet followed by rst_no low.
    bit                            pending;
    int unsigned                   asserts = 0;
    int unsigned                   missed = 0;
    int unsigned                   wait_edges;

    esk_rst_req_sync #(
        .Stages     (Stages),
        .CatchStages(CatchStages)
    ) i_dut (
        .clk_i     (clk),
        .rst_ni    (own_n),
        .req_rst_ni(req_n),
        .caught_no (caught_n),
        .rst_no    (rst_n)
    );

    // Each chain is cleared at once by its reset, as its flops are.
    initial
      forever begin : p_req_low
        @(negedge req_n);
        m_catch    = '0;
        pending    = own_n;
        wait_edges = 0;
        #10ps;
        if (caught_n !== 1'b0) fail($sformatf("Stages %0d: caught_no did not follow", Stages));
      end

    initial
      forever begin : p_own_low
        @(negedge own_n);
        own_was_low = 1'b1;
        m_sync      = '0;
        pending     = 1'b0;
        #10ps;
        if (rst_n !== 1'b0) fail($sformatf("Stages %0d: rst_no did not follow rst_ni low", Stages));
      end

    // At each rising edge both chains shift while their resets are high: the synchronizer takes
    // the caught level as it was just before the edge.
    initial begin : p_model
      logic caught_before;
      m_catch     = '0;
      m_sync      = '0;
      own_was_low = 1'b1;
      pending     = 1'b0;
      forever begin
        @(posedge clk);
        caught_before = m_catch[CatchStages-1];
        if (own_n) m_sync = {m_sync[Stages-2:0], caught_before};
        if (req_n) m_catch = {m_catch[CatchStages-2:0], 1'b1};
        own_was_low = !own_n;
        #0.1ns;
        if (caught_n !== m_catch[CatchStages-1]) begin
          fail($sformatf(
               "Stages %0d: caught_no %b, model %b", Stages, caught_n, m_catch[CatchStages-1]));
        end
        if (rst_n !== m_sync[Stages-1]) begin
          fail($sformatf("Stages %0d: rst_no %b, model %b", Stages, rst_n, m_sync[Stages-1]));
        end
        if (pending && !rst_n) begin
          pending = 1'b0;
          asserts++;
        end else if (pending) begin
          wait_edges++;
          if (wait_edges > Stages) begin
            missed++;
            fail($sformatf("Stages %0d: a request pulse did not assert rst_no", Stages));
          end
        end
        // Between edges rst_no changes only with the own reset.
        #($urandom_range(17, 1) * 0.1ns);
        if (!own_was_low && own_n && rst_n !== m_sync[Stages-1]) begin
          fail($sformatf("Stages %0d: rst_no changed between clock edges", Stages));
        end
      end
    end
  end

  /* verilator lint_on ZERODLY */

endmodule
`default_nettype wire
