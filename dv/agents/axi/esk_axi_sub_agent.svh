// esk_axi_sub_agent: AXI4 subordinate agent for the block's MSI manager port: the responder
// and a monitor on one interface.
//
// Function: builds and starts both; the monitor's subscribers receive every write the block
// makes (the scoreboard matches them against the reference model's external MSIs).
// Timing: see esk_axi_sub_driver and esk_axi_monitor.
class esk_axi_sub_agent;

  esk_axi_sub_driver drv;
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
