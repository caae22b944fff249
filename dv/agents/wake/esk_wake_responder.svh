// esk_wake_responder: the power controller of every cluster, on the wake pairs (esk_wake_if).
//
// Function: per cluster, answers the block's wake request by the four-phase rule of the power
// controller unit page ("Cluster sleep and wake"): when wake_req rises it waits a random delay
// (0..ack_max always-on periods, in picoseconds not aligned to the clock), powers the cluster up
// if it is down, raises wake_ack, waits for the request to fall, waits again and lowers the
// acknowledge. power_down() stops the cluster's hart clock and holds its reset (rst_hart_ni)
// low; power_up() starts the clock and releases the reset, as a cluster that comes back. It
// checks the block's side of the handshake (the request rises only while the acknowledge is
// low, falls only after the acknowledge rose, and falls within req_fall_limit always-on
// cycles of it) and reports a broken rule to the subscribers. It counts the wakes of each
// cluster and keeps the time and always-on cycle of the last request rise, and passes each
// wake and power-down to the power coverage collector with "a claim of a hart of the cluster in
// flight" (a topei write between request and response at a hart's port). hold_ack[c] set by a
// test keeps cluster c's acknowledge low after the delay until it is cleared again (a cluster
// power controller that is slow to take the request), so the request stays high meanwhile.
// It passes every cluster's wake request level to the subscribers at each always-on edge.
// Timing: samples wake_req at the rising edges of clk_aon_i; drives wake_ack asynchronously.
class esk_wake_responder;

  virtual esk_wake_if vif;
  virtual esk_rst_if  rst_vif;
  esk_clk_ctrl        clk;
  esk_pwr_coverage    cov;
  esk_dv_subscriber   subs              [                $];
  int unsigned        num_clusters;
  int unsigned        harts_per_cluster;
  int unsigned        aon_ps;
  int unsigned        hart_ps;
  int unsigned        ack_max;
  int unsigned        req_fall_limit;
  bit                 powered           [esk_pkg::MaxHarts];
  bit                 hold_ack          [esk_pkg::MaxHarts];
  int unsigned        wakes             [esk_pkg::MaxHarts];
  longint unsigned    rise_time         [esk_pkg::MaxHarts];
  longint unsigned    aon_cycles;
  longint unsigned    rise_cycle        [esk_pkg::MaxHarts];
  int unsigned        errors;

  function new(virtual esk_wake_if vif_in, virtual esk_rst_if rst_vif_in, esk_clk_ctrl clk_in,
               int unsigned num_clusters_in, int unsigned harts_per_cluster_in,
               int unsigned aon_ps_in, int unsigned hart_ps_in);
    vif               = vif_in;
    rst_vif           = rst_vif_in;
    clk               = clk_in;
    num_clusters      = num_clusters_in;
    harts_per_cluster = harts_per_cluster_in;
    aon_ps            = aon_ps_in;
    hart_ps           = hart_ps_in;
    ack_max           = 8;
    req_fall_limit    = 16;
    errors            = 0;
    aon_cycles        = 0;
    foreach (powered[c]) begin
      powered[c]    = 1'b1;
      hold_ack[c]   = 1'b0;
      wakes[c]      = 0;
      rise_time[c]  = 0;
      rise_cycle[c] = 0;
    end
  endfunction

  function void add_subscriber(esk_dv_subscriber s);
    subs.push_back(s);
  endfunction

  function void set_coverage(esk_pwr_coverage c);
    cov = c;
  endfunction

  function void error(int unsigned c, string what);
    errors++;
    foreach (subs[s]) subs[s].protocol_error($sformatf("wake %0d", c), what);
  endfunction

  task start();
    vif.wake_ack = '0;
    fork
      run_cycles();
    join_none
    for (int unsigned c = 0; c < num_clusters; c++) begin
      fork
        automatic int unsigned cc = c;
        run(cc);
      join_none
    end
  endtask

  task run_cycles();
    forever begin
      @(posedge vif.clk_aon_i);
      aon_cycles++;
      for (int unsigned c = 0; c < num_clusters; c++) begin
        foreach (subs[s]) subs[s].wake_level(c, vif.wake_req[c] === 1'b1);
      end
    end
  endtask

  // The cluster loses its clock and its reset is held (its power is off).
  task power_down(int unsigned c);
    if (cov != null) cov.sample_cluster(esk_pwr_coverage::ClPowerDown, cov.claim_in_flight(c));
    clk.stop_hart(c);
    #($urandom_range(hart_ps) + 1);
    rst_vif.hart_n[c] = 1'b0;
    powered[c]        = 1'b0;
  endtask

  // The cluster's clock starts and its reset is released a few hart periods later.
  task power_up(int unsigned c);
    clk.start_hart(c);
    #(hart_ps * (2 + $urandom_range(4)) + $urandom_range(hart_ps));
    rst_vif.hart_n[c] = 1'b1;
    powered[c]        = 1'b1;
  endtask

  task run(int unsigned c);
    bit fell;
    forever begin
      @(posedge vif.clk_aon_i);
      // Before and during the always-on reset the request flop holds no protocol state.
      if (vif.rst_aon_ni !== 1'b1 || vif.wake_req[c] !== 1'b1) continue;
      rise_time[c]  = longint'($time);
      rise_cycle[c] = aon_cycles;
      if (vif.wake_ack[c] !== 1'b0) error(c, "the wake request rose while the acknowledge is high");
      if (cov != null) cov.sample_cluster(esk_pwr_coverage::ClWake, cov.claim_in_flight(c));
      #($urandom_range(ack_max * aon_ps) + 1);
      if (hold_ack[c]) begin
        while (hold_ack[c] && vif.rst_aon_ni === 1'b1) @(posedge vif.clk_aon_i);
        #($urandom_range(aon_ps - 1) + 1);
      end
      if (!powered[c]) power_up(c);
      // An always-on reset in the wait clears the request: no protocol error.
      if (vif.rst_aon_ni === 1'b1 && vif.wake_req[c] !== 1'b1) begin
        error(c, "the wake request fell before the acknowledge");
      end
      vif.wake_ack[c] = 1'b1;
      fell            = 1'b0;
      for (int unsigned n = 0; n < req_fall_limit; n++) begin
        @(posedge vif.clk_aon_i);
        if (vif.wake_req[c] === 1'b0) begin
          fell = 1'b1;
          break;
        end
      end
      if (!fell) begin
        error(c, $sformatf(
              "the wake request did not fall within %0d always-on cycles of the ack", req_fall_limit
              ));
        while (vif.wake_req[c] !== 1'b0) @(posedge vif.clk_aon_i);
      end
      #($urandom_range(ack_max * aon_ps) + 1);
      vif.wake_ack[c] = 1'b0;
      wakes[c]++;
    end
  endtask

endclass
