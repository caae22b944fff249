`default_nettype none
// tb_esk_cdc_req_rsp: self-checking unit test of esk_cdc_req_rsp.
//
// Two unrelated clocks (periods from +src_period_ps and +dst_period_ps, random phase), random
// valid/ready on all four channels, random responder delay, and resets under traffic that follow
// the crossing's reset rule: both asynchronous resets asserted with a random skew below one
// clock period, in random order, and released independently through esk_rst_sync. The
// testbench keeps the accepted requests in a queue: each must reach the destination exactly
// once and in order, each response must return the value computed from its own request, and no
// request or response may appear after a reset that was not issued after it. It also checks the
// documented latency of each direction and src_idle_o/dst_idle_o against its own view.
// Ends with PASS, or FAIL: reason and a non-zero exit. Seed: +verilator+seed+<n>.
module tb_esk_cdc_req_rsp #(
    parameter int unsigned SyncStages = 2
);

  // Random delays are never zero here: each has a constant offset.
  /* verilator lint_off ZERODLY */

  localparam int unsigned NumTransactions = 3000;
  // Source cycles without a response before the test fails (a round trip takes far fewer).
  localparam int unsigned StallLimit = 5000;
  localparam int unsigned WatchdogCycles = 2000000;

  typedef struct packed {
    logic [31:0] seq;
    logic [15:0] payload;
  } req_t;

  typedef struct packed {
    logic [31:0] seq;
    logic [15:0] result;
  } rsp_t;

  // Time of the last release of the destination reset.
  time         dst_release;
  // Latency bounds in ps: more than SyncStages - 1 and at most SyncStages periods.
  int unsigned src_latency_min_ps;
  int unsigned src_latency_max_ps;
  int unsigned dst_latency_min_ps;
  int unsigned dst_latency_max_ps;

  // A request accepted at the source and not yet taken at the destination.
  typedef struct packed {
    req_t req;
    time  accepted;
  } sent_t;

  int unsigned        src_period_ps;
  int unsigned        dst_period_ps;
  logic               src_clk;
  logic               dst_clk;
  // Asynchronous reset requests and the synchronized resets of each side.
  logic               src_arst_n;
  logic               dst_arst_n;
  logic               src_rst_n;
  logic               dst_rst_n;
  // High between the first and the second reset assertion: the checks pause.
  logic               reset_window;

  req_t               src_req;
  logic               src_req_valid;
  logic               src_req_ready;
  rsp_t               src_rsp;
  logic               src_rsp_valid;
  logic               src_rsp_ready;
  logic               src_idle;
  req_t               dst_req;
  logic               dst_req_valid;
  logic               dst_req_ready;
  rsp_t               dst_rsp;
  logic               dst_rsp_valid;
  logic               dst_rsp_ready;
  logic               dst_idle;

  // Scoreboard state.
  sent_t              sent_q             [$];
  logic               outstanding;
  req_t               outstanding_req;
  int unsigned        outstanding_cycles;
  logic               dst_busy;
  req_t               dst_busy_req;
  int unsigned        dst_delay;
  time                dst_req_rise;
  time                src_rsp_rise;
  time                dst_rsp_accepted;
  logic        [31:0] next_seq;
  int unsigned        responses;
  int unsigned        src_cycle;
  int unsigned        resets;
  int unsigned        resets_in_flight;
  logic               traffic_done;

  task automatic fail(input string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "FAIL: %s", msg);
  endtask

  function automatic logic [15:0] respond(input req_t r);
    return r.payload ^ {r.seq[7:0], r.seq[15:8]} ^ 16'h5a3c;
  endfunction

  esk_rst_sync #(
      .Stages(2)
  ) i_src_rst_sync (
      .clk_i (src_clk),
      .rst_ni(src_arst_n),
      .rst_no(src_rst_n)
  );

  esk_rst_sync #(
      .Stages(2)
  ) i_dst_rst_sync (
      .clk_i (dst_clk),
      .rst_ni(dst_arst_n),
      .rst_no(dst_rst_n)
  );

  esk_cdc_req_rsp #(
      .req_t     (req_t),
      .rsp_t     (rsp_t),
      .SyncStages(SyncStages)
  ) i_dut (
      .src_clk_i      (src_clk),
      .src_rst_ni     (src_rst_n),
      .src_req_i      (src_req),
      .src_req_valid_i(src_req_valid),
      .src_req_ready_o(src_req_ready),
      .src_rsp_o      (src_rsp),
      .src_rsp_valid_o(src_rsp_valid),
      .src_rsp_ready_i(src_rsp_ready),
      .src_idle_o     (src_idle),
      .dst_clk_i      (dst_clk),
      .dst_rst_ni     (dst_rst_n),
      .dst_req_o      (dst_req),
      .dst_req_valid_o(dst_req_valid),
      .dst_req_ready_i(dst_req_ready),
      .dst_rsp_i      (dst_rsp),
      .dst_rsp_valid_i(dst_rsp_valid),
      .dst_rsp_ready_o(dst_rsp_ready),
      .dst_idle_o     (dst_idle)
  );

  initial begin : p_clocks_setup
    if (!$value$plusargs("src_period_ps=%d", src_period_ps)) begin
      src_period_ps = 2000;
    end
    if (!$value$plusargs("dst_period_ps=%d", dst_period_ps)) begin
      dst_period_ps = 2220;
    end
    if (src_period_ps % 4 != 0 || dst_period_ps % 4 != 0 || src_period_ps < 100
        || dst_period_ps < 100) begin
      fail("clock periods must be multiples of 4 ps and at least 100 ps");
    end
    src_latency_min_ps = (SyncStages - 1) * src_period_ps;
    src_latency_max_ps = SyncStages * src_period_ps;
    dst_latency_min_ps = (SyncStages - 1) * dst_period_ps;
    dst_latency_max_ps = SyncStages * dst_period_ps;
    $display("SyncStages %0d, source period %0d ps, destination period %0d ps", SyncStages,
             src_period_ps, dst_period_ps);
  end

  initial begin : p_src_clock
    src_clk = 1'b0;
    #2ps;
    #(2 * $urandom_range(src_period_ps / 2) * 1ps);
    forever #(src_period_ps / 2 * 1ps) src_clk = ~src_clk;
  end

  initial begin : p_dst_clock
    dst_clk = 1'b0;
    #2ps;
    #(2 * $urandom_range(dst_period_ps / 2) * 1ps);
    forever #(dst_period_ps / 2 * 1ps) dst_clk = ~dst_clk;
  end

  // Resets under traffic, by the crossing's rule: both asserted within a skew far below one
  // period, in random order; released independently.
  initial begin : p_reset
    int unsigned skew_ps;
    logic        src_first;
    // Start high and fall at 1 ps, before the first clock edge: a reset that is low from time
    // zero has no falling edge in a two-state simulation. Clock edges fall on even picoseconds
    // and every reset change on an odd one (all delays below are even), so that no reset change
    // races a clock edge.
    src_arst_n       = 1'b1;
    dst_arst_n       = 1'b1;
    reset_window     = 1'b0;
    resets           = 0;
    resets_in_flight = 0;
    #1ps;
    src_arst_n = 1'b0;
    dst_arst_n = 1'b0;
    #((2 * $urandom_range(10000) + 20000) * 1ps);
    src_arst_n = 1'b1;
    #((2 * $urandom_range(10000) + 2) * 1ps);
    dst_arst_n = 1'b1;
    while (!traffic_done) begin
      #((2 * $urandom_range(3000000) + 2000000) * 1ps);
      if (traffic_done) begin
        break;
      end
      skew_ps   = 2 * $urandom_range(150);
      src_first = $urandom_range(1) == 0;
      if (outstanding || dst_busy || sent_q.size() > 0) begin
        resets_in_flight++;
      end
      reset_window = 1'b1;
      if (src_first) begin
        src_arst_n = 1'b0;
      end else begin
        dst_arst_n = 1'b0;
      end
      #(skew_ps * 1ps + 2ps);
      src_arst_n = 1'b0;
      dst_arst_n = 1'b0;
      // Both sides are in reset: every transaction in flight is lost.
      sent_q.delete();
      outstanding  = 1'b0;
      dst_busy     = 1'b0;
      reset_window = 1'b0;
      resets++;
      #((2 * $urandom_range(25000) + 6000) * 1ps);
      if ($urandom_range(1) == 0) begin
        src_arst_n = 1'b1;
        #((2 * $urandom_range(50000) + 2) * 1ps);
        dst_arst_n = 1'b1;
      end else begin
        dst_arst_n = 1'b1;
        #((2 * $urandom_range(50000) + 2) * 1ps);
        src_arst_n = 1'b1;
      end
    end
  end

  initial
    forever begin : p_src_rsp_rise
      @(posedge src_rsp_valid);
      src_rsp_rise = $time;
    end

  initial begin : p_dst_release
    dst_release = 0;
    forever begin
      @(posedge dst_rst_n);
      dst_release = $time;
    end
  end

  initial
    forever begin : p_dst_req_rise
      @(posedge dst_req_valid);
      dst_req_rise = $time;
    end

  // Source side: requester and response checker.
  initial begin : p_src
    logic accepted;
    time  latency;
    src_req            = '0;
    src_req_valid      = 1'b0;
    src_rsp_ready      = 1'b0;
    outstanding        = 1'b0;
    outstanding_cycles = 0;
    next_seq           = '0;
    responses          = 0;
    src_cycle          = 0;
    traffic_done       = 1'b0;
    forever begin
      @(posedge src_clk);
      src_cycle++;
      if (src_cycle > WatchdogCycles) begin
        fail("watchdog: source cycle limit reached");
      end
      if (!src_rst_n) begin
        src_req_valid <= 1'b0;
        src_rsp_ready <= 1'b0;
        continue;
      end
      if (reset_window) begin
        continue;
      end
      if (src_idle != !outstanding) begin
        fail($sformatf("src_idle_o %0d with %0d outstanding", src_idle, outstanding));
      end
      if (src_rsp_valid && !outstanding) begin
        fail($sformatf("response seq %0d without an outstanding request", src_rsp.seq));
      end
      accepted = src_req_valid && src_req_ready;
      if (accepted) begin
        sent_q.push_back('{req: src_req, accepted: $time});
        outstanding        = 1'b1;
        outstanding_req    = src_req;
        outstanding_cycles = 0;
      end
      if (src_rsp_valid && src_rsp_ready) begin
        if (src_rsp.seq != outstanding_req.seq || src_rsp.result != respond(outstanding_req)) begin
          fail($sformatf(
               "response seq %0d result %h for request seq %0d, expected result %h",
               src_rsp.seq,
               src_rsp.result,
               outstanding_req.seq,
               respond(
                   outstanding_req
               )
               ));
        end
        latency = src_rsp_rise - dst_rsp_accepted;
        if (latency <= time'(src_latency_min_ps) || latency > time'(src_latency_max_ps)) begin
          fail($sformatf("response latency %0t ps", latency));
        end
        outstanding = 1'b0;
        responses++;
        if (responses == NumTransactions) begin
          traffic_done = 1'b1;
        end
      end
      if (outstanding) begin
        outstanding_cycles++;
        if (outstanding_cycles > StallLimit) begin
          fail($sformatf("no response for %0d source cycles", outstanding_cycles));
        end
      end
      // Next request: a pending one is held until accepted.
      if (!src_req_valid || accepted) begin
        if (!traffic_done && $urandom_range(99) < 40) begin
          src_req_valid <= 1'b1;
          src_req       <= '{seq: next_seq, payload: 16'($urandom)};
          next_seq = next_seq + 32'd1;
        end else begin
          src_req_valid <= 1'b0;
        end
      end
      src_rsp_ready <= $urandom_range(99) < 50;
    end
  end

  // Destination side: responder and request checker.
  initial begin : p_dst
    sent_t expected;
    time   latency;
    dst_req_ready = 1'b0;
    dst_rsp       = '0;
    dst_rsp_valid = 1'b0;
    dst_busy      = 1'b0;
    dst_delay     = 0;
    forever begin
      @(posedge dst_clk);
      if (!dst_rst_n) begin
        dst_req_ready <= 1'b0;
        dst_rsp_valid <= 1'b0;
        continue;
      end
      if (reset_window) begin
        continue;
      end
      if (dst_req_valid && sent_q.size() == 0) begin
        fail($sformatf("request seq %0d at the destination was never issued", dst_req.seq));
      end
      if (dst_rsp_ready != dst_busy || dst_idle != (!dst_req_valid && !dst_busy)) begin
        fail($sformatf(
             "dst_rsp_ready_o %0d dst_idle_o %0d with responder busy %0d",
             dst_rsp_ready,
             dst_idle,
             dst_busy
             ));
      end
      if (dst_rsp_valid && dst_rsp_ready) begin
        dst_rsp_valid <= 1'b0;
        dst_busy         = 1'b0;
        dst_rsp_accepted = $time;
      end
      if (dst_req_valid && dst_req_ready) begin
        expected = sent_q.pop_front();
        if (dst_req != expected.req) begin
          fail($sformatf(
               "request seq %0d at the destination, expected seq %0d", dst_req.seq, expected.req.seq
               ));
        end
        // Only a request accepted after the destination left reset has the documented latency.
        latency = dst_req_rise - expected.accepted;
        if (expected.accepted > dst_release
            && (latency <= time'(dst_latency_min_ps) || latency > time'(dst_latency_max_ps))) begin
          fail($sformatf("request latency %0t ps", latency));
        end
        dst_busy     = 1'b1;
        dst_busy_req = dst_req;
        dst_delay    = $urandom_range(8);
      end else if (dst_busy && !dst_rsp_valid) begin
        if (dst_delay == 0) begin
          dst_rsp_valid <= 1'b1;
          dst_rsp       <= '{seq: dst_busy_req.seq, result: respond(dst_busy_req)};
        end else begin
          dst_delay--;
        end
      end
      dst_req_ready <= $urandom_range(99) < 40;
    end
  end

  initial begin : p_main
    wait (traffic_done);
    // Drain: nothing may remain in flight, and no late request or response may appear.
    #(20 * (src_period_ps + dst_period_ps) * 1ps);
    if (!src_idle || !dst_idle || outstanding || sent_q.size() != 0 || dst_busy) begin
      fail("crossing not idle after the last response");
    end
    if (resets < 5 || resets_in_flight < 3) begin
      fail($sformatf("too few resets under traffic: %0d (%0d in flight)", resets, resets_in_flight
           ));
    end
    $display("%0d transactions, %0d requests issued, %0d resets (%0d with a transaction in flight)",
             responses, next_seq, resets, resets_in_flight);
    $display("PASS");
    $finish;
  end

  /* verilator lint_on ZERODLY */

endmodule
`default_nettype wire
