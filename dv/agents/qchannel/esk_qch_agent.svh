// esk_qch_agent: the agent of the block's Q-channel: the controller (esk_qch_driver, which also
// starts and stops the fabric clock through esk_clk_ctrl) and the monitor on one interface.
//
// Function: builds and starts both; start_auto() runs requests with random timing in the
// background until stop_auto().
// Timing: see esk_qch_driver and esk_qch_monitor.
class esk_qch_agent;

  esk_qch_driver  drv;
  esk_qch_monitor mon;

  function new(virtual esk_qch_if vif, esk_clk_ctrl clk, int unsigned aon_ps);
    mon = new(vif);
    drv = new(vif, clk, mon, aon_ps);
  endfunction

  task start();
    drv.start();
    mon.start();
  endtask

  task start_auto();
    drv.auto_on = 1'b1;
    fork
      drv.run_auto();
    join_none
  endtask

  task stop_auto();
    drv.stop_auto();
  endtask

endclass
