// esk_imsic_file_model: one IMSIC interrupt file.
//
// Function: eip and eie bits of identities 0..NumIds (identity 0 is never pending or enabled),
// eidelivery (values 0 and 1, and 0x40000000 in a file that takes its line from an IDC),
// eithreshold (id_w bits), topei, the file's own interrupt line, the claim, and the
// indirect-register access of the hart CSR port at XLEN 32 or 64, by the register
// specification, section "Hart CSR port". eidelivery WARL: a written value of exactly
// 0x40000000 is kept where the file supports it (aplic_ok); any other value is kept as its bit 0.
class esk_imsic_file_model;

  int unsigned num_ids;
  int unsigned xlen;
  int unsigned thr_bits;  // id_w: implemented bits of eithreshold
  bit eip[];  // [0..num_ids]
  bit eie[];
  logic [31:0] eidelivery;
  int unsigned eithreshold;
  bit aplic_ok;  // eidelivery 0x40000000 is implemented (M and S file of an IDC hart)

  function new(int unsigned num_ids_in, int unsigned xlen_in, bit aplic_ok_in);
    num_ids  = num_ids_in;
    xlen     = xlen_in;
    aplic_ok = aplic_ok_in;
    thr_bits = $clog2(num_ids + 1);
    eip      = new[num_ids + 1];
    eie      = new[num_ids + 1];
    reset();
  endfunction

  function void reset();
    foreach (eip[i]) begin
      eip[i] = 1'b0;
      eie[i] = 1'b0;
    end
    eidelivery  = MEidelivOff;
    eithreshold = 0;
  endfunction

  // A copy of the file's state, and whether another file's state equals this one.
  function esk_imsic_file_model clone();
    esk_imsic_file_model c;
    c             = new(num_ids, xlen, aplic_ok);
    c.eip         = eip;
    c.eie         = eie;
    c.eidelivery  = eidelivery;
    c.eithreshold = eithreshold;
    return c;
  endfunction

  function bit same(esk_imsic_file_model o);
    if (eidelivery != o.eidelivery || eithreshold != o.eithreshold) return 1'b0;
    foreach (eip[i]) begin
      if (eip[i] != o.eip[i] || eie[i] != o.eie[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // seteipnum: a value of 0 or above NumIds is ignored.
  function void set_pending(logic [31:0] value);
    if (value >= 32'd1 && value <= 32'(num_ids)) eip[value] = 1'b1;
  endfunction

  // Lowest pending and enabled identity, 0 when none.
  function int unsigned top();
    for (int unsigned i = 1; i <= num_ids; i++) begin
      if (eip[i] && eie[i]) return i;
    end
    return 0;
  endfunction

  // Identity id is enabled and passes eithreshold: a set of it can change topei.
  function bit deliverable(int unsigned id);
    if (id < 1 || id > num_ids || !eie[id]) return 1'b0;
    return eithreshold == 0 || id < eithreshold;
  endfunction

  // top() filtered by eithreshold: passes when eithreshold is 0 or top < eithreshold.
  function int unsigned topei();
    int unsigned t;
    t = top();
    if (t != 0 && eithreshold != 0 && t >= eithreshold) return 0;
    return t;
  endfunction

  // The file's own line: eidelivery 1 and a topei. With eidelivery 0x40000000 the hart's line
  // comes from the IDCs instead (esk_aia_model).
  function bit line();
    return eidelivery == MEidelivOn && (topei() != 0);
  endfunction

  function bit aplic_direct();
    return eidelivery == MEidelivAplic;
  endfunction

  // The topei register's value: the identity in bits 26:16 and again in bits 10:0.
  function logic [63:0] topei_value();
    logic [10:0] t;
    t = 11'(topei());
    return {37'd0, t, 5'd0, t};
  endfunction

  // mtopei/stopei/vstopei access: returns the value before the access; any write op claims.
  function logic [63:0] topei_access(esk_pkg::esk_csr_op_e op);
    logic        [63:0] v;
    int unsigned        t;
    t = topei();
    v = topei_value();
    if (op != esk_pkg::CsrOpRead && t != 0) eip[t] = 1'b0;
    return v;
  endfunction

  // XLEN bits of eip (is_eie 0) or eie (is_eie 1) from identity base up; bits of identity 0 and
  // of identities above NumIds read zero.
  function logic [63:0] get_bits(bit is_eie, int unsigned base);
    logic        [63:0] v;
    int unsigned        id;
    v = '0;
    for (int unsigned j = 0; j < xlen; j++) begin
      id = base + j;
      if (id >= 1 && id <= num_ids) v[j] = is_eie ? eie[id] : eip[id];
    end
    return v;
  endfunction

  function void put_bits(bit is_eie, int unsigned base, logic [63:0] v);
    int unsigned id;
    for (int unsigned j = 0; j < xlen; j++) begin
      id = base + j;
      if (id >= 1 && id <= num_ids) begin
        if (is_eie) eie[id] = v[j];
        else eip[id] = v[j];
      end
    end
  endfunction

  // mireg/sireg/vsireg access of the register named by isel. Returns 1 (error, nothing changed,
  // rdata 0) for a reserved select or an odd eip/eie select at XLEN 64; otherwise rdata is the
  // value before the access. wdata holds XLEN bits in its low end (the caller has cleared the
  // upper half at XLEN 32).
  function bit ireg_access(esk_pkg::esk_csr_op_e op, logic [11:0] isel, logic [63:0] wdata,
                           output logic [63:0] rdata);
    logic        [63:0] old_value;
    logic        [63:0] new_value;
    int unsigned        k;
    bit                 is_eie;
    rdata = '0;
    if (isel == MIselEidelivery) begin
      old_value = 64'(eidelivery);
      new_value = csr_apply(op, old_value, wdata);
      if (op != esk_pkg::CsrOpRead) begin
        if (aplic_ok && new_value == 64'(MEidelivAplic)) eidelivery = MEidelivAplic;
        else eidelivery = 32'(new_value[0]);
      end
      rdata = old_value;
      return 1'b0;
    end
    if (isel == MIselEithreshold) begin
      old_value = 64'(eithreshold);
      new_value = csr_apply(op, old_value, wdata);
      if (op != esk_pkg::CsrOpRead) begin
        eithreshold = int'(new_value & ((64'd1 << thr_bits) - 64'd1));
      end
      rdata = old_value;
      return 1'b0;
    end
    if (isel >= MIselEip0 && isel <= MIselEie63) begin
      is_eie = (isel >= MIselEie0);
      k      = 32'(isel[5:0]);  // 0x80 + k and 0xC0 + k
      if (xlen == 64 && k[0]) return 1'b1;
      old_value = get_bits(is_eie, 32 * k);
      new_value = csr_apply(op, old_value, wdata);
      if (op != esk_pkg::CsrOpRead) put_bits(is_eie, 32 * k, new_value);
      rdata = old_value;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // One access of the hart CSR port to this file (mireg/sireg/vsireg or mtopei/stopei/vstopei,
  // the file already selected): at XLEN 32 the upper half of wdata is ignored and of rdata is
  // zero; an error answers rdata 0.
  function esk_pkg::csr_rsp_t access (esk_pkg::csr_req_t req);
    esk_pkg::csr_rsp_t        rsp;
    logic              [63:0] wdata;
    logic              [63:0] rdata;
    bit                       error;
    wdata = req.wdata;
    if (xlen == 32) wdata[63:32] = '0;
    rdata = '0;
    error = 1'b0;
    if (req.csr == esk_pkg::CsrRegIreg) error = ireg_access(req.op, req.isel, wdata, rdata);
    else rdata = topei_access(req.op);
    if (error) rdata = '0;
    if (xlen == 32) rdata[63:32] = '0;
    rsp.rdata = rdata;
    rsp.error = error;
    return rsp;
  endfunction

endclass
