// esk_perf_axi_port: an AXI4 manager for single-beat writes into one subordinate port of the
// block (the IMSIC aperture or the APLIC regions), for the performance testbench tb_aia_perf.
//
// Function: write() performs one single-beat write (AW and W offered in the same cycle) and
// returns its response and the times of its AW, W and B handshake edges. stream() offers a list
// of single-beat writes back to back on AW and on W, each channel independently (a channel moves
// to the next write in the cycle after its handshake), takes every B with ready held high,
// checks each B against the writes outstanding on its ID, and records the time of every AW and
// W handshake edge and of the first edge with AW valid. stream_bursts() does the same for INCR
// bursts of any length, one AW per burst and its beats in order on W.
// Timing: drives at the falling edge of the fabric clock with blocking assignments; a handshake
// is the rising edge after a falling edge at which valid and ready were both high (read 1 ps
// after the falling edge, settled). B is read at the same point; b_ready is always high, so a B
// valid there is taken at the next rising edge.
// Handshakes: AXI4 ("AMBA AXI and ACE Protocol Specification", section on the handshake
// process): valid is raised without waiting for ready and held with a stable payload until the
// handshake.
class esk_perf_axi_port;

  virtual esk_axi_if vif;
  longint unsigned   half_ps;  // half the fabric clock period
  esk_pkg::axi_req_t req;  // the driven request, written whole to the interface

  // Results of stream()
  longint unsigned   t_first_valid;  // first rising edge with AW valid
  longint unsigned   t_aw                                                       [];
  longint unsigned   t_w                                                        [];
  longint unsigned   t_w_last                                                   [];
  int unsigned       n_b;
  int unsigned       n_b_bad;
  bit                abort;

  // Writes outstanding per AXI ID (AW handshaken, no B yet)
  int unsigned       outstanding                                                [256];

  function new(virtual esk_axi_if vif_in, longint unsigned half_ps_in);
    vif     = vif_in;
    half_ps = half_ps_in;
    req     = '0;
    n_b     = 0;
    n_b_bad = 0;
    abort   = 1'b0;
    foreach (outstanding[i]) outstanding[i] = 0;
  endfunction

  task start();
    req         = '0;
    req.b_ready = 1'b1;
    req.r_ready = 1'b1;
    vif.req     = req;
  endtask

  // Address channel of a single-beat INCR write of 2^size bytes.
  function esk_pkg::axi_ax_chan_t single_ax(esk_pkg::axi_addr_t addr, esk_pkg::axi_id_t id,
                                            logic [2:0] size);
    esk_pkg::axi_ax_chan_t ax;
    ax       = '0;
    ax.id    = id;
    ax.addr  = addr;
    ax.len   = 8'd0;
    ax.size  = size;
    ax.burst = esk_pkg::AxiBurstIncr;
    return ax;
  endfunction

  // One single-beat write; limit bounds each wait in fabric cycles. ok is 0 when a wait ran out
  // or the B's ID is not the write's.
  task write(input esk_pkg::axi_addr_t addr, input esk_pkg::axi_data_t data,
             input esk_pkg::axi_strb_t strb, input logic [2:0] size, input esk_pkg::axi_id_t id,
             input int unsigned limit, output logic [1:0] resp, output longint unsigned t_aw_hs,
             output longint unsigned t_w_hs, output bit ok);
    bit          aw_fire;
    bit          w_fire;
    int unsigned n;
    ok      = 1'b0;
    resp    = 2'b11;
    t_aw_hs = 0;
    t_w_hs  = 0;
    @(negedge vif.clk_i);
    req.aw       = single_ax(addr, id, size);
    req.aw_valid = 1'b1;
    req.w.data   = data;
    req.w.strb   = strb;
    req.w.last   = 1'b1;
    req.w_valid  = 1'b1;
    vif.req      = req;
    n            = 0;
    while (req.aw_valid || req.w_valid) begin
      #1;
      aw_fire = req.aw_valid && (vif.rsp.aw_ready === 1'b1);
      w_fire  = req.w_valid && (vif.rsp.w_ready === 1'b1);
      @(posedge vif.clk_i);
      if (aw_fire) t_aw_hs = $time;
      if (w_fire) t_w_hs = $time;
      @(negedge vif.clk_i);
      if (aw_fire) req.aw_valid = 1'b0;
      if (w_fire) req.w_valid = 1'b0;
      vif.req = req;
      n++;
      if (n > limit) begin
        req.aw_valid = 1'b0;
        req.w_valid  = 1'b0;
        vif.req      = req;
        return;
      end
    end
    // We are at a falling edge: from here B is read each cycle.
    n = 0;
    forever begin
      #1;
      if (vif.rsp.b_valid === 1'b1) break;
      n++;
      if (n > limit) return;
      @(negedge vif.clk_i);
    end
    resp = vif.rsp.b.resp;
    ok   = vif.rsp.b.id == id;
    @(posedge vif.clk_i);
  endtask

  // Back-to-back single-beat writes of 2^size bytes with strobes strb. limit bounds every wait
  // (a stalled channel, a missing B) in fabric cycles; abort is set when one ran out.
  task stream(input esk_pkg::axi_addr_t addr[], input esk_pkg::axi_data_t data[],
              input esk_pkg::axi_id_t id[], input esk_pkg::axi_strb_t strb, input logic [2:0] size,
              input int unsigned limit);
    int unsigned        len      [];
    esk_pkg::axi_strb_t beat_strb[];
    len       = new[addr.size()];
    beat_strb = new[addr.size()];
    foreach (len[i]) begin
      len[i]       = 0;
      beat_strb[i] = strb;
    end
    stream_bursts(addr, len, id, size, data, beat_strb, limit);
  endtask

  // Back-to-back INCR writes of 2^size-byte beats: write i starts at addr[i] with AxLEN len[i]
  // and AXI ID id[i]; beat_data and beat_strb list the W beats of all writes in order. AW and W
  // run independently as in stream(); t_aw has one entry per write, t_w one per beat and
  // t_w_last the last beat's handshake edge of each write.
  task stream_bursts(input esk_pkg::axi_addr_t addr[], input int unsigned len[],
                     input esk_pkg::axi_id_t id[], input logic [2:0] size,
                     input esk_pkg::axi_data_t beat_data[], input esk_pkg::axi_strb_t beat_strb[],
                     input int unsigned limit);
    int unsigned num;
    int unsigned num_beats;
    bit          last_of   [];
    int unsigned write_of  [];
    num       = addr.size();
    num_beats = 0;
    foreach (len[i]) num_beats += len[i] + 1;
    t_aw     = new[num];
    t_w      = new[num_beats];
    t_w_last = new[num];
    last_of  = new[num_beats];
    write_of = new[num_beats];
    begin
      int unsigned k;
      k = 0;
      for (int unsigned i = 0; i < num; i++) begin
        for (int unsigned j = 0; j <= len[i]; j++) begin
          last_of[k]  = j == len[i];
          write_of[k] = i;
          k++;
        end
      end
    end
    if (beat_data.size() != num_beats || beat_strb.size() != num_beats) begin
      $display("FAIL: esk_perf_axi_port: %0d beats of data for %0d beats", beat_data.size(),
               num_beats);
      abort = 1'b1;
      return;
    end
    n_b     = 0;
    n_b_bad = 0;
    abort   = 1'b0;
    fork
      begin : p_aw
        int unsigned n;
        @(negedge vif.clk_i);
        t_first_valid = $time + half_ps;
        for (int unsigned i = 0; i < num && !abort; i++) begin
          req.aw       = single_ax(addr[i], id[i], size);
          req.aw.len   = 8'(len[i]);
          req.aw_valid = 1'b1;
          vif.req      = req;
          n            = 0;
          forever begin
            #1;
            if (vif.rsp.aw_ready === 1'b1 || abort) break;
            n++;
            if (n > limit) abort = 1'b1;
            @(negedge vif.clk_i);
          end
          @(posedge vif.clk_i);
          t_aw[i] = $time;
          outstanding[id[i]]++;
          @(negedge vif.clk_i);
        end
        req.aw_valid = 1'b0;
        vif.req      = req;
      end
      begin : p_w
        int unsigned n;
        @(negedge vif.clk_i);
        for (int unsigned k = 0; k < num_beats && !abort; k++) begin
          req.w.data  = beat_data[k];
          req.w.strb  = beat_strb[k];
          req.w.last  = last_of[k];
          req.w_valid = 1'b1;
          vif.req     = req;
          n           = 0;
          forever begin
            #1;
            if (vif.rsp.w_ready === 1'b1 || abort) break;
            n++;
            if (n > limit) abort = 1'b1;
            @(negedge vif.clk_i);
          end
          @(posedge vif.clk_i);
          t_w[k] = $time;
          if (last_of[k]) t_w_last[write_of[k]] = $time;
          @(negedge vif.clk_i);
        end
        req.w_valid = 1'b0;
        vif.req     = req;
      end
      begin : p_b
        int unsigned idle;
        idle = 0;
        @(negedge vif.clk_i);
        while (n_b < num && !abort) begin
          #1;
          if (vif.rsp.b_valid === 1'b1) begin
            idle = 0;
            n_b++;
            if (vif.rsp.b.resp != esk_pkg::AxiRespOkay || outstanding[vif.rsp.b.id] == 0) begin
              n_b_bad++;
            end else begin
              outstanding[vif.rsp.b.id]--;
            end
          end else begin
            idle++;
            if (idle > limit) abort = 1'b1;
          end
          @(negedge vif.clk_i);
        end
      end
    join
  endtask

endclass
