// esk_test_ext_base: helpers of the directed tests of the external delivery error paths
// (repend_stale, genmsi_stall, ext_timeout), judged by the scoreboard's reference model and by
// port oracles typed from the specification.
//
// Function: the root's msiaddrcfg with either privilege level's base outside the aperture (an
// external target) or at the block's own files, the MSI address of a target (the formula of
// the register specification, section "MSI address", over the values last written), the MSI
// responder's targets by page (esk_axi_sub_driver, per_target: late, never answering, and the
// response each gives), waits for a target's writes and B responses at the MSI manager port,
// the page's error record read and cleared (compared with the model by the scoreboard), and a
// source's pending bit read (compared with the model by the scoreboard).
// Timing: every task returns when its transactions have completed at the block's ports.
class esk_test_ext_base extends esk_test_port_base;

  // The external bases the tests use: outside both IMSIC regions in both configurations
  // (register specification, section "IMSIC aperture").
  localparam longint unsigned ExtMPpn = 64'h8_0000;
  localparam longint unsigned ExtSPpn = 64'h9_0000;

  int unsigned next_src;
  int unsigned next_eiid;

  function new(esk_env env_in, string name_in);
    super.new(env_in, name_in);
    next_src  = 1;
    next_eiid = 1;
  endfunction

  function int unsigned take_src();
    take_src = next_src;
    next_src = (next_src % cfg.NumSources) + 1;
  endfunction

  function int unsigned take_eiid();
    take_eiid = next_eiid;
    next_eiid = (next_eiid % cfg.NumIds) + 1;
  endfunction

  // The root's msiaddrcfg: the machine base (m_ext) and the supervisor base (s_ext) outside the
  // aperture or at the block's own files; the hart, group and guest fields of the shipped
  // layout.
  task msiaddr_mix(bit m_ext, bit s_ext);
    msiaddr(m_ext ? ExtMPpn : cfg.ImsicMBase >> 12, s_ext ? ExtSPpn : cfg.ImsicSBase >> 12,
            cfg.HartIdxBits, cfg.GroupBits, cfg.GroupShift, 0, esk_pkg::guest_sel_w(cfg));
  endtask

  // The MSI address of a message of domain d to (hart index, guest).
  function longint unsigned addr_of(int unsigned d, int unsigned hart_index, int unsigned guest);
    return msi_addr(!cfg.DomainIsMachine[d], hart_index, cfg.DomainIsMachine[d] ? 0 : guest);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The MSI responder's targets
  // ---------------------------------------------------------------------------------------------
  function void targets_on();
    env.msi.drv.per_target = 1'b1;
    env.msi.drv.target_delay.delete();
    env.msi.drv.target_resp.delete();
  endfunction

  // The target at address a answers after delay cycles (-1: never, until released) with resp.
  function void target(longint unsigned a, int delay, logic [1:0] resp = esk_pkg::AxiRespOkay);
    env.msi.drv.set_target(esk_pkg::axi_addr_t'(a), delay);
    env.msi.drv.target_resp[esk_axi_sub_driver::page_of(esk_pkg::axi_addr_t'(a))] = resp;
  endfunction

  // Writes to a's page completed at the MSI manager port so far.
  function int unsigned writes_to(longint unsigned a);
    writes_to = 0;
    foreach (env.msi.drv.writes[k]) begin
      if ((env.msi.drv.writes[k].addr >> 12) == (a >> 12)) writes_to++;
    end
  endfunction

  // B responses sent for writes to a's page so far.
  function int unsigned bs_to(longint unsigned a);
    bs_to = 0;
    foreach (env.msi.drv.b_sent[k]) begin
      if ((env.msi.drv.b_sent[k].addr >> 12) == (a >> 12)) bs_to++;
    end
  endfunction

  // Waits until n writes to a's page have completed, at most limit fabric cycles; fails
  // (mismatch) otherwise.
  task wait_writes(longint unsigned a, int unsigned n, int unsigned limit, string what);
    int unsigned t;
    t = 0;
    while (writes_to(
        a
    ) < n && t < limit) begin
      env.wait_fabric(1);
      t++;
    end
    if (writes_to(a) < n) begin
      env.sb.mismatch($sformatf(
                      "%s %s: %0d writes to 0x%0h within %0d cycles, expected %0d",
                      name,
                      what,
                      writes_to(
                          a
                      ),
                      a,
                      limit,
                      n
                      ));
    end
  endtask

  // Waits until n B responses for writes to a's page have been sent.
  task wait_bs(longint unsigned a, int unsigned n, int unsigned limit, string what);
    int unsigned t;
    t = 0;
    while (bs_to(
        a
    ) < n && t < limit) begin
      env.wait_fabric(1);
      t++;
    end
    if (bs_to(a) < n) begin
      env.sb.mismatch($sformatf(
                      "%s %s: %0d B responses to 0x%0h within %0d cycles, expected %0d",
                      name,
                      what,
                      bs_to(
                          a
                      ),
                      a,
                      limit,
                      n
                      ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reads compared with the model by the scoreboard
  // ---------------------------------------------------------------------------------------------
  // The setip word of src in domain d (its pending bit).
  task read_pending(int unsigned d, int unsigned src);
    logic [31:0] v;
    env.aplic_read(d, OffSetip + 4 * (src / 32), v);
  endtask

  // msierrstatus, the address and msierrcount, then V cleared.
  task read_err_record();
    logic [31:0] v;
    env.aplic_read(0, 32'(CspPage) + CspMsiErrStatus, v);
    env.aplic_read(0, 32'(CspPage) + CspMsiErrAddrLo, v);
    env.aplic_read(0, 32'(CspPage) + CspMsiErrAddrHi, v);
    env.aplic_read(0, 32'(CspPage) + CspMsiErrCount, v);
    env.aplic_write(0, 32'(CspPage) + CspMsiErrStatus, 32'd1);
  endtask

  // A Detached or Edge source of domain d (delegated from the root when d is a child), aimed
  // at (hart index, guest, eiid), enabled. The scoreboard applies every write to the model.
  task ext_source(int unsigned d, int unsigned src, esk_pkg::esk_sm_e sm, int unsigned hart_index,
                  int unsigned guest, int unsigned eiid);
    if (d != 0) delegate(src, d);
    setup_source(d, src, sm, hart_index, guest, eiid);
  endtask

endclass
