// esk_csr_monitor: monitor and protocol checker of one hart's CSR port.
//
// Function: at every rising edge of the hart's cluster clock out of reset it reports each
// request handshake and each response handshake to the subscribers, and checks the port's
// rules: request and response valid stay high with a stable payload until ready; valid and
// ready are never unknown; a response comes only for an outstanding request (one at a time)
// and in a later cycle than its request; the response payload is known.
// The rules hold in every test and at every moment out of reset: a cluster quiesce never
// withdraws a response the core takes by the port rule (integration guide, "Reset-domain
// crossings": during a cluster quiesce the core takes every answer offered within StopTimeout,
// 128 fabric cycles, or stops its hart clock); only the cluster's reset ends an outstanding
// access unanswered. withdraw_after_ps, set by a test whose core breaks that rule on purpose
// (it leaves an answer untaken across a quiesce), allows a response valid to fall without a
// handshake once the response has been offered for at least that long (the quiesce's stop
// time-out withdraws it); such a response is counted in withdrawn and ends the access
// unanswered. 0 (the default): never.
// Timing: the values sampled at an edge are those of the cycle that ends there.
class esk_csr_monitor;

  virtual esk_csr_if vif;
  int unsigned       hart;
  string             name;
  esk_dv_subscriber  subs                                                        [$];
  bit                outstanding;
  esk_pkg::csr_req_t req_q;
  esk_pkg::csr_rsp_t rsp_q;
  bit                req_wait_q;  // request valid and not ready at the last edge
  bit                rsp_wait_q;
  longint unsigned   withdraw_after_ps;
  int unsigned       withdrawn;
  longint unsigned   rsp_since;  // time the waiting response was first offered

  function new(virtual esk_csr_if vif_in, int unsigned hart_in);
    vif               = vif_in;
    hart              = hart_in;
    name              = $sformatf("csr%0d", hart_in);
    outstanding       = 1'b0;
    req_wait_q        = 1'b0;
    rsp_wait_q        = 1'b0;
    withdraw_after_ps = 0;
    withdrawn         = 0;
    rsp_since         = 0;
  endfunction

  function void add_subscriber(esk_dv_subscriber s);
    subs.push_back(s);
  endfunction

  function void error(string what);
    foreach (subs[k]) subs[k].protocol_error(name, what);
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    esk_pkg::csr_req_t req;
    esk_pkg::csr_rsp_t rsp;
    bit                req_valid;
    bit                req_ready;
    bit                rsp_valid;
    bit                rsp_ready;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) begin
        outstanding = 1'b0;
        req_wait_q  = 1'b0;
        rsp_wait_q  = 1'b0;
        continue;
      end
      if ($isunknown({vif.req_valid, vif.req_ready, vif.rsp_valid, vif.rsp_ready})) begin
        error($sformatf(
              "unknown valid or ready %b",
              {
                vif.req_valid, vif.req_ready, vif.rsp_valid, vif.rsp_ready
              }
              ));
        continue;
      end
      req       = vif.req;
      rsp       = vif.rsp;
      req_valid = vif.req_valid;
      req_ready = vif.req_ready;
      rsp_valid = vif.rsp_valid;
      rsp_ready = vif.rsp_ready;
      if (req_wait_q && (!req_valid || req != req_q)) error("request changed before ready");
      if (rsp_wait_q && !rsp_valid) begin
        if (withdraw_after_ps != 0 && longint'($time) - rsp_since >= withdraw_after_ps) begin
          withdrawn++;
        end else begin
          error($sformatf(
                "response valid fell before ready (offered for %0d ps)", longint'($time) - rsp_since
                ));
        end
        outstanding = 1'b0;
      end
      if (rsp_wait_q && rsp_valid && rsp != rsp_q) error("response changed before ready");
      if (rsp_valid && !outstanding) error("response valid without an outstanding request");
      if (rsp_valid && rsp_ready && outstanding) begin
        if ($isunknown(rsp)) error($sformatf("unknown response payload %h", rsp));
        outstanding = 1'b0;
        foreach (subs[k]) subs[k].csr_rsp(hart, rsp);
      end
      if (req_valid && req_ready) begin
        if (outstanding) error("a second request accepted while one is outstanding");
        outstanding = 1'b1;
        foreach (subs[k]) subs[k].csr_req(hart, req);
      end
      req_wait_q = req_valid && !req_ready;
      if (rsp_valid && !rsp_ready && !rsp_wait_q) rsp_since = longint'($time);
      rsp_wait_q = rsp_valid && !rsp_ready;
      req_q      = req;
      rsp_q      = rsp;
    end
  endtask

endclass
