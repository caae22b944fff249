// tb_esk_model: self-test of the reference model (esk_model_pkg).
//
// Function: builds esk_aia_model for the tensor-array and the bring-up configuration and runs
// directed scenarios against expected values computed by hand from the register specification
// (the model under test computes nothing that is compared with itself): MSIs to each file kind,
// aperture holes, strobes and bursts, XLEN 32 and 64 eip/eie accesses, eithreshold, claims,
// hgeie and sgeip, delegation and ownership, each source mode's pending rules, route-check
// masking, external MSIs, genmsi, the msiaddrcfg lock and views, the APLIC bus rules and reset.
// Timing: the model is untimed; one clock cycle passes between scenarios, and a cycle watchdog
// fails the test if the scenarios do not finish. Ends with PASS, or FAIL and $fatal.
`default_nettype none

module tb_esk_model;
  import esk_pkg::*;
  import esk_model_pkg::*;

  localparam int unsigned WatchdogCycles = 10000;
  // AXI codes (AMBA AXI and ACE Protocol Specification), typed here.
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] Decerr = 2'b11;
  localparam logic [1:0] Fixed = 2'b00;
  localparam logic [1:0] Incr = 2'b01;
  localparam logic [1:0] Wrap = 2'b10;

  logic         clk;
  int unsigned  cycles;
  int unsigned  errors;
  int unsigned  checks;
  esk_aia_model m;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WatchdogCycles) begin
      $display("FAIL: watchdog: the scenarios did not finish in %0d cycles", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic void chk(string what, logic [63:0] got, logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      $display("MISMATCH %s: got 0x%0h, expected 0x%0h", what, got, exp);
    end
  endfunction

  // Address of register off of APLIC domain d (AplicBase 0x0C00_0000 in both configurations).
  function automatic logic [63:0] dreg(int unsigned d, int unsigned off);
    return 64'h0C00_0000 + 64'(d) * 64'h8000 + 64'(off);
  endfunction

  function automatic void aw(int unsigned d, int unsigned off, logic [31:0] v);
    chk($sformatf("B of APLIC write d%0d+0x%0h", d, off), 64'(m.aplic_write32(dreg(d, off), v)),
        64'(Okay));
  endfunction

  function automatic void ar(int unsigned d, int unsigned off, logic [31:0] exp);
    logic [31:0] v;
    logic [ 1:0] resp;
    resp = m.aplic_read32(dreg(d, off), v);
    chk($sformatf("R resp of APLIC d%0d+0x%0h", d, off), 64'(resp), 64'(Okay));
    chk($sformatf("APLIC d%0d+0x%0h", d, off), 64'(v), 64'(exp));
  endfunction

  // Registers of the control and status page at AplicBase + 0x2_0000.
  function automatic void cw(int unsigned off, logic [31:0] v);
    chk($sformatf("B of page write 0x%0h", off), 64'(m.aplic_write32(64'h0C02_0000 + 64'(off), v)),
        64'(Okay));
  endfunction

  function automatic void cr(int unsigned off, logic [31:0] exp);
    logic [31:0] v;
    chk($sformatf("R resp of page 0x%0h", off), 64'(m.aplic_read32(64'h0C02_0000 + 64'(off), v)),
        64'(Okay));
    chk($sformatf("page 0x%0h", off), 64'(v), 64'(exp));
  endfunction

  // A seteipnum_le write of one identity (single 64-bit beat, strobes 0..3).
  function automatic void msi(logic [63:0] addr, logic [31:0] id, logic [1:0] exp_resp);
    chk($sformatf("B of MSI to 0x%0h id %0d", addr, id), 64'(m.imsic_write1(addr, {32'd0, id}, 8'h0F
        )), 64'(exp_resp));
  endfunction

  function automatic void csr(int unsigned hart, esk_csr_op_e op, esk_csr_reg_e r, esk_priv_e p,
                              int unsigned vgein, logic [11:0] isel, logic [63:0] wdata,
                              logic [63:0] exp_rdata, bit exp_error);
    csr_req_t req;
    csr_rsp_t rsp;
    req.op    = op;
    req.csr   = r;
    req.priv  = p;
    req.vgein = 6'(vgein);
    req.isel  = isel;
    req.wdata = wdata;
    rsp       = m.csr_access(hart, req);
    chk($sformatf(
        "CSR h%0d op%0d reg%0d priv%0d vgein%0d isel 0x%0h rdata", hart, op, r, p, vgein, isel),
        rsp.rdata, exp_rdata);
    chk($sformatf(
        "CSR h%0d op%0d reg%0d priv%0d vgein%0d isel 0x%0h error", hart, op, r, p, vgein, isel),
        64'(rsp.error), 64'(exp_error));
  endfunction

  // Reads of one indirect register (op Read, no side effect).
  function automatic void ireg(int unsigned hart, esk_priv_e p, int unsigned vgein,
                               logic [11:0] isel, logic [63:0] exp);
    csr(hart, CsrOpRead, CsrRegIreg, p, vgein, isel, '0, exp, 1'b0);
  endfunction

  function automatic void iwr(int unsigned hart, esk_priv_e p, int unsigned vgein,
                              logic [11:0] isel, esk_csr_op_e op, logic [63:0] wdata,
                              logic [63:0] exp_old);
    csr(hart, op, CsrRegIreg, p, vgein, isel, wdata, exp_old, 1'b0);
  endfunction

  function automatic void ext_chk(string what, int unsigned n, logic [63:0] addr,
                                  logic [31:0] data);
    chk({what, ": external MSI count"}, 64'(m.ext_msis.size()), 64'(n + 1));
    if (m.ext_msis.size() == n + 1) begin
      chk({what, ": external MSI address"}, m.ext_msis[n].addr, addr);
      chk({what, ": external MSI data"}, 64'(m.ext_msis[n].data), 64'(data));
    end
  endfunction

  // The root's msiaddrcfg values that reach the block's own files (register specification).
  function automatic void msiaddr_tensor();
    aw(0, 'h1BC0, 32'h0002_0000);
    aw(0, 'h1BC4, 32'h0002_3000);
    aw(0, 'h1BC8, 32'h0002_4000);
    aw(0, 'h1BCC, 32'h0030_0000);
  endfunction

  function automatic void msiaddr_bringup();
    aw(0, 'h1BC0, 32'h0002_0000);
    aw(0, 'h1BC4, 32'h0000_1000);
    aw(0, 'h1BC8, 32'h0002_4000);
    aw(0, 'h1BCC, 32'h0010_0000);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tensor-array scenarios (HartXlen 64, 511 identities, 4 guests, 512 sources, 4 domains)
  // ---------------------------------------------------------------------------------------------
  // MSIs to each file kind, holes, strobes, bursts and reads of the aperture.
  task automatic t_imsic_files();
    logic [63:0] dq[$];
    logic [ 7:0] sq[$];
    logic [ 1:0] rq[$];
    logic [63:0] rd[$];
    logic [63:0] v;
    m.reset();
    // Machine file of hart 9 (group 1, hart 1 in group): 0x2100_1000.
    msi(64'h2100_1000, 5, Okay);
    ireg(9, PrivM, 0, 12'h080, 64'h20);
    chk("meip(9), eidelivery 0", 64'(m.meip(9)), 0);
    iwr(9, PrivM, 0, 12'h0C0, CsrOpSet, 64'h20, 64'h0);
    csr(9, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0005_0005, 1'b0);
    chk("meip(9) before eidelivery", 64'(m.meip(9)), 0);
    iwr(9, PrivM, 0, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    chk("meip(9)", 64'(m.meip(9)), 1);
    chk("seip(9)", 64'(m.seip(9)), 0);
    chk("meip(8)", 64'(m.meip(8)), 0);
    ireg(8, PrivM, 0, 12'h080, 64'h0);
    ireg(1, PrivM, 0, 12'h080, 64'h0);
    // Supervisor file of hart 3 (0x2401_8000): seteipnum_be alone (strobes 4..7), identity 70.
    chk("B of BE write", 64'(m.imsic_write1(64'h2401_8000, 64'h4600_0000_0000_0000, 8'hF0)),
        64'(Okay));
    ireg(3, PrivS, 0, 12'h082, 64'h40);
    // Both halves in one beat: LE 72 (lanes 0..3), BE 71 (lanes 4..7).
    chk("B of LE+BE write", 64'(m.imsic_write1(64'h2401_8000, 64'h4700_0000_0000_0048, 8'hFF)),
        64'(Okay));
    ireg(3, PrivS, 0, 12'h082, 64'h1C0);
    ireg(3, PrivM, 0, 12'h082, 64'h0);
    // Guest file 4 of hart 31 (0x2703_C000), identity 511: eip 14 bit 63.
    msi(64'h2703_C000, 511, Okay);
    ireg(31, PrivVs, 4, 12'h08E, 64'h8000_0000_0000_0000);
    ireg(31, PrivVs, 3, 12'h08E, 64'h0);
    ireg(31, PrivS, 0, 12'h08E, 64'h0);
    // Guest file 1 of hart 0 (0x2400_1000), identity 1.
    msi(64'h2400_1000, 1, Okay);
    ireg(0, PrivVs, 1, 12'h080, 64'h2);
    // Identity 0 and values above NumIds: OKAY, no change.
    msi(64'h2400_1000, 0, Okay);
    msi(64'h2400_1000, 512, Okay);
    msi(64'h2400_1000, 32'h0001_0003, Okay);
    ireg(0, PrivVs, 1, 12'h080, 64'h2);
    ireg(0, PrivVs, 1, 12'h090, 64'h0);
    // Holes and addresses outside both regions: DECERR, no change.
    msi(64'h2400_5000, 2, Decerr);  // page 5 of hart 0 (guest index above NumGuests)
    msi(64'h2400_7000, 2, Decerr);
    msi(64'h2000_8000, 2, Decerr);  // M region, bit between hart and group fields
    msi(64'h2404_0000, 2, Decerr);  // S region, bit between hart and group fields
    msi(64'h1FFF_F000, 2, Decerr);
    msi(64'h2800_0000, 2, Decerr);
    msi(64'h0000_0001_2000_0000, 2, Decerr);
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    ireg(0, PrivS, 0, 12'h080, 64'h0);
    ireg(8, PrivM, 0, 12'h080, 64'h0);
    ireg(0, PrivVs, 1, 12'h080, 64'h2);
    // Strobes: a partial set changes nothing; other offsets of the page change nothing.
    chk("B of partial strobes", 64'(m.imsic_write1(64'h2000_0000, 64'h4, 8'h07)), 64'(Okay));
    chk("B of offset 0x008", 64'(m.imsic_write1(64'h2000_0008, 64'h0400_0000_0000_0004, 8'hFF)),
        64'(Okay));
    chk("B of offset 0x800", 64'(m.imsic_write1(64'h2000_0800, 64'h4, 8'hFF)), 64'(Okay));
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    // WRAP and FIXED: SLVERR, no change; to a hole DECERR.
    dq = '{64'h3, 64'h3};
    sq = '{8'h0F, 8'h0F};
    chk("B of WRAP", 64'(m.imsic_write(64'h2000_0000, dq, sq, Wrap, 1, 3)), 64'(Slverr));
    chk("B of FIXED", 64'(m.imsic_write(64'h2000_0000, dq, sq, Fixed, 0, 3)), 64'(Slverr));
    chk("B of FIXED to a hole", 64'(m.imsic_write(64'h2400_5000, dq, sq, Fixed, 0, 3)),
        64'(Decerr));
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    // INCR of two 4-byte beats: beat 0 LE identity 6 at 0x000, beat 1 BE identity 7 at 0x004.
    dq = '{64'h0000_0000_0000_0006, 64'h0700_0000_0000_0000};
    sq = '{8'h0F, 8'hF0};
    chk("B of INCR size 2", 64'(m.imsic_write(64'h2000_0000, dq, sq, Incr, 1, 2)), 64'(Okay));
    ireg(0, PrivM, 0, 12'h080, 64'hC0);
    // INCR of two 8-byte beats: the second beat is at offset 0x008 and changes nothing.
    dq = '{64'h9, 64'hA};
    sq = '{8'h0F, 8'h0F};
    chk("B of INCR size 3", 64'(m.imsic_write(64'h2000_0000, dq, sq, Incr, 1, 3)), 64'(Okay));
    ireg(0, PrivM, 0, 12'h080, 64'h2C0);
    // Reads: zero with OKAY; DECERR in a hole; SLVERR for WRAP.
    chk("R resp of a page", 64'(m.imsic_read1(64'h2000_0000, v)), 64'(Okay));
    chk("R data of a page", v, 64'h0);
    chk("R resp of a hole", 64'(m.imsic_read1(64'h2400_5000, v)), 64'(Decerr));
    m.imsic_read(64'h2000_0000, Wrap, 1, 3, rq, rd);
    chk("R beats of WRAP", 64'(rq.size()), 2);
    chk("R resp 0 of WRAP", 64'(rq[0]), 64'(Slverr));
    chk("R resp 1 of WRAP", 64'(rq[1]), 64'(Slverr));
    m.imsic_read(64'h2000_0000, Incr, 3, 3, rq, rd);
    chk("R beats of INCR", 64'(rq.size()), 4);
    chk("R resp 3 of INCR", 64'(rq[3]), 64'(Okay));
    chk("R data 3 of INCR", rd[3], 64'h0);
  endtask

  // XLEN 64 eip/eie selects, reserved selects, eidelivery and eithreshold WARL.
  task automatic t_xlen64();
    m.reset();
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h081, '0, '0, 1'b1);
    csr(2, CsrOpWrite, CsrRegIreg, PrivM, 0, 12'h0C1, '1, '0, 1'b1);
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h0BF, '0, '0, 1'b1);
    ireg(2, PrivM, 0, 12'h0C0, 64'h0);
    // Registers beyond identity 511 read zero and ignore writes, without error.
    iwr(2, PrivM, 0, 12'h090, CsrOpWrite, '1, 64'h0);
    ireg(2, PrivM, 0, 12'h090, 64'h0);
    ireg(2, PrivM, 0, 12'h0FE, 64'h0);
    // Identity 0 is read-only zero; eie 14 covers 448..511, all implemented.
    iwr(2, PrivM, 0, 12'h0C0, CsrOpWrite, '1, 64'h0);
    ireg(2, PrivM, 0, 12'h0C0, 64'hFFFF_FFFF_FFFF_FFFE);
    iwr(2, PrivM, 0, 12'h0CE, CsrOpWrite, '1, 64'h0);
    ireg(2, PrivM, 0, 12'h0CE, 64'hFFFF_FFFF_FFFF_FFFF);
    iwr(2, PrivM, 0, 12'h0C0, CsrOpClear, 64'hFFFF_FFFF_0000_0000, 64'hFFFF_FFFF_FFFF_FFFE);
    ireg(2, PrivM, 0, 12'h0C0, 64'h0000_0000_FFFF_FFFE);
    // eip Set and Clear, the upper half of wdata is used at XLEN 64.
    iwr(2, PrivM, 0, 12'h080, CsrOpSet, 64'h0000_0100_0000_0030, 64'h0);
    iwr(2, PrivM, 0, 12'h080, CsrOpClear, 64'h10, 64'h0000_0100_0000_0030);
    ireg(2, PrivM, 0, 12'h080, 64'h0000_0100_0000_0020);
    ireg(2, PrivS, 0, 12'h080, 64'h0);
    // Reserved selects.
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h071, '0, '0, 1'b1);
    csr(2, CsrOpWrite, CsrRegIreg, PrivS, 0, 12'h073, '1, '0, 1'b1);
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h07F, '0, '0, 1'b1);
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h06F, '0, '0, 1'b1);
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h000, '0, '0, 1'b1);
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h100, '0, '0, 1'b1);
    csr(2, CsrOpRead, CsrRegIreg, PrivM, 0, 12'hFFF, '0, '0, 1'b1);
    // priv encoding 3 answers error.
    csr(2, CsrOpRead, CsrRegIreg, esk_priv_e'(2'd3), 0, 12'h080, '0, '0, 1'b1);
    // eithreshold keeps 9 bits; eidelivery keeps bit 0.
    iwr(2, PrivM, 0, 12'h072, CsrOpWrite, 64'hFFF, 64'h0);
    ireg(2, PrivM, 0, 12'h072, 64'h1FF);
    iwr(2, PrivM, 0, 12'h070, CsrOpWrite, 64'h3, 64'h0);
    ireg(2, PrivM, 0, 12'h070, 64'h1);
    iwr(2, PrivM, 0, 12'h070, CsrOpWrite, 64'h2, 64'h1);
    ireg(2, PrivM, 0, 12'h070, 64'h0);
    ireg(2, PrivS, 0, 12'h072, 64'h0);
  endtask

  // eithreshold filtering and claims.
  task automatic t_threshold_claim();
    m.reset();
    iwr(4, PrivM, 0, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    iwr(4, PrivM, 0, 12'h0C0, CsrOpWrite, 64'h0000_0000_0000_0408, 64'h0);  // enable 3 and 10
    msi(64'h2000_4000, 3, Okay);
    msi(64'h2000_4000, 10, Okay);
    msi(64'h2000_4000, 20, Okay);  // pending, not enabled
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0003_0003, 1'b0);
    chk("meip(4), top 3", 64'(m.meip(4)), 1);
    iwr(4, PrivM, 0, 12'h072, CsrOpWrite, 64'd3, 64'h0);
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0, 1'b0);
    chk("meip(4), threshold 3", 64'(m.meip(4)), 0);
    iwr(4, PrivM, 0, 12'h072, CsrOpWrite, 64'd4, 64'd3);
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0003_0003, 1'b0);
    chk("meip(4), threshold 4", 64'(m.meip(4)), 1);
    iwr(4, PrivM, 0, 12'h072, CsrOpWrite, 64'd0, 64'd4);
    // A read does not claim; a Write claims identity 3.
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0003_0003, 1'b0);
    csr(4, CsrOpWrite, CsrRegTopei, PrivM, 0, '0, 64'h1234, 64'h0003_0003, 1'b0);
    ireg(4, PrivM, 0, 12'h080, 64'h0000_0000_0010_0400);
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h000A_000A, 1'b0);
    // A Set op claims too.
    csr(4, CsrOpSet, CsrRegTopei, PrivM, 0, '0, 64'h1, 64'h000A_000A, 1'b0);
    ireg(4, PrivM, 0, 12'h080, 64'h0000_0000_0010_0000);
    chk("meip(4) after claims", 64'(m.meip(4)), 0);
    // A claim with topei 0 changes nothing.
    csr(4, CsrOpClear, CsrRegTopei, PrivM, 0, '0, 64'h1, 64'h0, 1'b0);
    ireg(4, PrivM, 0, 12'h080, 64'h0000_0000_0010_0000);
    // topei does not depend on eidelivery.
    iwr(4, PrivM, 0, 12'h070, CsrOpWrite, 64'h0, 64'h1);
    iwr(4, PrivM, 0, 12'h0C0, CsrOpSet, 64'h0000_0000_0010_0000, 64'h0000_0000_0000_0408);
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0014_0014, 1'b0);
    chk("meip(4), eidelivery 0", 64'(m.meip(4)), 0);
    // Threshold above the top identity: passes (20 < 21), not at 20.
    iwr(4, PrivM, 0, 12'h072, CsrOpWrite, 64'd21, 64'd0);
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0014_0014, 1'b0);
    iwr(4, PrivM, 0, 12'h072, CsrOpWrite, 64'd20, 64'd21);
    csr(4, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0, 1'b0);
    // Identity 511 as topei of a supervisor file: bits 26:16 and 10:0.
    msi(64'h2402_0000, 511, Okay);  // hart 4 S file
    iwr(4, PrivS, 0, 12'h0CE, CsrOpWrite, 64'h8000_0000_0000_0000, 64'h0);
    csr(4, CsrOpRead, CsrRegTopei, PrivS, 0, '0, '0, 64'h01FF_01FF, 1'b0);
    chk("seip(4), eidelivery 0", 64'(m.seip(4)), 0);
    iwr(4, PrivS, 0, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    chk("seip(4)", 64'(m.seip(4)), 1);
    chk("meip(4) with seip", 64'(m.meip(4)), 0);
  endtask

  // hgeip, hgeie and sgeip; VS accesses.
  task automatic t_guests();
    m.reset();
    msi(64'h2402_A000, 7, Okay);  // hart 5 guest 2
    iwr(5, PrivVs, 2, 12'h0C0, CsrOpSet, 64'h80, 64'h0);
    chk("geip(5) before eidelivery", 64'(m.geip(5)), 0);
    iwr(5, PrivVs, 2, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    chk("geip(5)", 64'(m.geip(5)), 64'h2);
    chk("seip(5)", 64'(m.seip(5)), 0);
    csr(5, CsrOpRead, CsrRegHgeip, PrivS, 0, '0, '0, 64'h4, 1'b0);
    chk("sgeip(5), hgeie 0", 64'(m.sgeip(5)), 0);
    csr(5, CsrOpWrite, CsrRegHgeie, PrivS, 0, '0, '1, 64'h0, 1'b0);
    csr(5, CsrOpRead, CsrRegHgeie, PrivS, 0, '0, '0, 64'h1E, 1'b0);
    chk("sgeip(5)", 64'(m.sgeip(5)), 1);
    chk("sgeip(6)", 64'(m.sgeip(6)), 0);
    csr(5, CsrOpClear, CsrRegHgeie, PrivS, 0, '0, 64'h4, 64'h1E, 1'b0);
    chk("sgeip(5), hgeie 0x1A", 64'(m.sgeip(5)), 0);
    csr(5, CsrOpSet, CsrRegHgeie, PrivS, 0, '0, 64'h5, 64'h1A, 1'b0);
    chk("sgeip(5), hgeie 0x1E", 64'(m.sgeip(5)), 1);
    // hgeip is read only; VS accesses need VGEIN 1..NumGuests.
    csr(5, CsrOpWrite, CsrRegHgeip, PrivS, 0, '0, 64'h0, 64'h0, 1'b1);
    csr(5, CsrOpSet, CsrRegHgeip, PrivS, 0, '0, 64'h2, 64'h0, 1'b1);
    csr(5, CsrOpRead, CsrRegIreg, PrivVs, 0, 12'h080, '0, 64'h0, 1'b1);
    csr(5, CsrOpRead, CsrRegIreg, PrivVs, 5, 12'h080, '0, 64'h0, 1'b1);
    csr(5, CsrOpRead, CsrRegTopei, PrivVs, 0, '0, '0, 64'h0, 1'b1);
    csr(5, CsrOpRead, CsrRegTopei, PrivVs, 2, '0, '0, 64'h0007_0007, 1'b0);
    // A claim of the guest file drops its line.
    csr(5, CsrOpWrite, CsrRegTopei, PrivVs, 2, '0, '0, 64'h0007_0007, 1'b0);
    chk("geip(5) after claim", 64'(m.geip(5)), 0);
    chk("sgeip(5) after claim", 64'(m.sgeip(5)), 0);
  endtask

  // Delegation, child index, ownership of the register families.
  task automatic t_delegation();
    m.reset();
    aw(0, 'h14, 32'h401);  // source 5 to child index 1: domain 2
    ar(0, 'h14, 32'h401);
    ar(1, 'h14, 32'h0);
    ar(2, 'h14, 32'h0);
    ar(3, 'h14, 32'h0);
    aw(1, 'h14, 32'h4);  // not on the chain: ignored
    ar(1, 'h14, 32'h0);
    ar(2, 'h14, 32'h0);
    aw(2, 'h14, 32'h4);
    ar(2, 'h14, 32'h4);
    ar(0, 'h14, 32'h401);
    aw(2, 'h14, 32'h406);  // no children: a write with D = 1 leaves the register 0
    ar(2, 'h14, 32'h0);
    aw(2, 'h14, 32'h6);
    ar(2, 'h14, 32'h6);
    aw(2, 'h14, 32'h401);  // D = 1 in a leaf: the source becomes Inactive
    ar(2, 'h14, 32'h0);
    aw(2, 'h14, 32'h6);
    aw(2, 'h14, 32'h2);  // reserved SM
    ar(2, 'h14, 32'h0);
    aw(2, 'h14, 32'h4);
    aw(0, 'h14, 32'h403);  // child index 3 names no child
    ar(0, 'h14, 32'h401);
    aw(0, 'h14, 32'h7FF);
    ar(0, 'h14, 32'h401);
    ar(2, 'h14, 32'h4);
    // The owner's families; the other domains' views read zero and ignore writes.
    aw(2, 'h1EDC, 32'd5);  // setienum
    aw(2, 'h1CDC, 32'd5);  // setipnum
    ar(2, 'h1E00, 32'h20);
    ar(2, 'h1C00, 32'h20);
    ar(0, 'h1E00, 32'h0);
    ar(0, 'h1C00, 32'h0);
    ar(1, 'h1C00, 32'h0);
    aw(0, 'h1DDC, 32'd5);  // clripnum in the root: ignored
    aw(0, 'h1FDC, 32'd5);  // clrienum in the root: ignored
    aw(0, 'h1D00, 32'h20);  // in_clrip in the root: ignored
    aw(0, 'h1F00, 32'h20);  // clrie in the root: ignored
    ar(2, 'h1C00, 32'h20);
    ar(2, 'h1E00, 32'h20);
    // Domain 2 has no IDC hart: DM is read-only 1, so the target has the MSI format (guest index
    // stored in a supervisor-level domain, bit 11 read-only zero).
    ar(2, 'h0, 32'h8000_0004);
    aw(2, 'h3014, 32'h0004_0000);
    ar(2, 'h3014, 32'h0004_0000);
    aw(2, 'h3014, 32'hFFFF_FFFF);
    ar(2, 'h3014, 32'hFFFF_F7FF);
    ar(0, 'h3014, 32'h0);
    aw(0, 'h3014, 32'h0008_0003);
    ar(0, 'h3014, 32'h0);
    ar(2, 'h3014, 32'hFFFF_F7FF);
    // Re-delegation to child index 0 (domain 1) resets the source there.
    aw(0, 'h14, 32'h400);
    ar(0, 'h14, 32'h400);
    ar(2, 'h14, 32'h0);
    ar(2, 'h1C00, 32'h0);
    ar(2, 'h1E00, 32'h0);
    ar(2, 'h3014, 32'h0);
    ar(1, 'h14, 32'h0);
    aw(1, 'h14, 32'h5);
    ar(1, 'h14, 32'h5);
    ar(1, 'h1C00, 32'h0);
    ar(1, 'h1E00, 32'h0);
    ar(1, 'h3014, 32'h1);  // never written, direct mode: IPRIO 1
    aw(1, 'h1EDC, 32'd5);
    aw(1, 'h1CDC, 32'd5);
    aw(1, 'h3014, 32'h0004_0007);
    ar(1, 'h1C00, 32'h20);
    ar(1, 'h3014, 32'h0004_0007);
    // The same child again is no delegation change.
    aw(0, 'h14, 32'h400);
    ar(1, 'h14, 32'h5);
    ar(1, 'h1C00, 32'h20);
    // The root takes the source back with D = 0: the SM written, the rest reset.
    aw(0, 'h14, 32'h1);
    ar(0, 'h14, 32'h1);
    ar(1, 'h14, 32'h0);
    ar(1, 'h1C00, 32'h0);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1E00, 32'h0);
    ar(0, 'h3014, 32'h1);  // never written, direct mode: IPRIO 1
    // Delegation of a source the root owns and has made active: the child sees it inactive.
    aw(0, 'h1EDC, 32'd5);
    aw(0, 'h1CDC, 32'd5);
    ar(0, 'h1C00, 32'h20);
    aw(0, 'h14, 32'h402);  // domain 3
    ar(3, 'h14, 32'h0);
    ar(0, 'h14, 32'h402);
    ar(0, 'h1C00, 32'h0);
    aw(3, 'h14, 32'h1);
    ar(3, 'h1C00, 32'h0);
    ar(3, 'h1E00, 32'h0);
    // Sources above NumSources (512) read zero; source 512 is real.
    aw(0, 'h804, 32'h4);
    ar(0, 'h804, 32'h0);
    ar(0, 'hFFC, 32'h0);
    aw(0, 'h3804, 32'h0004_0001);
    ar(0, 'h3804, 32'h0);
    aw(0, 'h800, 32'h1);
    ar(0, 'h800, 32'h1);
    aw(0, 'h1CDC, 32'd513);
    aw(0, 'h1CDC, 32'd512);
    ar(0, 'h1C40, 32'h1);
    aw(0, 'h1C40, 32'hFFFF_FFFF);  // setip[16]: bit 0 is source 512, the rest do not exist
    ar(0, 'h1C40, 32'h1);
    // Source 0 does not exist: setip[0] bit 0 reads zero.
    aw(0, 'h4, 32'h1);  // source 1 detached
    aw(0, 'h1C00, 32'h3);
    ar(0, 'h1C00, 32'h2);
  endtask

  // Pending rules of each source mode in MSI mode (IE = 0: nothing is sent) and direct mode.
  task automatic t_pending_rules();
    m.reset();
    aw(0, 'h0, 32'h4);  // DM = 1, IE = 0
    ar(0, 'h0, 32'h8000_0004);
    // Detached (source 1): only setip/setipnum and in_clrip/clripnum.
    aw(0, 'h4, 32'h1);
    m.wire_set(1, 1'b1);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1D00, 32'h0);
    aw(0, 'h1CDC, 32'd1);
    ar(0, 'h1C00, 32'h2);
    aw(0, 'h1DDC, 32'd1);
    ar(0, 'h1C00, 32'h0);
    aw(0, 'h1C00, 32'h2);
    ar(0, 'h1C00, 32'h2);
    aw(0, 'h1D00, 32'h2);
    ar(0, 'h1C00, 32'h0);
    // Edge1 (source 2).
    aw(0, 'h8, 32'h4);
    m.wire_set(2, 1'b1);
    ar(0, 'h1C00, 32'h4);
    ar(0, 'h1D00, 32'h4);
    aw(0, 'h1DDC, 32'd2);
    ar(0, 'h1C00, 32'h0);
    m.wire_set(2, 1'b1);
    ar(0, 'h1C00, 32'h0);
    m.wire_set(2, 1'b0);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1D00, 32'h0);
    m.wire_set(2, 1'b1);
    ar(0, 'h1C00, 32'h4);
    aw(0, 'h1D00, 32'h4);
    m.wire_set(2, 1'b0);
    aw(0, 'h1CDC, 32'd2);
    ar(0, 'h1C00, 32'h4);
    aw(0, 'h1DDC, 32'd2);
    // Edge0 (source 3): input high before the mode is set, no edge from the mode change.
    m.wire_set(3, 1'b1);
    aw(0, 'hC, 32'h5);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1D00, 32'h0);
    m.wire_set(3, 1'b0);
    ar(0, 'h1C00, 32'h8);
    ar(0, 'h1D00, 32'h8);
    // A mode change clears pending; the same mode again keeps it.
    aw(0, 'hC, 32'h4);  // Edge1, input low
    ar(0, 'h1C00, 32'h0);
    m.wire_set(3, 1'b1);
    ar(0, 'h1C00, 32'h8);
    aw(0, 'hC, 32'h5);  // Edge0, input high: rectified 0, pending cleared
    ar(0, 'h1C00, 32'h0);
    m.wire_set(3, 1'b0);
    ar(0, 'h1C00, 32'h8);
    aw(0, 'hC, 32'h5);
    ar(0, 'h1C00, 32'h8);
    aw(0, 'h1DDC, 32'd3);
    // Level1 (source 4).
    aw(0, 'h10, 32'h6);
    aw(0, 'h1CDC, 32'd4);  // input low: ignored
    ar(0, 'h1C00, 32'h0);
    m.wire_set(4, 1'b1);
    ar(0, 'h1C00, 32'h10);
    m.wire_set(4, 1'b0);
    ar(0, 'h1C00, 32'h0);
    m.wire_set(4, 1'b1);
    ar(0, 'h1C00, 32'h10);
    aw(0, 'h1DDC, 32'd4);  // cleared while high
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1D00, 32'h18);  // sources 3 (Edge0, input low) and 4
    aw(0, 'h1CDC, 32'd4);  // set again while high
    ar(0, 'h1C00, 32'h10);
    aw(0, 'h1D00, 32'h10);
    ar(0, 'h1C00, 32'h0);
    aw(0, 'h1C00, 32'h10);
    ar(0, 'h1C00, 32'h10);
    m.wire_set(4, 1'b0);
    ar(0, 'h1C00, 32'h0);
    // Level1 entered with the input high (source 7): not pending by the mode change.
    m.wire_set(7, 1'b1);
    aw(0, 'h1C, 32'h6);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1D00, 32'h88);
    aw(0, 'h1CDC, 32'd7);
    ar(0, 'h1C00, 32'h80);
    aw(0, 'h1DDC, 32'd7);
    // Level0 (source 6): input low is rectified high.
    aw(0, 'h18, 32'h7);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1D00, 32'h0000_00C8);
    m.wire_set(6, 1'b1);
    ar(0, 'h1D00, 32'h0000_0088);
    m.wire_set(6, 1'b0);
    ar(0, 'h1C00, 32'h40);
    m.wire_set(6, 1'b1);
    ar(0, 'h1C00, 32'h0);
    // Inactive (source 8): nothing is taken.
    aw(0, 'h1CDC, 32'd8);
    aw(0, 'h1EDC, 32'd8);
    m.wire_set(8, 1'b1);
    aw(0, 'h3020, 32'h0004_0005);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1E00, 32'h0);
    ar(0, 'h1D00, 32'h0000_0088);
    ar(0, 'h3020, 32'h0);
    // Target in MSI mode of a machine-level domain: guest index and bit 11 read zero.
    aw(0, 'h3008, 32'h0004_3805);
    ar(0, 'h3008, 32'h0004_0005);
    aw(0, 'h3008, 32'hFFFF_FFFF);
    ar(0, 'h3008, 32'hFFFC_07FF);
    // Becoming inactive clears pending, enable and target.
    aw(0, 'h1EDC, 32'd2);
    aw(0, 'h1CDC, 32'd2);
    ar(0, 'h1C00, 32'h4);
    ar(0, 'h1E00, 32'h4);
    aw(0, 'h8, 32'h0);
    ar(0, 'h1C00, 32'h0);
    ar(0, 'h1E00, 32'h0);
    ar(0, 'h3008, 32'h0);
    aw(0, 'h8, 32'h4);
    ar(0, 'h1E00, 32'h0);
    ar(0, 'h3008, 32'h0);
    // Other SM changes keep enable and target.
    aw(0, 'h1EDC, 32'd2);
    aw(0, 'h3008, 32'h0004_0005);
    aw(0, 'h8, 32'h1);
    ar(0, 'h1E00, 32'h4);
    ar(0, 'h3008, 32'h0004_0005);
    // Direct mode (source 9, Level1): pending follows the input, setip/in_clrip ignored.
    // Source 7 (Level1) is taken low first, else it would be pending in direct mode.
    m.wire_set(7, 1'b0);
    aw(0, 'h0, 32'h0);
    aw(0, 'h24, 32'h6);
    ar(0, 'h1C00, 32'h0);
    m.wire_set(9, 1'b1);
    ar(0, 'h1C00, 32'h200);
    aw(0, 'h1DDC, 32'd9);
    aw(0, 'h1D00, 32'h200);
    ar(0, 'h1C00, 32'h200);
    m.wire_set(9, 1'b0);
    ar(0, 'h1C00, 32'h0);
    aw(0, 'h1CDC, 32'd9);
    aw(0, 'h1C00, 32'h200);
    ar(0, 'h1C00, 32'h0);
    m.wire_set(9, 1'b1);
    ar(0, 'h1C00, 32'h200);
    // Back to MSI mode: the pending bit keeps its value, then the MSI-mode rules apply.
    aw(0, 'h0, 32'h4);
    ar(0, 'h1C00, 32'h200);
    aw(0, 'h1DDC, 32'd9);
    ar(0, 'h1C00, 32'h0);
    // To direct mode again: pending follows the (high) input at once.
    aw(0, 'h0, 32'h0);
    ar(0, 'h1C00, 32'h200);
    // Target in direct mode: IPRIO 0 is stored as 1; stored bits survive a DM change.
    aw(0, 'h3024, 32'h0008_0000);
    ar(0, 'h3024, 32'h0008_0001);
    aw(0, 'h0, 32'h4);
    ar(0, 'h3024, 32'h0008_0001);
  endtask

  // MSI delivery of level and edge sources; re-pending of a level source by software.
  task automatic t_msi_delivery();
    m.reset();
    msiaddr_tensor();
    aw(0, 'h0, 32'h104);  // IE = 1, DM = 1
    // Level1 source 4 to hart 1, EIID 33.
    aw(0, 'h10, 32'h6);
    aw(0, 'h3010, 32'h0004_0021);
    aw(0, 'h1EDC, 32'd4);
    ar(0, 'h1C00, 32'h0);
    m.wire_set(4, 1'b1);
    ar(0, 'h1C00, 32'h0);
    ireg(1, PrivM, 0, 12'h080, 64'h0000_0002_0000_0000);
    iwr(1, PrivM, 0, 12'h080, CsrOpClear, 64'h0000_0002_0000_0000, 64'h0000_0002_0000_0000);
    m.wire_set(4, 1'b1);
    ireg(1, PrivM, 0, 12'h080, 64'h0);
    ar(0, 'h1C00, 32'h0);
    aw(0, 'h1CDC, 32'd4);  // software re-pends it: sent again
    ar(0, 'h1C00, 32'h0);
    ireg(1, PrivM, 0, 12'h080, 64'h0000_0002_0000_0000);
    // Edge1 source 2 to hart 20 (group 2, hart 4 in group), EIID 34.
    aw(0, 'h8, 32'h4);
    aw(0, 'h3008, 32'h0050_0022);
    aw(0, 'h1E00, 32'h4);
    m.wire_set(2, 1'b1);
    ireg(20, PrivM, 0, 12'h080, 64'h0000_0004_0000_0000);
    ar(0, 'h1C00, 32'h0);
    // IE = 0 holds the MSI; IE = 1 sends it.
    aw(0, 'h0, 32'h4);
    m.wire_set(2, 1'b0);
    m.wire_set(2, 1'b1);
    ar(0, 'h1C00, 32'h4);
    aw(0, 'h0, 32'h104);
    ar(0, 'h1C00, 32'h0);
    // Disabled sources are held too.
    aw(0, 'h1FDC, 32'd2);
    aw(0, 'h1CDC, 32'd2);
    ar(0, 'h1C00, 32'h4);
    aw(0, 'h1EDC, 32'd2);
    ar(0, 'h1C00, 32'h0);
    chk("no external MSI", 64'(m.ext_msis.size()), 0);
    // A detached source is sent when it is enabled.
    aw(0, 'h4, 32'h1);
    aw(0, 'h3004, 32'h0008_0023);  // source 1 to hart 2, EIID 35
    aw(0, 'h1CDC, 32'd1);
    ar(0, 'h1C00, 32'h2);
    aw(0, 'h1EDC, 32'd1);
    ar(0, 'h1C00, 32'h0);
    ireg(2, PrivM, 0, 12'h080, 64'h0000_0008_0000_0000);
  endtask

  // Route check and masking; external MSIs.
  task automatic t_route_check();
    m.reset();
    msiaddr_tensor();
    aw(0, 'h28, 32'h400);  // source 10 to domain 1 (harts 0..15, supervisor level)
    aw(1, 'h0, 32'h104);
    aw(1, 'h28, 32'h1);
    aw(1, 'h1EDC, 32'd10);
    aw(1, 'h3028, 32'h0050_0005);  // hart 20: outside domain 1
    aw(1, 'h1CDC, 32'd10);
    ar(1, 'h1C00, 32'h400);
    ireg(20, PrivS, 0, 12'h080, 64'h0);
    aw(1, 'h0, 32'h104);  // lifts the mask; the route still fails
    ar(1, 'h1C00, 32'h400);
    ireg(20, PrivS, 0, 12'h080, 64'h0);
    aw(1, 'h3028, 32'h000C_0000);  // hart 3, EIID 0
    ar(1, 'h1C00, 32'h400);
    aw(1, 'h3028, 32'h000C_5005);  // hart 3, guest index 5: a hole
    ar(1, 'h1C00, 32'h400);
    aw(1, 'h3028, 32'h000C_0200);  // hart 3, EIID 512 above NumIds
    ar(1, 'h1C00, 32'h400);
    ar(1, 'h3028, 32'h000C_0200);
    ireg(3, PrivS, 0, 12'h080, 64'h0);
    chk("masked: no external MSI", 64'(m.ext_msis.size()), 0);
    aw(1, 'h3028, 32'h000C_0005);  // hart 3, S file, EIID 5: sent
    ar(1, 'h1C00, 32'h0);
    ireg(3, PrivS, 0, 12'h080, 64'h20);
    ireg(3, PrivM, 0, 12'h080, 64'h0);
    aw(1, 'h3028, 32'h000C_2006);  // hart 3, guest 2, EIID 6
    aw(1, 'h1CDC, 32'd10);
    ireg(3, PrivVs, 2, 12'h080, 64'h40);
    aw(1, 'h3028, 32'h003C_4007);  // hart 15 (group 1, hart 7), guest 4, EIID 7
    aw(1, 'h1CDC, 32'd10);
    ireg(15, PrivVs, 4, 12'h080, 64'h80);
    aw(1, 'h3028, 32'h0040_0007);  // hart 16: outside domain 1
    aw(1, 'h1CDC, 32'd10);
    ar(1, 'h1C00, 32'h400);
    ireg(16, PrivS, 0, 12'h080, 64'h0);
    aw(1, 'h1DDC, 32'd10);
    // Domain 2 (harts 16..23) reaches hart 16.
    aw(0, 'h2C, 32'h401);  // source 11 to domain 2
    aw(2, 'h0, 32'h104);
    aw(2, 'h2C, 32'h1);
    aw(2, 'h1EDC, 32'd11);
    aw(2, 'h302C, 32'h0040_0008);
    aw(2, 'h1CDC, 32'd11);
    ar(2, 'h1C00, 32'h0);
    ireg(16, PrivS, 0, 12'h080, 64'h100);
    // A machine-level domain may not reach a supervisor file.
    aw(0, 'h30, 32'h1);  // source 12, root, detached
    aw(0, 'h0, 32'h104);
    aw(0, 'h3030, 32'h0000_0007);  // hart 0, EIID 7
    aw(0, 'h1EDC, 32'd12);
    aw(0, 'h1BC0, 32'h0002_4000);  // machine PPN now in the S region
    aw(0, 'h1CDC, 32'd12);
    ar(0, 'h1C00, 32'h1000);
    ireg(0, PrivS, 0, 12'h080, 64'h0);
    aw(0, 'h1BC0, 32'h0002_0000);  // lifts the mask: sent to the machine file
    ar(0, 'h1C00, 32'h0);
    ireg(0, PrivM, 0, 12'h080, 64'h80);
    // A supervisor-level domain may not reach a machine file.
    aw(1, 'h3028, 32'h0000_0005);  // hart 0, EIID 5
    aw(0, 'h1BC8, 32'h0002_0000);  // supervisor PPN now in the M region
    aw(1, 'h1CDC, 32'd10);
    ar(1, 'h1C00, 32'h400);
    ireg(0, PrivM, 0, 12'h080, 64'h80);
    aw(0, 'h1BC8, 32'h0002_4000);
    ar(1, 'h1C00, 32'h0);
    ireg(0, PrivS, 0, 12'h080, 64'h20);
    // Outside the aperture: external MSIs, data = EIID, no hart-set check.
    aw(0, 'h1BC8, 32'h0008_0000);
    aw(1, 'h1CDC, 32'd10);
    ext_chk("supervisor external", 0, 64'h8000_0000, 32'd5);
    aw(1, 'h3028, 32'h0004_2009);  // hart 1, guest 2, EIID 9
    aw(1, 'h1CDC, 32'd10);
    ext_chk("supervisor external with guest", 1, 64'h8000_A000, 32'd9);
    aw(1, 'h3028, 32'h0064_0000);  // hart 25 (group 3, hart 1), EIID 0
    aw(1, 'h1CDC, 32'd10);
    ext_chk("supervisor external hart 25", 2, 64'h8300_8000, 32'd0);
    aw(0, 'h1BC4, 32'h0002_3044);  // machine PPN[43:32] = 0x044
    aw(0, 'h1BC0, 32'h0010_0000);
    aw(0, 'h3030, 32'h0024_0003);  // hart 9 (group 1, hart 1), EIID 3
    aw(0, 'h1CDC, 32'd12);
    ext_chk("machine external", 3, 64'h0004_4001_0100_1000, 32'd3);
  endtask

  // genmsi.
  task automatic t_genmsi();
    m.reset();
    msiaddr_tensor();
    aw(0, 'h0, 32'h104);
    aw(0, 'h3000, 32'h0008_0009);  // hart 2, EIID 9
    ireg(2, PrivM, 0, 12'h080, 64'h200);
    ar(0, 'h3000, 32'h0008_0009);
    aw(0, 'h3000, 32'hFFFF_FFFF);  // EIID 0x7FF: fails the route check, dropped
    ar(0, 'h3000, 32'hFFFC_07FF);
    aw(0, 'h0, 32'h100);  // DM = 0: writes ignored, reads zero
    aw(0, 'h3000, 32'h000C_0004);
    ar(0, 'h3000, 32'h0);
    ireg(3, PrivM, 0, 12'h080, 64'h0);
    aw(0, 'h0, 32'h4);  // IE = 0 does not hold genmsi
    aw(0, 'h3000, 32'h0014_000D);  // hart 5, EIID 13
    ireg(5, PrivM, 0, 12'h080, 64'h2000);
    aw(0, 'h3000, 32'h0014_0000);  // EIID 0: dropped
    ireg(5, PrivM, 0, 12'h080, 64'h2000);
    // A supervisor-level domain: guest index 0, the S file.
    aw(1, 'h0, 32'h4);
    aw(1, 'h3000, 32'h0010_000C);  // hart 4, EIID 12
    ireg(4, PrivS, 0, 12'h080, 64'h1000);
    ireg(4, PrivM, 0, 12'h080, 64'h0);
    aw(1, 'h3000, 32'h0040_000C);  // hart 16: outside domain 1, dropped
    ireg(16, PrivS, 0, 12'h080, 64'h0);
    ar(1, 'h3000, 32'h0040_000C);
    ar(0, 'h3000, 32'h0014_0000);
    chk("genmsi: no external MSI", 64'(m.ext_msis.size()), 0);
    aw(0, 'h1BC8, 32'h0008_0000);
    aw(1, 'h3000, 32'h0004_0011);  // hart 1, EIID 17, external
    ext_chk("genmsi external", 0, 64'h8000_8000, 32'd17);
  endtask

  // msiaddrcfg registers, lock and the child view.
  task automatic t_msiaddrcfg();
    m.reset();
    ar(0, 'h1BC4, 32'h0);
    aw(0, 'h1BC0, 32'h1234_5678);
    ar(0, 'h1BC0, 32'h1234_5678);
    aw(0, 'h1BC4, 32'h7FFF_FFFF);
    ar(0, 'h1BC4, 32'h1F77_FFFF);
    aw(0, 'h1BC8, 32'hFFFF_FFFF);
    ar(0, 'h1BC8, 32'hFFFF_FFFF);
    aw(0, 'h1BCC, 32'hFFFF_FFFF);
    ar(0, 'h1BCC, 32'h0070_0FFF);
    // A supervisor-level child has none of the four registers: all read zero.
    ar(1, 'h1BC0, 32'h0);
    ar(1, 'h1BC4, 32'h0);
    ar(1, 'h1BC8, 32'h0);
    ar(1, 'h1BCC, 32'h0);
    ar(3, 'h1BCC, 32'h0);
    aw(1, 'h1BC8, 32'h0);
    aw(1, 'h1BC0, 32'h0);
    aw(1, 'h1BC4, 32'h8000_0000);
    ar(0, 'h1BC8, 32'hFFFF_FFFF);
    ar(0, 'h1BC0, 32'h1234_5678);
    ar(0, 'h1BC4, 32'h1F77_FFFF);
    // Lock: the write that sets L stores its fields too.
    aw(0, 'h1BC4, 32'h8000_3000);
    ar(0, 'h1BC4, 32'h8000_3000);
    aw(0, 'h1BC0, 32'h0);
    aw(0, 'h1BC4, 32'h0);
    aw(0, 'h1BC8, 32'h0);
    aw(0, 'h1BCC, 32'h0);
    ar(0, 'h1BC0, 32'h1234_5678);
    ar(0, 'h1BC4, 32'h8000_3000);
    ar(0, 'h1BC8, 32'hFFFF_FFFF);
    ar(0, 'h1BCC, 32'h0070_0FFF);
    ar(2, 'h1BC4, 32'h0);
    m.reset();
    ar(0, 'h1BC4, 32'h0);
    ar(0, 'h1BC0, 32'h0);
    aw(0, 'h1BC0, 32'h1);
    ar(0, 'h1BC0, 32'h1);
  endtask

  // Bus rules of the APLIC slave.
  task automatic t_aplic_bus();
    logic [63:0] dq[$];
    logic [ 7:0] sq[$];
    logic [ 1:0] rq[$];
    logic [63:0] rd[$];
    m.reset();
    // One beat over domaincfg (low) and sourcecfg[1] (high).
    dq = '{64'h0000_0001_0000_0104};
    sq = '{8'hFF};
    chk("B of a two-register beat", 64'(m.aplic_write(dreg(0, 0), dq, sq, Incr, 0, 3)), 64'(Okay));
    m.aplic_read(dreg(0, 0), Incr, 0, 3, rq, rd);
    chk("R resp of a two-register beat", 64'(rq[0]), 64'(Okay));
    chk("R data of a two-register beat", rd[0], 64'h0000_0001_8000_0104);
    // A 4-byte read of the upper register: its lanes only.
    m.aplic_read(dreg(0, 4), Incr, 0, 2, rq, rd);
    chk("R data of a narrow read", rd[0], 64'h0000_0001_0000_0000);
    // Partial strobes leave a register unchanged.
    dq = '{64'h0000_0004_0000_0000};
    sq = '{8'h07};
    chk("B of partial strobes", 64'(m.aplic_write(dreg(0, 0), dq, sq, Incr, 0, 3)), 64'(Okay));
    sq = '{8'h70};
    chk("B of partial strobes, upper", 64'(m.aplic_write(dreg(0, 0), dq, sq, Incr, 0, 3)),
        64'(Okay));
    ar(0, 'h0, 32'h8000_0104);
    ar(0, 'h4, 32'h1);
    // WRAP and FIXED: SLVERR, no effect.
    dq = '{64'h0, 64'h0};
    sq = '{8'hFF, 8'hFF};
    chk("B of WRAP", 64'(m.aplic_write(dreg(0, 0), dq, sq, Wrap, 1, 3)), 64'(Slverr));
    chk("B of FIXED", 64'(m.aplic_write(dreg(0, 0), dq, sq, Fixed, 0, 3)), 64'(Slverr));
    ar(0, 'h0, 32'h8000_0104);
    ar(0, 'h4, 32'h1);
    m.aplic_read(dreg(0, 0), Fixed, 1, 3, rq, rd);
    chk("R resp 1 of FIXED", 64'(rq[1]), 64'(Slverr));
    // INCR from the last word of the first 4 KiB page: the beat at 0x1000 is past the page.
    chk("B of INCR past the page", 64'(m.aplic_write(dreg(0, 'hFF8), dq, sq, Incr, 1, 3)),
        64'(Slverr));
    m.aplic_read(dreg(0, 'hFF8), Incr, 1, 3, rq, rd);
    chk("R resp 0 of INCR past the page", 64'(rq[0]), 64'(Okay));
    chk("R resp 1 of INCR past the page", 64'(rq[1]), 64'(Slverr));
    // Outside every configured domain and the control and status page: DECERR. At tensor-array
    // the four domains end at 0x0C02_0000, where the page begins; 0x0C02_1000 is behind it.
    chk("B behind the page", 64'(m.aplic_write32(64'h0C02_1000, 32'h104)), 64'(Decerr));
    chk("B of the page's last word", 64'(m.aplic_write32(64'h0C02_0FFC, 32'h104)), 64'(Okay));
    chk("B below the APLIC", 64'(m.aplic_write32(64'h0BFF_FFFC, 32'h104)), 64'(Decerr));
    m.aplic_read(64'h0C02_1000, Incr, 0, 3, rq, rd);
    chk("R resp behind the page", 64'(rq[0]), 64'(Decerr));
    chk("B of FIXED outside", 64'(m.aplic_write(64'h0C02_1008, dq, sq, Fixed, 0, 3)), 64'(Decerr));
    ar(3, 'h7FFC, 32'h0);
    // Reserved offsets read zero, writes ignored, OKAY; the IDC of hart 0 in the root is there.
    aw(0, 'h1000, 32'hFFFF_FFFF);
    ar(0, 'h1000, 32'h0);
    aw(0, 'h1BD0, 32'hFFFF_FFFF);
    ar(0, 'h1BD0, 32'h0);
    aw(0, 'h4000, 32'h3);
    ar(0, 'h4000, 32'h1);
    aw(0, 'h4008, 32'h5);
    ar(0, 'h4008, 32'h5);
    ar(0, 'h4018, 32'h0);
    aw(0, 'h4010, 32'h5);  // reserved word of the IDC structure
    ar(0, 'h4010, 32'h0);
    aw(0, 'h4080, 32'h1);  // hart index 4 has no IDC
    ar(0, 'h4080, 32'h0);
    aw(2, 'h4000, 32'h1);  // domain 2 has no IDC harts
    ar(2, 'h4000, 32'h0);
    ar(0, 'h7FFC, 32'h0);
    // Write-only registers read zero.
    aw(0, 'h1CDC, 32'd1);
    ar(0, 'h1CDC, 32'h0);
    ar(0, 'h1DDC, 32'h0);
    ar(0, 'h1EDC, 32'h0);
    ar(0, 'h1FDC, 32'h0);
    ar(0, 'h2000, 32'h0);
    ar(0, 'h2004, 32'h0);
    ar(0, 'h1F00, 32'h0);
    ar(0, 'h1C00, 32'h2);
    // INCR burst beat by beat: sourcecfg[2..5].
    dq = '{64'h0000_0004_0000_0004, 64'h0000_0006_0000_0001};
    sq = '{8'hFF, 8'hFF};
    chk("B of INCR", 64'(m.aplic_write(dreg(0, 8), dq, sq, Incr, 1, 3)), 64'(Okay));
    ar(0, 'h8, 32'h4);
    ar(0, 'hC, 32'h4);
    ar(0, 'h10, 32'h1);
    ar(0, 'h14, 32'h6);
    // setipnum_le and setipnum_be.
    aw(0, 'h1DDC, 32'd1);
    aw(0, 'h2004, 32'h0400_0000);  // source 4 (detached)
    ar(0, 'h1C00, 32'h10);
    aw(0, 'h2000, 32'd1);
    ar(0, 'h1C00, 32'h12);
    aw(0, 'h2004, 32'h0000_0001);  // byte-swapped 0x0100_0000: above NumSources
    ar(0, 'h1C00, 32'h12);
    // BE reads zero: writing 1 to bit 0 of domaincfg is dropped.
    aw(0, 'h0, 32'h1);
    ar(0, 'h0, 32'h8000_0000);
    aw(0, 'h0, 32'hFFFF_FFFF);
    ar(0, 'h0, 32'h8000_0104);
  endtask

  // Reset values.
  task automatic t_reset();
    logic [63:0] v;
    msiaddr_tensor();
    aw(0, 'h0, 32'h104);
    aw(0, 'h8, 32'h4);
    aw(0, 'h3008, 32'h0004_0001);
    msi(64'h2000_0000, 1, Okay);
    csr(0, CsrOpWrite, CsrRegHgeie, PrivS, 0, '0, '1, 64'h0, 1'b0);
    iwr(0, PrivM, 0, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    iwr(0, PrivM, 0, 12'h072, CsrOpWrite, 64'h5, 64'h0);
    m.reset();
    // Domains 0 and 1 have IDC harts (DM resets to 0); 2 and 3 have DM read-only 1.
    ar(0, 'h0, 32'h8000_0000);
    ar(1, 'h0, 32'h8000_0000);
    ar(2, 'h0, 32'h8000_0004);
    ar(3, 'h0, 32'h8000_0004);
    ar(0, 'h8, 32'h0);
    ar(0, 'h3008, 32'h0);
    ar(0, 'h1BC0, 32'h0);
    ar(0, 'h1BC4, 32'h0);
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    ireg(0, PrivM, 0, 12'h070, 64'h0);
    ireg(0, PrivM, 0, 12'h072, 64'h0);
    csr(0, CsrOpRead, CsrRegHgeie, PrivS, 0, '0, '0, 64'h0, 1'b0);
    chk("external MSIs after reset", 64'(m.ext_msis.size()), 0);
    chk("R after reset", 64'(m.imsic_read1(64'h2000_0000, v)), 64'(Okay));
    chk("R data after reset", v, 64'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bring-up scenarios (HartXlen 32, 63 identities, 1 guest, 32 sources, 2 domains)
  // ---------------------------------------------------------------------------------------------
  task automatic b_imsic_xlen32();
    m.reset();
    msi(64'h2000_1000, 40, Okay);  // hart 1 M: eip 1 bit 8
    ireg(1, PrivM, 0, 12'h081, 64'h100);
    ireg(1, PrivM, 0, 12'h080, 64'h0);
    msi(64'h2400_2000, 63, Okay);  // hart 1 S: eip 1 bit 31
    ireg(1, PrivS, 0, 12'h081, 64'h8000_0000);
    msi(64'h2400_3000, 1, Okay);  // hart 1 guest 1
    ireg(1, PrivVs, 1, 12'h080, 64'h2);
    msi(64'h2400_1000, 2, Okay);  // hart 0 guest 1
    ireg(0, PrivVs, 1, 12'h080, 64'h4);
    msi(64'h2400_0000, 3, Okay);  // hart 0 S
    ireg(0, PrivS, 0, 12'h080, 64'h8);
    msi(64'h2000_0000, 64, Okay);  // above NumIds
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    ireg(0, PrivM, 0, 12'h082, 64'h0);
    csr(1, CsrOpRead, CsrRegIreg, PrivVs, 2, 12'h080, '0, 64'h0, 1'b1);
    msi(64'h2000_2000, 1, Decerr);
    msi(64'h2400_4000, 1, Decerr);
    msi(64'h23FF_F000, 1, Decerr);
    // XLEN 32: the upper half of wdata is ignored, rdata's upper half is zero.
    iwr(0, PrivM, 0, 12'h0C0, CsrOpWrite, 64'hFFFF_FFFF_0000_0006, 64'h0);
    ireg(0, PrivM, 0, 12'h0C0, 64'h6);
    iwr(0, PrivM, 0, 12'h0C0, CsrOpWrite, '1, 64'h6);
    ireg(0, PrivM, 0, 12'h0C0, 64'hFFFF_FFFE);
    iwr(0, PrivM, 0, 12'h0C1, CsrOpSet, 64'h8000_0000, 64'h0);
    ireg(0, PrivM, 0, 12'h0C1, 64'h8000_0000);
    iwr(0, PrivM, 0, 12'h0C2, CsrOpWrite, '1, 64'h0);
    ireg(0, PrivM, 0, 12'h0C2, 64'h0);
    ireg(0, PrivM, 0, 12'h0BF, 64'h0);
    csr(0, CsrOpRead, CsrRegIreg, PrivM, 0, 12'h071, '0, 64'h0, 1'b1);
    iwr(0, PrivM, 0, 12'h072, CsrOpWrite, 64'hFFFF, 64'h0);
    ireg(0, PrivM, 0, 12'h072, 64'h3F);
    iwr(0, PrivM, 0, 12'h072, CsrOpWrite, 64'h0, 64'h3F);
    // topei of identity 40 at XLEN 32.
    iwr(1, PrivM, 0, 12'h0C1, CsrOpWrite, 64'h100, 64'h0);
    csr(1, CsrOpRead, CsrRegTopei, PrivM, 0, '0, '0, 64'h0028_0028, 1'b0);
    csr(1, CsrOpWrite, CsrRegTopei, PrivM, 0, '0, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0028_0028, 1'b0);
    ireg(1, PrivM, 0, 12'h081, 64'h0);
    // hgeie holds bit 1 only; hgeip and sgeip of guest 1.
    csr(1, CsrOpWrite, CsrRegHgeie, PrivS, 0, '0, '1, 64'h0, 1'b0);
    csr(1, CsrOpRead, CsrRegHgeie, PrivS, 0, '0, '0, 64'h2, 1'b0);
    iwr(1, PrivVs, 1, 12'h0C0, CsrOpWrite, 64'h2, 64'h0);
    iwr(1, PrivVs, 1, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    csr(1, CsrOpRead, CsrRegHgeip, PrivS, 0, '0, '0, 64'h2, 1'b0);
    chk("bring-up geip(1)", 64'(m.geip(1)), 1);
    chk("bring-up sgeip(1)", 64'(m.sgeip(1)), 1);
    chk("bring-up sgeip(0)", 64'(m.sgeip(0)), 0);
  endtask

  task automatic b_aplic();
    m.reset();
    // One child: child index 0 only.
    aw(0, 'hC, 32'h401);
    ar(0, 'hC, 32'h0);
    aw(0, 'hC, 32'h400);
    ar(0, 'hC, 32'h400);
    aw(1, 'hC, 32'h404);  // domain 1 has no child: D = 1 leaves the register 0
    ar(1, 'hC, 32'h0);
    aw(1, 'hC, 32'h4);
    ar(1, 'hC, 32'h4);
    chk("bring-up B of domain 2", 64'(m.aplic_write32(dreg(2, 0), 32'h104)), 64'(Decerr));
    aw(0, 'h84, 32'h1);  // source 33 does not exist
    ar(0, 'h84, 32'h0);
    aw(0, 'h80, 32'h1);  // source 32 does
    ar(0, 'h80, 32'h1);
    // MSIs: domain 1 source 3 (Edge1) to hart 1 guest 1, EIID 17.
    msiaddr_bringup();
    aw(1, 'h0, 32'h104);
    aw(1, 'h300C, 32'h0004_1011);
    ar(1, 'h300C, 32'h0004_1011);
    aw(1, 'h1EDC, 32'd3);
    m.wire_set(3, 1'b1);
    ireg(1, PrivVs, 1, 12'h080, 64'h0002_0000);
    ar(1, 'h1C00, 32'h0);
    // The root: source 4 (Edge1) to hart index 2, whose bit 1 lies above LHXW = 1: refused (not
    // aliased onto hart 0), held pending, counted in the control and status page.
    aw(0, 'h0, 32'h104);
    aw(0, 'h10, 32'h4);
    aw(0, 'h3010, 32'h0008_0014);
    aw(0, 'h1EDC, 32'd4);
    m.wire_set(4, 1'b1);
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    ireg(1, PrivM, 0, 12'h080, 64'h0);
    ar(0, 'h1C00, 32'h10);
    cr('h040, 32'd1);
    cr('h044, 32'h0004_0001);  // V, DOM 0, SRC 4
    // Hart index 1: the write lifts the mask, the MSI reaches hart 1 (EIID 20).
    aw(0, 'h3010, 32'h0004_0014);
    ar(0, 'h1C00, 32'h0);
    ireg(1, PrivM, 0, 12'h080, 64'h0010_0000);
    // genmsi of domain 1 to hart 0 EIID 3: the S file.
    aw(1, 'h3000, 32'h0000_0003);
    ireg(0, PrivS, 0, 12'h080, 64'h8);
    // External: machine PPN outside the aperture.
    aw(0, 'h1BC0, 32'h0010_0000);
    m.wire_set(4, 1'b0);
    m.wire_set(4, 1'b1);
    ext_chk("bring-up external", 0, 64'h0000_0001_0000_1000, 32'd20);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Routing masks, never misroutes (tensor-array: LHXW 3, HHXW 2, sLHXS 3)
  // ---------------------------------------------------------------------------------------------
  // Every input low (the inputs keep their levels across a reset of the model).
  function automatic void wires_low();
    for (int unsigned i = 1; i <= m.cfg.NumSources; i++) m.wire_set(i, 1'b0);
  endfunction

  task automatic t_routing();
    m.reset();
    wires_low();
    msiaddr_tensor();
    aw(0, 'h0, 32'h104);
    // Root source 13 (Detached) to hart index 32: bit 5 lies above LHXW + HHXW = 5 bits. The
    // formula would alias it onto hart 0; it is refused, held pending and counted.
    aw(0, 'h34, 32'h1);
    aw(0, 'h3034, 32'h0080_0005);
    aw(0, 'h1EDC, 32'd13);
    aw(0, 'h1CDC, 32'd13);
    ar(0, 'h1C00, 32'h2000);
    ireg(0, PrivM, 0, 12'h080, 64'h0);
    cr('h040, 32'd1);
    cr('h044, 32'h000D_0001);
    // Domain 1 source 14 to hart 3 guest 8: 8 does not fit below sLHXS = 3 (it would carry into
    // the hart bits and land on hart 4's S file): refused.
    aw(0, 'h38, 32'h400);
    aw(1, 'h0, 32'h104);
    aw(1, 'h38, 32'h1);
    aw(1, 'h1EDC, 32'd14);
    aw(1, 'h3038, 32'h000C_8006);
    aw(1, 'h1CDC, 32'd14);
    ar(1, 'h1C00, 32'h4000);
    ireg(4, PrivS, 0, 12'h080, 64'h0);
    cr('h040, 32'd2);
    cr('h044, 32'h000E_0101);
    // Guest 5: inside the aperture, page 5 of hart 3 names no file (NumGuests 4): refused.
    aw(1, 'h3038, 32'h000C_5006);
    ar(1, 'h1C00, 32'h4000);
    cr('h040, 32'd3);
    // Guest 4: delivered to hart 3 guest 4.
    aw(1, 'h3038, 32'h000C_4006);
    ar(1, 'h1C00, 32'h0);
    ireg(3, PrivVs, 4, 12'h080, 64'h40);
    cr('h040, 32'd3);
    // The msiaddrcfg write below lifts every mask: source 13 (hart index 32) is refused again.
    // Outside the aperture, guests beyond the block's files are legal: hart 3 guest 7 and hart 31
    // guest 7 (not in domain 1's hart set, which binds only internal targets) are sent out.
    aw(0, 'h1BC8, 32'h0008_0000);  // supervisor PPN 0x8_0000
    aw(1, 'h3038, 32'h000C_7006);
    aw(1, 'h1CDC, 32'd14);
    ext_chk("external guest 7", 0, 64'h8001_F000, 32'd6);
    aw(1, 'h3038, 32'h007C_7006);
    aw(1, 'h1CDC, 32'd14);
    ext_chk("external hart 31 guest 7", 1, 64'h8303_F000, 32'd6);
    // Guest 8 is refused outside the aperture too.
    aw(1, 'h3038, 32'h000C_8006);
    aw(1, 'h1CDC, 32'd14);
    chk("guest 8: no external MSI", 64'(m.ext_msis.size()), 2);
    ar(1, 'h1C00, 32'h4000);
    cr('h040, 32'd5);
    // A msiaddrcfg write lifts every mask: both held sources are tried again and refused again.
    aw(0, 'h1BC0, 32'h0010_0000);
    chk("hart index 32: no external MSI", 64'(m.ext_msis.size()), 2);
    cr('h040, 32'd7);
    cr('h044, 32'h000E_0101);
    // A genmsi refusal: GENMSI set, source 0.
    aw(0, 'h3000, 32'h0080_0003);  // hart index 32
    cr('h040, 32'd8);
    cr('h044, 32'h0000_0009);
    // sLHXS 2 against the block's 3 guest bits: hart 1 guest 0 forms page 4 of the supervisor
    // region, which is hart 0's guest 4 file: the file the address names is not the target's,
    // refused (not delivered there). Hart 2 guest 0 forms page 8, hart 1's S file: refused.
    // Hart 0 guest 1 forms page 1, hart 0's guest 1 file, its own: delivered. (Each msiaddrcfg
    // write first releases sources 13 and 14, refused again: two more refusals.)
    aw(0, 'h1BC8, 32'h0002_4000);
    aw(0, 'h1BCC, 32'h0020_0000);
    cr('h040, 32'd12);
    cr('h044, 32'h000E_0101);
    aw(1, 'h3038, 32'h0004_0006);  // source 14: hart index 1, guest 0, EIID 6
    ireg(0, PrivVs, 4, 12'h080, 64'h0);
    cr('h040, 32'd13);
    cr('h044, 32'h000E_0101);
    aw(1, 'h3038, 32'h0008_0006);  // hart index 2, guest 0
    ireg(1, PrivS, 0, 12'h080, 64'h0);
    cr('h040, 32'd14);
    aw(1, 'h3038, 32'h0000_1006);  // hart index 0, guest 1
    ar(1, 'h1C00, 32'h0);
    ireg(0, PrivVs, 1, 12'h080, 64'h40);
    cr('h040, 32'd14);
  endtask

  // ---------------------------------------------------------------------------------------------
  // External MSI errors and the error record of the control and status page
  // ---------------------------------------------------------------------------------------------
  task automatic t_msierr();
    m.reset();
    wires_low();
    msiaddr_tensor();
    aw(0, 'h1BC0, 32'h0010_0000);  // machine PPN 0x10_0000: outside the aperture
    aw(0, 'h0, 32'h104);
    // Source 2 (Edge1) to hart 1, EIID 9.
    aw(0, 'h8, 32'h4);
    aw(0, 'h3008, 32'h0004_0009);
    aw(0, 'h1EDC, 32'd2);
    m.wire_set(2, 1'b1);
    ext_chk("source 2", 0, 64'h0000_0001_0000_1000, 32'd9);
    cr('h020, 32'h0);
    cr('h02C, 32'h0);
    // SLVERR: recorded (V, RESP 2, DOM 0, SRC 2), the source pending again and held.
    m.ext_msi_done(m.ext_msis[0], Slverr, 1'b0);
    cr('h020, 32'h0002_0021);
    cr('h024, 32'h0000_1000);
    cr('h028, 32'h0000_0001);
    cr('h02C, 32'd1);
    ar(0, 'h1C00, 32'h4);
    m.wire_set(2, 1'b0);
    m.wire_set(2, 1'b1);
    chk("held: no retry", 64'(m.ext_msis.size()), 1);
    // A second error while V is set: OVF, not recorded, counted.
    aw(0, 'hC, 32'h1);  // source 3 Detached to hart 2, EIID 10
    aw(0, 'h300C, 32'h0008_000A);
    aw(0, 'h1EDC, 32'd3);
    aw(0, 'h1CDC, 32'd3);
    ext_chk("source 3", 1, 64'h0000_0001_0000_2000, 32'd10);
    m.ext_msi_done(m.ext_msis[1], Decerr, 1'b0);
    cr('h020, 32'h0002_0023);
    cr('h024, 32'h0000_1000);
    cr('h02C, 32'd2);
    ar(0, 'h1C00, 32'hC);
    // Writing 0 to V changes nothing; 1 clears V, OVF and the record, not the count.
    cw('h020, 32'hFFFF_FFFE);
    cr('h020, 32'h0002_0023);
    cw('h020, 32'h1);
    cr('h020, 32'h0);
    cr('h024, 32'h0);
    cr('h028, 32'h0);
    cr('h02C, 32'd2);
    // A timeout: TO set, RESP 0; it retires the write and, the message being fresh (no
    // sourcecfg, target or domaincfg write since it was formed; clripnum is none), re-pends
    // source 3 and holds it.
    aw(0, 'h1DDC, 32'd3);
    m.ext_msi_done(m.ext_msis[1], Okay, 1'b1);
    cr('h020, 32'h0003_0005);
    cr('h024, 32'h0000_2000);
    cr('h02C, 32'd3);
    ar(0, 'h1C00, 32'hC);
    // An OKAY B records nothing.
    m.ext_msi_done(m.ext_msis[1], Okay, 1'b0);
    cr('h02C, 32'd3);
    // A configuration write lifts the hold: source 2 is sent again (source 3 stays held).
    aw(0, 'h3008, 32'h0004_0009);
    ext_chk("source 2 again", 2, 64'h0000_0001_0000_1000, 32'd9);
    ar(0, 'h1C00, 32'h8);
    // A genmsi message that fails: GENMSI set, SRC 0, nothing re-pended.
    cw('h020, 32'h1);
    aw(0, 'h3000, 32'h0004_000C);
    ext_chk("genmsi", 3, 64'h0000_0001_0000_1000, 32'd12);
    m.ext_msi_done(m.ext_msis[3], Slverr, 1'b0);
    cr('h020, 32'h0000_0029);
    cr('h02C, 32'd4);
    // A level source whose input is low again when its write fails is not re-pended.
    aw(0, 'h10, 32'h6);  // source 4 Level1 to hart 1, EIID 11
    aw(0, 'h3010, 32'h0004_000B);
    aw(0, 'h1EDC, 32'd4);
    m.wire_set(4, 1'b1);
    ext_chk("source 4", 4, 64'h0000_0001_0000_1000, 32'd11);
    m.wire_set(4, 1'b0);
    m.ext_msi_done(m.ext_msis[4], Decerr, 1'b0);
    ar(0, 'h1C00, 32'h8);
    cr('h020, 32'h0000_002B);
    cr('h02C, 32'd5);
    // Stale messages: a target write of the source, or a domaincfg write of its domain, between
    // the message and its failure: recorded, not re-pended, not held.
    cw('h020, 32'h1);
    aw(0, 'h14, 32'h1);  // source 5 Detached to hart 1, EIID 13
    aw(0, 'h3014, 32'h0004_000D);
    aw(0, 'h1EDC, 32'd5);
    aw(0, 'h1CDC, 32'd5);
    ext_chk("source 5", 5, 64'h0000_0001_0000_1000, 32'd13);
    aw(0, 'h3014, 32'h0008_000D);  // target rewritten: hart 2
    m.ext_msi_done(m.ext_msis[5], Slverr, 1'b0);
    cr('h020, 32'h0005_0021);
    cr('h02C, 32'd6);
    ar(0, 'h1C00, 32'h8);
    aw(0, 'h1CDC, 32'd5);
    ext_chk("source 5 not held", 6, 64'h0000_0001_0000_2000, 32'd13);
    aw(0, 'h0, 32'h104);  // domaincfg of the sending domain, the same value
    m.ext_msi_done(m.ext_msis[6], Decerr, 1'b1);  // a timeout of a stale message
    ar(0, 'h1C00, 32'h0);  // source 3 released by the domaincfg write and sent (below); 5 not
    ext_chk("source 3 released", 7, 64'h0000_0001_0000_2000, 32'd10);
    cr('h02C, 32'd7);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Control and status page registers and the cluster sleep/wake rule (tensor-array)
  // ---------------------------------------------------------------------------------------------
  task automatic t_csp();
    logic [ 1:0] rq[$];
    logic [63:0] rd[$];
    logic [63:0] dq[$];
    logic [ 7:0] sq[$];
    m.reset();
    wires_low();
    cr('h000, 32'hE5A1_0100);
    cr('h004, 32'h0444_0420);  // 4 clusters, 4 IDC harts, 4 domains, 4 guests, 32 harts
    cr('h008, 32'h4200_01FF);  // IprioBits 4, 512 sources, 511 identities
    cr('h00C, 32'h0000_4008);  // XLEN 64, 8 harts per cluster
    cw('h000, 32'h0);
    cw('h004, 32'h0);
    cr('h000, 32'hE5A1_0100);
    cr('h004, 32'h0444_0420);
    cr('h014, 32'h1);  // pwrctrl: light idle enabled at reset
    cw('h014, 32'hFFFF_FFFE);
    cr('h014, 32'h0);
    cw('h014, 32'hFFFF_FFFF);
    cr('h014, 32'h1);
    cr('h030, 32'h0);
    cw('h030, 32'hFFFF_FFFF);
    cr('h030, 32'h00FF_FFFF);
    cr('h034, 32'h0000_0002);  // AWPROT 0b010, AWCACHE 0, AWQOS 0
    cw('h034, 32'hFFFF_FFFF);
    cr('h034, 32'h0000_0FF7);
    cr('h040, 32'h0);
    cr('h044, 32'h0);
    cr('h018, 32'h0);  // reserved
    cw('h018, 32'hFFFF_FFFF);
    cr('h018, 32'h0);
    cr('h120, 32'h0);  // clctrl[4]: no such cluster
    cw('h120, 32'h1);
    cr('h120, 32'h0);
    cr('hFFC, 32'h0);
    // Bus rules of the page: WRAP answers SLVERR; a 64-bit read covers two registers.
    dq = '{64'h0, 64'h0};
    sq = '{8'hFF, 8'hFF};
    chk("B of WRAP to the page", 64'(m.aplic_write(64'h0C02_0010, dq, sq, Wrap, 1, 3)),
        64'(Slverr));
    m.aplic_read(64'h0C02_0000, Incr, 0, 3, rq, rd);
    chk("R of blkid and hwcfg0", rd[0], 64'h0444_0420_E5A1_0100);
    // Partial strobes leave a register unchanged.
    dq = '{64'h0000_0000_0000_0000};
    sq = '{8'hE0};
    chk("B of partial strobes", 64'(m.aplic_write(64'h0C02_0030, dq, sq, Incr, 0, 3)), 64'(Okay));
    cr('h034, 32'h0000_0FF7);
    // Reset values come back.
    m.reset();
    cr('h014, 32'h1);
    cr('h030, 32'h0);
    cr('h034, 32'h0000_0002);
    // Cluster 1 (harts 8..15) asks to sleep; nothing is deliverable: no wake.
    cw('h108, 32'h1);
    cr('h108, 32'h1);
    cr('h10C, 32'h1);
    chk("wake(1), nothing deliverable", 64'(m.wake_expected(1)), 0);
    // An MSI to hart 9's machine file, enabled, eidelivery 1: deliverable, wake expected.
    msi(64'h2100_1000, 5, Okay);
    iwr(9, PrivM, 0, 12'h0C0, CsrOpSet, 64'h20, 64'h0);
    chk("wake(1), eidelivery 0", 64'(m.wake_expected(1)), 0);
    iwr(9, PrivM, 0, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    cr('h10C, 32'h7);
    chk("wake(1)", 64'(m.wake_expected(1)), 1);
    chk("wake(0)", 64'(m.wake_expected(0)), 0);
    cr('h104, 32'h0);
    csr(9, CsrOpWrite, CsrRegTopei, PrivM, 0, '0, '0, 64'h0005_0005, 1'b0);
    cr('h10C, 32'h1);
    // A guest line counts only with its hgeie bit: hart 10 guest 1 (0x2501_1000).
    msi(64'h2501_1000, 3, Okay);
    iwr(10, PrivVs, 1, 12'h0C0, CsrOpSet, 64'h8, 64'h0);
    iwr(10, PrivVs, 1, 12'h070, CsrOpWrite, 64'h1, 64'h0);
    cr('h10C, 32'h1);
    csr(10, CsrOpWrite, CsrRegHgeie, PrivS, 0, '0, 64'h2, 64'h0, 1'b0);
    cr('h10C, 32'h7);
    // SLEEP = 0: the release phase is still asleep for the wake rule until ASLEEP has fallen;
    // awake again: still pending, no wake.
    cw('h108, 32'h0);
    chk("wake(1) in the release phase", 64'(m.wake_expected(1)), 1);
    m.csp.cl_released(1);
    cr('h10C, 32'h4);
    chk("wake(1) awake", 64'(m.wake_expected(1)), 0);
    // clstatus ASLEEP and WAKE: unchecked from a SLEEP write until the handshake settled; WAKE
    // ends with the sleep period's wake handshake and comes back in the next sleep period.
    cw('h108, 32'h1);
    chk("clstatus mask after SLEEP = 1", 64'(m.csp.unchecked_mask('h10C)), 64'h3);
    m.csp.cl_settle(1);
    chk("clstatus mask settled", 64'(m.csp.unchecked_mask('h10C)), 64'h0);
    cr('h10C, 32'h7);
    chk("WAKE not free before a handshake", 64'(m.wake_free(1)), 0);
    m.csp.cl_wake_acked(1);
    cr('h10C, 32'h5);
    // A new request follows each acknowledge while the wake is expected: WAKE is free.
    chk("WAKE free after a handshake, still deliverable", 64'(m.wake_free(1)), 1);
    cw('h108, 32'h0);
    m.csp.cl_released(1);
    cr('h10C, 32'h4);
    cw('h108, 32'h1);
    cr('h10C, 32'h7);
    // A fabric reset alone keeps SLEEP and the sleep state (always-on); the files are reset, so
    // nothing is deliverable and no wake is expected.
    m.fabric_reset();
    cr('h108, 32'h1);
    cr('h10C, 32'h1);
    chk("wake(1) after a fabric reset, nothing deliverable", 64'(m.wake_expected(1)), 0);
    cw('h108, 32'h0);
    m.csp.cl_released(1);
    // pwrstatus from the Q-channel events a test reports: unchecked until then; after reset
    // Q_RUN, nothing denied, cause None; a deny sets denied and the cause, an accept clears
    // denied and keeps the cause; light idle active only while enabled and the block idle.
    chk("pwrstatus mask, nothing reported", 64'(m.csp.unchecked_mask('h010)), 64'hFFFF_FFFF);
    m.csp.pwr_checked = 1'b1;
    chk("pwrstatus mask, light idle unknown", 64'(m.csp.unchecked_mask('h010)), 64'h10);
    cr('h010, 32'h0);
    m.csp.pwr_answer(1'b0, 16'h0040);
    m.csp.pwr_state_set(4);
    cr('h010, 32'h0000_6104);
    m.csp.pwr_state_set(0);
    m.csp.pwr_answer(1'b1);
    cr('h010, 32'h0000_6000);
    m.csp.pwr_idle_known = 1'b1;
    chk("pwrstatus mask, idle", 64'(m.csp.unchecked_mask('h010)), 64'h0);
    cr('h010, 32'h0000_6010);
    cw('h014, 32'h0);
    cr('h010, 32'h0000_6000);
    m.csp.pwr_answer(1'b0, 16'h0090);
    chk("pwrstatus mask, Csr or Late", 64'(m.csp.unchecked_mask('h010)), 64'hF000);
    chk("cause Late allowed", 64'(m.csp.pwr_cause_allowed(7)), 1);
    chk("cause Csr allowed", 64'(m.csp.pwr_cause_allowed(4)), 1);
    chk("cause Busy allowed", 64'(m.csp.pwr_cause_allowed(6)), 0);
    m.reset();
    chk("pwrstatus mask after reset", 64'(m.csp.unchecked_mask('h010)), 64'hFFFF_FFFF);
    cr('h010, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Direct mode and the IDCs (tensor-array: IprioBits 4, IDC harts 0..3 in the root and S1)
  // ---------------------------------------------------------------------------------------------
  task automatic t_idc();
    logic [ 1:0] rq[$];
    logic [63:0] rd[$];
    m.reset();
    wires_low();
    // DM is writable in domains with IDC harts only.
    aw(0, 'h0, 32'h100);
    ar(0, 'h0, 32'h8000_0100);
    aw(2, 'h0, 32'h100);
    ar(2, 'h0, 32'h8000_0104);
    // Sources 5 Edge1, 6 Detached, 7 Level1 of the root, all to hart 0.
    aw(0, 'h14, 32'h4);
    aw(0, 'h18, 32'h1);
    aw(0, 'h1C, 32'h6);
    // Direct target: IPRIO WARL to 4 bits, 0 read back as 1.
    aw(0, 'h3014, 32'h0000_0003);
    ar(0, 'h3014, 32'h0000_0003);
    aw(0, 'h3018, 32'h0000_0035);
    ar(0, 'h3018, 32'h0000_0005);
    aw(0, 'h3018, 32'h0000_0010);
    ar(0, 'h3018, 32'h0000_0001);
    aw(0, 'h3018, 32'hFFFF_FF00);
    ar(0, 'h3018, 32'hFFFC_0001);
    aw(0, 'h3018, 32'h0000_0002);
    aw(0, 'h301C, 32'h0000_0002);
    aw(0, 'h1EDC, 32'd5);
    aw(0, 'h1EDC, 32'd6);
    aw(0, 'h1EDC, 32'd7);
    ar(0, 'h4018, 32'h0);
    // topi: lowest IPRIO wins, ties to the lowest source.
    m.wire_set(5, 1'b1);
    ar(0, 'h4018, 32'h0005_0003);
    aw(0, 'h1CDC, 32'd6);
    ar(0, 'h4018, 32'h0006_0002);
    m.wire_set(7, 1'b1);
    ar(0, 'h1C00, 32'hE0);
    ar(0, 'h4018, 32'h0006_0002);
    // ithreshold: 4 bits; excludes priorities at or above it when not 0.
    aw(0, 'h4008, 32'hFF);
    ar(0, 'h4008, 32'hF);
    aw(0, 'h4008, 32'h2);
    ar(0, 'h4018, 32'h0);
    ar(0, 'h401C, 32'h0);  // claimi with nothing above the threshold
    ar(0, 'h1C00, 32'hE0);
    aw(0, 'h4008, 32'h3);
    ar(0, 'h4018, 32'h0006_0002);
    aw(0, 'h4008, 32'h0);
    // The hand-off: eidelivery 0x40000000 of hart 0's machine file takes meip from the IDCs.
    chk("meip(0), eidelivery 0", 64'(m.meip(0)), 0);
    iwr(0, PrivM, 0, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    ireg(0, PrivM, 0, 12'h070, 64'h4000_0000);
    chk("meip(0), idelivery 0", 64'(m.meip(0)), 0);
    aw(0, 'h4000, 32'h1);
    chk("meip(0) from the IDC", 64'(m.meip(0)), 1);
    chk("seip(0)", 64'(m.seip(0)), 0);
    // 0x40000000 exists only in the M and S files of IDC harts; other values keep bit 0.
    iwr(4, PrivM, 0, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    ireg(4, PrivM, 0, 12'h070, 64'h0);
    iwr(0, PrivVs, 1, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    ireg(0, PrivVs, 1, 12'h070, 64'h0);
    iwr(3, PrivS, 0, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    ireg(3, PrivS, 0, 12'h070, 64'h4000_0000);
    iwr(3, PrivS, 0, 12'h070, CsrOpWrite, 64'h4000_0001, 64'h4000_0000);
    ireg(3, PrivS, 0, 12'h070, 64'h1);
    // claimi: returns topi and clears its pending bit; a level source re-pends while high.
    ar(0, 'h401C, 32'h0006_0002);
    ar(0, 'h4018, 32'h0007_0002);
    ar(0, 'h401C, 32'h0007_0002);
    ar(0, 'h1C00, 32'hA0);
    ar(0, 'h4018, 32'h0007_0002);
    m.wire_set(7, 1'b0);
    ar(0, 'h4018, 32'h0005_0003);
    ar(0, 'h401C, 32'h0005_0003);
    ar(0, 'h4018, 32'h0);
    chk("meip(0), nothing pending", 64'(m.meip(0)), 0);
    // iforce raises the line with topi 0; claimi returning 0 clears it.
    aw(0, 'h4004, 32'h3);
    ar(0, 'h4004, 32'h1);
    chk("meip(0), iforce", 64'(m.meip(0)), 1);
    ar(0, 'h401C, 32'h0);
    ar(0, 'h4004, 32'h0);
    chk("meip(0), iforce cleared", 64'(m.meip(0)), 0);
    // IE gates the line, not topi.
    aw(0, 'h4004, 32'h1);
    aw(0, 'h0, 32'h0);
    chk("meip(0), IE 0", 64'(m.meip(0)), 0);
    aw(0, 'h1CDC, 32'd6);
    ar(0, 'h4018, 32'h0006_0002);
    aw(0, 'h0, 32'h100);
    chk("meip(0), IE 1", 64'(m.meip(0)), 1);
    // In MSI mode the IDC has topi 0 and adds nothing to the line.
    aw(0, 'h0, 32'h4);
    ar(0, 'h4018, 32'h0);
    chk("meip(0), DM 1", 64'(m.meip(0)), 0);
    aw(0, 'h0, 32'h100);
    ar(0, 'h4018, 32'h0006_0002);
    // A target hart without an IDC in the domain is never a candidate.
    aw(0, 'h20, 32'h4);  // source 8 Edge1 to hart 4, IPRIO 1
    aw(0, 'h3020, 32'h0010_0001);
    aw(0, 'h1EDC, 32'd8);
    m.wire_set(8, 1'b1);
    ar(0, 'h1C00, 32'h140);
    ar(0, 'h4018, 32'h0006_0002);
    ar(0, 'h4098, 32'h0);
    // Hart 1's IDC sees only its own sources.
    aw(0, 'h24, 32'h1);  // source 9 Detached to hart 1, IPRIO 1
    aw(0, 'h3024, 32'h0004_0001);
    aw(0, 'h1EDC, 32'd9);
    aw(0, 'h1CDC, 32'd9);
    ar(0, 'h4038, 32'h0009_0001);
    ar(0, 'h4018, 32'h0006_0002);
    // A supervisor-level domain: S1's IDC of hart 2 drives seip(2) under eidelivery 0x40000000.
    aw(0, 'h28, 32'h400);
    aw(1, 'h28, 32'h1);
    aw(1, 'h0, 32'h100);
    aw(1, 'h3028, 32'h0008_0007);
    aw(1, 'h1EDC, 32'd10);
    aw(1, 'h1CDC, 32'd10);
    ar(1, 'h4058, 32'h000A_0007);
    ar(0, 'h4058, 32'h0);
    aw(1, 'h4040, 32'h1);
    chk("seip(2), eidelivery 0", 64'(m.seip(2)), 0);
    iwr(2, PrivS, 0, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    chk("seip(2) from S1's IDC", 64'(m.seip(2)), 1);
    chk("meip(2)", 64'(m.meip(2)), 0);
    // One 64-bit beat over topi and claimi: topi is read first, then claimi claims.
    m.aplic_read(dreg(1, 'h4058), Incr, 0, 3, rq, rd);
    chk("R of topi and claimi", rd[0], 64'h000A_0007_000A_0007);
    ar(1, 'h4058, 32'h0);
    chk("seip(2) after the claim", 64'(m.seip(2)), 0);
    // Direct mode: setipnum and in_clrip of a level source are ignored; edge sources clear.
    aw(0, 'h1CDC, 32'd7);  // Level1, input low: ignored
    aw(0, 'h1D00, 32'h180);  // clears edge source 8; ignored for level source 7
    ar(0, 'h1C00, 32'h240);
    m.wire_set(7, 1'b1);
    aw(0, 'h1D00, 32'h80);
    ar(0, 'h1C00, 32'h2C0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // The claim oracle, on port times given here
  // ---------------------------------------------------------------------------------------------
  task automatic t_oracle();
    esk_claim_oracle o;
    int unsigned     s;
    int unsigned     s2;
    string           why;
    // A set whose B precedes the claim is consumed; a second claim answering it is doubled.
    o = new(1'b0);
    s = o.set_accept(10);
    o.set_b(s, 20);
    chk("oracle: consumed", 64'(o.claim(30, 40, 1'b1, why)), 1);
    chk("oracle: doubled", 64'(o.claim(50, 60, 1'b1, why)), 0);
    // The same set not seen by the claim: lost.
    o = new(1'b0);
    s = o.set_accept(10);
    o.set_b(s, 20);
    chk("oracle: lost", 64'(o.claim(30, 40, 1'b0, why)), 0);
    chk("oracle: a reason is given", 64'(why != ""), 1);
    // A set inside the claim's window: either answer; not consumed means still pending.
    o = new(1'b0);
    s = o.set_accept(35);
    chk("oracle: window, not seen", 64'(o.claim(30, 40, 1'b0, why)), 1);
    o.set_b(s, 45);
    chk("oracle: window, left pending", 64'(o.final_state()), 1);
    o = new(1'b0);
    s = o.set_accept(35);
    chk("oracle: window, seen", 64'(o.claim(30, 40, 1'b1, why)), 1);
    o.set_b(s, 45);
    chk("oracle: window, consumed", 64'(o.final_state()), 0);
    // Two sets in the window, one claim answering: one of them may be left.
    o  = new(1'b0);
    s  = o.set_accept(32);
    s2 = o.set_accept(38);
    o.set_b(s2, 42);
    chk("oracle: two in the window", 64'(o.claim(30, 40, 1'b1, why)), 1);
    o.set_b(s, 50);
    chk("oracle: one may be left", 64'(o.final_state()), 2);
    chk("oracle: a second claim may answer it", 64'(o.claim(60, 70, 1'b1, why)), 1);
    chk("oracle: then nothing is left", 64'(o.final_state()), 0);
    // The erased set of a late Clear: accepted after the answer, then not seen.
    o = new(1'b1);
    chk("oracle: initial pending", 64'(o.claim(30, 40, 1'b1, why)), 1);
    s = o.set_accept(41);
    o.set_b(s, 50);
    chk("oracle: set after the answer pending", 64'(o.final_state()), 1);
    chk("oracle: erased set is lost", 64'(o.claim(60, 70, 1'b0, why)), 0);
    chk("oracle: violations counted", 64'(o.violations), 1);
    // Nothing pending at the start: a claim answering the identity is doubled.
    o = new(1'b0);
    chk("oracle: nothing to claim", 64'(o.claim(30, 40, 1'b1, why)), 0);
    chk("oracle: claim answering 0", 64'(o.claim(50, 60, 1'b0, why)), 1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bring-up: routing of guest indices, the IDC, the page's identification
  // ---------------------------------------------------------------------------------------------
  task automatic b_routing_idc();
    m.reset();
    msiaddr_bringup();
    cr('h004, 32'h0112_0102);  // 1 cluster, 1 IDC hart, 2 domains, 1 guest, 2 harts
    cr('h008, 32'h3020_003F);  // IprioBits 3, 32 sources, 63 identities
    cr('h00C, 32'h0000_2002);  // XLEN 32, 2 harts per cluster
    cr('h108, 32'h0);  // clctrl[1]: no such cluster
    // Domain 1 source 5 to hart 0 guest g: sLHXS = 1, so guests 2..7 are refused (2 and 3 would
    // land on hart 1, 4..7 outside the aperture); guest 1 reaches hart 0 guest 1.
    aw(0, 'h14, 32'h400);
    aw(1, 'h14, 32'h1);
    aw(1, 'h0, 32'h104);
    aw(1, 'h1EDC, 32'd5);
    aw(1, 'h3014, 32'h0000_2009);
    aw(1, 'h1CDC, 32'd5);
    for (int unsigned g = 3; g <= 7; g++) aw(1, 'h3014, 32'h0000_0009 | (g << 12));
    ar(1, 'h1C00, 32'h20);
    ireg(1, PrivS, 0, 12'h080, 64'h0);
    ireg(1, PrivVs, 1, 12'h080, 64'h0);
    chk("bring-up guests 2..7: no external MSI", 64'(m.ext_msis.size()), 0);
    cr('h040, 32'd6);
    cr('h044, 32'h0005_0101);
    aw(1, 'h3014, 32'h0000_1009);
    ar(1, 'h1C00, 32'h0);
    ireg(0, PrivVs, 1, 12'h080, 64'h200);
    // Hart index 3 of the root: refused.
    aw(0, 'h0, 32'h104);
    aw(0, 'h18, 32'h1);
    aw(0, 'h3018, 32'h000C_0004);
    aw(0, 'h1EDC, 32'd6);
    aw(0, 'h1CDC, 32'd6);
    ireg(1, PrivM, 0, 12'h080, 64'h0);
    cr('h040, 32'd7);
    // IDC of hart 0 in both domains; IPRIO and ithreshold hold 3 bits; hart 1 has no IDC.
    aw(1, 'h0, 32'h100);
    ar(1, 'h0, 32'h8000_0100);
    aw(1, 'h3014, 32'h0000_000F);
    ar(1, 'h3014, 32'h0000_0007);
    aw(1, 'h3014, 32'h0000_0008);
    ar(1, 'h3014, 32'h0000_0001);
    aw(1, 'h4008, 32'hFF);
    ar(1, 'h4008, 32'h7);
    aw(1, 'h4020, 32'h1);
    ar(1, 'h4020, 32'h0);
    aw(1, 'h1CDC, 32'd5);
    ar(1, 'h4018, 32'h0005_0001);
    iwr(1, PrivM, 0, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    ireg(1, PrivM, 0, 12'h070, 64'h0);
    iwr(0, PrivS, 0, 12'h070, CsrOpWrite, 64'h4000_0000, 64'h0);
    ireg(0, PrivS, 0, 12'h070, 64'h4000_0000);
    aw(1, 'h4000, 32'h1);
    chk("bring-up seip(0) from S1's IDC", 64'(m.seip(0)), 1);
    ar(1, 'h401C, 32'h0005_0001);
    chk("bring-up seip(0) after claimi", 64'(m.seip(0)), 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    errors = 0;
    checks = 0;
    m      = new(EskCfgTensorArray);
    @(posedge clk);
    t_imsic_files();
    @(posedge clk);
    t_xlen64();
    @(posedge clk);
    t_threshold_claim();
    @(posedge clk);
    t_guests();
    @(posedge clk);
    t_delegation();
    @(posedge clk);
    t_pending_rules();
    @(posedge clk);
    t_msi_delivery();
    @(posedge clk);
    t_route_check();
    @(posedge clk);
    t_genmsi();
    @(posedge clk);
    t_msiaddrcfg();
    @(posedge clk);
    t_aplic_bus();
    @(posedge clk);
    t_reset();
    @(posedge clk);
    t_routing();
    @(posedge clk);
    t_msierr();
    @(posedge clk);
    t_csp();
    @(posedge clk);
    t_idc();
    @(posedge clk);
    t_oracle();
    @(posedge clk);
    m = new(EskCfgBringUp);
    b_imsic_xlen32();
    @(posedge clk);
    b_aplic();
    @(posedge clk);
    b_routing_idc();
    @(posedge clk);
    $display("tb_esk_model: %0d checks, %0d mismatches", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d of %0d checks mismatched", errors, checks);
      $fatal(1, "tb_esk_model failed");
    end
  end

endmodule

`default_nettype wire
