// esk_clk_ctrl: the SoC clock controller of the testbench (esk_clk_if).
//
// Function: stops and restarts the block's fabric clock (allowed only in Q_STOPPED; the
// Q-channel driver calls it) and each cluster's hart clock (a cluster powered down by the wake
// responder). A stopped clock stays low; the testbench's generators take the enable only while
// the clock is low, so every pulse is whole.
// Timing: takes effect at the next rising edge of the generator; fabric_stops counts the stops.
class esk_clk_ctrl;

  virtual esk_clk_if vif;
  int unsigned       num_clusters;
  int unsigned       fabric_stops;

  function new(virtual esk_clk_if vif_in, int unsigned num_clusters_in);
    vif          = vif_in;
    num_clusters = num_clusters_in;
    fabric_stops = 0;
  endfunction

  task start();
    vif.fabric_en = 1'b1;
    vif.hart_en   = '1;
  endtask

  function void stop_fabric();
    if (vif.fabric_en) fabric_stops++;
    vif.fabric_en = 1'b0;
  endfunction

  function void start_fabric();
    vif.fabric_en = 1'b1;
  endfunction

  function bit fabric_running();
    return vif.fabric_en;
  endfunction

  function void stop_hart(int unsigned c);
    vif.hart_en[c] = 1'b0;
  endfunction

  function void start_hart(int unsigned c);
    vif.hart_en[c] = 1'b1;
  endfunction

  function bit hart_running(int unsigned c);
    return vif.hart_en[c];
  endfunction

endclass
