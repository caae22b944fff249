// esk_claim_oracle: port-level judgement of the claims of one identity racing its sets.
//
// Function: for one identity of one interrupt file, takes the port times of every set (the
// aperture write's beat handshake, "accept", and its B) and of every claim (the CSR request
// handshake and the response handshake at the hart port, with whether the claim answered that
// identity) and checks the atomic claim rule of the register specification (topei, "a claim")
// and the architecture specification without any internal order of the design:
//   * a set whose B preceded a claim's request is consumed by that claim or an earlier one;
//   * a set accepted after a claim's answer reached the hart is not consumed by that claim;
//   * a set in between may be consumed or not, but is never lost and never doubled: a claim
//     that answers the identity needs a set that no earlier claim has consumed (else "doubled"),
//     and a claim that answers 0 while a set is certainly pending for it is "lost".
// Each set is consumed at most once: a claim that answers the identity takes as its reason the
// unconsumed set that could be pending for it with the earliest B (the interval choice that
// leaves the most for later claims), and consumes every set whose B preceded its request.
// Claims of one hart never overlap (one CSR access outstanding). Times are in any one unit.
// Use: new(pending_at_start); set_accept() returns a handle for set_b(); claim() returns 0 and a
// reason on a violation; final_state() gives the identity's expected pending state once every B
// has arrived: 0, 1, or 2 (either: a set lies in the last answering claim's window).
class esk_claim_oracle;

  typedef struct {
    longint unsigned accept;
    longint unsigned b;
    bit              b_seen;
    bit              used;    // consumed by a claim, or taken as a claim's reason
  } set_t;

  set_t            sets                                                                [$];
  bit              any_got;  // a claim has answered the identity
  longint unsigned last_got_rsp;  // the answer time of the last claim that answered it
  int unsigned     claims;
  int unsigned     violations;

  function new(bit pending_at_start);
    set_t s;
    any_got      = 1'b0;
    last_got_rsp = 0;
    claims       = 0;
    violations   = 0;
    if (pending_at_start) begin
      s.accept = 0;
      s.b      = 0;
      s.b_seen = 1'b1;
      s.used   = 1'b0;
      sets.push_back(s);
    end
  endfunction

  // A set of the identity was accepted at time t; returns its handle.
  function int unsigned set_accept(longint unsigned t);
    set_t s;
    s.accept = t;
    s.b      = 0;
    s.b_seen = 1'b0;
    s.used   = 1'b0;
    sets.push_back(s);
    return sets.size() - 1;
  endfunction

  // The B of set k arrived at time t.
  function void set_b(int unsigned k, longint unsigned t);
    sets[k].b      = t;
    sets[k].b_seen = 1'b1;
  endfunction

  function bit b_before(int unsigned k, longint unsigned t);
    return sets[k].b_seen && sets[k].b < t;
  endfunction

  // A claim requested at req and answered at rsp; got: it answered the identity. Returns 1 when
  // the answer is allowed; else 0 with the reason in why.
  function bit claim(longint unsigned req, longint unsigned rsp, bit got, output string why);
    int best;
    why = "";
    claims++;
    if (got) begin
      best = -1;
      foreach (sets[k]) begin
        if (!sets[k].used && sets[k].accept < rsp) begin
          if (best < 0 || !sets[best].b_seen || (sets[k].b_seen && sets[k].b < sets[best].b)) begin
            best = k;
          end
        end
      end
      if (best < 0) begin
        why = {
          "doubled: the claim answered the identity, but every set that could be pending ",
          "for it was consumed by an earlier claim"
        };
        violations++;
      end else begin
        sets[best].used = 1'b1;
      end
      foreach (sets[k]) if (b_before(k, req)) sets[k].used = 1'b1;
      any_got      = 1'b1;
      last_got_rsp = rsp;
      return best >= 0;
    end
    foreach (sets[k]) begin
      if (!sets[k].used && b_before(k, req) && (!any_got || sets[k].accept > last_got_rsp)) begin
        why = $sformatf(
            {
              "lost: the claim answered 0, but the set accepted at %0d (B at %0d) ",
              "came after the last claim's answer and before this request"
            },
            sets[k].accept,
            sets[k].b
        );
        violations++;
        foreach (sets[j]) if (b_before(j, req)) sets[j].used = 1'b1;
        return 1'b0;
      end
    end
    // Sets before this request that this claim did not see were consumed by earlier claims.
    foreach (sets[k]) if (b_before(k, req)) sets[k].used = 1'b1;
    return 1'b1;
  endfunction

  // Every B has arrived: 1 when a set accepted after the last answering claim is left, 0 when no
  // set is left, 2 when the only sets left lie in that claim's window (either).
  function int unsigned final_state();
    bit left_after;
    bit left_window;
    left_after  = 1'b0;
    left_window = 1'b0;
    foreach (sets[k]) begin
      if (!sets[k].used) begin
        if (!any_got || sets[k].accept > last_got_rsp) left_after = 1'b1;
        else left_window = 1'b1;
      end
    end
    if (left_after) return 1;
    if (left_window) return 2;
    return 0;
  endfunction

  function bit all_b_seen();
    foreach (sets[k]) if (!sets[k].b_seen) return 1'b0;
    return 1'b1;
  endfunction

endclass
