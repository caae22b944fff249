// esk_test_msi_error: an external MSI write answered SLVERR or DECERR, or whose B does not come
// within the programmed timeout, is recorded in the control and status page, its source is
// pending again and no retry storm follows (register specification, section "Control and
// status page": msierrstatus, msierraddrlo/hi, msierrcount, msitimeout; architecture
// specification, section "Notifier to APLIC: re-pend").
//
// The scoreboard holds no port: every B, R (the page registers included), external MSI and line
// is compared with the reference model, which holds the page and the error record. Beside it the
// test judges at the ports with its own oracle, the register layout typed from the
// specification, and counts the writes of each message at the MSI manager port (the scoreboard
// records them, log_msi_out). The first child domain's messages go to an external base.
//   1. SLVERR: one write at the MSI manager port and no second one for 1,000 cycles;
//      msierrstatus V, RESP 2, DOM 1, SRC; the address registers hold the write's address;
//      msierrcount one higher; the source's setip bit is 1. Recovery: writing V = 1 clears the
//      status (the count stays); rewriting the source's target sends the message again, once
//      (answered OKAY), and the pending bit clears.
//   2. DECERR on two messages in a row: RESP 3, OVF set by the second, the count two higher,
//      both sources pending.
//   3. Timeout: msitimeout 64, the B held: V, TO, RESP 0 after the timeout while the write is
//      still outstanding at the port; the time-out retired it, so the source is pending again
//      (nothing of it was reconfigured meanwhile); the late B then completes nothing: no new
//      record, no resend, the source still pending.
//   4. genmsi answered SLVERR: V, GENMSI, RESP 2, DOM 1; Busy clears.
// Before step 1, msiaxattr is written (AWPROT 0b011, AWCACHE 0b0011, AWQOS 4) and read back;
// every external write carries those attributes.
//   5. No failed message reached a file of the block: topei of every file of every hart is read
//      at the hart ports and compared with the model.
class esk_test_msi_error extends esk_test_port_base;

  int unsigned next_src;
  int unsigned next_eiid;

  function new(esk_env env_in);
    super.new(env_in, "msi_error");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    claim(ChkMsiOut);
    watchdog_cycles = 2000000;
  endfunction

  function int unsigned take_src();
    take_src = next_src;
    next_src++;
  endfunction

  function int unsigned take_eiid();
    take_eiid = next_eiid;
    next_eiid = (next_eiid % cfg.NumIds) + 1;
  endfunction

  // External writes with data eiid seen so far at the MSI manager port.
  function int unsigned writes_of(int unsigned eiid, longint unsigned addr);
    writes_of = 0;
    foreach (env.sb.held_msi_writes[j]) begin
      if (env.sb.held_msi_writes[j].addr == addr &&
          env.sb.held_msi_data[j].data[32*addr[2]+:32] == 32'(eiid)) begin
        writes_of++;
      end
    end
  endfunction

  // A page register read that the scoreboard applies to the model and compares; it must answer
  // OKAY.
  task page_rd(int unsigned off, output logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a  = cfg.AplicBase + CspPage + 64'(off);
    it = esk_axi_item::new_read(env.rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    env.axi(PortAplic, it);
    value = a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
    if (it.rresp[0] != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch($sformatf("msi_error: page read 0x%03h: resp %0d", off, it.rresp[0]));
    end
  endtask

  // A page register write that the scoreboard applies to the model; it must answer OKAY.
  task page_wr(int unsigned off, logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a = cfg.AplicBase + CspPage + 64'(off);
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    env.axi(PortAplic, it);
    if (it.bresp != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch($sformatf("msi_error: page write 0x%03h: resp %0d", off, it.bresp));
    end
  endtask

  task expect_reg(int unsigned off, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] v;
    page_rd(off, v);
    if ((v & mask) != (value & mask)) begin
      env.sb.mismatch($sformatf(
                      {
                        "msi_error %s: page register 0x%03h is 0x%08h, ",
                        "expected 0x%08h in the bits 0x%08h"
                      },
                      what,
                      off,
                      v,
                      value,
                      mask
                      ));
    end
  endtask

  task expect_pending(int unsigned d, int unsigned src, bit value, string what);
    logic [31:0] v;
    reg_rd(d, OffSetip + 4 * (src / 32), v);
    if (v[src%32] != value) begin
      env.sb.mismatch(
          $sformatf(
          "msi_error %s: source %0d pending %0b, expected %0b", what, src, v[src%32], value));
    end
  endtask

  // msierrstatus fields: V 0, OVF 1, TO 2, GENMSI 3, RESP 5:4, DOM 9:8, SRC 26:16.
  static function logic [31:0] status(bit ovf, bit to, bit gen, logic [1:0] resp, int unsigned dom,
                                      int unsigned src);
    return {5'd0, 11'(src), 6'd0, 2'(dom), 2'd0, resp, gen, to, ovf, 1'b1};
  endfunction

  virtual task body();
    int unsigned            s1;
    int unsigned            s2;
    int unsigned            s3;
    int unsigned            s4;
    int unsigned            e1;
    int unsigned            e2;
    int unsigned            e3;
    int unsigned            e4;
    int unsigned            e5;
    logic            [31:0] count0;
    longint unsigned        a;
    next_src           = 1;
    next_eiid          = 1;
    env.sb.log_msi_out = 1'b1;
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    msiaddr(cfg.ImsicMBase >> 12, 64'h9_0000, cfg.HartIdxBits, cfg.GroupBits, cfg.GroupShift, 0,
            esk_pkg::guest_sel_w(cfg));
    a = msi_addr(1'b1, 0, 0);
    env.msi.drv.resp_q.delete();
    page_rd(CspMsiErrCount, count0);
    // msiaxattr away from its reset value before any message: the scoreboard compares AWPROT,
    // AWCACHE and AWQOS of every external write below with the model's msiaxattr.
    page_wr(CspMsiAxattr, 32'h0000_0433);
    expect_reg(CspMsiAxattr, '1, 32'h0000_0433, "msiaxattr written");
    // 1. SLVERR
    s1 = take_src();
    e1 = take_eiid();
    config_source(1, s1, 0, 0, e1);
    env.msi.drv.resp_q.push_back(esk_pkg::AxiRespSlverr);
    reg_wr(1, OffSetipnum, 32'(s1));
    env.wait_fabric(1300);
    if (writes_of(e1, a) != 1) begin
      env.sb.mismatch(
          $sformatf(
          "msi_error SLVERR: %0d writes of the message, expected 1 (no retry)", writes_of(e1, a)));
    end
    expect_reg(CspMsiErrStatus, '1, status(0, 0, 0, esk_pkg::AxiRespSlverr, 1, s1), "SLVERR");
    expect_reg(CspMsiErrAddrLo, '1, 32'(a), "SLVERR");
    expect_reg(CspMsiErrAddrHi, '1, 32'(a >> 32), "SLVERR");
    expect_reg(CspMsiErrCount, '1, count0 + 1, "SLVERR");
    expect_pending(1, s1, 1'b1, "SLVERR");
    // Recovery: clear the record, then rewrite the target.
    page_wr(CspMsiErrStatus, 32'd1);
    expect_reg(CspMsiErrStatus, '1, 32'd0, "SLVERR after V cleared");
    expect_reg(CspMsiErrCount, '1, count0 + 1, "SLVERR after V cleared");
    reg_wr(1, OffTarget + 4 * (s1 - 1), msi_target(0, 0, e1));
    env.wait_fabric(400);
    if (writes_of(e1, a) != 2) begin
      env.sb.mismatch($sformatf(
                      "msi_error SLVERR: %0d writes after the target was rewritten, expected 2",
                      writes_of(
                          e1, a
                      )
                      ));
    end
    expect_pending(1, s1, 1'b0, "SLVERR after the resend");
    expect_reg(CspMsiErrStatus, '1, 32'd0, "after the resend");
    // 2. DECERR twice: the second sets OVF.
    s2 = take_src();
    e2 = take_eiid();
    s3 = take_src();
    e3 = take_eiid();
    config_source(1, s2, 0, 0, e2);
    config_source(1, s3, 0, 0, e3);
    env.msi.drv.resp_q.push_back(esk_pkg::AxiRespDecerr);
    env.msi.drv.resp_q.push_back(esk_pkg::AxiRespDecerr);
    reg_wr(1, OffSetipnum, 32'(s2));
    env.wait_fabric(300);
    reg_wr(1, OffSetipnum, 32'(s3));
    env.wait_fabric(300);
    expect_reg(CspMsiErrStatus, '1, status(1, 0, 0, esk_pkg::AxiRespDecerr, 1, s2), "DECERR twice");
    expect_reg(CspMsiErrCount, '1, count0 + 3, "DECERR twice");
    expect_pending(1, s2, 1'b1, "DECERR");
    expect_pending(1, s3, 1'b1, "DECERR");
    if (writes_of(e2, a) != 1 || writes_of(e3, a) != 1) begin
      env.sb.mismatch("msi_error DECERR: each message must be written exactly once");
    end
    page_wr(CspMsiErrStatus, 32'd1);
    expect_reg(CspMsiErrStatus, '1, 32'd0, "DECERR after V cleared");
    reg_wr(1, OffClripnum, 32'(s2));
    reg_wr(1, OffClripnum, 32'(s3));
    // 3. Timeout of a held B.
    page_wr(CspMsiTimeout, 32'd64);
    expect_reg(CspMsiTimeout, 32'h00FF_FFFF, 32'd64, "timeout register");
    s4 = take_src();
    e4 = take_eiid();
    config_source(1, s4, 0, 0, e4);
    env.msi.drv.hold_b = 1'b1;
    reg_wr(1, OffSetipnum, 32'(s4));
    env.wait_fabric(400);
    if (env.msi.drv.b_q.size() == 0) begin
      env.sb.mismatch(
          "msi_error timeout: the held write is not outstanding at the MSI manager port");
    end
    expect_reg(CspMsiErrStatus, '1, status(0, 1, 0, 2'd0, 1, s4), "timeout");
    expect_reg(CspMsiErrCount, '1, count0 + 4, "timeout");
    expect_pending(1, s4, 1'b1, "timeout (re-pended)");
    env.msi.drv.hold_b = 1'b0;
    env.wait_fabric(300);
    if (env.msi.drv.b_q.size() != 0)
      env.sb.mismatch("msi_error timeout: the held write never completed");
    if (writes_of(e4, a) != 1) begin
      env.sb.mismatch(
          $sformatf("msi_error timeout: %0d writes of the message, expected 1", writes_of(e4, a)));
    end
    expect_reg(CspMsiErrCount, '1, count0 + 4, "timeout after the B");
    expect_reg(CspMsiErrStatus, '1, status(0, 1, 0, 2'd0, 1, s4), "timeout after the B");
    expect_pending(1, s4, 1'b1, "timeout after the B (held)");
    page_wr(CspMsiErrStatus, 32'd1);
    page_wr(CspMsiTimeout, 32'd0);
    reg_wr(1, OffClripnum, 32'(s4));
    // 4. genmsi answered SLVERR.
    e5 = take_eiid();
    env.msi.drv.resp_q.push_back(esk_pkg::AxiRespSlverr);
    genmsi(1, 0, e5);
    env.wait_fabric(100);
    expect_reg(CspMsiErrStatus, 32'h0000_033F, status(0, 0, 1, esk_pkg::AxiRespSlverr, 1, 0),
               "genmsi SLVERR");
    expect_reg(CspMsiErrCount, '1, count0 + 5, "genmsi SLVERR");
    page_wr(CspMsiErrStatus, 32'd1);
    // 5. Every file of every hart empty, as the model has it.
    env.wait_quiet();
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) begin
        int unsigned id;
        env.topei(h, f, 1'b0, id);
      end
    end
    env.sb.log_msi_out = 1'b0;
  endtask

endclass
