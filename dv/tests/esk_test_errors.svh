// esk_test_errors: directed test of every error response and illegal access, on both
// configurations.
//
// Stimulus:
//   * IMSIC aperture: writes and reads to holes (a hart number at or above NumHarts, a guest
//     page above NumGuests, offsets between the hart and group fields, outside both regions)
//     as single beats and INCR bursts, and with WRAP, FIXED and reserved bursts (DECERR
//     whatever the burst type); WRAP, FIXED and the reserved burst encoding to mapped pages
//     (SLVERR, no effect), single beats and bursts; seteipnum with partial strobes, identity 0
//     and above NumIds (OKAY, no effect); reads of mapped pages with every size;
//   * APLIC slave: writes and reads below the base, above the last configured domain (DECERR,
//     also with WRAP, FIXED and the reserved encoding), WRAP, FIXED and reserved bursts to
//     every domain (SLVERR, no effect), INCR bursts from the end of a domain's first 4 KiB page
//     into the next one (SLVERR for the beats past the page, no effect);
//   * CSR port of the first and last hart: every reserved select around the implemented ones,
//     odd eip/eie selects (an error at XLEN 64), VS accesses with VGEIN 0, NumGuests + 1 and
//     63, privilege encoding 3, writes, sets and clears of hgeip, and hgeie writes of all ones;
//     hgeip reads and hgeie writes from S, from a guest and with encoding 3; mtopei and stopei
//     claims by csrrs and csrrc (nothing pending).
// After the traffic every file touched is read through the CSR port (no MSI took effect).
// Checks: every B, R and CSR response against the model.
class esk_test_errors extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "errors");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    watchdog_cycles = 1000000;
  endfunction

  // A write burst and a read burst of the shape given, to port p at addr.
  task both(esk_axi_port_e p, esk_pkg::axi_addr_t addr, logic [7:0] len, logic [2:0] size,
            logic [1:0] burst, logic [31:0] value = 32'd1);
    esk_axi_item it;
    it = esk_axi_item::new_write(env.rand_id(), addr, len, size, burst);
    it.fill_random_data();
    if (p == PortImsic) it.data[0] = {esk_model_pkg::bswap32(value), value};
    it.w_first = 1'(rnd(1));
    env.axi(p, it);
    it = esk_axi_item::new_read(env.rand_id(), addr, len, size, burst);
    env.axi(p, it);
  endtask

  virtual task body();
    esk_pkg::axi_addr_t        holes[$];
    esk_pkg::axi_addr_t        pages[$];
    esk_pkg::axi_addr_t        a;
    esk_pkg::csr_rsp_t         rsp;
    logic               [11:0] isels[$];
    logic               [ 1:0] resp;
    int unsigned               last;
    int unsigned               hs   [2];
    logic               [63:0] v;

    // Every file of hart 0 enabled for every identity and delivering, so that a wrong effect
    // shows in the lines too.
    for (int unsigned f = 0; f < files_per_hart(); f++) begin
      env.ireg_write(0, f, esk_pkg::IselEidelivery, 64'd1);
      enable_all_ids(0, f);
    end

    // Aperture holes
    holes.push_back(cfg.ImsicMBase - 64'h1000);
    holes.push_back(cfg.ImsicMBase + esk_pkg::imsic_region_span(cfg, 1'b0));
    holes.push_back(cfg.ImsicSBase + esk_pkg::imsic_region_span(cfg, 1'b1));
    holes.push_back(cfg.ImsicSBase - 64'h8);
    holes.push_back(64'h0);
    holes.push_back(64'hFFFF_FFFF_FFFF_F000);
    if ((cfg.NumGuests + 1) < (1 << esk_pkg::guest_sel_w(cfg))) begin
      holes.push_back(env.file_addr(0, esk_pkg::FileS + cfg.NumGuests) + 64'h1000);
    end
    if (cfg.GroupBits != 0) begin
      holes.push_back(cfg.ImsicMBase + (64'd1 << (cfg.HartIdxBits + 12)));
      holes.push_back(cfg.ImsicSBase + (64'd1 << (cfg.HartIdxBits + esk_pkg::guest_sel_w(cfg
                      ) + 12)));
    end
    if ((1 << (cfg.HartIdxBits + cfg.GroupBits)) > cfg.NumHarts) begin
      holes.push_back(env.file_addr(cfg.NumHarts, esk_pkg::FileM));
    end
    foreach (holes[k]) begin
      both(PortImsic, holes[k], 8'd0, 3'd3, esk_pkg::AxiBurstIncr);
      both(PortImsic, holes[k], 8'd3, 3'd2, esk_pkg::AxiBurstIncr);
      both(PortImsic, holes[k], 8'd3, 3'd3, esk_pkg::AxiBurstWrap);
      both(PortImsic, holes[k], 8'd1, 3'd2, esk_pkg::AxiBurstFixed);
      both(PortImsic, holes[k], 8'd0, 3'd3, 2'b11);  // reserved burst: DECERR, decoding first
    end

    // Mapped pages: WRAP, FIXED and reserved bursts; strobes and identities
    last = cfg.NumHarts - 1;
    pages.push_back(env.file_addr(0, esk_pkg::FileM));
    pages.push_back(env.file_addr(0, esk_pkg::FileS));
    pages.push_back(env.file_addr(0, esk_pkg::FileS + cfg.NumGuests));
    pages.push_back(env.file_addr(last, esk_pkg::FileM));
    foreach (pages[k]) begin
      both(PortImsic, pages[k], 8'd0, 3'd3, esk_pkg::AxiBurstWrap, 32'(rand_id()));
      both(PortImsic, pages[k], 8'd1, 3'd3, esk_pkg::AxiBurstWrap, 32'(rand_id()));
      both(PortImsic, pages[k], 8'd3, 3'd2, esk_pkg::AxiBurstWrap, 32'(rand_id()));
      both(PortImsic, pages[k], 8'd0, 3'd3, esk_pkg::AxiBurstFixed, 32'(rand_id()));
      both(PortImsic, pages[k], 8'd2, 3'd3, esk_pkg::AxiBurstFixed, 32'(rand_id()));
      both(PortImsic, pages[k], 8'd0, 3'd3, 2'b11, 32'(rand_id()));
      both(PortImsic, pages[k], 8'd7, 3'd3, esk_pkg::AxiBurstIncr, 32'd0);
      for (int unsigned sz = 0; sz < 4; sz++) begin
        a = pages[k] + 64'(8 * rnd(511)) + 64'(rnd(7) & ~((1 << sz) - 1));
        both(PortImsic, a, 8'd0, 3'(sz), esk_pkg::AxiBurstIncr, 32'(rand_id()));
      end
      env.imsic_write(pages[k], {32'd0, 32'(rand_id())}, 8'h07, resp);  // partial strobes
      env.imsic_write(pages[k], {32'd0, 32'(rand_id())}, 8'h0E, resp);
      env.imsic_write(pages[k], {esk_model_pkg::bswap32(32'(rand_id())), 32'd0}, 8'h70, resp);
      env.imsic_write(pages[k], {32'd0, 32'd0}, 8'hFF, resp);  // identity 0, both registers
      env.imsic_write(pages[k], {32'd0, 32'(cfg.NumIds + 1)}, 8'h0F, resp);
      env.imsic_write(pages[k], {32'd0, 32'hFFFF_FFFF}, 8'h0F, resp);
      env.imsic_write(pages[k], {32'd0, 32'h8000_0001}, 8'h0F, resp);  // whole value compared
      env.imsic_write(pages[k] + 8, {32'd0, 32'(rand_id())}, 8'h0F, resp);  // reserved word
    end
    env.wait_quiet();

    // APLIC: outside every domain, and WRAP, FIXED and reserved bursts inside
    both(PortAplic, cfg.AplicBase - 64'h8, 8'd0, 3'd3, esk_pkg::AxiBurstIncr);
    both(PortAplic, cfg.AplicBase - 64'h8, 8'd0, 3'd3, 2'b11);
    both(PortAplic, env.aplic_addr(cfg.NumDomains, 0), 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    both(PortAplic, env.aplic_addr(cfg.NumDomains, 32'h100), 8'd3, 3'd3, esk_pkg::AxiBurstWrap);
    both(PortAplic, env.aplic_addr(cfg.NumDomains, 32'h100), 8'd1, 3'd3, esk_pkg::AxiBurstFixed);
    both(PortAplic, env.aplic_addr(4, 32'h0), 8'd3, 3'd3, esk_pkg::AxiBurstIncr);
    both(PortAplic, 64'h0, 8'd0, 3'd3, esk_pkg::AxiBurstIncr);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      // INCR bursts from the last words of the region's first 4 KiB page (sourcecfg above
      // NumSources) into the next page: the beats past the page answer SLVERR, no effect.
      both(PortAplic, env.aplic_addr(d, 32'h0FF8), 8'd1, 3'd3, esk_pkg::AxiBurstIncr);
      both(PortAplic, env.aplic_addr(d, 32'h0FFC), 8'd2, 3'd2, esk_pkg::AxiBurstIncr);
      both(PortAplic, env.aplic_addr(d, 0), 8'd1, 3'd3, esk_pkg::AxiBurstWrap, 32'hFFFF_FFFF);
      both(PortAplic, env.aplic_addr(d, 32'h1C00), 8'd3, 3'd2, esk_pkg::AxiBurstWrap);
      both(PortAplic, env.aplic_addr(d, 0), 8'd0, 3'd3, esk_pkg::AxiBurstFixed);
      both(PortAplic, env.aplic_addr(d, 32'h1E00), 8'd3, 3'd3, esk_pkg::AxiBurstFixed);
      both(PortAplic, env.aplic_addr(d, 32'h0004), 8'd0, 3'd3, 2'b11);
      env.aplic_write(d, OffDomaincfg, 32'h0);
    end
    for (int unsigned d = 0; d < cfg.NumDomains; d++) read_region(d, 32'h0000, 32'h0040);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) read_region(d, 32'h1C00, 32'h1C10);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) read_region(d, 32'h1E00, 32'h1E10);

    // CSR: illegal selects, VGEIN, privilege and hgeip
    for (int unsigned s = 32'h60; s < 32'h80; s++) isels.push_back(12'(s));
    isels.push_back(12'h000);
    isels.push_back(12'h100);
    isels.push_back(12'h1FF);
    isels.push_back(12'hFFF);
    isels.push_back(12'h081);
    isels.push_back(12'h0C1);
    isels.push_back(12'h0BF);
    isels.push_back(12'h0FF);
    hs[0] = 0;
    hs[1] = last;
    foreach (hs[i]) begin
      foreach (isels[k]) begin
        env.csr_access(hs[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_pkg::PrivM, 0, isels[k],
                       '0, rsp);
        env.csr_access(hs[i], esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_pkg::PrivS, 0, isels[k],
                       '1, rsp);
      end
      foreach (isels[k]) begin
        if (isels[k] >= 12'h070 && isels[k] <= 12'h072) begin
          env.csr_access(hs[i], esk_pkg::CsrOpSet, esk_pkg::CsrRegIreg, esk_pkg::PrivVs, 1,
                         isels[k], '1, rsp);
        end
      end
      for (int unsigned vg = 0; vg < 64; vg += (vg < cfg.NumGuests + 2) ? 1 : 20) begin
        env.csr_access(hs[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_pkg::PrivVs, vg,
                       esk_pkg::IselEidelivery, '0, rsp);
        env.csr_access(hs[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, esk_pkg::PrivVs, vg, '0, '0,
                       rsp);
        env.csr_access(hs[i], esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::PrivVs, vg, '0,
                       '0, rsp);
      end
      env.csr_access(hs[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_pkg::esk_priv_e'(2'd3), 0,
                     esk_pkg::IselEidelivery, '0, rsp);
      env.csr_access(hs[i], esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, esk_pkg::esk_priv_e'(2'd3),
                     0, '0, '0, rsp);
      for (int unsigned op = 0; op < 4; op++) begin
        env.csr_access(hs[i], esk_pkg::esk_csr_op_e'(op), esk_pkg::CsrRegHgeip, esk_pkg::PrivM, 0,
                       '0, '1, rsp);
        env.csr_access(hs[i], esk_pkg::esk_csr_op_e'(op), esk_pkg::CsrRegHgeie,
                       esk_pkg::esk_priv_e'(op), op, '0, '1, rsp);
      end
      env.csr_access(hs[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0, '0,
                     rsp);
      // hgeip read and hgeie written from S, from a guest (VGEIN 1) and with encoding 3; mtopei
      // and stopei claimed by csrrs and csrrc (any write claims), with nothing pending here.
      for (int unsigned p = 1; p < 4; p++) begin
        env.csr_access(hs[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeip, esk_pkg::esk_priv_e'(p), 1,
                       '0, '0, rsp);
        env.csr_access(hs[i], esk_pkg::CsrOpWrite, esk_pkg::CsrRegHgeie, esk_pkg::esk_priv_e'(p), 1,
                       '0, '1, rsp);
      end
      env.csr_access(hs[i], esk_pkg::CsrOpSet, esk_pkg::CsrRegTopei, esk_pkg::PrivM, 0, '0, '1,
                     rsp);
      env.csr_access(hs[i], esk_pkg::CsrOpClear, esk_pkg::CsrRegTopei, esk_pkg::PrivS, 0, '0, '1,
                     rsp);
    end

    // No MSI above took effect: read every eip register of hart 0's files.
    for (int unsigned f = 0; f < files_per_hart(); f++) begin
      for (int unsigned k = 0; k < (cfg.NumIds + 1) / 32; k += (cfg.HartXlen == 64) ? 2 : 1) begin
        env.ireg_read(0, f, esk_pkg::IselEip0 + 12'(k), v);
      end
      env.ireg_read(last, f, esk_pkg::IselEip0, v);
    end
  endtask

endclass
