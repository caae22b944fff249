// esk_test_idc_base: helpers of the direct-delivery tests (IDCs, direct-mode domains, the
// eidelivery hand-off).
//
// Function: the IDC register offsets and the direct-mode target format as the register
// specification gives them (section "Interrupt delivery controllers (IDC)": one 32-byte
// structure per hart index h at 0x4000 + 32 * h; section "target[i]": Hart Index 31:18, IPRIO
// 7:0), the domains that can run in direct mode and their IDC harts (a domain whose hart set
// holds one of the harts 0..NumIdcHarts-1), source setup in direct mode, the lines at the hart
// port, and checks that compare a value read at a port with the value the specification gives
// for the test's own stimulus (a second oracle beside the scoreboard's reference model).
// Timing: every task returns when its transactions have completed at the block's ports.
class esk_test_idc_base extends esk_test_base;

  // IDC register byte offsets within one structure
  localparam int unsigned IdcIdelivery = 32'h00;
  localparam int unsigned IdcIforce = 32'h04;
  localparam int unsigned IdcIthreshold = 32'h08;
  localparam int unsigned IdcTopi = 32'h18;
  localparam int unsigned IdcClaimi = 32'h1C;
  localparam int unsigned IdcArea = 32'h4000;
  localparam int unsigned IdcStride = 32;
  localparam logic [31:0] EidelivAplic = 32'h4000_0000;

  int unsigned checks_done;  // checks of this test's own oracle

  function new(esk_env env_in, string name_in);
    super.new(env_in, name_in);
    checks_done = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration, from the specification's rules over the configuration struct
  // ---------------------------------------------------------------------------------------------
  function bit is_idc_hart(int unsigned d, int unsigned h);
    return d < cfg.NumDomains && h < cfg.NumIdcHarts && h < cfg.NumHarts && cfg.DomainHarts[d][h];
  endfunction

  function bit has_idc(int unsigned d);
    for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) if (is_idc_hart(d, h)) return 1'b1;
    return 1'b0;
  endfunction

  function bit is_machine(int unsigned d);
    return cfg.DomainIsMachine[d];
  endfunction

  function int unsigned iprio_max();
    return (32'd1 << cfg.IprioBits) - 1;
  endfunction

  // The IPRIO that a direct-mode target read shows for bits 7:0 written as p.
  function int unsigned iprio_of(int unsigned p);
    int unsigned v;
    v = p & iprio_max();
    return (v == 0) ? 1 : v;
  endfunction

  static function logic [31:0] direct_target(int unsigned hart_index, int unsigned iprio);
    return {14'(hart_index), 10'd0, 8'(iprio)};
  endfunction

  // topi / claimi value of source src with IPRIO p
  static function logic [31:0] topi_value(int unsigned src, int unsigned p);
    return {6'd0, 10'(src), 8'd0, 8'(p)};
  endfunction

  function int unsigned idc_off(int unsigned h, int unsigned r);
    return IdcArea + IdcStride * h + r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------------------------
  task idc_write(int unsigned d, int unsigned h, int unsigned r, logic [31:0] v);
    env.aplic_write(d, idc_off(h, r), v);
  endtask

  task idc_read(int unsigned d, int unsigned h, int unsigned r, output logic [31:0] v);
    env.aplic_read(d, idc_off(h, r), v);
  endtask

  // Reads register r and compares it with the value the specification gives.
  task idc_expect(int unsigned d, int unsigned h, int unsigned r, logic [31:0] exp, string what);
    logic [31:0] v;
    idc_read(d, h, r, v);
    expect_eq(v, exp, $sformatf("domain %0d IDC %0d offset 0x%02h (%s)", d, h, r, what));
  endtask

  task reg_expect(int unsigned d, int unsigned off, logic [31:0] exp, string what);
    logic [31:0] v;
    env.aplic_read(d, off, v);
    expect_eq(v, exp, $sformatf("domain %0d offset 0x%04h (%s)", d, off, what));
  endtask

  function void expect_eq(logic [31:0] got, logic [31:0] exp, string what);
    checks_done++;
    if (got !== exp) begin
      env.sb.mismatch($sformatf("%s: read 0x%08h, the specification gives 0x%08h", what, got, exp));
    end
  endfunction

  function void expect_bit(bit got, bit exp, string what);
    checks_done++;
    if (got !== exp)
      env.sb.mismatch($sformatf("%s is %0d, the specification gives %0d", what, got, exp));
  endfunction

  // eidelivery of hart h's machine (machine = 1) or supervisor file
  task eidelivery(int unsigned h, bit machine, logic [31:0] v);
    env.ireg_write(h, machine ? esk_pkg::FileM : esk_pkg::FileS, esk_pkg::IselEidelivery, 64'(v));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------------------------
  // Source src owned by domain d (delegated from the root when d is a child), mode sm, aimed at
  // hart index hart with IPRIO p in the direct-mode format (written while d has DM = 0), enabled.
  task direct_source(int unsigned d, int unsigned src, esk_pkg::esk_sm_e sm, int unsigned hart,
                     int unsigned p);
    if (d != 0) delegate(src, d);
    env.aplic_write(d, OffSourcecfg + 4 * (src - 1), 32'(sm));
    env.aplic_write(d, OffTarget + 4 * (src - 1), direct_target(hart, p));
    env.aplic_write(d, OffSetienum, 32'(src));
  endtask

  // Direct mode with IE 1 and every IDC of the domain delivering with no threshold.
  task direct_init(int unsigned d);
    domaincfg(d, 1'b1, 1'b0);
    for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
      if (is_idc_hart(d, h)) begin
        idc_write(d, h, IdcIdelivery, 32'd1);
        idc_write(d, h, IdcIthreshold, 32'd0);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------------------------
  function bit port_line(int unsigned h, bit machine);
    return machine ? env.lines_vifs[h].meip : env.lines_vifs[h].seip;
  endfunction

  // Every transaction answered and every line at the model's level.
  task settle();
    env.wait_quiet();
    env.check_lines();
  endtask

  // After settle: the hart's line at the port must be at the level the test's own stimulus gives.
  task line_expect(int unsigned h, bit machine, bit exp, string what);
    string line;
    line = machine ? "meip" : "seip";
    settle();
    expect_bit(port_line(h, machine), exp, $sformatf("hart %0d %s (%s)", h, line, what));
  endtask

  // Claims of the IDC until claimi reads 0 (at most limit); the sources in claim order.
  task claim_loop(int unsigned d, int unsigned h, output int unsigned srcs[$],
                  input int unsigned limit = 64);
    logic [31:0] v;
    srcs.delete();
    for (int unsigned n = 0; n < limit; n++) begin
      idc_read(d, h, IdcClaimi, v);
      if (v == 0) break;
      srcs.push_back(32'(v[25:16]));
    end
  endtask

endclass
