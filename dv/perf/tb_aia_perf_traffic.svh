// tb_aia_perf_traffic: traffic patterns of tb_aia_perf (included in its module body).
//
// +scenario=patterns (+pattern=<name>: that one only): for each pattern below, 10,000 writes
// from 8 AXI IDs offered back to back (+writes=<n>; for bursts, bursts until 10,000 W beats), B
// ready high, every B checked:
//   same_id_all_harts  one identity of the supervisor file of hart 0, 1, 2, ... in turn;
//   one_file           the supervisor file of hart 0, random identities;
//   one_id             one identity of the supervisor file of hart 0, repeated;
//   one_row_all_files  one row of identities in random files of hart 0;
//   bursts             random files, INCR bursts of 2 to 16 32-bit beats from offset 0:
//                      seteipnum_le, seteipnum_be, then words that ignore writes.
// util_<pattern>: W beats over the fabric cycles from the first edge with AW valid to the last
// W handshake edge, both counted (single beats: the same as writes); steady state (beats 64 to
// N-65) on W, and on AW for single beats, each at least 95%. Probes: up to 8 single writes, one
// per probe hart (1..8) to a file that the pattern never writes, spread over the stream;
// msi_to_meip_<pattern>: the probe's AW/W handshake edge (the later of the two) to the hart
// clock edge setting meip/seip at the hart port, in ps, against 6 F + 3 H; then the probe hart
// claims with the stream still running: claim_response_<pattern>, request handshake to the
// response edge at the hart port, in hart cycles, against 8. Every file is read back at the end.
//
// +scenario=claim_all: every hart's machine file holds identities a < b (one row, or b in a
// higher row: a rescan); a is broadcast (one write to every hart), then, while a stream of
// random writes to the other files runs, every hart claims in the same hart clock cycle
// (+same_hart_phase: all clusters at one phase) and reads topei in the next cycle.
// claim_response_all_harts: the worst hart's claim, in hart cycles, against 8;
// next_top_at_port_all_harts: the worst hart's claim response to its topei answer naming b, in
// ps, against 8 H + 12 F (the claim response and next-top targets: the read is answered once
// the next top identity is valid). util_claim_all: the stream's utilization, as above.
// All figures are taken at the ports; a probe or claim that does not come is a failure.

localparam int unsigned PatSameIdAllHarts = 0;
localparam int unsigned PatOneFile = 1;
localparam int unsigned PatOneId = 2;
localparam int unsigned PatOneRowAllFiles = 3;
localparam int unsigned PatBursts = 4;
localparam int unsigned NumPatterns = 5;
localparam int unsigned MaxProbes = 8;
localparam int unsigned SteadyMargin = 64;  // beats left out at each end of a steady state
localparam int unsigned MaxBurstBeats = 16;

function automatic string pat_name(int unsigned pat);
  case (pat)
    PatSameIdAllHarts: return "same_id_all_harts";
    PatOneFile:        return "one_file";
    PatOneId:          return "one_id";
    PatOneRowAllFiles: return "one_row_all_files";
    default:           return "bursts";
  endcase
endfunction

// The 6 F + 3 H bound of the MSI handshake to the hart port, in ps.
function automatic longint unsigned msi_port_bound_ps();
  return longint'(BoundMsiFabric) * FabricPsL + longint'(BoundMsiHart) * longint'(hart_ps);
endfunction

// A 32-bit value in the byte order of seteipnum_be.
function automatic logic [31:0] byte_swap32(logic [31:0] v);
  return {v[7:0], v[15:8], v[23:16], v[31:24]};
endfunction

// A claim (topei write) of file f of hart h, measured at the port: the answer must name id.
task automatic claim_port(input int unsigned h, input int unsigned f, input int unsigned id,
                          input string label, output int unsigned resp_h, output bit ok);
  logic [63:0] rdata;
  logic [63:0] expected;
  expected = (64'(id) << 16) | 64'(id);
  resp_h   = 0;
  csr(h, f, esk_pkg::CsrOpWrite, esk_pkg::CsrRegTopei, 12'h0, 64'h0, rdata);
  ok = ports[h].ok;
  if (!ok) return;
  if (rdata !== expected) begin
    fail($sformatf(
         "%s: claim of %s returned 0x%0h, expected 0x%0h", label, where_of(h, f), rdata, expected));
    ok = 1'b0;
  end
  eip_m[h][f][id] = 1'b0;
  resp_h          = int'((ports[h].t_rsp - ports[h].t_req) / longint'(hart_ps));
endtask

// Empties file f of hart h (eip and eie written 0), turns delivery on and enables id; its line
// at the port must be low.
task automatic prepare_file(int unsigned h, int unsigned f, int unsigned id, string label);
  for (int unsigned k = 0; k < RegsPerArray; k++) begin
    reg_access(1'b0, 1'b1, h, f, k, 64'h0);
    reg_access(1'b1, 1'b1, h, f, k, 64'h0);
  end
  eidelivery_on(h, f);
  eie_set(h, f, id);
endtask

// Utilization of the last stream of imsic over beats [0, n_beats): the overall figure, and the
// steady state on W and (single beats) on AW, enforced at tensor-array.
task automatic stream_util(string name, int unsigned n_writes, int unsigned n_beats, bit check_aw,
                           output real result);
  longint unsigned span;
  span   = (imsic.t_w[n_beats-1] - imsic.t_first_valid) / FabricPsL + 1;
  result = 100.0 * real'(n_beats) / real'(span);
  $display("perf: %s: %0d writes, %0d W beats in %0d fabric cycles", name, n_writes, n_beats, span);
  for (int unsigned chan = 0; chan < 2; chan++) begin
    longint unsigned cyc;
    longint unsigned stall;
    longint unsigned gap;
    int unsigned     lo;
    int unsigned     hi;
    real             rate;
    string           chan_name;
    if (chan == 0 && !check_aw) continue;
    chan_name = (chan == 0) ? "AW" : "W";
    lo = SteadyMargin;
    hi = ((chan == 0) ? n_writes : n_beats) - SteadyMargin - 1;
    stall = 0;
    cyc = ((chan == 0) ? imsic.t_aw[hi] - imsic.t_aw[lo] : imsic.t_w[hi] - imsic.t_w[lo]) /
        FabricPsL + 1;
    for (int unsigned i = lo; i < hi; i++) begin
      gap = ((chan == 0) ? imsic.t_aw[i+1] - imsic.t_aw[i] : imsic.t_w[i+1] - imsic.t_w[i]) /
          FabricPsL;
      if (gap - 1 > stall) stall = gap - 1;
    end
    rate = 100.0 * real'(hi - lo + 1) / real'(cyc);
    $display("perf: %s: steady state %s: %0d handshakes in %0d cycles (%.2f%%), longest stall %0d",
             name, chan_name, hi - lo + 1, cyc, rate, stall);
    if (rate < real'(BoundUtil)) begin
      if (Enforce) begin
        fail($sformatf(
             "%s: steady-state %s acceptance %.2f%%, target %0d%%", name, chan_name, rate, BoundUtil
             ));
      end else begin
        $display("note: %s steady state %s below the bound; not enforced at this configuration",
                 name, chan_name);
      end
    end
  end
endtask

// -------------------------------------------------------------------------------------------------
// Patterns
// -------------------------------------------------------------------------------------------------
int unsigned probe_hart[MaxProbes];
int unsigned probe_file[MaxProbes];
int unsigned probe_id[MaxProbes];
int unsigned probe_index[MaxProbes];  // the probe's write in the stream
longint unsigned probe_t_port[MaxProbes];
bit probe_seen[MaxProbes];
int unsigned probe_claim_h[MaxProbes];
bit probe_claim_ok[MaxProbes];

// Watches probe k's line at its hart port, claims the probe's identity once it is high and
// waits for the line to fall. lim_h bounds the first wait in hart cycles.
task automatic probe_watch(int unsigned k, int unsigned lim_h, string name);
  longint unsigned t_low;
  bit              low_seen;
  bit              supervisor;
  supervisor = probe_file[k] == 1;
  ports[probe_hart[k]].wait_line(supervisor, 1'b1, lim_h, probe_t_port[k], probe_seen[k]);
  if (!probe_seen[k]) return;
  claim_port(probe_hart[k], probe_file[k], probe_id[k], name, probe_claim_h[k], probe_claim_ok[k]);
  ports[probe_hart[k]].wait_line(supervisor, 1'b0, Limit, t_low, low_seen);
  if (!low_seen) begin
    fail($sformatf(
         "%s: line of %s still high after its claim", name, where_of(probe_hart[k], probe_file[k])
         ));
  end
endtask

// A file the bursts pattern may write: any but a probe's.
function automatic bit is_probe_file(int unsigned h, int unsigned f, int unsigned num_probes);
  for (int unsigned k = 0; k < num_probes; k++) begin
    if (probe_hart[k] == h && probe_file[k] == f) return 1'b1;
  end
  return 1'b0;
endfunction

// An identity of row r, 1..NumIds.
function automatic int unsigned id_in_row(int unsigned r);
  int unsigned v;
  v = r * 64 + $urandom_range(63);
  if (v == 0) v = 1;
  if (v > NumIds) v = NumIds;
  return v;
endfunction

task automatic run_pattern(int unsigned pat, output real util_out, output bit util_ok,
                           output longint unsigned worst_msi_ps, output int unsigned worst_claim_h,
                           output int unsigned n_probe_ok);
  string              name;
  int unsigned        num;
  int unsigned        num_probes;
  int unsigned        fixed_id;
  int unsigned        fixed_row;
  int unsigned        n_entries;
  int unsigned        n_beats;
  int unsigned        lim_h;
  int unsigned        next_probe;
  esk_pkg::axi_addr_t addr_q     [        $];
  int unsigned        len_q      [        $];
  esk_pkg::axi_id_t   id_q       [        $];
  esk_pkg::axi_data_t data_q     [        $];
  esk_pkg::axi_strb_t strb_q     [        $];
  esk_pkg::axi_addr_t addr       [       ];
  int unsigned        len        [       ];
  esk_pkg::axi_id_t   id         [       ];
  esk_pkg::axi_data_t data       [       ];
  esk_pkg::axi_strb_t strb       [       ];
  int unsigned        probe_pos  [MaxProbes];
  name          = pat_name(pat);
  util_out      = 0.0;
  util_ok       = 1'b0;
  worst_msi_ps  = 0;
  worst_claim_h = 0;
  n_probe_ok    = 0;
  if (!$value$plusargs("writes=%d", num)) num = 10000;
  if (num < 4 * SteadyMargin) num = 4 * SteadyMargin;
  num_probes = (NumHarts - 1 < MaxProbes) ? NumHarts - 1 : MaxProbes;
  fixed_id   = 1 + $urandom_range(NumIds - 1);
  fixed_row  = $urandom_range(NumIds / 64);
  // Probes: hart k + 1, a file the pattern does not write (the machine file where the pattern
  // writes every hart's supervisor file), an identity enabled in an emptied file.
  for (int unsigned k = 0; k < num_probes; k++) begin
    probe_hart[k]     = k + 1;
    probe_file[k]     = (pat == PatSameIdAllHarts) ? 0 : k % 2;
    probe_id[k]       = 1 + $urandom_range(NumIds - 1);
    probe_seen[k]     = 1'b0;
    probe_claim_ok[k] = 1'b0;
    probe_claim_h[k]  = 0;
    prepare_file(probe_hart[k], probe_file[k], probe_id[k], name);
  end
  fabric_cycles(20);
  for (int unsigned k = 0; k < num_probes; k++) begin
    if (ports[probe_hart[k]].line(probe_file[k] == 1) !== 1'b0) begin
      fail($sformatf(
           "%s: probe file %s has its line high before the stream",
           name,
           where_of(
               probe_hart[k], probe_file[k]
           )
           ));
    end
  end
  // The pattern's writes: single beats, or bursts until num beats.
  n_entries = 0;
  n_beats   = 0;
  while ((pat == PatBursts) ? n_beats < num : n_entries < num) begin
    int unsigned h;
    int unsigned f;
    int unsigned ident;
    h     = 0;
    f     = 1;
    ident = fixed_id;
    case (pat)
      PatSameIdAllHarts: h = n_entries % NumHarts;
      PatOneFile:        ident = 1 + $urandom_range(NumIds - 1);
      PatOneRowAllFiles: begin
        f     = $urandom_range(FilesPerHart - 1);
        ident = id_in_row(fixed_row);
      end
      PatBursts: begin
        do begin
          h = $urandom_range(NumHarts - 1);
          f = $urandom_range(FilesPerHart - 1);
        end while (is_probe_file(
            h, f, num_probes
        ));
        ident = 1 + $urandom_range(NumIds - 1);
      end
      default:           ;
    endcase
    addr_q.push_back(file_addr(h, f));
    id_q.push_back(8'($urandom_range(7)));
    eip_m[h][f][ident] = 1'b1;
    if (pat != PatBursts) begin
      len_q.push_back(0);
      data_q.push_back(64'(ident));
      strb_q.push_back(8'h0F);
      n_beats++;
    end else begin
      int unsigned beats;
      int unsigned ident_be;
      beats                 = $urandom_range(2, MaxBurstBeats);
      ident_be              = 1 + $urandom_range(NumIds - 1);
      eip_m[h][f][ident_be] = 1'b1;
      len_q.push_back(beats - 1);
      for (int unsigned j = 0; j < beats; j++) begin
        logic [31:0] word;
        // Beat j is the word at offset 4 j: 0 seteipnum_le, 1 seteipnum_be, then words that
        // ignore writes (random data).
        if (j == 0) word = 32'(ident);
        else if (j == 1) word = byte_swap32(32'(ident_be));
        else word = $urandom;
        data_q.push_back((j % 2 == 0) ? {$urandom, word} : {word, $urandom});
        strb_q.push_back((j % 2 == 0) ? 8'h0F : 8'hF0);
      end
      n_beats += beats;
    end
    n_entries++;
  end
  // The probes, spread over the stream.
  for (int unsigned k = 0; k < num_probes; k++) begin
    probe_pos[k] = (n_entries * (k + 1)) / (num_probes + 1);
  end
  begin
    // Merge the pattern's writes and the probes into the arrays of the stream.
    int unsigned n_all;
    int unsigned src_beat;
    int unsigned w;
    int unsigned b;
    n_all      = n_entries + num_probes;
    addr       = new[n_all];
    len        = new[n_all];
    id         = new[n_all];
    data       = new[n_beats + num_probes];
    strb       = new[n_beats + num_probes];
    next_probe = 0;
    src_beat   = 0;
    w          = 0;
    b          = 0;
    for (int unsigned i = 0; i <= n_entries; i++) begin
      while (next_probe < num_probes && probe_pos[next_probe] == i) begin
        int unsigned k;
        k                                                = next_probe;
        probe_index[k]                                   = w;
        addr[w]                                          = file_addr(probe_hart[k], probe_file[k]);
        len[w]                                           = 0;
        id[w]                                            = 8'($urandom_range(7));
        data[b]                                          = 64'(probe_id[k]);
        strb[b]                                          = 8'h0F;
        eip_m[probe_hart[k]][probe_file[k]][probe_id[k]] = 1'b1;
        w++;
        b++;
        next_probe++;
      end
      if (i == n_entries) break;
      addr[w] = addr_q[i];
      len[w]  = len_q[i];
      id[w]   = id_q[i];
      for (int unsigned j = 0; j <= len_q[i]; j++) begin
        data[b] = data_q[src_beat];
        strb[b] = strb_q[src_beat];
        src_beat++;
        b++;
      end
      w++;
    end
  end
  fabric_cycles(50);
  lim_h = int'((longint'(n_beats) * 4 + 8000) * FabricPsL / longint'(hart_ps));
  for (int unsigned k = 0; k < num_probes; k++) begin
    automatic int unsigned kk = k;
    fork
      probe_watch(kk, lim_h, name);
    join_none
  end
  imsic.stream_bursts(addr, len, id, 3'd2, data, strb, Limit);
  wait fork;
  if (imsic.abort) begin
    fail($sformatf(
         "%s: the write stream stalled (%0d B responses of %0d)", name, imsic.n_b, addr.size()));
    return;
  end
  if (imsic.n_b != addr.size() || imsic.n_b_bad != 0) begin
    fail($sformatf(
         "%s: %0d B responses of %0d, %0d not OKAY or on an ID with no write outstanding",
         name,
         imsic.n_b,
         addr.size(),
         imsic.n_b_bad
         ));
  end
  stream_util(name, addr.size(), data.size(), pat != PatBursts, util_out);
  util_ok = 1'b1;
  for (int unsigned k = 0; k < num_probes; k++) begin
    longint unsigned t_hs;
    int unsigned     i;
    i    = probe_index[k];
    t_hs = (imsic.t_aw[i] > imsic.t_w_last[i]) ? imsic.t_aw[i] : imsic.t_w_last[i];
    if (!probe_seen[k]) begin
      fail($sformatf(
           "%s: probe %0d (%s identity %0d): line never raised at the port",
           name,
           k,
           where_of(
               probe_hart[k], probe_file[k]
           ),
           probe_id[k]
           ));
    end else if (probe_t_port[k] < t_hs) begin
      fail($sformatf("%s: probe %0d: line raised before its write's handshake", name, k));
    end else begin
      longint unsigned ps;
      ps = probe_t_port[k] - t_hs;
      if (ps > worst_msi_ps) worst_msi_ps = ps;
      $display("perf: %s: probe %0d (%s identity %0d, write %0d): msi_to_meip %0d ps", name, k,
               where_of(probe_hart[k], probe_file[k]), probe_id[k], i, ps);
      if (probe_claim_ok[k]) begin
        worst_claim_h = max_u(worst_claim_h, probe_claim_h[k]);
        n_probe_ok++;
        $display("perf: %s: probe %0d: claim_response %0d hart cycles", name, k, probe_claim_h[k]);
      end else begin
        fail($sformatf("%s: probe %0d: claim not answered with its identity", name, k));
      end
    end
  end
  fabric_cycles(100);
  readback();
endtask

task automatic run_patterns();
  real             util_p   [NumPatterns];
  bit              util_ok_p[NumPatterns];
  longint unsigned msi_p    [NumPatterns];
  int unsigned     claim_p  [NumPatterns];
  int unsigned     n_probe_p[NumPatterns];
  string           only;
  bit              any;
  if (!$value$plusargs("pattern=%s", only)) only = "";
  any = 1'b0;
  for (int unsigned p = 0; p < NumPatterns; p++) begin
    if (only != "" && only != pat_name(p)) continue;
    any = 1'b1;
    run_pattern(p, util_p[p], util_ok_p[p], msi_p[p], claim_p[p], n_probe_p[p]);
  end
  if (!any) fail($sformatf("unknown +pattern=%s", only));
  for (int unsigned p = 0; p < NumPatterns; p++) begin
    string name;
    name = pat_name(p);
    if (only != "" && only != name) continue;
    report_util({"util_", name}, util_ok_p[p], util_p[p]);
    report_ps({"msi_to_meip_", name}, n_probe_p[p], msi_p[p], msi_port_bound_ps(), "6 F + 3 H");
    report_latency({"claim_response_", name}, n_probe_p[p], claim_p[p], BoundClaim);
  end
endtask

// -------------------------------------------------------------------------------------------------
// Every hart claiming in one cycle
// -------------------------------------------------------------------------------------------------
int unsigned all_claim_h[NumHarts];
longint unsigned all_t_req[NumHarts];
longint unsigned all_next_ps[NumHarts];
bit all_ok[NumHarts];

// Hart h claims a (its answer measured), reads topei in the next hart cycle (it must name b),
// then claims b.
task automatic claim_all_hart(int unsigned h, int unsigned a, int unsigned b, string label);
  logic            [63:0] rdata;
  longint unsigned        t_claim_rsp;
  int unsigned            resp_h;
  bit                     ok;
  all_ok[h] = 1'b0;
  claim_port(h, 0, a, label, all_claim_h[h], ok);
  all_t_req[h] = ports[h].t_req;
  if (!ok) return;
  t_claim_rsp = ports[h].t_rsp;
  csr(h, 0, esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei, 12'h0, 64'h0, rdata);
  if (!ports[h].ok) return;
  if (rdata !== ((64'(b) << 16) | 64'(b))) begin
    fail($sformatf(
         "%s: topei of %s after the claim reads 0x%0h, expected identity %0d",
         label,
         where_of(
             h, 0
         ),
         rdata,
         b
         ));
    return;
  end
  all_next_ps[h] = ports[h].t_rsp - t_claim_rsp;
  claim_port(h, 0, b, label, resp_h, ok);
  all_ok[h] = ok;
endtask

task automatic run_claim_all_round(int unsigned round, output int unsigned worst_h,
                                   output int unsigned best_h, output longint unsigned worst_next,
                                   output bit done, output real util_out);
  string              label;
  int unsigned        a;
  int unsigned        b;
  int unsigned        num;
  esk_pkg::axi_addr_t addr  [];
  esk_pkg::axi_data_t data  [];
  esk_pkg::axi_id_t   id    [];
  label      = $sformatf("claim_all round %0d", round);
  worst_h    = 0;
  best_h     = 0;
  worst_next = 0;
  done       = 1'b0;
  util_out   = 0.0;
  if (!$value$plusargs("claim_writes=%d", num)) num = 3000;
  if (num < 4 * SteadyMargin) num = 4 * SteadyMargin;
  // a and b in one row, or (files of more than one row, odd rounds) b in a higher row.
  if (round % 2 == 0 || NumIds < 128) begin
    int unsigned row;
    row = $urandom_range(NumIds / 64);
    a   = row * 64 + $urandom_range(62);
    if (a == 0) a = 1;
    if (a >= NumIds) a = NumIds - 1;
    b = a + 1 + $urandom_range(62 - (a % 64));
    if (b > NumIds) b = NumIds;
  end else begin
    a = 1 + $urandom_range(NumIds - 65);
    b = ((a / 64) + 1) * 64 + $urandom_range(63);
    if (b > NumIds) b = NumIds;
  end
  for (int unsigned h = 0; h < NumHarts; h++) begin
    automatic int unsigned hh = h;
    fork
      begin
        prepare_file(hh, 0, a, label);
        eie_set(hh, 0, b);
      end
    join_none
  end
  wait fork;
  fabric_cycles(20);
  for (int unsigned h = 0; h < NumHarts; h++) begin
    if (ports[h].line(1'b0) !== 1'b0) fail($sformatf("%s: meip of hart %0d high", label, h));
  end
  // The broadcast of a, then b to every hart.
  for (int unsigned h = 0; h < NumHarts; h++) begin
    longint unsigned t_dummy;
    msi_write(h, 0, a, t_dummy);
  end
  for (int unsigned h = 0; h < NumHarts; h++) begin
    longint unsigned t_dummy;
    msi_write(h, 0, b, t_dummy);
  end
  fabric_cycles(40);
  for (int unsigned h = 0; h < NumHarts; h++) begin
    if (ports[h].line(1'b0) !== 1'b1) begin
      fail($sformatf("%s: meip of hart %0d low after the broadcast", label, h));
      return;
    end
  end
  // The load: random writes to every file but the machine files.
  addr = new[num];
  data = new[num];
  id   = new[num];
  for (int unsigned i = 0; i < num; i++) begin
    int unsigned h;
    int unsigned f;
    int unsigned ident;
    h                  = $urandom_range(NumHarts - 1);
    f                  = 1 + $urandom_range(FilesPerHart - 2);
    ident              = 1 + $urandom_range(NumIds - 1);
    addr[i]            = file_addr(h, f);
    data[i]            = 64'(ident);
    id[i]              = 8'($urandom_range(7));
    eip_m[h][f][ident] = 1'b1;
  end
  for (int unsigned h = 0; h < NumHarts; h++) all_ok[h] = 1'b0;
  fork
    imsic.stream(addr, data, id, 8'h0F, 3'd2, Limit);
    begin
      fabric_cycles(300 + $urandom_range(100));
      @(posedge clk_hart[0]);
      for (int unsigned h = 0; h < NumHarts; h++) begin
        automatic int unsigned hh = h;
        fork
          claim_all_hart(hh, a, b, label);
        join_none
      end
      wait fork;
    end
  join
  if (imsic.abort || imsic.n_b != num || imsic.n_b_bad != 0) begin
    fail($sformatf(
         "%s: the load stream: %0d B responses of %0d, %0d bad, stalled %0b",
         label,
         imsic.n_b,
         num,
         imsic.n_b_bad,
         imsic.abort
         ));
    return;
  end
  stream_util(label, num, num, 1'b1, util_out);
  for (int unsigned h = 0; h < NumHarts; h++) begin
    if (!all_ok[h]) begin
      fail($sformatf("%s: hart %0d: the claims did not complete", label, h));
      return;
    end
    if (all_t_req[h] != all_t_req[0]) begin
      fail($sformatf(
           "%s: hart %0d's claim handshake is %0d ps from hart 0's: not one cycle",
           label,
           h,
           longint'(all_t_req[h]) - longint'(all_t_req[0])
           ));
      return;
    end
  end
  best_h = all_claim_h[0];
  for (int unsigned h = 0; h < NumHarts; h++) begin
    worst_h = max_u(worst_h, all_claim_h[h]);
    if (all_claim_h[h] < best_h) best_h = all_claim_h[h];
    if (all_next_ps[h] > worst_next) worst_next = all_next_ps[h];
    $display("perf: %s: hart %0d: claim_response %0d hart cycles, next top at the port %0d ps",
             label, h, all_claim_h[h], all_next_ps[h]);
  end
  $display("perf: %s: identities %0d then %0d (%s): claim response %0d to %0d hart cycles, %s",
           label, a, b, (a / 64 == b / 64) ? string'("same row") : string'("other row"), best_h,
           worst_h, $sformatf("next top at the port at most %0d ps", worst_next));
  fabric_cycles(40);
  for (int unsigned h = 0; h < NumHarts; h++) begin
    if (ports[h].line(1'b0) !== 1'b0) fail($sformatf("%s: meip of hart %0d still high", label, h));
  end
  done = 1'b1;
  readback();
endtask

task automatic run_claim_all();
  int unsigned     rounds;
  int unsigned     worst_h;
  int unsigned     best_round_h;
  longint unsigned worst_next;
  int unsigned     n_done;
  real             worst_util;
  if (!$value$plusargs("claim_rounds=%d", rounds)) rounds = 4;
  worst_h      = 0;
  best_round_h = 0;
  worst_next   = 0;
  n_done       = 0;
  worst_util   = 100.0;
  for (int unsigned r = 0; r < rounds; r++) begin
    int unsigned     wh;
    int unsigned     bh;
    longint unsigned wn;
    bit              done;
    real             u;
    run_claim_all_round(r, wh, bh, wn, done, u);
    if (!done) continue;
    if (n_done == 0 || wh < best_round_h) best_round_h = wh;
    n_done++;
    worst_h = max_u(worst_h, wh);
    if (wn > worst_next) worst_next = wn;
    if (u < worst_util) worst_util = u;
  end
  if (n_done > 0) begin
    $display(
        "perf: claim_all: the worst hart's claim response is %0d to %0d hart cycles over %0d %s",
        best_round_h, worst_h, n_done, "rounds");
  end
  report_util("util_claim_all", n_done == rounds, worst_util);
  report_latency("claim_response_all_harts", (n_done == rounds) ? n_done : 0, worst_h, BoundClaim);
  report_ps("next_top_at_port_all_harts", (n_done == rounds) ? n_done : 0, worst_next,
            longint'(BoundClaim) * longint'(hart_ps) + longint'(BoundNextTop) * FabricPsL,
            "8 H + 12 F");
endtask
