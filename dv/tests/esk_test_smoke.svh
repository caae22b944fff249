// esk_test_smoke: the first top-level test, on both configurations.
//
// Stimulus: for the first and the last hart, an MSI through the aperture to every file kind
// (machine, supervisor, the first and the last guest file), little- or big-endian at random,
// after opening the file (eidelivery 1, the identity enabled, hgeie for the guest); the lines
// rise; topei is read and claimed through the hart's CSR port; the lines fall; each page is
// read back. Then eithreshold NumIds on hart 0's machine file with an identity below it
// pending, claimed, and the threshold off again. Then one wired edge through the APLIC in MSI delivery mode: the root's msiaddrcfg
// aimed at the block's own files, the root domain IE and DM, source 1 Edge1 aimed at hart 0's
// machine file, a rising edge, the line rises, the claim returns the identity, the line falls.
// Checks (all against the reference model): every B, R and CSR response and every line level.
class esk_test_smoke extends esk_test_base;

  function new(esk_env env_in);
    super.new(env_in, "smoke");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
  endfunction

  virtual task body();
    int unsigned              harts[2];
    int unsigned              files[$];
    int unsigned              id;
    int unsigned              got;
    logic              [63:0] data;
    logic              [ 1:0] resp;
    logic              [31:0] v;
    esk_pkg::csr_rsp_t        rsp;
    harts[0] = 0;
    harts[1] = cfg.NumHarts - 1;
    files.push_back(esk_pkg::FileM);
    files.push_back(esk_pkg::FileS);
    files.push_back(esk_pkg::FileS + 1);
    if (cfg.NumGuests > 1) files.push_back(esk_pkg::FileS + cfg.NumGuests);
    foreach (harts[i]) begin
      foreach (files[j]) begin
        id = rand_id();
        open_file(harts[i], files[j], id);
        if (files[j] > esk_pkg::FileS) begin
          env.csr_access(harts[i], esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                         64'd1 << (files[j] - esk_pkg::FileS), rsp);
        end
        env.imsic_msi(harts[i], files[j], id, 1'(rnd(1)));
        env.check_lines();
        env.topei(harts[i], files[j], 1'b0, got);
        env.topei(harts[i], files[j], 1'b1, got);
        env.check_lines();
        env.topei(harts[i], files[j], 1'b0, got);
        env.imsic_read(env.file_addr(harts[i], files[j]), data, resp);
        if (files[j] > esk_pkg::FileS) begin
          env.csr_access(harts[i], esk_pkg::CsrOpRead, esk_pkg::CsrRegHgeip, esk_pkg::PrivM, 0, '0,
                         '0, rsp);
        end
      end
    end

    // eithreshold at its largest value, NumIds, on hart 0's machine file: an identity pending
    // there is below it and deliverable (the threshold masks identities at or above it only);
    // then the threshold off again.
    id = 1 + rnd(cfg.NumIds - 2);
    open_file(0, esk_pkg::FileM, id);
    env.ireg_write(0, esk_pkg::FileM, esk_pkg::IselEithreshold, 64'(cfg.NumIds));
    env.imsic_msi(0, esk_pkg::FileM, id, 1'b0);
    env.check_lines();
    env.topei(0, esk_pkg::FileM, 1'b1, got);
    env.ireg_write(0, esk_pkg::FileM, esk_pkg::IselEithreshold, 64'd0);
    env.check_lines();

    // One wired edge through the APLIC in MSI mode to a claim at hart 0.
    id = rand_id();
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, 1, esk_pkg::SmEdge1, 0, 0, id);
    open_file(0, esk_pkg::FileM, id);
    env.aplic_read(0, OffSourcecfg, v);
    env.aplic_read(0, OffTarget, v);
    env.wire_edge(1, 1'b1);
    env.wait_quiet();
    env.check_lines();
    env.aplic_read(0, OffSetip, v);
    env.topei(0, esk_pkg::FileM, 1'b1, got);
    env.check_lines();
    env.topei(0, esk_pkg::FileM, 1'b0, got);
    env.wire_set(1, 1'b0);
    env.wait_quiet();
  endtask

endclass
