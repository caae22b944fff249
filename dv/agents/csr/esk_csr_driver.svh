// esk_csr_driver: driver of one hart's CSR port.
//
// Function: performs one access at a time (a second caller waits until the first is done):
// a random think time of 0..think_max hart cycles, the request held until ready, then the
// response taken with random ready backpressure (rsp_ready high with rsp_ready_pct percent per
// cycle while the response is awaited, low otherwise).
// Timing: drives at the rising edge of the hart's cluster clock with nonblocking assignments.
class esk_csr_driver;

  virtual esk_csr_if vif;
  int unsigned       hart;
  int unsigned       think_max;
  int unsigned       rsp_ready_pct;
  bit                busy;
  int unsigned       epoch;  // incremented by flush(): an access in progress ends unanswered

  function new(virtual esk_csr_if vif_in, int unsigned hart_in);
    vif           = vif_in;
    hart          = hart_in;
    think_max     = 6;
    rsp_ready_pct = 60;
    busy          = 1'b0;
    epoch         = 0;
  endfunction

  task start();
    vif.req_valid <= 1'b0;
    vif.req       <= '0;
    vif.rsp_ready <= 1'b0;
  endtask

  function bit idle();
    return !busy;
  endfunction

  // Reset of the hart's cluster while the test's process of an access was stopped: the port
  // returns to idle.
  function void flush();
    epoch++;
    busy = 1'b0;
    vif.req_valid <= 1'b0;
    vif.rsp_ready <= 1'b0;
  endfunction

  task access (esk_csr_item it);
    int unsigned e;
    while (busy) @(posedge vif.clk_i);
    e = epoch;
    if (vif.rst_ni !== 1'b1) $fatal(1, "esk_csr_driver: hart %0d access while in reset", hart);
    busy = 1'b1;
    repeat (1 + $urandom_range(think_max)) @(posedge vif.clk_i);
    vif.req       <= it.req;
    vif.req_valid <= 1'b1;
    do @(posedge vif.clk_i); while (vif.req_ready !== 1'b1 && e == epoch);
    it.req_time = longint'($time);
    vif.req_valid <= 1'b0;
    while (e == epoch) begin
      vif.rsp_ready <= ($urandom_range(99) < rsp_ready_pct);
      @(posedge vif.clk_i);
      if (vif.rsp_valid === 1'b1 && vif.rsp_ready === 1'b1) break;
    end
    if (e != epoch) begin
      it.aborted = 1'b1;
      it.done    = 1'b1;
      vif.req_valid <= 1'b0;
      vif.rsp_ready <= 1'b0;
      return;
    end
    it.rsp      = vif.rsp;
    it.rsp_time = longint'($time);
    it.done     = 1'b1;
    vif.rsp_ready <= 1'b0;
    busy = 1'b0;
  endtask

endclass
