// esk_csr_agent: the agent of one hart's CSR port: a driver and a monitor on one interface,
// in the hart's cluster clock.
//
// Function: builds and starts both; access() performs one access and returns when its response
// has been taken.
// Timing: see esk_csr_driver and esk_csr_monitor.
class esk_csr_agent;

  esk_csr_driver  drv;
  esk_csr_monitor mon;

  function new(virtual esk_csr_if vif, int unsigned hart);
    drv = new(vif, hart);
    mon = new(vif, hart);
  endfunction

  task start();
    drv.start();
    mon.start();
  endtask

  task access (esk_csr_item it);
    drv.access(it);
  endtask

  function bit idle();
    return drv.idle() && !mon.outstanding;
  endfunction

endclass
