// esk_wires_driver: driver of the wired interrupt sources.
//
// Function: sets the level of any source, makes an edge, or a pulse of a given width, each
// timed against the fabric clock (use_aon 0) or the always-on clock (use_aon 1). Sources are
// numbered 1..NumSources.
// Timing: a change is made with a nonblocking assignment at the next rising edge of the chosen
// clock (after delay further edges); a pulse holds its level for width edges of that clock.
class esk_wires_driver;

  virtual esk_wires_if vif;
  int unsigned         num_src;

  function new(virtual esk_wires_if vif_in, int unsigned num_src_in);
    vif     = vif_in;
    num_src = num_src_in;
  endfunction

  task start();
    vif.irq <= '0;
  endtask

  function bit level(int unsigned src);
    return vif.irq[src-1];
  endfunction

  task wait_edges(bit use_aon, int unsigned n);
    repeat (n) begin
      if (use_aon) @(posedge vif.clk_aon_i);
      else @(posedge vif.clk_fabric_i);
    end
  endtask

  task set(int unsigned src, bit value, bit use_aon = 1'b0, int unsigned delay = 0);
    if (src < 1 || src > num_src) $fatal(1, "esk_wires_driver: no source %0d", src);
    wait_edges(use_aon, delay + 1);
    vif.irq[src-1] <= value;
  endtask

  // A rising (rising = 1) or falling edge: the opposite level first if the input is not there.
  task make_edge(int unsigned src, bit rising, bit use_aon = 1'b0, int unsigned hold = 4);
    if (level(src) == rising) begin
      set(src, !rising, use_aon);
      wait_edges(use_aon, hold);
    end
    set(src, rising, use_aon);
  endtask

  // A pulse of width edges at the level opposite to the current one, then back.
  task pulse(int unsigned src, int unsigned width, bit use_aon = 1'b0);
    bit idle_level;
    idle_level = level(src);
    set(src, !idle_level, use_aon);
    wait_edges(use_aon, width);
    vif.irq[src-1] <= idle_level;
  endtask

endclass
