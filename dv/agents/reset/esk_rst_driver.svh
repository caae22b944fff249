// esk_rst_driver: asserts the block's resets under traffic (esk_rst_if).
//
// Function: assert_all() pulls every reset input of the block low at once (fabric, every
// cluster, always-on) at a time not aligned to any clock; release_all() releases each at its own
// random time, as the architecture specification's reset rules allow (asserted asynchronously,
// released in each domain through its synchronizer).
// Timing: absolute delays in picoseconds; returns when every reset is released.
class esk_rst_driver;

  virtual esk_rst_if vif;
  int unsigned       num_clusters;

  function new(virtual esk_rst_if vif_in, int unsigned num_clusters_in);
    vif          = vif_in;
    num_clusters = num_clusters_in;
  endfunction

  task start();
    vif.fabric_n = 1'b1;
    vif.aon_n    = 1'b1;
    vif.hart_n   = '1;
  endtask

  // Every reset low at once, at a time not aligned to any clock.
  task assert_all();
    #($urandom_range(1999) + 1);
    vif.fabric_n = 1'b0;
    vif.aon_n    = 1'b0;
    vif.hart_n   = '0;
  endtask

  // Each reset released at its own random time within spread_ps.
  task release_all(int unsigned spread_ps);
    logic [esk_pkg::MaxHarts-1:0] all;
    all = '0;
    fork
      begin
        #($urandom_range(spread_ps) + 1);
        vif.fabric_n = 1'b1;
      end
      begin
        #($urandom_range(spread_ps) + 1);
        vif.aon_n = 1'b1;
      end
      begin
        for (int unsigned c = 0; c < num_clusters; c++) begin
          #($urandom_range(spread_ps / num_clusters) + 1);
          all[c]     = 1'b1;
          vif.hart_n = all;
        end
        vif.hart_n = '1;
      end
    join
  endtask

endclass
