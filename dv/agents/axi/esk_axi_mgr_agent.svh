// esk_axi_mgr_agent: AXI4 manager agent for a subordinate port of the block (the IMSIC aperture
// or the APLIC regions): a driver and a monitor on one interface.
//
// Function: builds both, starts both; tests reach the driver through send/run_item and the
// monitor's subscribers receive every observed transaction.
// Timing: see esk_axi_mgr_driver and esk_axi_monitor.
class esk_axi_mgr_agent;

  esk_axi_mgr_driver drv;
  esk_axi_monitor    mon;

  function new(virtual esk_axi_if vif, esk_axi_port_e port, string name);
    drv = new(vif);
    mon = new(vif, port, name);
  endfunction

  task start();
    drv.start();
    mon.start();
  endtask

  function bit idle();
    return drv.idle() && mon.outstanding() == 0;
  endfunction

endclass
