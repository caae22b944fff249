// tb_esk_scoreboard: self-test of the scoreboard's new checks, on port events made up here.
//
// Function: builds esk_scoreboard for the bring-up configuration and calls its event methods
// (the monitors' calls) at chosen times, with no design: the stable-line mode (a line that drops
// during a claim's rescan while a deliverable identity remains is a mismatch only in that mode),
// the claim oracle (a consumed set, a doubled and a lost claim, a set in the claim's window),
// external MSI errors and timeouts given to the model and the msiaxattr check, the wake rule,
// the rollback of an abandoned claim, the clear window (a clear within the APLIC bound of a
// release: sent, cancelled, a late AW, a cancelled clrienum sent after setienum, a clear past
// the bound), the page reads' compared and uncompared bits, and the open orders of MSIs around
// CSR accesses (either order accepted, a lost set and a set before the request caught, an open
// state chosen by topei). Each step states how many mismatches it must add; the expected values
// are typed from the register specification here.
// Timing: one time step of 2 ns stands for a fabric cycle; a cycle watchdog ends a hung run.
// Ends with PASS, or FAIL and $fatal.
`default_nettype none

module tb_esk_scoreboard;
  import esk_dv_pkg::*;

  localparam esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgBringUp;
  localparam longint unsigned FabricPs = 2000;
  localparam longint unsigned HartPs = 2220;
  localparam int unsigned WatchdogCycles = 200000;

  esk_scoreboard sb;
  int unsigned   errors;
  int unsigned   steps;
  logic          clk;
  int unsigned   cycles;

  initial clk = 1'b0;
  always #1000 clk = ~clk;
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WatchdogCycles) begin
      $display("FAIL: watchdog: the steps did not finish in %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // The step must have added exactly n mismatches since the last call.
  int unsigned last_mismatches;
  function automatic void expect_new(string what, int unsigned n);
    steps++;
    if (sb.mismatches - last_mismatches != n) begin
      errors++;
      $display("ERROR %s: %0d new mismatches, expected %0d", what, sb.mismatches - last_mismatches,
               n);
    end
    last_mismatches = sb.mismatches;
  endfunction

  function automatic void chk(string what, logic [63:0] got, logic [63:0] exp);
    steps++;
    if (got !== exp) begin
      errors++;
      $display("ERROR %s: got 0x%0h, expected 0x%0h", what, got, exp);
    end
  endfunction

  function automatic esk_pkg::axi_ax_chan_t ax(logic [63:0] addr, logic [7:0] id, logic [2:0] prot);
    esk_pkg::axi_ax_chan_t a;
    a       = '0;
    a.id    = id;
    a.addr  = addr;
    a.len   = 8'd0;
    a.size  = 3'd3;
    a.burst = 2'b01;  // INCR
    a.prot  = prot;
    return a;
  endfunction

  function automatic esk_pkg::axi_w_chan_t wbeat(logic [63:0] data, logic [7:0] strb);
    esk_pkg::axi_w_chan_t w;
    w.data = data;
    w.strb = strb;
    w.last = 1'b1;
    return w;
  endfunction

  function automatic esk_pkg::axi_b_chan_t bresp(logic [7:0] id, logic [1:0] resp);
    esk_pkg::axi_b_chan_t b;
    b.id   = id;
    b.resp = resp;
    return b;
  endfunction

  // One seteipnum_le write of identity id to the page at addr: beat, then B some time later.
  task automatic msi(logic [63:0] addr, int unsigned id, logic [7:0] axid);
    esk_pkg::axi_ax_chan_t a;
    a = ax(addr, axid, 3'd0);
    sb.axi_write_beat(PortImsic, a, 0, wbeat(64'(id), 8'h0F));
    #(10 * FabricPs);
    sb.axi_write_resp(PortImsic, a, bresp(axid, 2'b00));
  endtask

  function automatic esk_pkg::csr_req_t creq(esk_pkg::esk_csr_op_e op, esk_pkg::esk_csr_reg_e r,
                                             esk_pkg::esk_priv_e p, logic [11:0] isel,
                                             logic [63:0] wdata);
    esk_pkg::csr_req_t q;
    q.op    = op;
    q.csr   = r;
    q.priv  = p;
    q.vgein = '0;
    q.isel  = isel;
    q.wdata = wdata;
    return q;
  endfunction

  // A CSR access answered as the model expects (the line checks are under test here).
  task automatic csr(int unsigned h, esk_pkg::csr_req_t q);
    sb.csr_req(h, q);
    #(8 * HartPs);
    sb.csr_rsp(h, sb.csr_exp[h]);
  endtask

  // A claim of the oracle's file answered rdata.
  task automatic claim(int unsigned h, logic [63:0] rdata);
    esk_pkg::csr_rsp_t r;
    sb.csr_req(h, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0));
    #(8 * HartPs);
    r.rdata = rdata;
    r.error = 1'b0;
    sb.csr_rsp(h, r);
  endtask

  // The model's pending bit of identity id in file f of hart h.
  function automatic bit pend(int unsigned h, int unsigned f, int unsigned id);
    esk_model_pkg::esk_imsic_file_model fm;
    fm = sb.model.file_of(h, f);
    return fm.eip[id];
  endfunction

  // Past the wake bound (400 fabric and 16 hart cycles).
  task automatic past_wake_bound();
    repeat (401) #(FabricPs);
    repeat (16) #(HartPs);
  endtask

  function automatic void lines(int unsigned h, bit meip);
    sb.line_sample(h, meip, 1'b0, '0, 1'b0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stable lines: a claim leaves identity 2 deliverable; meip drops for one sample.
  // ---------------------------------------------------------------------------------------------
  task automatic s_stable(bit stable);
    sb.reset();
    sb.stable_lines = stable;
    sb.lines_armed  = 1'b1;
    last_mismatches = sb.mismatches;
    csr(0, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h070, 64'h1));
    csr(0, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h0C0, 64'h6));
    msi(64'h2000_0000, 1, 8'h01);
    msi(64'h2000_0000, 2, 8'h02);
    #(20 * FabricPs);
    lines(0, 1'b1);
    lines(1, 1'b0);
    expect_new("stable: setup", 0);
    sb.csr_req(0, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0));
    chk("stable: claim answers 1", sb.csr_exp[0].rdata, 64'h0001_0001);
    #(2 * HartPs);
    lines(0, 1'b0);  // the drop during the rescan
    #(2 * HartPs);
    lines(0, 1'b1);
    #(4 * HartPs);
    sb.csr_rsp(0, sb.csr_exp[0]);
    #(40 * FabricPs);
    lines(0, 1'b1);
    expect_new(stable ? "stable: the drop is a mismatch" : "not stable: the drop is free",
               stable ? 1 : 0);
    // The claim of the last identity: the line may fall within the bound.
    sb.csr_req(0, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0));
    #(4 * HartPs);
    lines(0, 1'b1);
    #(4 * HartPs);
    sb.csr_rsp(0, sb.csr_exp[0]);
    #(20 * FabricPs);
    lines(0, 1'b0);
    expect_new("stable: the line falls when nothing is left", 0);
    #(200 * FabricPs);
    lines(0, 1'b1);
    expect_new("a rise without a cause", 1);
    lines(0, 1'b0);
    sb.lines_armed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Claim oracle on hart 1's machine file, identity 7
  // ---------------------------------------------------------------------------------------------
  task automatic s_oracle();
    esk_pkg::axi_ax_chan_t a;
    int unsigned           st;
    sb.reset();
    last_mismatches = sb.mismatches;
    csr(1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h070, 64'h1));
    csr(1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h0C0, 64'h80));
    sb.claim_oracle_begin(1, 0, 7);
    // A set whose B precedes the claim: consumed by it.
    msi(64'h2000_1000, 7, 8'h03);
    #(4 * FabricPs);
    claim(1, 64'h0007_0007);
    expect_new("oracle: consumed", 0);
    // A second claim answering 7 with no set: doubled.
    #(4 * FabricPs);
    claim(1, 64'h0007_0007);
    expect_new("oracle: doubled", 1);
    // A set accepted after the answer, then a claim answering 0: lost. (A set in the same
    // cycle as the answer or the request lies in the window: either answer is right.)
    #(2 * FabricPs);
    msi(64'h2000_1000, 7, 8'h04);
    #(2 * FabricPs);
    claim(1, 64'h0);
    expect_new("oracle: lost", 1);
    // A set in the window of a claim that answers 0: left pending.
    sb.csr_req(1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0));
    #(2 * HartPs);
    a = ax(64'h2000_1000, 8'h05, 3'd0);
    sb.axi_write_beat(PortImsic, a, 0, wbeat(64'd7, 8'h0F));
    #(2 * HartPs);
    begin
      esk_pkg::csr_rsp_t r;
      r.rdata = '0;
      r.error = 1'b0;
      sb.csr_rsp(1, r);
    end
    #(4 * FabricPs);
    sb.axi_write_resp(PortImsic, a, bresp(8'h05, 2'b00));
    expect_new("oracle: window", 0);
    // A topei answer that is neither 7 nor 0.
    claim(1, 64'h0003_0003);
    expect_new("oracle: another identity", 1);
    st = sb.claim_oracle_end();
    chk("oracle: left pending", 64'(st), 1);
    chk("oracle: the model holds it", 64'(pend(1, 0, 7)), 1);
    chk("oracle: closed", 64'(sb.oracle_on), 0);
    expect_new("oracle: end", 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // External MSIs: the msiaxattr check, SLVERR, a timeout; abandoned claim; wake rule
  // ---------------------------------------------------------------------------------------------
  task automatic s_external();
    esk_pkg::axi_ax_chan_t a;
    sb.reset();
    last_mismatches = sb.mismatches;
    // Root: source 2 Edge1 to hart 1, EIID 9; machine PPN 0x8_0000 (outside the aperture).
    void'(sb.model.aplic_write32(64'h0C00_0000, 32'h104));
    void'(sb.model.aplic_write32(64'h0C00_1BC0, 32'h0008_0000));
    void'(sb.model.aplic_write32(64'h0C00_1BC4, 32'h0000_1000));
    void'(sb.model.aplic_write32(64'h0C00_0008, 32'h4));
    void'(sb.model.aplic_write32(64'h0C00_3008, 32'h0004_0009));
    void'(sb.model.aplic_write32(64'h0C00_1EDC, 32'd2));
    sb.wire_change(2, 1'b1);
    chk("external: one model MSI", 64'(sb.ext_msis_pending()), 1);
    a = ax(64'h8000_1000, 8'h11, 3'b010);
    sb.axi_write_beat(PortMsi, a, 0, wbeat(64'd9, 8'h0F));
    chk("external: matched", 64'(sb.ext_msis_pending()), 0);
    #(20 * FabricPs);
    sb.axi_write_resp(PortMsi, a, bresp(8'h11, 2'b10));
    chk("external: msierrstatus", 64'(sb.model.csp_read(12'h020)), 64'h0002_0021);
    chk("external: re-pended", 64'(sb.model.aplic.pend[2]), 1);
    expect_new("external: SLVERR", 0);
    // The configuration write lifts the hold; the MSI leaves with the wrong AWPROT.
    void'(sb.model.aplic_write32(64'h0C00_3008, 32'h0004_0009));
    a = ax(64'h8000_1000, 8'h12, 3'b000);
    sb.axi_write_beat(PortMsi, a, 0, wbeat(64'd9, 8'h0F));
    expect_new("external: AWPROT", 1);
    // A timeout of 10 cycles: a B 200 cycles later is recorded as a timeout first.
    void'(sb.model.aplic_write32(64'h0C02_0020, 32'h1));
    void'(sb.model.aplic_write32(64'h0C02_0030, 32'd10));
    #(200 * FabricPs);
    sb.axi_write_resp(PortMsi, a, bresp(8'h12, 2'b00));
    chk("external: timeout record", 64'(sb.model.csp_read(12'h020)), 64'h0002_0005);
    chk("external: count", 64'(sb.model.csp_read(12'h02C)), 2);
    chk("external: not uncertain", 64'(sb.msierr_uncertain), 0);
    // The time-out retired the write: the source is pending again (nothing of it was written
    // since the message), and its late B completed nothing.
    chk("external: re-pended by the timeout", 64'(sb.model.aplic.pend[2]), 1);
    chk("external: the late B completes nothing", 64'(sb.late_b), 1);
    expect_new("external: timeout", 0);
    // An abandoned claim is rolled back in the model.
    void'(sb.model.imsic_write1(64'h2000_1000, 64'd5, 8'h0F));
    csr(1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h0C0, 64'h20));
    sb.csr_req(1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0));
    chk("abandon: claimed in the model", 64'(pend(1, 0, 5)), 0);
    sb.csr_abandon(1);
    chk("abandon: pending again", 64'(pend(1, 0, 5)), 1);
    expect_new("abandon", 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Clear window: a clear within the APLIC bound of the release of its source
  // ---------------------------------------------------------------------------------------------
  // One 32-bit APLIC register write of the root at offset off, as a 64-bit beat on its lanes,
  // and its B after 6 cycles.
  task automatic aplic_wr(logic [14:0] off, logic [31:0] value, logic [7:0] axid);
    esk_pkg::axi_ax_chan_t a;
    a = ax(64'h0C00_0000 + 64'(off), axid, 3'd0);
    sb.axi_write_beat(PortAplic, a, 0, wbeat(
                      off[2] ? {value, 32'd0} : {32'd0, value}, off[2] ? 8'hF0 : 8'h0F));
    #(6 * FabricPs);
    sb.axi_write_resp(PortAplic, a, bresp(axid, 2'b00));
  endtask

  // The external MSI of EIID eiid to hart index hi (machine PPN 0x8_0000, LHXW 1) at the port.
  task automatic ext_aw(int unsigned hi, int unsigned eiid, logic [7:0] axid);
    esk_pkg::axi_ax_chan_t a;
    a      = ax(64'h8000_0000 + 64'(hi << 12), axid, 3'b010);
    a.size = 3'd2;
    sb.axi_write_beat(PortMsi, a, 0, wbeat(64'(eiid), 8'h0F));
  endtask

  // Sources 1 and 2 pending behind IE = 0, then the release (IE = 1): both sent by the model.
  task automatic release_both();
    aplic_wr(15'h0000, 32'h004, 8'h41);
    aplic_wr(15'h1C00, 32'h6, 8'h42);
    aplic_wr(15'h0000, 32'h104, 8'h43);
  endtask

  task automatic s_clear_window();
    sb.reset();
    last_mismatches = sb.mismatches;
    // Root: sources 1 and 2 Detached to hart indices 0 and 1, EIIDs 5 and 9, outside the
    // aperture; the window judged.
    void'(sb.model.aplic_write32(64'h0C00_1BC0, 32'h0008_0000));
    void'(sb.model.aplic_write32(64'h0C00_1BC4, 32'h0000_1000));
    void'(sb.model.aplic_write32(64'h0C00_0004, 32'h1));
    void'(sb.model.aplic_write32(64'h0C00_0008, 32'h1));
    void'(sb.model.aplic_write32(64'h0C00_3004, 32'h0000_0005));
    void'(sb.model.aplic_write32(64'h0C00_3008, 32'h0004_0009));
    void'(sb.model.aplic_write32(64'h0C00_1E00, 32'h6));
    sb.clear_window = 1'b1;
    // Sent: clripnum of source 2 in the window, its AW 2 cycles after the clear's B (the
    // latest an AW of a message committed before the clear took effect can come).
    release_both();
    chk("clear window: two model MSIs", 64'(sb.ext_msis_pending()), 2);
    aplic_wr(15'h1DDC, 32'd2, 8'h44);
    chk("clear window: one record", 64'(sb.maybe_opened), 1);
    ext_aw(0, 5, 8'h01);
    #(2 * FabricPs);
    ext_aw(1, 9, 8'h02);
    chk("clear window: resolved as sent", 64'(sb.maybe_sent), 1);
    chk("clear window: all matched", 64'(sb.ext_msis_pending()), 0);
    expect_new("clear window: sent", 0);
    // Cancelled: no AW of source 2 by ClearToAw (2) cycles after the B; one cycle later is a
    // mismatch.
    #(400 * FabricPs);
    release_both();
    aplic_wr(15'h1DDC, 32'd2, 8'h45);
    #(3 * FabricPs);
    chk("clear window: cancelled", 64'(sb.ext_msis_pending()), 1);
    chk("clear window: cancelled count", 64'(sb.maybe_cancelled), 1);
    ext_aw(0, 5, 8'h01);
    ext_aw(1, 9, 8'h02);
    expect_new("clear window: AW after the deadline", 1);
    // clrienum cancelled: the pending bit stays, and setienum sends the message, once.
    #(400 * FabricPs);
    release_both();
    aplic_wr(15'h1FDC, 32'd2, 8'h46);
    #(4 * FabricPs);
    sb.maybe_poll();
    chk("clear window: clrienum cancelled", 64'(sb.maybe_cancelled), 2);
    chk("clear window: still pending", 64'(sb.model.aplic.pend[2]), 1);
    ext_aw(0, 5, 8'h01);
    aplic_wr(15'h1EDC, 32'd2, 8'h47);
    ext_aw(1, 9, 8'h02);
    chk("clear window: sent after setienum", 64'(sb.ext_msis_pending()), 0);
    expect_new("clear window: clrienum", 0);
    // Past the bound a clear opens no record; the model's message stands.
    #(400 * FabricPs);
    release_both();
    #(400 * FabricPs);
    aplic_wr(15'h1DDC, 32'd2, 8'h48);
    chk("clear window: no record past the bound", 64'(sb.maybe_opened), 3);
    ext_aw(0, 5, 8'h01);
    ext_aw(1, 9, 8'h02);
    chk("clear window: matched", 64'(sb.ext_msis_pending()), 0);
    expect_new("clear window: past the bound", 0);
    sb.clear_window = 1'b0;
  endtask

  task automatic s_wake();
    esk_pkg::csr_rsp_t r;
    sb.reset();
    last_mismatches = sb.mismatches;
    // Cluster 0 asleep, hart 1's machine file deliverable: a wake is due.
    void'(sb.model.aplic_write32(64'h0C02_0100, 32'h1));
    r = sb.model.csr_access(
        1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h070, 64'h1));
    r = sb.model.csr_access(
        1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h0C0, 64'h10));
    void'(sb.model.imsic_write1(64'h2000_1000, 64'd4, 8'h0F));
    chk("wake: expected", 64'(sb.model.wake_expected(0)), 1);
    sb.wake_sample(0, 1'b0);
    past_wake_bound();
    sb.wake_sample(0, 1'b0);
    expect_new("wake: none within the bound", 1);
    sb.wake_sample(0, 1'b1);
    expect_new("wake: raised", 0);
    sb.wake_sample(0, 1'b0);
    // Awake, then asleep with nothing deliverable: a wake request is spurious.
    void'(sb.model.aplic_write32(64'h0C02_0100, 32'h0));
    sb.wake_sample(0, 1'b0);
    r = sb.model.csr_access(
        1, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0));
    chk("wake: claim answer", r.rdata, 64'h0004_0004);
    chk("wake: claim error", 64'(r.error), 0);
    void'(sb.model.aplic_write32(64'h0C02_0100, 32'h1));
    past_wake_bound();
    sb.wake_sample(0, 1'b0);
    sb.wake_sample(0, 1'b1);
    expect_new("wake: spurious", 1);
  endtask

  // One 32-bit read of the page register at off, answered data.
  task automatic page_read(logic [11:0] off, logic [31:0] data, logic [7:0] axid);
    esk_pkg::axi_ax_chan_t a;
    esk_pkg::axi_r_chan_t  r;
    a      = ax(64'h0C02_0000 + 64'(off), axid, 3'd0);
    a.size = 3'd2;
    sb.axi_read_addr(PortAplic, a);
    #(4 * FabricPs);
    r.id   = axid;
    r.data = off[2] ? {data, 32'd0} : {32'd0, data};
    r.resp = 2'b00;
    r.last = 1'b1;
    sb.axi_read_beat(PortAplic, a, 0, r);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Control and status page reads: compared bits, the bits left to the power controller, and the
  // error record after a B that came about when its timeout was due
  // ---------------------------------------------------------------------------------------------
  task automatic s_page();
    esk_pkg::axi_ax_chan_t a;
    sb.reset();
    last_mismatches = sb.mismatches;
    page_read(12'h000, 32'hE5A1_0100, 8'h21);
    page_read(12'h004, 32'h0112_0102, 8'h22);
    expect_new("page: blkid and hwcfg0", 0);
    page_read(12'h000, 32'hE5A1_0101, 8'h23);
    expect_new("page: a wrong blkid", 1);
    page_read(12'h010, 32'hFFFF_FFFF, 8'h24);  // pwrstatus: not predicted
    page_read(12'h104, 32'h0000_0003, 8'h25);  // clstatus: ASLEEP and WAKE not predicted
    expect_new("page: pwrstatus and clstatus ASLEEP, WAKE", 0);
    // Past the lines' bound after the reset (400 ns and the CSR bound), within which PENDING is
    // not compared.
    #(400000 + 50 * FabricPs + 8 * HartPs);
    page_read(12'h104, 32'h0000_0004, 8'h26);
    expect_new("page: clstatus PENDING without an interrupt", 1);
    // An external MSI whose B comes 9 cycles after AW with msitimeout 10: either record is right.
    void'(sb.model.aplic_write32(64'h0C00_0000, 32'h104));
    void'(sb.model.aplic_write32(64'h0C00_1BC0, 32'h0008_0000));
    void'(sb.model.aplic_write32(64'h0C00_1BC4, 32'h0000_1000));
    void'(sb.model.aplic_write32(64'h0C00_0004, 32'h1));
    void'(sb.model.aplic_write32(64'h0C00_3004, 32'h0000_0003));
    void'(sb.model.aplic_write32(64'h0C00_1EDC, 32'd1));
    void'(sb.model.aplic_write32(64'h0C02_0030, 32'd10));
    void'(sb.model.aplic_write32(64'h0C00_1CDC, 32'd1));
    a = ax(64'h8000_0000, 8'h31, 3'b010);
    sb.axi_write_beat(PortMsi, a, 0, wbeat(64'd3, 8'h0F));
    #(9 * FabricPs);
    sb.axi_write_resp(PortMsi, a, bresp(8'h31, 2'b00));
    chk("page: uncertain", 64'(sb.msierr_uncertain), 1);
    page_read(12'h020, 32'h0001_0005, 8'h27);
    page_read(12'h02C, 32'd1, 8'h28);
    expect_new("page: either record after a B at the timeout", 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Open orders on hart 0's machine file (identities 1 to 31 enabled): an MSI whose B comes
  // after the request of an eip write to its word. Expected values from the register
  // specification: eip0 holds identities 0..31 at XLEN 32, a write answers the old value.
  // ---------------------------------------------------------------------------------------------
  task automatic beat(int unsigned id, logic [7:0] axid);
    sb.axi_write_beat(PortImsic, ax(64'h2000_0000, axid, 3'd0), 0, wbeat(64'(id), 8'h0F));
  endtask

  task automatic bresp_of(logic [7:0] axid);
    sb.axi_write_resp(PortImsic, ax(64'h2000_0000, axid, 3'd0), bresp(axid, 2'b00));
  endtask

  task automatic answer(esk_pkg::csr_req_t q, logic [63:0] rdata);
    esk_pkg::csr_rsp_t r;
    sb.csr_req(0, q);
    #(8 * HartPs);
    r.rdata = rdata;
    r.error = 1'b0;
    sb.csr_rsp(0, r);
  endtask

  task automatic s_orders();
    esk_pkg::csr_req_t wr0;
    esk_pkg::csr_req_t rd0;
    sb.reset();
    last_mismatches = sb.mismatches;
    sb.order_track(0);
    wr0 = creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h080, 64'h0);
    rd0 = creq(esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h080, 64'h0);
    csr(0, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h070, 64'h1));
    csr(0, creq(esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 12'h0C0, 64'hFFFF_FFFE));
    expect_new("orders: setup", 0);
    // The set before the write (the write's old value has it): the write clears it.
    beat(5, 8'h41);
    sb.csr_req(0, wr0);
    #(3 * HartPs);
    bresp_of(8'h41);
    #(5 * HartPs);
    sb.csr_rsp(0, '{rdata: 64'h20, error: 1'b0});
    answer(rd0, 64'h0);
    expect_new("orders: the set before the write", 0);
    // The write before the set: the set stays; a read without it is a lost set.
    beat(6, 8'h42);
    answer(wr0, 64'h0);
    bresp_of(8'h42);
    answer(rd0, 64'h0);
    expect_new("orders: a set lost between the write's read and its write", 1);
    // A set whose B came before the request is before the write.
    beat(7, 8'h43);
    bresp_of(8'h43);
    answer(wr0, 64'h0);
    expect_new("orders: a set before the request missing from the old value", 1);
    // Identity 9 pending, set again around a write of 0: both states stay open; the topei read
    // that answers 9 leaves the pending one, and a read without it is a mismatch.
    beat(9, 8'h44);
    bresp_of(8'h44);
    beat(9, 8'h45);
    answer(wr0, 64'h200);
    bresp_of(8'h45);
    chk("orders: two states", 64'(sb.orders[0].cands.size()), 64'd2);
    answer(creq(esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivM, '0, '0), 64'h0009_0009);
    chk("orders: one state after topei", 64'(sb.orders[0].cands.size()), 64'd1);
    answer(rd0, 64'h0);
    expect_new("orders: topei chose the pending state", 1);
    answer(wr0, 64'h200);
    sb.order_track(-1);
    expect_new("orders: end", 0);
  endtask

  initial begin
    errors = 0;
    steps  = 0;
    sb     = new(Cfg, FabricPs, HartPs);
    #(10 * FabricPs);
    s_stable(1'b0);
    s_stable(1'b1);
    s_oracle();
    s_external();
    s_clear_window();
    s_wake();
    s_page();
    s_orders();
    $display("tb_esk_scoreboard: %0d steps, %0d errors (the MISMATCH lines above are provoked)",
             steps, errors);
    if (errors == 0 && steps > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d of %0d steps wrong", errors, steps);
      $fatal(1, "tb_esk_scoreboard failed");
    end
  end

endmodule

`default_nettype wire
