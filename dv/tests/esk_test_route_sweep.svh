// esk_test_route_sweep: a bad MSI address configuration masks, never misroutes, also when the
// root's msiaddrcfg disagrees with the block's own aperture layout (architecture
// specification, section "APLIC-to-file message path"; register specification, section
// "Interpretations", MSI address and route check): a message whose formed address names one of
// the block's files is delivered only if that file is the one its target names (the hart of the
// Hart Index and, at the supervisor level, the file of the Guest Index), and is refused
// otherwise (routeerrcount, routeerrlast, the source held).
//
// The scoreboard holds no port: the reference model forms each address and routes it by that
// rule, and every line, CSR response (claims), APLIC and page read (routeerrcount and
// routeerrlast after every setting) and external write is compared with it. Every file of every
// hart delivers identity Eiid (eidelivery 1, the identity enabled), so a message that lands in a
// file the model does not name raises a line the model has low. Sweeps, from the ports:
//   * supervisor level: the first child domain's source, every sLHXS 0..7 (smsiaddrcfgh, the
//     other fields of the block's own layout) times hart index 0..15 times guest index 0..7,
//     1,024 target settings;
//   * machine level: a root source, every mLHXS 0..7 times hart index 0..15, 128 settings.
// Each setting writes the target, sets the source pending with setipnum, waits for the model's
// bounds, reads the page's route records, claims the identity in the file the model delivered
// it to (compared), and clears the source's pending bit (a refused source is held pending).
// Addresses that leave the aperture are external writes, answered OKAY and matched.
// Plusargs (to split the sweep over runs): +sweep_lhxs_lo=<l> and +sweep_lhxs_hi=<h> (default
// 0 and 7) bound the LHXS values of both sweeps; +sweep_s=0 or +sweep_m=0 leaves out a sweep.
class esk_test_route_sweep extends esk_test_ext_base;

  localparam int unsigned Eiid = 5;
  int unsigned lhxs_lo;
  int unsigned lhxs_hi;
  int unsigned do_s;
  int unsigned do_m;
  int unsigned settings;
  int unsigned refused;
  int unsigned delivered;
  int unsigned external;
  int unsigned differ;  // settings whose routeerrcount step at the port differs from the model's
  logic [31:0] last_count;

  function new(esk_env env_in);
    super.new(env_in, "route_sweep");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    // No external claim: at tensor-array every address of the sweep stays in the aperture (the
    // scoreboard still matches every external write that comes).
    watchdog_cycles = 8000000;
    lhxs_lo         = 0;
    lhxs_hi         = 7;
    do_s            = 1;
    do_m            = 1;
    void'($value$plusargs("sweep_lhxs_lo=%d", lhxs_lo));
    void'($value$plusargs("sweep_lhxs_hi=%d", lhxs_hi));
    void'($value$plusargs("sweep_s=%d", do_s));
    void'($value$plusargs("sweep_m=%d", do_m));
  endfunction

  // One setting of source src of domain d: its target (hart index, guest) and a message.
  task setting(int unsigned d, int unsigned src, int unsigned hart_index, int unsigned guest);
    int unsigned                               count0;
    int unsigned                               ext0;
    int unsigned                               id;
    logic                               [31:0] v;
    logic                               [31:0] last;  // routeerrlast (compared by the scoreboard)
    bit                                        hit;
    esk_model_pkg::esk_imsic_file_model        fm;
    count0 = env.sb.model.csp.route_count;
    ext0   = env.sb.checks[ChkMsiOut];
    env.aplic_write(d, OffTarget + 4 * (src - 1), msi_target(hart_index, guest, Eiid));
    env.aplic_write(d, OffSetipnum, 32'(src));
    env.wait_quiet(16);
    env.aplic_read(0, 32'(CspPage) + CspRouteErrLast, last);
    env.aplic_read(0, 32'(CspPage) + CspRouteErrCount, v);
    settings++;
    hit = 1'b0;
    // The settings whose refusal count at the port moved otherwise than the model's.
    if (v - last_count != env.sb.model.csp.route_count - count0) begin
      differ++;
      if (differ <= 12) begin
        $display(
            "TEST route_sweep: domain %0d hart index %0d guest %0d (msiaddrcfg LHXS %0d): %s", d,
            hart_index, guest, d == 0 ? m_lhxs : s_lhxs,
            (v == last_count) ? "not refused, the model refuses" : "refused, the model does not");
      end
    end
    last_count = v;
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) begin
        fm = env.sb.model.file_of(h, f);
        if (fm.eip[Eiid]) begin
          env.topei(h, f, 1'b1, id);
          hit = 1'b1;
        end
      end
    end
    if (hit) delivered++;
    else if (env.sb.model.csp.route_count != count0) refused++;
    else if (env.sb.checks[ChkMsiOut] != ext0) external++;
    env.aplic_write(d, OffClripnum, 32'(src));
  endtask

  virtual task body();
    int unsigned s_src;
    int unsigned m_src;
    domaincfg(0, 1'b1, 1'b1);
    domaincfg(1, 1'b1, 1'b1);
    msiaddr_own();
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      for (int unsigned f = 0; f < files_per_hart(); f++) open_file(h, f, Eiid);
    end
    settings  = 0;
    refused   = 0;
    delivered = 0;
    external  = 0;
    differ    = 0;
    env.aplic_read(0, 32'(CspPage) + CspRouteErrCount, last_count);
    s_src = take_src();
    m_src = take_src();
    ext_source(1, s_src, esk_pkg::SmDetached, 0, 0, Eiid);
    ext_source(0, m_src, esk_pkg::SmDetached, 0, 0, Eiid);
    for (int unsigned l = lhxs_lo; l <= lhxs_hi && do_s != 0; l++) begin
      msiaddr(cfg.ImsicMBase >> 12, cfg.ImsicSBase >> 12, cfg.HartIdxBits, cfg.GroupBits,
              cfg.GroupShift, 0, l);
      for (int unsigned h = 0; h < 16; h++) begin
        for (int unsigned g = 0; g < 8; g++) setting(1, s_src, h, g);
      end
    end
    for (int unsigned l = lhxs_lo; l <= lhxs_hi && do_m != 0; l++) begin
      msiaddr(cfg.ImsicMBase >> 12, cfg.ImsicSBase >> 12, cfg.HartIdxBits, cfg.GroupBits,
              cfg.GroupShift, l, esk_pkg::guest_sel_w(cfg));
      for (int unsigned h = 0; h < 16; h++) setting(0, m_src, h, 0);
    end
    $display("TEST route_sweep: %0d settings: %0d delivered, %0d refused, %0d external (model);",
             settings, delivered, refused, external);
    $display("TEST route_sweep: %0d settings refused or not otherwise than the model", differ);
    if (delivered == 0 || refused == 0) begin
      env.sb.mismatch($sformatf("%s: the sweep reached no delivery or no refusal", name));
    end
  endtask

endclass
