// esk_race_window: the port-level order rule of a wired edge against an APLIC configuration
// write, for the race tests (cfg_race, msiaddr_race, direct_switch; level_drop uses the edge
// budget for the fall of its own pulse).
//
// Function: classifies one edge and one write by their times at the block's ports only:
//   * WinWrite: the write's B handshake came no later than the fabric edge at which the first
//     synchronizer flop sampled the wire change. The block answers B only after the write has
//     taken effect (register specification, section "Bus rules of the APLIC slave": a later
//     access sees its effect), and the change reaches the APLIC two fabric cycles after that
//     sample (gateway unit page, section "Fabric pipeline"), so the write comes first;
//   * WinEdge: the first synchronizer sample came more than the edge-to-commit budget before
//     the write's AW handshake: the edge's message had committed before the write reached the
//     block's port, so the edge comes first;
//   * WinOpen: anything in between. Both orders are legal; the test keeps both open and lets the
//     ports decide (an eip read at the hart port, or the MSI manager port), then applies that
//     order to the reference model and compares everything after it.
// Edge-to-commit budget: the requirements' "wired edge to IMSIC pending through the direct
// channel, subsystem idle" target, 14 fabric cycles, counted from the first synchronizer sample
// as the architecture specification's budget table counts it (section "Latency budgets"); the
// commit (the issue stage) comes before the pending bit of the file in that path, so it bounds
// the commit too. With other sources of the domain eligible at the same time the notifier offers
// one candidate per domain every two cycles (MSI notifier unit page, section "Scan"), so each adds
// two cycles (edge_budget's others).
// Timing: none; times are in ps, as the monitors and the AXI items record them.
class esk_race_window;

  typedef enum int unsigned {
    WinWrite = 0,  // the write first, by the ports
    WinOpen  = 1,  // either order
    WinEdge  = 2   // the edge first, by the ports
  } win_e;

  localparam int unsigned EdgeToCommit = 14;  // fabric cycles, first synchronizer sample on
  localparam int unsigned PerOtherSource = 2;  // fabric cycles per other eligible source

  // The budget in ps with others more sources of the domain eligible beside the edge's.
  static function longint unsigned edge_budget(longint unsigned fabric_ps, int unsigned others = 0);
    return longint'(EdgeToCommit + PerOtherSource * others) * fabric_ps;
  endfunction

  // t_sample: the first synchronizer sample of the wire change; t_aw and t_b: the write's AW
  // and B handshakes at the APLIC port.
  static function win_e classify(longint unsigned t_sample, longint unsigned t_aw,
                                 longint unsigned t_b, longint unsigned budget_ps);
    if (t_b <= t_sample) return WinWrite;
    if (t_aw > t_sample + budget_ps) return WinEdge;
    return WinOpen;
  endfunction

  static function string name(win_e w);
    case (w)
      WinWrite: return "write first";
      WinEdge:  return "edge first";
      default:  return "open";
    endcase
  endfunction

endclass
