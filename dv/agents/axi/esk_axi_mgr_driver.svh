// esk_axi_mgr_driver: AXI4 manager driver for a subordinate port of the block.
//
// Function: runs the five channels as independent processes so that several transactions are
// outstanding at once: AW and AR in submission order with random idle cycles before each valid;
// W beats in AW order with random gaps between beats, started either after AW valid (AW before
// W) or before it (W before AW, item.w_first), never waiting for the other channel's ready
// (AMBA AXI and ACE Protocol Specification, section on write transaction dependencies); B and
// R with random ready backpressure. Responses are matched to the oldest outstanding
// transaction of their ID and stored in the item, which is then marked done.
// Knobs: gap_pct (chance in percent of an idle cycle before each valid and between beats, up to
// max_gap cycles), bready_pct and rready_pct (chance per cycle that B and R ready are high).
// Reset: flush() drops every transaction (each marked done and aborted); a channel loop that
// holds one lowers its valid at the next edge.
// Timing: drives on the rising edge of the interface clock with nonblocking assignments; a
// handshake is the rising edge at which valid and ready were both high.
class esk_axi_mgr_driver;

  virtual esk_axi_if vif;
  esk_axi_item aw_q[$];  // waiting for their AW
  esk_axi_item w_q[$];  // waiting for their W beats, in AW order
  esk_axi_item ar_q[$];
  esk_axi_item wr_out[$];  // writes without B, in AW order
  esk_axi_item rd_out[$];  // reads without their last R beat, in AR order
  int unsigned rd_beats[$];  // R beats received of each entry of rd_out
  int unsigned gap_pct;
  int unsigned max_gap;
  int unsigned bready_pct;
  int unsigned rready_pct;
  int unsigned epoch;  // incremented by flush(): a channel loop drops the item it holds

  function new(virtual esk_axi_if vif_in);
    vif        = vif_in;
    gap_pct    = 25;
    max_gap    = 3;
    bready_pct = 75;
    rready_pct = 75;
    epoch      = 0;
  endfunction

  // Reset of the block: every queued and outstanding transaction is dropped and marked done
  // (aborted, no response); the channels' valids fall at the next edge.
  function void flush();
    epoch++;
    foreach (wr_out[k]) begin
      wr_out[k].aborted = 1'b1;
      wr_out[k].done    = 1'b1;
    end
    foreach (rd_out[k]) begin
      rd_out[k].aborted = 1'b1;
      rd_out[k].done    = 1'b1;
    end
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    wr_out.delete();
    rd_out.delete();
    rd_beats.delete();
  endfunction

  // Queues a transaction; the caller may wait for item.done.
  function void send(esk_axi_item it);
    if (it.write) begin
      if (it.data.size() != 32'(it.len) + 1 || it.strb.size() != 32'(it.len) + 1) begin
        $fatal(1, "esk_axi_mgr_driver: %s has %0d data beats", it.sprint(), it.data.size());
      end
      aw_q.push_back(it);
      w_q.push_back(it);
      wr_out.push_back(it);
    end else begin
      ar_q.push_back(it);
      rd_out.push_back(it);
      rd_beats.push_back(0);
    end
  endfunction

  function bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && wr_out.size() == 0 &&
        rd_out.size() == 0;
  endfunction

  function int unsigned outstanding_writes();
    return wr_out.size();
  endfunction

  // Sends it and waits until its response is complete.
  task run_item(esk_axi_item it);
    send(it);
    while (!it.done) @(posedge vif.clk_i);
  endtask

  function int unsigned rand_gap();
    int unsigned g;
    g = 0;
    while (g < max_gap && $urandom_range(99) < gap_pct) g++;
    return g;
  endfunction

  task start();
    vif.req <= '0;
    fork
      aw_loop();
      w_loop();
      ar_loop();
      b_loop();
      r_loop();
    join_none
  endtask

  task aw_loop();
    esk_axi_item it;
    int unsigned e;
    forever begin
      while (aw_q.size() == 0) begin
        vif.req.aw_valid <= 1'b0;
        @(posedge vif.clk_i);
      end
      it = aw_q.pop_front();
      e  = epoch;
      if (it.w_first) begin
        while (!it.w_started && e == epoch) begin
          vif.req.aw_valid <= 1'b0;
          @(posedge vif.clk_i);
        end
        vif.req.aw_valid <= 1'b0;
        repeat (it.chan_delay) @(posedge vif.clk_i);
      end
      for (int unsigned g = rand_gap(); g > 0; g--) begin
        vif.req.aw_valid <= 1'b0;
        @(posedge vif.clk_i);
      end
      vif.req.aw.id    <= it.id;
      vif.req.aw.addr  <= it.addr;
      vif.req.aw.len   <= it.len;
      vif.req.aw.size  <= it.size;
      vif.req.aw.burst <= it.burst;
      vif.req.aw.lock  <= 1'b0;
      vif.req.aw.cache <= 4'b0010;
      vif.req.aw.prot  <= 3'b000;
      vif.req.aw.qos   <= 4'd0;
      if (e != epoch) continue;
      vif.req.aw_valid <= 1'b1;
      it.aw_started = 1'b1;
      do @(posedge vif.clk_i); while (!vif.rsp.aw_ready && e == epoch);
      if (e == epoch) it.aw_time = longint'($time);
    end
  endtask

  task w_loop();
    esk_axi_item it;
    int unsigned e;
    forever begin
      while (w_q.size() == 0) begin
        vif.req.w_valid <= 1'b0;
        @(posedge vif.clk_i);
      end
      it = w_q.pop_front();
      e  = epoch;
      if (!it.w_first) begin
        while (!it.aw_started && e == epoch) begin
          vif.req.w_valid <= 1'b0;
          @(posedge vif.clk_i);
        end
        vif.req.w_valid <= 1'b0;
        repeat (it.chan_delay) @(posedge vif.clk_i);
      end
      for (int unsigned n = 0; n <= 32'(it.len) && e == epoch; n++) begin
        for (int unsigned g = rand_gap(); g > 0; g--) begin
          vif.req.w_valid <= 1'b0;
          @(posedge vif.clk_i);
        end
        if (e != epoch) break;
        vif.req.w.data  <= it.data[n];
        vif.req.w.strb  <= it.strb[n];
        vif.req.w.last  <= (n == 32'(it.len));
        vif.req.w_valid <= 1'b1;
        it.w_started = 1'b1;
        do @(posedge vif.clk_i); while (!vif.rsp.w_ready && e == epoch);
        if (e == epoch && n == 32'(it.len)) it.w_time = longint'($time);
      end
    end
  endtask

  task ar_loop();
    esk_axi_item it;
    int unsigned e;
    forever begin
      while (ar_q.size() == 0) begin
        vif.req.ar_valid <= 1'b0;
        @(posedge vif.clk_i);
      end
      it = ar_q.pop_front();
      e  = epoch;
      for (int unsigned g = rand_gap(); g > 0; g--) begin
        vif.req.ar_valid <= 1'b0;
        @(posedge vif.clk_i);
      end
      if (e != epoch) continue;
      vif.req.ar.id    <= it.id;
      vif.req.ar.addr  <= it.addr;
      vif.req.ar.len   <= it.len;
      vif.req.ar.size  <= it.size;
      vif.req.ar.burst <= it.burst;
      vif.req.ar.lock  <= 1'b0;
      vif.req.ar.cache <= 4'b0010;
      vif.req.ar.prot  <= 3'b000;
      vif.req.ar.qos   <= 4'd0;
      vif.req.ar_valid <= 1'b1;
      it.aw_started = 1'b1;
      do @(posedge vif.clk_i); while (!vif.rsp.ar_ready && e == epoch);
      if (e == epoch) it.aw_time = longint'($time);
    end
  endtask

  // Index of the oldest entry of q with the ID, -1 when there is none.
  static function int find_out(esk_axi_item q[$], esk_pkg::axi_id_t id);
    foreach (q[k]) begin
      if (q[k].id == id) return k;
    end
    return -1;
  endfunction

  // B: the oldest write of the ID takes the response (the monitor checks that one exists).
  task b_loop();
    int k;
    forever begin
      vif.req.b_ready <= ($urandom_range(99) < bready_pct);
      @(posedge vif.clk_i);
      if (vif.rsp.b_valid === 1'b1 && vif.req.b_ready === 1'b1) begin
        k = find_out(wr_out, vif.rsp.b.id);
        if (k >= 0) begin
          wr_out[k].bresp     = vif.rsp.b.resp;
          wr_out[k].resp_time = longint'($time);
          wr_out[k].done      = 1'b1;
          wr_out.delete(k);
        end
      end
    end
  endtask

  task r_loop();
    int k;
    forever begin
      vif.req.r_ready <= ($urandom_range(99) < rready_pct);
      @(posedge vif.clk_i);
      if (vif.rsp.r_valid === 1'b1 && vif.req.r_ready === 1'b1) begin
        k = find_out(rd_out, vif.rsp.r.id);
        if (k >= 0) begin
          rd_out[k].rresp.push_back(vif.rsp.r.resp);
          rd_out[k].rdata.push_back(vif.rsp.r.data);
          rd_beats[k]++;
          if (rd_beats[k] > 32'(rd_out[k].len)) begin
            rd_out[k].resp_time = longint'($time);
            rd_out[k].done      = 1'b1;
            rd_out.delete(k);
            rd_beats.delete(k);
          end
        end
      end
    end
  endtask

endclass
