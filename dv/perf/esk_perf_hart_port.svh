// esk_perf_hart_port: one hart's CSR port and interrupt lines, as the performance testbench
// tb_aia_perf drives and watches them.
//
// Function: access() performs one CSR access and records the time of its request handshake
// edge and of the hart clock edge from which the response was valid; wait_line() waits until
// meip or seip at the port reaches a level and records the hart clock edge that set it.
// Timing: drives at the falling edge of the cluster clock with blocking assignments; a request
// handshake is the rising edge after a falling edge at which valid and ready were both high
// (ready read 1 ps after the falling edge, settled). Outputs of the block (response valid, the
// lines) are registered in the hart clock and read 1 ps after each rising edge: a value seen
// there was set by that edge. rsp_ready is held high, so a response is taken at the rising edge
// after the one that made it valid.
// Handshakes: valid/ready both ways, one access at a time per port (a second caller is an error).
class esk_perf_hart_port;

  virtual esk_csr_if   csr_vif;
  virtual esk_lines_if lines_vif;
  int unsigned         hart;
  bit                  busy;

  // Results of the last access
  esk_pkg::csr_rsp_t   rsp;
  longint unsigned     t_req;  // request handshake edge (ps)
  longint unsigned     t_rsp;  // edge from which the response was valid (ps)
  bit                  ok;  // the access finished within its limit

  function new(virtual esk_csr_if csr_vif_in, virtual esk_lines_if lines_vif_in,
               int unsigned hart_in);
    csr_vif   = csr_vif_in;
    lines_vif = lines_vif_in;
    hart      = hart_in;
    busy      = 1'b0;
    rsp       = '0;
    t_req     = 0;
    t_rsp     = 0;
    ok        = 1'b0;
  endfunction

  task start();
    csr_vif.req       = '0;
    csr_vif.req_valid = 1'b0;
    csr_vif.rsp_ready = 1'b1;
  endtask

  // One access; limit bounds each wait in hart cycles. ok is 0 when a wait ran out.
  task access (input esk_pkg::csr_req_t req, input int unsigned limit);
    int unsigned n;
    ok = 1'b0;
    if (busy) begin
      $display("FAIL: esk_perf_hart_port: hart %0d: two accesses at once", hart);
      return;
    end
    busy = 1'b1;
    @(negedge csr_vif.clk_i);
    csr_vif.req       = req;
    csr_vif.req_valid = 1'b1;
    n                 = 0;
    forever begin
      #1;
      if (csr_vif.req_ready === 1'b1) break;
      n++;
      if (n > limit) begin
        csr_vif.req_valid = 1'b0;
        busy              = 1'b0;
        return;
      end
      @(negedge csr_vif.clk_i);
    end
    @(posedge csr_vif.clk_i);
    t_req = $time;
    @(negedge csr_vif.clk_i);
    csr_vif.req_valid = 1'b0;
    csr_vif.req       = '0;
    n                 = 0;
    forever begin
      @(posedge csr_vif.clk_i);
      #1;
      if (csr_vif.rsp_valid === 1'b1) break;
      n++;
      if (n > limit) begin
        busy = 1'b0;
        return;
      end
    end
    t_rsp = $time - 1;
    rsp   = csr_vif.rsp;
    // rsp_ready is high: the response is taken at the next rising edge.
    @(posedge csr_vif.clk_i);
    busy = 1'b0;
    ok   = 1'b1;
  endtask

  function logic line(bit supervisor);
    return supervisor ? lines_vif.seip : lines_vif.meip;
  endfunction

  // Waits until meip (supervisor 0) or seip (1) at the port is at level; t is the hart clock
  // edge that set it. Call it before the event that changes the line.
  task wait_line(input bit supervisor, input logic level, input int unsigned limit,
                 output longint unsigned t, output bit found);
    found = 1'b0;
    t     = 0;
    for (int unsigned n = 0; n < limit; n++) begin
      @(posedge lines_vif.clk_i);
      #1;
      if (line(supervisor) === level) begin
        t     = $time - 1;
        found = 1'b1;
        return;
      end
    end
  endtask

endclass
