// esk_test_port_base: the base of the directed tests that judge the block at its ports with
// oracles typed from the specification, with the scoreboard holding every port (no event goes
// to the reference model; own_ports() sets the holds, release_ports() ends them).
//
// Helpers: APLIC register writes and reads that must answer OKAY, the root's msiaddrcfg
// registers and the MSI address formula of the register specification (section "MSI address")
// over the values last written, eip of one identity in every file read at the hart ports, a
// Detached source of a domain aimed at a target, genmsi with Busy polled.
class esk_test_port_base extends esk_test_base;

  // The root's msiaddrcfg fields as this test last wrote them.
  longint unsigned m_ppn;
  longint unsigned s_ppn;
  int unsigned     lhxw;
  int unsigned     hhxw;
  int unsigned     hhxs;
  int unsigned     m_lhxs;
  int unsigned     s_lhxs;

  function new(esk_env env_in, string name_in);
    super.new(env_in, name_in);
  endfunction

  // Every port held: the test judges at the ports itself; the lines stay checked by the
  // scoreboard against the model, which sees no event (every file's eidelivery stays 0).
  function void own_ports();
    env.sb.hold_aplic            = 1'b1;
    env.sb.hold_imsic            = 1'b1;
    env.sb.hold_reads[PortAplic] = 1'b1;
    env.sb.hold_reads[PortImsic] = 1'b1;
    env.sb.hold_msi_out          = 1'b1;
    foreach (env.sb.hold_csr[h]) env.sb.hold_csr[h] = 1'b1;
  endfunction

  function void release_ports();
    env.sb.hold_aplic            = 1'b0;
    env.sb.hold_imsic            = 1'b0;
    env.sb.hold_reads[PortAplic] = 1'b0;
    env.sb.hold_reads[PortImsic] = 1'b0;
    env.sb.hold_msi_out          = 1'b0;
    foreach (env.sb.hold_csr[h]) env.sb.hold_csr[h] = 1'b0;
  endfunction

  // A register write that must answer OKAY (the scoreboard holds the APLIC port).
  task reg_wr(int unsigned d, int unsigned off, logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a = env.aplic_addr(d, off);
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    env.axi(PortAplic, it);
    if (it.bresp != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch(
          $sformatf("%s: APLIC write domain %0d offset 0x%04h: resp %0d", name, d, off, it.bresp));
    end
    env.sb.checks[ChkAxiB]++;
  endtask

  task reg_rd(int unsigned d, int unsigned off, output logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a  = env.aplic_addr(d, off);
    it = esk_axi_item::new_read(env.rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    env.axi(PortAplic, it);
    value = a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
    if (it.rresp[0] != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch($sformatf(
                      "%s: APLIC read domain %0d offset 0x%04h: resp %0d", name, d, off, it.rresp[0]
                      ));
    end
    env.sb.checks[ChkAxiR]++;
  endtask

  // The root's four msiaddrcfg registers (register specification, section "msiaddrcfg
  // registers"); mmsiaddrcfgh last.
  task msiaddr(longint unsigned mppn, longint unsigned sppn, int unsigned lw, int unsigned hw,
               int unsigned hs, int unsigned ml, int unsigned sl);
    m_ppn  = mppn;
    s_ppn  = sppn;
    lhxw   = lw;
    hhxw   = hw;
    hhxs   = hs;
    m_lhxs = ml;
    s_lhxs = sl;
    reg_wr(0, OffMmsiaddrcfg, 32'(mppn));
    reg_wr(0, OffSmsiaddrcfg, 32'(sppn));
    reg_wr(0, OffSmsiaddrcfgh, {9'd0, 3'(sl), 8'd0, 12'(sppn >> 32)});
    reg_wr(0, OffMmsiaddrcfgh, {3'd0, 5'(hs), 1'b0, 3'(ml), 1'b0, 3'(hw), 4'(lw), 12'(mppn >> 32)});
  endtask

  // The block's own files, as the register specification gives them for the configuration.
  task msiaddr_own();
    msiaddr(cfg.ImsicMBase >> 12, cfg.ImsicSBase >> 12, cfg.HartIdxBits, cfg.GroupBits,
            cfg.GroupShift, 0, esk_pkg::guest_sel_w(cfg));
  endtask

  // The MSI address of hart index h and guest g (register specification, section "MSI
  // address").
  function longint unsigned msi_addr(bit supervisor, int unsigned h, int unsigned g);
    longint unsigned hh;
    longint unsigned gg;
    hh = longint'(h) & ((64'd1 << lhxw) - 1);
    gg = (longint'(h) >> lhxw) & ((64'd1 << hhxw) - 1);
    if (!supervisor) return (m_ppn | (gg << (hhxs + 12)) | (hh << m_lhxs)) << 12;
    return (s_ppn | (gg << (hhxs + 12)) | (hh << s_lhxs) | longint'(g)) << 12;
  endfunction

  // eip bit eiid of every file of every hart, read at the ports (unchecked by the scoreboard).
  task files_with(int unsigned eiid, output int unsigned hits[$]);
    bit found[];
    found = new[cfg.NumHarts * files_per_hart()];
    // The guard process makes wait fork wait for these processes only, not for the agents'
    // processes, which are children of the test's process too.
    fork
      begin : guard
        for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
          fork
            automatic int unsigned hh = h;
            begin
              bit p;
              for (int unsigned f = 0; f < files_per_hart(); f++) begin
                eip_bit_unchecked(hh, f, eiid, p);
                found[hh*files_per_hart()+f] = p;
              end
            end
          join_none
        end
        wait fork;
      end
    join
    hits.delete();
    foreach (found[k]) if (found[k]) hits.push_back(k);
    env.sb.checks[ChkCsr] += cfg.NumHarts * files_per_hart();
  endtask

  // Clears eip bit eiid of file index k (hart * files per hart + file) at the port.
  task clear_eip(int unsigned k, int unsigned eiid);
    esk_pkg::csr_rsp_t rsp;
    int unsigned       h;
    int unsigned       f;
    h = k / files_per_hart();
    f = k % files_per_hart();
    env.csr_access(h, esk_pkg::CsrOpClear, esk_pkg::CsrRegIreg, esk_env::file_priv(f),
                   esk_env::file_vgein(f), ireg_sel(eiid, 1'b0), 64'd1 << ireg_bit(eiid), rsp);
  endtask

  // One source of domain d (0 root, 1 the first child) in Detached mode, enabled, aimed at
  // (hart index, guest, eiid).
  task config_source(int unsigned d, int unsigned src, int unsigned hart_index, int unsigned guest,
                     int unsigned eiid);
    if (d != 0) reg_wr(0, OffSourcecfg + 4 * (src - 1), 32'h400 | 32'(child_index(d)));
    reg_wr(d, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmDetached));
    reg_wr(d, OffTarget + 4 * (src - 1), msi_target(hart_index, guest, eiid));
    reg_wr(d, OffSetienum, 32'(src));
  endtask

  // genmsi of domain d, then Busy polled (at most 4000 fabric cycles).
  task genmsi(int unsigned d, int unsigned hart_index, int unsigned eiid);
    logic [31:0] v;
    bit          held;
    held                         = env.sb.hold_reads[PortAplic];
    env.sb.hold_reads[PortAplic] = 1'b1;
    reg_wr(d, OffGenmsi, {14'(hart_index), 7'd0, 11'(eiid)});
    for (int unsigned n = 0; n < 200; n++) begin
      reg_rd(d, OffGenmsi, v);
      if (!v[12]) break;
      env.wait_fabric(20);
    end
    env.sb.hold_reads[PortAplic] = held;
    if (v[12]) env.sb.mismatch($sformatf("%s: genmsi of domain %0d stays Busy", name, d));
  endtask

endclass
