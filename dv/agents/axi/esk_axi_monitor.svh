// esk_axi_monitor: AXI4 monitor and protocol checker of one port, used for all three ports.
//
// Function: at every rising clock edge out of reset it checks each channel's handshake rules
// (AMBA AXI and ACE Protocol Specification, sections on the handshake process and on the
// channel signaling requirements): a valid stays high until ready and its payload stays stable;
// valid is never unknown; WLAST is set on exactly the last beat of its burst (W beats belong to
// the AW handshakes in order, a W beat may come before its AW); RLAST likewise per ID; a B
// names an ID with an outstanding write whose AW and last W beat were handshaken in an earlier
// cycle; an R beat names an ID with an outstanding read whose AR was handshaken earlier. It
// reports each paired write beat, B, AR and R beat to the subscribers, and every broken rule
// as a protocol error.
// Timing: B and R at an edge are matched against the handshakes of earlier edges; then that
// edge's AW, W and AR handshakes are taken, AW before W.
class esk_axi_monitor;

  virtual esk_axi_if     vif;
  esk_axi_port_e         port;
  string                 name;
  esk_dv_subscriber      subs    [$];
  // Writes whose B is outstanding, in AW order, with the W beats seen so far
  esk_pkg::axi_ax_chan_t wr_aw   [$];
  int unsigned           wr_beats[$];
  esk_pkg::axi_w_chan_t  w_early [$];  // W beats ahead of their AW
  // Reads whose last R beat is outstanding, in AR order
  esk_pkg::axi_ax_chan_t rd_ar   [$];
  int unsigned           rd_beats[$];
  // The previous edge's samples, for the stability rules
  esk_pkg::axi_req_t     req_q;
  esk_pkg::axi_rsp_t     rsp_q;
  bit                    valid_q;
  int unsigned           errors;

  function new(virtual esk_axi_if vif_in, esk_axi_port_e port_in, string name_in);
    vif     = vif_in;
    port    = port_in;
    name    = name_in;
    valid_q = 1'b0;
    errors  = 0;
  endfunction

  function void add_subscriber(esk_dv_subscriber s);
    subs.push_back(s);
  endfunction

  function int unsigned outstanding();
    return wr_aw.size() + rd_ar.size();
  endfunction

  function void error(string what);
    errors++;
    foreach (subs[k]) subs[k].protocol_error(name, what);
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) begin
        wr_aw.delete();
        wr_beats.delete();
        w_early.delete();
        rd_ar.delete();
        rd_beats.delete();
        valid_q = 1'b0;
      end else begin
        sample (vif.req, vif.rsp);
      end
    end
  endtask

  function void check_stable(string chan, bit valid, bit valid_prev, bit ready_prev, bit same);
    if (valid_prev && !ready_prev) begin
      if (!valid) error($sformatf("%s valid fell before ready", chan));
      else if (!same) error($sformatf("%s payload changed while valid and not ready", chan));
    end
  endfunction

  function void sample (esk_pkg::axi_req_t req, esk_pkg::axi_rsp_t rsp);
    if ($isunknown(
            {req.aw_valid, req.w_valid, req.ar_valid, req.b_ready, req.r_ready}
        ) || $isunknown(
            {rsp.aw_ready, rsp.w_ready, rsp.ar_ready, rsp.b_valid, rsp.r_valid}
        )) begin
      error($sformatf(
            "unknown valid or ready: req %b rsp %b",
            {
              req.aw_valid, req.w_valid, req.ar_valid, req.b_ready, req.r_ready
            },
            {
              rsp.aw_ready, rsp.w_ready, rsp.ar_ready, rsp.b_valid, rsp.r_valid
            }
            ));
      return;
    end
    if (valid_q) begin
      check_stable("AW", req.aw_valid, req_q.aw_valid, rsp_q.aw_ready, req.aw == req_q.aw);
      check_stable("W", req.w_valid, req_q.w_valid, rsp_q.w_ready, req.w == req_q.w);
      check_stable("AR", req.ar_valid, req_q.ar_valid, rsp_q.ar_ready, req.ar == req_q.ar);
      check_stable("B", rsp.b_valid, rsp_q.b_valid, req_q.b_ready, rsp.b == rsp_q.b);
      check_stable("R", rsp.r_valid, rsp_q.r_valid, req_q.r_ready, rsp.r == rsp_q.r);
    end
    req_q   = req;
    rsp_q   = rsp;
    valid_q = 1'b1;
    if (rsp.b_valid && req.b_ready) take_b(rsp.b);
    if (rsp.r_valid && req.r_ready) take_r(rsp.r);
    if (req.aw_valid && rsp.aw_ready) begin
      if ($isunknown(req.aw)) error("unknown AW payload");
      wr_aw.push_back(req.aw);
      wr_beats.push_back(0);
    end
    if (req.w_valid && rsp.w_ready) begin
      if ($isunknown({req.w.last, req.w.strb})) error("unknown WLAST or WSTRB");
      w_early.push_back(req.w);
    end
    pair_w();
    if (req.ar_valid && rsp.ar_ready) begin
      if ($isunknown(req.ar)) error("unknown AR payload");
      rd_ar.push_back(req.ar);
      rd_beats.push_back(0);
      foreach (subs[k]) subs[k].axi_read_addr(port, req.ar);
    end
  endfunction

  // Gives the waiting W beats to the oldest writes whose data is not complete.
  function void pair_w();
    int unsigned          n;
    esk_pkg::axi_w_chan_t w;
    foreach (wr_aw[k]) begin
      while (w_early.size() != 0 && wr_beats[k] <= 32'(wr_aw[k].len)) begin
        w = w_early.pop_front();
        n = wr_beats[k];
        if (w.last != (n == 32'(wr_aw[k].len))) begin
          error($sformatf(
                "WLAST %0d on beat %0d of a burst of %0d beats (AW id 0x%02h addr 0x%0h)",
                w.last,
                n,
                wr_aw[k].len + 1,
                wr_aw[k].id,
                wr_aw[k].addr
                ));
        end
        wr_beats[k]++;
        foreach (subs[s]) subs[s].axi_write_beat(port, wr_aw[k], n, w);
      end
    end
  endfunction

  function void take_b(esk_pkg::axi_b_chan_t b);
    int idx;
    idx = -1;
    foreach (wr_aw[k]) begin
      if (wr_aw[k].id == b.id) begin
        idx = k;
        break;
      end
    end
    if (idx < 0) begin
      error($sformatf("B with ID 0x%02h and no outstanding write of that ID", b.id));
      return;
    end
    if (wr_beats[idx] <= 32'(wr_aw[idx].len)) begin
      error($sformatf(
            "B of ID 0x%02h before the last W beat of its write (addr 0x%0h)", b.id, wr_aw[idx].addr
            ));
    end
    foreach (subs[s]) subs[s].axi_write_resp(port, wr_aw[idx], b);
    wr_aw.delete(idx);
    wr_beats.delete(idx);
  endfunction

  function void take_r(esk_pkg::axi_r_chan_t r);
    int          idx;
    int unsigned n;
    idx = -1;
    foreach (rd_ar[k]) begin
      if (rd_ar[k].id == r.id) begin
        idx = k;
        break;
      end
    end
    if (idx < 0) begin
      error($sformatf("R with ID 0x%02h and no outstanding read of that ID", r.id));
      return;
    end
    n = rd_beats[idx];
    if (r.last != (n == 32'(rd_ar[idx].len))) begin
      error($sformatf(
            "RLAST %0d on beat %0d of a read of %0d beats (AR id 0x%02h addr 0x%0h)",
            r.last,
            n,
            rd_ar[idx].len + 1,
            r.id,
            rd_ar[idx].addr
            ));
    end
    foreach (subs[s]) subs[s].axi_read_beat(port, rd_ar[idx], n, r);
    rd_beats[idx]++;
    if (rd_beats[idx] > 32'(rd_ar[idx].len)) begin
      rd_ar.delete(idx);
      rd_beats.delete(idx);
    end
  endfunction

endclass
