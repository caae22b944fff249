// esk_file_orders: the states one interrupt file may be in while the order of its sets and of a
// CSR access of its hart is open at the ports.
//
// Function: the caller (the scoreboard) decides from port times alone which sets of the file may
// lie on either side of a CSR access: a set (an aperture beat, or an internal message of the
// APLIC) is added at its acceptance and is "open" until set_done() (its B, or the bound of the
// APLIC path); an access runs from begin_access() (its request handshake) to its response. A set
// done before an access begins is applied before it; a set added after an access answered lies
// after it; any other set may lie on either side. Sets of one file commute with each other
// (seteipnum only sets a bit), so an order is fixed by the subset of open sets applied before
// the access. This class keeps every file state such an order can give, as candidates: each is
// the state with the sets certainly applied and the list of its sets still open. At a response,
// every candidate and every subset of its open sets that does not commute with the access is
// tried; only the states whose access answers as the block did survive (so the response and the
// state after it always come from one order), the sets done meanwhile are applied, and equal
// candidates merge. An order left open stays as several candidates until the next response of
// an access that depends on it (an eip read, a topei read or claim) tells them apart.
// Commuting: eie, eithreshold and eidelivery accesses and rejected selects commute with every
// set (the answer does not depend on eip, and a set then the write equals the write then the
// set); an eip access commutes with sets outside its XLEN bits; a topei access with sets of
// identities that are not deliverable (disabled, or at or above a nonzero eithreshold).
// Lines: while no access with an open order is outstanding, the file's line is determined when
// every candidate, with its open sets applied, has one level (the sets land before their B, so
// that is the level the line must reach, as for a file without open orders); while such an
// access is outstanding it is not determined. floor() is the lowest level over the candidates
// without their open sets (sets only add pending bits, so it is the lowest level of any order):
// the line may not fall while that is 1.
// Limits: at most MaxBranchSets non-commuting open sets per candidate and MaxCands candidates;
// beyond either, resolve() reports it (a check that could not be made is an error).
// Use: new(file); add_set(ids) returns a handle for set_done(); begin_access() returns 1 when the
// access is exact (no open set, one candidate): the caller applies it to rep() at once and, if
// exact_access() still holds at the response, compares the response itself and calls
// end_exact(); otherwise it calls resolve(). rep() is the first candidate's state (the one the
// caller's model holds after every call).
class esk_file_orders;

  localparam int unsigned MaxBranchSets = 10;
  localparam int unsigned MaxCands = 256;

  esk_file_cand cands[$];
  esk_file_cand pre[$];  // an exact access: the candidate before it
  esk_file_set sets[int unsigned];
  int unsigned next_h;
  bit acc_on;  // an access is outstanding
  bit acc_exact;  // it began with no open set and one candidate
  bit acc_broken;  // a set came while it was outstanding
  bit floor_after;  // floor() right after the last access, before later sets
  int unsigned events;  // sets added so far
  int unsigned branched;  // responses judged over more than one order
  int unsigned resolved;  // of those, responses that left one candidate

  function new(esk_imsic_file_model fm);
    reset(fm);
    branched = 0;
    resolved = 0;
  endfunction

  function void reset(esk_imsic_file_model fm);
    esk_file_cand c;
    c = new(fm);
    cands.delete();
    cands.push_back(c);
    pre.delete();
    sets.delete();
    next_h      = 1;
    acc_on      = 1'b0;
    acc_exact   = 1'b0;
    acc_broken  = 1'b0;
    floor_after = fm.line();
    events      = 0;
  endfunction

  function esk_imsic_file_model rep();
    return cands[0].st;
  endfunction

  // One candidate and no open set: the file's state is exact.
  function bit clean();
    return cands.size() == 1 && cands[0].open.size() == 0;
  endfunction

  function void apply(esk_imsic_file_model st, int unsigned h);
    foreach (sets[h].ids[j]) st.set_pending(32'(sets[h].ids[j]));
  endfunction

  // A set of the identities ids was accepted; returns its handle.
  function int unsigned add_set(int unsigned ids[$]);
    esk_file_set s;
    int unsigned h;
    s      = new;
    s.ids  = ids;
    s.done = 1'b0;
    h      = next_h;
    next_h++;
    sets[h] = s;
    events++;
    foreach (cands[k]) cands[k].open.push_back(h);
    if (acc_on && acc_exact) begin
      acc_broken = 1'b1;
      foreach (pre[k]) pre[k].open.push_back(h);
    end
    return h;
  endfunction

  // Set h has committed by now (its B, or the bound of its path): it is applied, or, while an
  // access is outstanding, applied after that access unless an order puts it before.
  function void set_done(int unsigned h);
    if (!sets.exists(h)) return;
    if (acc_on) begin
      sets[h].done = 1'b1;
      return;
    end
    commit(h);
  endfunction

  function void commit(int unsigned h);
    foreach (cands[k]) begin
      if (cands[k].has(h)) begin
        apply(cands[k].st, h);
        cands[k].drop(h);
      end
    end
    sets.delete(h);
    merge();
  endfunction

  function void commit_done();
    int unsigned hs[$];
    foreach (sets[h]) if (sets[h].done) hs.push_back(h);
    foreach (hs[k]) commit(hs[k]);
  endfunction

  // Every open set is applied (the order's tracking ends).
  function void commit_all();
    foreach (sets[h]) sets[h].done = 1'b1;
    commit_done();
  endfunction

  function void merge();
    for (int i = cands.size() - 1; i > 0; i--) begin
      for (int j = 0; j < i; j++) begin
        if (cands[j].same(cands[i])) begin
          cands.delete(i);
          break;
        end
      end
    end
  endfunction

  function bit begin_access();
    acc_on     = 1'b1;
    acc_exact  = clean();
    acc_broken = 1'b0;
    pre.delete();
    if (acc_exact) pre.push_back(cands[0].copy());
    return acc_exact;
  endfunction

  function bit exact_access();
    return acc_on && acc_exact && !acc_broken;
  endfunction

  // The exact access answered (the caller compared its response).
  function void end_exact();
    acc_on      = 1'b0;
    floor_after = cands[0].st.line();
    pre.delete();
  endfunction

  // Set h can be ordered either way around the access req without changing its answer or the
  // state after both.
  function bit commutes(esk_imsic_file_model st, esk_pkg::csr_req_t req, int unsigned h);
    int unsigned base;
    if (req.csr == esk_pkg::CsrRegTopei) begin
      foreach (sets[h].ids[j]) if (st.deliverable(sets[h].ids[j])) return 1'b0;
      return 1'b1;
    end
    if (req.csr != esk_pkg::CsrRegIreg || req.isel < MIselEip0 || req.isel > MIselEip63) begin
      return 1'b1;
    end
    base = 32 * 32'(req.isel[5:0]);
    foreach (sets[h].ids[j]) begin
      if (sets[h].ids[j] >= base && sets[h].ids[j] < base + st.xlen) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The access req answered rsp: keeps the candidates of every order that answers so. Returns 0
  // with the reason in why when no order does (all orders are kept then) or a limit was passed.
  function bit resolve(esk_pkg::csr_req_t req, esk_pkg::csr_rsp_t rsp, output string why);
    esk_file_cand        src     [$];
    esk_file_cand        out     [$];
    esk_file_cand        all     [$];
    esk_file_cand        c;
    int unsigned         nc      [$];
    esk_imsic_file_model st;
    esk_pkg::csr_rsp_t   r;
    bit                  ok;
    int unsigned         orders;
    string               answers;
    why     = "";
    ok      = 1'b1;
    orders  = 0;
    answers = "";
    if (acc_exact) src = pre;
    else src = cands;
    foreach (src[i]) begin
      nc.delete();
      foreach (src[i].open[k]) begin
        if (!commutes(src[i].st, req, src[i].open[k])) nc.push_back(src[i].open[k]);
      end
      if (nc.size() > MaxBranchSets) begin
        why = $sformatf("%0d open sets around one access, more than the %0d judged", nc.size(),
                        MaxBranchSets);
        ok = 1'b0;
        while (nc.size() > MaxBranchSets) void'(nc.pop_back());
      end
      for (int unsigned m = 0; m < (32'd1 << nc.size()); m++) begin
        st = src[i].st.clone();
        foreach (nc[j]) if (m[j]) apply(st, nc[j]);
        r = st.access(req);
        orders++;
        c      = new(st);
        c.open = src[i].open;
        foreach (nc[j]) if (m[j]) c.drop(nc[j]);
        all.push_back(c);
        if (r == rsp) out.push_back(c);
        else if (orders <= 4) answers = {answers, $sformatf(" 0x%0h/%0d", r.rdata, r.error)};
      end
    end
    if (orders > 1) branched++;
    if (out.size() == 0) begin
      why = $sformatf(
          "no order of the access and the sets open around it answers so (%0d orders; %s%s)",
          orders,
          "answers",
          answers
      );
      ok = 1'b0;
      out = all;
    end
    floor_after = 1'b1;
    foreach (out[k]) floor_after &= out[k].st.line();
    cands  = out;
    acc_on = 1'b0;
    pre.delete();
    merge();
    commit_done();
    if (orders > 1 && cands.size() == 1) resolved++;
    if (cands.size() > MaxCands) begin
      why = $sformatf("%0d candidate states, more than the %0d kept", cands.size(), MaxCands);
      ok  = 1'b0;
      while (cands.size() > MaxCands) void'(cands.pop_back());
    end
    return ok;
  endfunction

  // The line of candidate c once its open sets have landed.
  function bit line_with_open(esk_file_cand c);
    esk_imsic_file_model st;
    if (c.open.size() == 0) return c.st.line();
    st = c.st.clone();
    foreach (c.open[k]) apply(st, c.open[k]);
    return st.line();
  endfunction

  // No access with an open order is outstanding and every candidate's line, once its open sets
  // have landed (each before its B, as with no access around), has one level (returned in
  // level); 0 when the level depends on the order.
  function bit determined(output bit level);
    level = line_with_open(cands[0]);
    if (acc_on && !exact_access()) return 1'b0;
    foreach (cands[i]) begin
      if (i != 0 && line_with_open(cands[i]) != level) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The lowest line level over the candidates without their open sets.
  function bit floor();
    foreach (cands[i]) if (!cands[i].st.line()) return 1'b0;
    return 1'b1;
  endfunction

endclass
