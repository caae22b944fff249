// esk_scoreboard: compares the block with the reference model (esk_model_pkg::esk_aia_model).
//
// Function: owns the model, applies every observed stimulus to it at a defined point and checks
// every response and output of the block against it:
//   * aperture and APLIC write beats are applied at the edge where the beat and its AW have both
//     been handshaken (each beat on its own, decoded by its own address; an APLIC beat past the
//     4 KiB page of its burst's start answers SLVERR and is not applied); the B response is the
//     most severe over the beats and is compared when it arrives (per ID, in AW order);
//   * reads are applied at the AR handshake; each R beat's response is compared, and for OKAY
//     beats the data of the beat's active byte lanes (inactive lanes are not specified). genmsi
//     Busy (bit 12) is judged at the ports instead of against the model, whose Busy is always 0
//     since it commits each MSI at once (register specification, "Interpretations", genmsi and
//     the route check): section "genmsi Busy" below;
//   * a CSR access is applied at its request handshake and its rdata and error are compared at
//     the response handshake;
//   * a wired input change is applied at the fabric edge where the first synchronizer flop
//     samples it (esk_wires_monitor);
//   * every write of the MSI manager port must match an external MSI the model sent (address,
//     and the 32-bit data in the byte lanes of that address with exactly those four strobes), in
//     any order (the order of MSIs is the design's); every model MSI must be matched by then
//     end (check_final);
//   * interrupt lines: after each stimulus the model's meip, seip, geip and sgeip of the harts it
//     may affect are recomputed; a line whose expected level changes (or whose file a CSR write,
//     set, clear or claim touched: a claim or clear may start a rescan, during which the line is
//     low) must reach that level within the latency bound and then stay there until the model
//     predicts a change. After a CSR write of a hart, its lines are free to move (a rescan holds
//     them low) until 16 F + 4 H after the access's response; from then on they must be at the
//     model's level and stay there. It is not checked at an exact cycle.
// Latency bounds (F = fabric period, H = hart period; generous against the specification's
// budgets, which count an idle subsystem at tensor-array):
//   aperture path (MSI handshake to the line, target 6 F + 3 H): 10 F + 4 H, plus 2 F for each
//     aperture write outstanding at the beat (a busy bank takes one update every two cycles);
//   APLIC path (wired edge, register write or genmsi to the line, target 14 F + 6 F + 3 H):
//     40 F + 6 H, plus 4 F for each source that could be sent at that moment (active, enabled,
//     domain IE and DM set), since the notifier sends one message at a time;
//   CSR path (request handshake to the line, claim 8 H and next top identity 12 F): 50 F + 8 H,
//     which holds the CSR row port's 32-cycle starvation guard under set traffic.
// Direct-mode path: meip (seip) of an IDC hart whose machine (supervisor) file has eidelivery
//   0x40000000 is the IDC line, so its bound after a wire change, an APLIC write or an APLIC
//   read of an IDC structure is idc_bound(), typed from the design values of the specification
//   instead of the notifier's path (see "Direct-mode line bounds" below); every other line keeps
//   the bound of its path. The IDC line holds its value while a rescan runs and falls late by
//   at most one rescan and one drain after the last trigger, so an event that may be a trigger
//   (a configuration or clear write, a claimi read, a wire change that clears a pending bit)
//   gives an IDC line still on its way to its expected level the bound again from that event;
//   and an IDC line whose expected level changes before it reached the previous one is not
//   judged until the previous deadline (it may still show the previous transition: a late fall
//   and then the rise for a new source). When the model leaves no source at all eligible for the
//   hart's IDCs at the line's level (iforce 0), the line's fall is judged by the IDC unit page's
//   own bound instead (section "Line": low 3 cycles after the last eligible source left
//   idc_pend, whatever rescans or configuration pulses run; idc_fall_bound), from the event or
//   from the end of a previous transition that may still show, and no later trigger extends it.
// Open orders (order_track(h)): the files of one hart h take their sets (aperture beats and
//   internal messages of the APLIC) as open sets of an esk_model_pkg::esk_file_orders instead of
//   applying them at once. The order is judged at the ports: a set whose B (for a message of the
//   APLIC: the APLIC bound from its event, by which it has committed) came before an access's
//   request handshake is before the access; a set accepted (beat handshake, or the message's
//   event) after the access's response handshake is after it; any other order is legal, and
//   the access's response must come from one of them, with the file's state after it from the
//   same order. Such an access is judged at its response against every order (an access with
//   no open set around it is applied at its request and compared as any other); states that an
//   answer leaves open are all kept until a later response tells them apart. A line of h whose
//   level, once the open sets have landed, differs between the open orders (or whose file has
//   an access with an open order outstanding) is not judged, in either line mode; when its order
//   closes it must reach the model's level within order_close_bound() and may move until then.
//   A line of a file with open sets and no such access is judged at the level those sets give,
//   with the bound of their path, as for any other file. An hgeip read of h does
//   not compare the bits of guest files with open sets or that took a set during the read.
// Windows where the block may legitimately differ, which tests avoid or make unchecked:
//   * a CSR access to a file racing an MSI to that file (the model takes the CSR access at its
//     request handshake, the block when its engine runs it), except in the files of the hart
//     under order_track; other tests keep CSR traffic and MSIs on disjoint files, or quiesce
//     first;
//   * an APLIC read of pending state (setip, in_clrip) or of a target while MSIs or wire changes
//     are in flight: the model sends at once, the block after the notifier's latency;
//   * a clear (clripnum, in_clrip), clrie, clrienum or domaincfg IE = 0 write of a source within
//     the APLIC bound of the event that made it sendable (a wire edge, setipnum, setienum, or an
//     IE = 1 write that releases every pending source of the domain at once): the model has sent
//     it at that event, while the block may still hold it in the notifier and then cancels it by
//     the commit-point rule; tests wait out aplic_bound() between such operations, or set
//     clear_window (below), which judges the window;
//     aplic_rdata_check = 0 leaves uncompared only the read data of sources with an event in
//     flight: their bits of setip and in_clrip and their target registers (src_in_flight: within
//     the APLIC bound of a wire change of the source, of a message the model sent for it or of
//     the end of an external write of it, or with an external MSI of it predicted or
//     unanswered); every other register and bit, and every response, is still compared;
//   * a level source that drops within the commit latency of its rise: the block may send
//     nothing, the model has sent (the corner case of a level source dropping before commit);
//     random tests hold levels for longer than the APLIC bound;
//   * a wire change within a few fabric cycles of a sourcecfg or domaincfg write of its source;
//   * a topi or claimi read of an IDC racing a change of that domain's sources or configuration:
//     the model takes the read at its AR handshake, the IDC unit page puts its commit point at
//     the read's first presentation to the IDC (changes up to then are reflected, later ones
//     may be) and its answer at acceptance, both between the AR and R handshakes; idc_race
//     holds the scoreboard and applies such races in the order the block shows.
// Lines in deep idle and cluster reset: while the block's fabric clock is stopped (the env
//   reports esk_clk_if.fabric_en, fabric_clock) the lines of every hart must hold the level they
//   show LineSyncEdges hart edges after the stop until the clock restarts, whatever the model
//   says (a wired edge of deep idle is applied to the model at once but reaches the block only
//   after the restart); from the restart to the return of the Q-channel pins to Q_RUN they are
//   not judged, then every window reopens from the model (fabric_resumed). A cluster reset
//   (lines_reset, from the line monitor) takes the cluster's harts out of the line checks and out
//   of lines_settled and check_lines; from its release the windows reopen with the bound of the
//   reset and line synchronizers. A cluster asleep whose hart clock runs is judged as any other:
//   the quiesce resets the crossings but not the line synchronizers.
// Held stimulus: hold_imsic, hold_aplic, hold_wires and hold_csr[h] take a port's (or hart's)
// events out of the scoreboard, hold_lines[h] stops checking a hart's lines, for the corner-case
// tests that apply those events to the model in the order of the block's commit point and compare
// the responses themselves; release_lines reopens every line window of a hart. hold_wake[c]
// stops the wake checks of cluster c (a test whose model state is resolved only after the sleep
// judges the wake itself); on its release no missed wake is reported for that sleep.
// Control and status page: reads are compared like APLIC reads, except the bits the model does
// not predict (pwrstatus, clstatus ASLEEP and WAKE: esk_csp_model::unchecked_mask), a clstatus
// PENDING bit while a line of the cluster's harts is within its bound and has not reached the
// model's level at the R (pending_unsettled: PENDING follows those lines) and, after an
// external write's B arrived within TimeoutSlack cycles of msitimeout (either outcome is right),
// the error record and count (msierr_uncertain, until reset).
// External MSIs: every write of the MSI manager port is also checked for the AWPROT, AWCACHE
// and AWQOS of msiaxattr (msi_attr_check); its B (SLVERR, DECERR) and a B later than msitimeout
// fabric cycles after its AW handshake are given to the model, which records them and re-pends
// the source (a fresh message only, esk_aplic_model::msi_failed); a B that comes after the
// write's timeout was applied completes nothing and is counted in late_b. A B that comes within
// TimeoutSlack cycles of msitimeout may have been retired by the block or not: the record and
// count are then not compared, and tests keep such B away from sources whose pending bit they
// read.
// hold_reads[port]
// and hold_msi_out do the same for reads and for the MSI manager port's writes (recorded in
// held_msi_writes) for tests that judge those at the ports with their own oracles; log_msi_out
// records the MSI manager port's writes there while they are matched against the model.
// Clear window (knob clear_window, off unless a test sets it): every source message the model
// sends is remembered with the APLIC bound of the event that sent it. An APLIC write beat applied
// within that bound, before the message was seen at the MSI manager port, is evaluated by the
// model as if the message had not been sent (esk_aia_model::aplic_write_cancels); if the source
// would then no longer be eligible, the block may still have held the message and cancelled it
// by the commit-point rule, so the message "may have been sent": a record keeps the message,
// the pending bit the cancel would leave, and the write's ID. External records are resolved at
// the port: an AW of the message up to ClearToAw fabric cycles after the write's B means sent
// (the model is right as it is); none by then means cancelled (the message is taken out of the
// model's list and the pending bit is put back), and a later AW of it is a mismatch. Internal
// records are resolved by the test (maybe_resolve), which reads the identity's pending bit at
// the hart port; cancelled puts the file's bit and the source's pending bit back. A record is
// exact while nothing else touches its source until it is resolved: a write that would make the
// source eligible again first, or a record never resolved, is a mismatch. Target and
// msiaddrcfg writes in the window (the block cancels and sends the message again, formed anew)
// are not judged here: tests still keep them out of the window.
// Internal records in every test: records of internal messages are opened in every test, with
// clear_window set or not. An internal record whose message the file's line at the hart port
// shows (the port line low at the write; in the model the line high with the message and low
// without it) notes the first rise of that line after the write; a message issued no later than
// the write took effect raises it by clear_to_line() after the write's B (ClearToLine below).
// With clear_window set the test resolves the record from the eip bit as above, and a record
// resolved as sent whose line rose after that bound is a mismatch (delivered after the write
// took effect). Without clear_window the scoreboard resolves it itself when the bound has passed:
// the line rose, sent; it did not, cancelled (the model as if not sent, so a later rise is a
// line mismatch); a record whose line does not show it, or one whose source a later write makes
// eligible again first, is taken as sent, as the model was before (maybe_unjudged counts them,
// maybe_line_judged the records judged by the line).
// Counts: checks[] per kind (ChkAxiB, ChkAxiR, ChkCsr, ChkMsiOut, ChkLine); mismatches.
//
// Public methods and knobs for tests (besides the subscriber's event methods):
//   mismatch(what)             count and print a mismatch found by a test.
//   update_hart(h, bound, touched, bound_idc), update_all(bound, bound_idc)
//                              recompute the expected lines after a test changed the model
//                              (bound_idc, when not 0, for the lines that are IDC lines).
//   aperture_bound(), aplic_bound(), csr_bound(), idc_bound(kind)
//                              the latency bounds above, in ps from now.
//   lines_settled(), lines_deadline(), report_unsettled_lines()
//                              end-of-test waits on the lines.
//   release_lines(h, bound)    end a hold of hart h's lines; every window reopens from now.
//   fabric_clock(running), fabric_resumed(), lines_reset(h, in_reset)
//                              the power-state line rules above (called by the env and the
//                              line monitor); freeze_checks counts the deep-idle samples judged.
//   ext_msis_pending()         model MSIs not yet seen on the MSI manager port (after
//                              maybe_poll()).
//   clear_window (knob, 0), maybe_poll(), maybe_internal(), maybe_resolve(src, sent)
//                              the clear window above: resolve the external records whose
//                              deadline has passed; the sources of the open internal records;
//                              resolve the internal record of src from the port (sent or not).
//                              maybe_opened, maybe_sent, maybe_cancelled count the records,
//                              maybe_sent_after_b the external ones sent after the write's B,
//                              maybe_line_judged and maybe_unjudged the internal ones judged by
//                              the line at the hart port and those taken as sent.
//   check_final(), summary(), reset(fabric_only)
//                              end of test, its one-line summary, reset of the block.
//   stable_lines (knob, 1 unless a test clears it; the strict line rule of every top-level test)
//                              line checks stay on during CSR writes and rescans: a CSR write no
//                              longer frees the hart's lines; a line gets a deadline only when
//                              the model's level changes, and a line at the model's level that
//                              leaves it (a drop while the model says a deliverable identity
//                              exists) is a mismatch at once, except within the bound of a
//                              level change that came within the bound of the opposite change
//                              before it (the earlier change may reach the port late: a pulse);
//                              while a CSR write of the hart is outstanding its lines' deadlines
//                              wait, and after its response they are at least 24 F + 4 H.
//   msi_attr_check (knob, 1)   compare AWPROT, AWCACHE, AWQOS of external MSIs with msiaxattr;
//                              a test that writes msiaxattr with MSIs in flight clears it.
//   order_track(h)             judge the order of sets and CSR accesses of hart h's files at the
//                              ports (above); order_track(-1) ends it, and every file must have
//                              left its open orders by then (a state left open is a mismatch).
//   line_floor(h, f), line_floor_after(h, f)
//                              the line of file f is high in every open order now, and was right
//                              after the last access answered, without the sets open around it.
//   order_counts(branched, resolved)
//                              responses judged over more than one order, and those that left
//                              one state; order_ap_sets and order_msg_sets count the open sets.
//   wire_ps[src], wire_prev_ps[src]
//                              the times of the first synchronizer samples of the last two
//                              changes of a wire (also while hold_wires is set), for the race
//                              tests' port-level oracles (esk_race_window).
//   gm_busy_checks             genmsi reads whose Busy bit was judged (section "genmsi Busy").
//   msi_timeout_poll()         apply every external write's timeout that is certain by now (a
//                              test calls it before it waits for a timeout record).
//   csr_abandon(h)             hart h's outstanding CSR access will never be answered (its
//                              cluster was reset): a claim is rolled back in the model (the
//                              identity is pending again); any other access keeps its effect.
//   wake_sample(c, wake_req)   the wake request of cluster c at a clock edge: it must rise within
//                              wake_bound_ps of the model's wake_expected(c) (clctrl SLEEP and a
//                              deliverable interrupt in the cluster) at least once per sleep, and
//                              it may rise only when a wake was expected within the last
//                              wake_bound_ps. Called by the scoreboard's self-test only: at the top
//                              level the power tests judge the wake pairs themselves.
//   wake_level(c, wake_req)    the wake request at the port at each always-on edge (the wake
//                              responder), for the clstatus WAKE comparison only.
//   claim_oracle_begin(h, f, id), claim_oracle_end()
//                              judge claims of identity id of file f (model numbering: 0 M,
//                              1 S, 1 + g guest g) of hart h against its sets by port events only
//                              (esk_model_pkg::esk_claim_oracle): while open, aperture writes of
//                              id to that file are recorded at their beat handshake and their B,
//                              claims (topei writes) at their request and response handshakes;
//                              the model keeps the identity's pending bit out of its own order;
//                              every claim is judged when it answers (lost or doubled is a
//                              mismatch), topei reads of the file may answer id or 0, and the
//                              hart's lines are held. The test keeps every other identity of
//                              that file disabled or not pending. claim_oracle_end(), called when
//                              every B has arrived and no claim is outstanding, returns the
//                              identity's expected pending state: 0 or 1 (written into the model,
//                              the oracle closes and the hart's lines reopen) or 2 (a set lies in
//                              the last answering claim's window: the oracle stays open; the test
//                              claims once more and calls it again).
class esk_scoreboard extends esk_dv_subscriber;

  // A set of a file whose order is tracked (esk_file_orders): the file, the handle, and for a
  // message of the APLIC the time by which it has committed.
  typedef struct {
    int unsigned     file;
    int unsigned     h;
    longint unsigned due;
  } oset_t;
  typedef struct {
    esk_pkg::axi_id_t id;
    logic [1:0]       resp;
    int unsigned      sets[$];   // claim-oracle handles of the sets of this write
    oset_t            osets[$];  // tracked sets of this write, done at its B
  } exp_b_t;
  // An external MSI seen on the manager port whose B has not arrived.
  typedef struct {
    esk_pkg::axi_id_t              id;
    esk_model_pkg::esk_model_msg_t msg;
    longint unsigned               t_aw;
    bit                            timed_out;
  } ext_out_t;
  typedef struct packed {
    esk_pkg::axi_id_t id;
    logic [1:0]       resp;
    logic [63:0]      data;
    logic [63:0]      mask;  // bits compared when resp is OKAY
  } exp_r_t;
  // A message the block may have sent or cancelled (section "Clear window" above).
  typedef struct {
    esk_model_pkg::esk_model_sent_t sent;        // the model's message and the file's bit before it
    bit                             pend_after;  // the source's pending bit if it was cancelled
    esk_pkg::axi_id_t               b_id;        // the ID of the write that may have cancelled it
    bit                             b_seen;      // that write's B has arrived
    longint unsigned                due;         // external: the latest AW time of a sent message
    longint unsigned                t_write;     // the write's beat
    // Internal: the file's line at the hart port shows the message (low at the write, and in
    // the model high with the message and low without it); the first rise of that line after
    // the write; the latest rise of a message issued before the write took effect.
    bit                             shows;
    longint unsigned                rise_ps;
    longint unsigned                line_due;
  } maybe_t;

  localparam int unsigned MaxLines = esk_model_pkg::MMaxGuests + 3;

  // A genmsi read beat whose Busy bit is judged at its R (section "genmsi Busy" below).
  typedef struct {
    esk_pkg::axi_id_t id;
    int unsigned      beat;
    int unsigned      dom;
    bit               must0;     // Busy must read 0
    bit               after_wb;  // the AR came after the genmsi write's B
  } gm_chk_t;

  // Direct-mode line bounds, in fabric cycles unless named otherwise. Design values of the
  // specification, typed here, never taken from a measurement:
  //   IDC unit page ("Interrupt delivery controllers (IDC)"), sections "Rescan triggers" (in
  //   "Word engine and pipeline"), "Register access and ready" and "Line": a rescan ends
  //   NumWords + 4 cycles after its last trigger; a topi or claimi read waits at most
  //   NumWords + 4 cycles from its first cycle at the unit when no trigger for its IDC comes
  //   while it waits; the line falls late by at most one rescan plus one drain snapshot
  //   (2 x (NumWords + 4) after the last trigger) and is registered once more in the unit's top;
  //   a rise at an idle domain takes 6 cycles, and a rise behind a rescan in progress waits at
  //   most for that rescan, the dirty-word issue and the pipeline, which the same figure covers;
  //   IDC unit page, section "Latency": a claimi read's claim pulse 1 cycle after its acceptance;
  //   architecture specification, section "Latency budgets", "Wired edge to the hart line in
  //   direct mode": the wire sampled in F1 reaches idc_pend in F3, and the top-identity engine
  //   registers the IDC line once (F10) before the hart's two-flop synchronizer (3 H);
  //   APLIC unit page, section "Register pipeline" (the state table): an access takes at most 7
  //   cycles from the front end's accept to its response, its operation applied in the response
  //   cycle and seen by idc_pend and the configuration pulses one cycle later; a target RAM
  //   access waits at most GuardCycles (8) for the notifier; the front end takes one access at a
  //   time, each 64-bit beat covering up to two registers;
  //   common cells page, "AXI4 register slice": one cycle for the request channels.
  localparam int unsigned IdcWordStages = 4;  // NumWords + 4: a rescan, a drain, a read wait
  localparam int unsigned IdcTopLineReg = 1;  // the line register in the unit's top
  localparam int unsigned IdcWireToPend = 2;  // F1 (first synchronizer sample) to F3
  localparam int unsigned IdcTopIdentityReg = 1;  // F10: the M or S file's line register
  localparam int unsigned IdcHartSync = 3;  // hart cycles
  localparam int unsigned IdcSliceReq = 1;  // AXI4 register slice, request channels
  localparam int unsigned AplicAccessMax = 7;  // front-end accept to response, one register
  localparam int unsigned AplicGuardCycles = 8;  // target RAM grant wait
  localparam int unsigned AplicEffect = 1;  // response cycle to idc_pend and the pulses
  localparam int unsigned AplicToIdcReq = 4;  // Idle, Fetch, Select, Exec: then the Idc state
  localparam int unsigned IdcClaimPulse = 1;  // acceptance to the claim pulse
  localparam int unsigned IdcClaimToPend = 1;  // claim pulse to the source out of idc_pend
  // APLIC unit page, "AXI slave behaviour": the AXI front end takes an AR in its Idle state and
  // decodes each beat before it hands the access to the register pipeline, whose Idle accepts
  // it; the page gives no cycle count, read here as one cycle each (the IDC line fall bound of
  // a claimi, which is exact at the design values, counts them).
  localparam int unsigned AplicFrontEnd = 2;
  localparam int unsigned IdcPendToLineLow = 3;  // last eligible source out to the line low
  localparam int unsigned AplicRegsPerBeat = 2;
  // Line synchronizers and the cluster's reset in the hart clock (common cells page, "esk_sync"
  // and "esk_rst_sync": Stages 2 rising edges, one more at a metastable edge; hart CSR channel
  // unit page: the lines pass a two-flop esk_sync reset by the cluster's own reset only).
  localparam int unsigned LineSyncEdges = 2 + 1;
  localparam int unsigned RstSyncEdges = 2 + 1;
  localparam int unsigned ReleaseToLinesEdges = RstSyncEdges + LineSyncEdges + 1;
  // Kinds of event for idc_bound
  typedef enum int unsigned {
    IdcEvWire  = 0,  // a wire change, applied at its first synchronizer sample
    IdcEvWrite = 1,  // an APLIC write beat, applied at its AW and W handshakes
    IdcEvRead  = 2   // an APLIC read of an IDC structure (claimi claims), applied at its AR
  } idc_event_e;
  // Clear window: from the B of an APLIC write at the APLIC port to the latest AW at the MSI
  // manager port of a message committed no later than that write took effect, in fabric cycles,
  // with the external target ready every cycle. The write takes effect at the end of its Rsp
  // cycle R (APLIC unit page, "Register access pipeline"; its pending rules: the source's
  // msi_pend clears at the end of R), so the notifier's offer of a source the write makes
  // ineligible commits in R at the latest (MSI notifier unit page, "Commit point and cancel
  // rules": the offer commits on the eligibility of its own cycle, and msg_valid_o rises in the
  // next cycle from the output queue's registers, at once for an external message at the head,
  // which never waits for the router). The B comes from a register of the APLIC's front end
  // ("AXI slave behaviour") and then the port's register slice (common cells page, "AXI4
  // register slice"): at the port in R + 2 at the earliest. The message reaches the router in
  // R + 1; an external message taken by the router in t is at the AXI master's port in t + 2
  // (delivery router unit page, "Latency"; AXI master unit page, "Latency": one cycle from its
  // acceptance) and at the block's port in t + 3 through the register slice, so in R + 4. So
  // the AW comes at most (R + 4) - (R + 2) = 2 cycles after the B.
  localparam int unsigned ClearToAw = 2;
  // From the B of that write to the latest rise at the hart port of the line of an internal
  // message committed no later than the write took effect (R as above, the B in R + 2 at the
  // earliest): the message at the router in R + 1, the router's set request in R + 2, the file
  // bank's three stages, the top-identity cache and line register in R + 7 (architecture
  // specification, "Latency budgets", six cycles from the router), then the hart's two-flop
  // synchronizer (3 H, one more for the phase): 5 F + 4 H; generous here, in fabric cycles,
  // with 2 F more for each internal message tag (MsiInFlight, messages that may queue ahead on
  // the direct channel) and for each aperture write outstanding (a busy bank).
  localparam int unsigned ClearToLine = 12;
  // Fabric cycles around msitimeout within which either outcome of a timeout is accepted (the
  // design may count from AW valid or handshake and registers the compare).
  localparam int unsigned TimeoutSlack = 8;
  // Fabric cycles after a change of a wake request in which clstatus WAKE may show either value:
  // the fabric synchronizer (2 to 3 F) and the page read's request-to-R pipeline, with margin.
  localparam int unsigned WakeReadSlack = 20;
  // Fabric cycles from the B of an external genmsi write at the MSI manager port to a read whose
  // AR handshake must see Busy clear: the port's register slice, the AXI master's B to the
  // notifier, genmsi_done one cycle after the commit (MSI notifier unit page, section "Tags"),
  // the APLIC's Busy register; generous.
  localparam int unsigned GenmsiDoneSlack = 16;

  // The configuration is kept whole; only some of its fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  esk_pkg::esk_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  esk_model_pkg::esk_aia_model model;
  int unsigned num_harts;
  int unsigned num_guests;
  int unsigned num_lines;  // meip, seip, NumGuests geip, sgeip
  longint unsigned fabric_ps;
  longint unsigned hart_ps;

  int unsigned checks[NumChk];
  int unsigned mismatches;
  int unsigned max_print;

  // Knobs
  bit aplic_rdata_check;
  bit lines_armed;
  // Held stimulus: while a hold knob is set, the events of that port (or hart) are neither
  // applied to the model nor checked here; the corner-case tests apply them to the model
  // themselves, in the order the block's commit point decides, and compare the responses.
  bit hold_imsic;
  bit hold_aplic;
  bit hold_wires;
  bit hold_csr[];
  bit hold_lines[];  // the hart's lines are not checked
  bit hold_wake[];  // per cluster: the wake request is not checked
  esk_pkg::axi_id_t held_b[2][$];  // IDs of held writes whose B is not compared here
  bit held_csr_out[];
  // Port-event bookkeeping for tests with their own port-level oracles (no expected values
  // here): while hold_reads[port] is set, reads of that subordinate port are neither applied to
  // the model nor compared (their R beats are skipped); while hold_msi_out is set, writes of the
  // MSI manager port are not matched against the model but recorded in held_msi_writes; while
  // log_msi_out is set, they are matched and also recorded there.
  bit hold_reads[2];
  bit hold_msi_out;
  bit log_msi_out;
  esk_pkg::axi_ax_chan_t held_msi_writes[$];
  esk_pkg::axi_w_chan_t held_msi_data[$];
  esk_pkg::axi_id_t held_r[2][$];
  bit trace;  // +sb_trace: print every stimulus applied to the model and every line change
  logic [MaxLines-1:0] line_last[];  // the last sampled lines of each hart (trace only)
  bit stable_lines;
  bit msi_attr_check;
  bit msierr_uncertain;
  int unsigned late_b;  // B of external writes after their timeout
  ext_out_t ext_out[$];
  // Clear window
  bit clear_window;
  // Per source: the time of the fabric edge where the first synchronizer flop sampled the last
  // change of its wire (also while hold_wires is set), for the port-level race oracles.
  longint unsigned wire_ps[];
  longint unsigned wire_prev_ps[];  // the same for the change before it
  // Per source: the end of its events in flight (a wire change, a message the model sent, the
  // end of an external write), for the read mask under aplic_rdata_check = 0.
  longint unsigned src_busy_until[];
  // genmsi Busy, per domain: a genmsi the model took whose completion is not yet certain, its
  // write's ID, whether its MSI is external, the earliest time Busy must be clear (the APLIC
  // bound of its write), the time of its write's B and of its external write's B or time-out.
  bit gm_on[];
  esk_pkg::axi_id_t gm_wid[];
  bit gm_ext[];
  longint unsigned gm_due[];
  longint unsigned gm_wb_ps[];
  longint unsigned gm_end_ps[];
  gm_chk_t gm_chk[$];
  int unsigned gm_busy_checks;  // genmsi reads whose Busy was compared
  longint unsigned recent_due[];  // per source: the model's last message, until this time
  esk_model_pkg::esk_model_sent_t recent_sent[];
  maybe_t maybes[$];  // open records
  maybe_t cancelled_ext[$];  // external records resolved as cancelled (for the report)
  // Records of internal messages resolved by the line at the hart port (maybe_line_judged), and
  // those that the port could not show and that were taken as sent (maybe_unjudged), outside
  // clear_window (every test).
  int unsigned maybe_line_judged;
  int unsigned maybe_unjudged;
  logic [MaxLines-1:0] port_lines[];  // the lines of each hart at its last clock edge, held or not
  int unsigned maybe_opened;
  int unsigned maybe_sent;
  int unsigned maybe_cancelled;
  int unsigned maybe_sent_after_b;  // of maybe_sent: external, the AW after the write's B
  // Wake pairs, per cluster
  longint unsigned wake_bound_ps;
  bit wake_q[];  // last sampled wake request
  bit wake_exp_q[];  // wake expected at the last sample
  bit wake_raised[];  // a wake was raised in this sleep
  bit sleep_q[];
  longint unsigned wake_exp_since[];
  longint unsigned wake_exp_last[];
  // The wake request at the port (wake_level, from the wake responder at every always-on edge)
  // and the time of its last change, for clstatus WAKE.
  bit wake_port_q[];
  longint unsigned wake_change[];
  // Claim oracle
  esk_model_pkg::esk_claim_oracle oracle;
  bit oracle_on;
  int unsigned o_hart;
  int unsigned o_file;
  int unsigned o_id;
  bit o_claim_out;
  bit o_read_out;
  longint unsigned o_req_t;

  // Open orders: the files of order_hart (-1: none) are tracked by orders[file]; their sets from
  // the APLIC wait in aplic_osets for their bound; line_open[h]: lines whose level depends on an
  // open order (not judged); order_file: the file of order_hart's outstanding tracked access, or
  // -1; hgeip_free, hgeip_events: guest files whose hgeip bit an outstanding hgeip read of
  // order_hart may read either way, and their set counts at its request.
  int order_hart;
  esk_model_pkg::esk_file_orders orders[];
  oset_t aplic_osets[$];
  logic [MaxLines-1:0] line_open[];
  int order_file;
  logic [63:0] hgeip_free;
  int unsigned hgeip_events[];
  int unsigned order_branched;  // responses judged over more than one order (past harts)
  int unsigned order_resolved;  // of those, responses that left one state
  int unsigned order_ap_sets;  // open sets taken: aperture beats, messages of the APLIC
  int unsigned order_msg_sets;

  // Expected responses of the two subordinate ports (index PortImsic, PortAplic)
  exp_b_t exp_b[2][$];
  exp_r_t exp_r[2][$];
  // CSR: the expected response of the outstanding access of each hart
  esk_pkg::csr_rsp_t csr_exp[];
  esk_pkg::csr_req_t csr_req_q[];
  bit csr_out[];
  // Lines, per hart: expected level, reached, failed (reported, waiting for a new prediction);
  // per hart and line: the time by which the expected level must be reached
  logic [MaxLines-1:0] line_exp[];
  logic [MaxLines-1:0] line_reached[];
  logic [MaxLines-1:0] line_failed[];
  longint unsigned line_deadline[];
  longint unsigned line_free[];  // per hart and line: not judged until then (IDC lines)
  // Per hart and line: the deadline of the last change of the expected level, and the time until
  // which a reached line may still leave its level: the level changed back within the bound of
  // the change before, whose effect may still be on its way to the port (a pulse is allowed)
  longint unsigned line_change_due[];
  longint unsigned line_toggle_until[];
  // Per hart: a CSR write is outstanding (its rescan may take the lines low at any time until
  // its response), and the time until which the lines may still move after that response
  bit line_touch_open[];
  // Per hart, stable-line mode: a CSR write is outstanding; its lines' deadlines wait for its
  // response (the shared CSR row port may hold the access without a specified bound)
  bit line_csr_wait[];
  longint unsigned line_settle[];
  // Power states (section "Lines in deep idle and cluster reset" above): the block's fabric
  // clock stopped, restarted but the Q-channel not yet back in Q_RUN; per hart the level its
  // lines must hold from freeze_from on while the clock is stopped, and the cluster's reset.
  bit fabric_stopped;
  bit fabric_exiting;
  longint unsigned freeze_from[];
  bit frozen_ok[];
  logic [MaxLines-1:0] frozen[];
  bit line_in_reset[];
  int unsigned freeze_checks;  // line samples judged by the deep-idle hold rule
  // Per hart, meip (0) and seip (1): some source eligible for the hart's IDCs at that level, as
  // the last update of an IDC-driven line saw it.
  bit [1:0] idc_src_q[];
  int unsigned idc_fall_rules;  // IDC line falls given the IDC unit page's bound
  int unsigned fabric_stops_seen;

  function new(esk_pkg::esk_cfg_t cfg_in, longint unsigned fabric_ps_in,
               longint unsigned hart_ps_in);
    cfg               = cfg_in;
    model             = new(cfg_in);
    num_harts         = cfg_in.NumHarts;
    num_guests        = cfg_in.NumGuests;
    num_lines         = cfg_in.NumGuests + 3;
    fabric_ps         = fabric_ps_in;
    hart_ps           = hart_ps_in;
    mismatches        = 0;
    max_print         = 40;
    aplic_rdata_check = 1'b1;
    lines_armed       = 1'b0;
    hold_imsic        = 1'b0;
    trace             = $test$plusargs("sb_trace");
    line_last         = new[cfg_in.NumHarts];
    stable_lines      = 1'b1;
    msi_attr_check    = 1'b1;
    msierr_uncertain  = 1'b0;
    late_b            = 0;
    oracle_on         = 1'b0;
    o_claim_out       = 1'b0;
    o_read_out        = 1'b0;
    clear_window      = 1'b0;
    recent_due        = new[cfg_in.NumSources + 1];
    wire_ps           = new[cfg_in.NumSources + 1];
    wire_prev_ps      = new[cfg_in.NumSources + 1];
    src_busy_until    = new[cfg_in.NumSources + 1];
    gm_on             = new[cfg_in.NumDomains];
    gm_wid            = new[cfg_in.NumDomains];
    gm_ext            = new[cfg_in.NumDomains];
    gm_due            = new[cfg_in.NumDomains];
    gm_wb_ps          = new[cfg_in.NumDomains];
    gm_end_ps         = new[cfg_in.NumDomains];
    foreach (gm_on[d]) gm_on[d] = 1'b0;
    gm_busy_checks = 0;
    foreach (src_busy_until[i]) src_busy_until[i] = 0;
    foreach (wire_ps[i]) begin
      wire_ps[i]      = 0;
      wire_prev_ps[i] = 0;
    end
    recent_sent = new[cfg_in.NumSources + 1];
    foreach (recent_due[i]) recent_due[i] = 0;
    maybe_opened       = 0;
    maybe_sent         = 0;
    maybe_cancelled    = 0;
    maybe_sent_after_b = 0;
    maybe_line_judged  = 0;
    maybe_unjudged     = 0;
    port_lines         = new[cfg_in.NumHarts];
    foreach (port_lines[h]) port_lines[h] = '0;
    wake_bound_ps  = 400 * fabric_ps_in + 16 * hart_ps_in;
    wake_q         = new[cfg_in.NumClusters];
    wake_exp_q     = new[cfg_in.NumClusters];
    wake_raised    = new[cfg_in.NumClusters];
    sleep_q        = new[cfg_in.NumClusters];
    wake_exp_since = new[cfg_in.NumClusters];
    wake_exp_last  = new[cfg_in.NumClusters];
    wake_change    = new[cfg_in.NumClusters];
    wake_port_q    = new[cfg_in.NumClusters];
    foreach (wake_port_q[c]) begin
      wake_port_q[c] = 1'b0;
      wake_change[c] = 0;
    end
    reset_wake();
    foreach (line_last[h]) line_last[h] = '0;
    hold_aplic   = 1'b0;
    hold_wires   = 1'b0;
    hold_reads   = '{1'b0, 1'b0};
    hold_msi_out = 1'b0;
    log_msi_out  = 1'b0;
    hold_csr     = new[cfg_in.NumHarts];
    hold_lines   = new[cfg_in.NumHarts];
    held_csr_out = new[cfg_in.NumHarts];
    foreach (hold_csr[h]) begin
      hold_csr[h]     = 1'b0;
      hold_lines[h]   = 1'b0;
      held_csr_out[h] = 1'b0;
    end
    hold_wake = new[cfg_in.NumClusters];
    foreach (hold_wake[c]) hold_wake[c] = 1'b0;
    foreach (checks[k]) checks[k] = 0;
    csr_exp           = new[num_harts];
    csr_req_q         = new[num_harts];
    csr_out           = new[num_harts];
    line_exp          = new[num_harts];
    line_reached      = new[num_harts];
    line_failed       = new[num_harts];
    line_deadline     = new[num_harts * MaxLines];
    line_free         = new[num_harts * MaxLines];
    line_change_due   = new[num_harts * MaxLines];
    line_toggle_until = new[num_harts * MaxLines];
    foreach (line_change_due[k]) begin
      line_change_due[k]   = 0;
      line_toggle_until[k] = 0;
    end
    line_touch_open = new[num_harts];
    line_settle     = new[num_harts];
    line_csr_wait   = new[num_harts];
    freeze_from     = new[num_harts];
    idc_src_q       = new[num_harts];
    idc_fall_rules  = 0;
    foreach (idc_src_q[h]) idc_src_q[h] = '0;
    frozen_ok         = new[num_harts];
    frozen            = new[num_harts];
    line_in_reset     = new[num_harts];
    fabric_stopped    = 1'b0;
    fabric_exiting    = 1'b0;
    freeze_checks     = 0;
    fabric_stops_seen = 0;
    foreach (frozen_ok[h]) begin
      frozen_ok[h]     = 1'b0;
      frozen[h]        = '0;
      freeze_from[h]   = 0;
      line_in_reset[h] = 1'b0;
    end
    line_open = new[num_harts];
    foreach (line_open[h]) line_open[h] = '0;
    order_hart     = -1;
    order_file     = -1;
    order_branched = 0;
    order_resolved = 0;
    order_ap_sets  = 0;
    order_msg_sets = 0;
    hgeip_free     = '0;
    foreach (line_settle[h]) begin
      line_csr_wait[h]   = 1'b0;
      line_touch_open[h] = 1'b0;
      line_settle[h]     = 0;
    end
    for (int unsigned h = 0; h < num_harts; h++) begin
      csr_out[h]      = 1'b0;
      line_exp[h]     = '0;
      line_reached[h] = '0;
      line_failed[h]  = '0;
    end
    foreach (line_deadline[k]) line_deadline[k] = 0;
    foreach (line_free[k]) line_free[k] = 0;
  endfunction

  function void mismatch(string what);
    mismatches++;
    if (mismatches <= max_print) $display("MISMATCH [%0t ps] %s", $time, what);
    else if (mismatches == max_print + 1) $display("MISMATCH: further mismatches not printed");
  endfunction

  static function string port_name(esk_axi_port_e port);
    case (port)
      PortImsic: return "IMSIC aperture";
      PortAplic: return "APLIC";
      default:   return "MSI manager";
    endcase
  endfunction

  static function string line_name(int unsigned k, int unsigned guests);
    if (k == 0) return "meip";
    if (k == 1) return "seip";
    if (k == guests + 2) return "sgeip";
    return $sformatf("geip[%0d]", k - 2);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Latency bounds
  // ---------------------------------------------------------------------------------------------
  function longint unsigned aperture_bound();
    return (10 + 2 * longint'(exp_b[PortImsic].size())) * fabric_ps + 4 * hart_ps;
  endfunction

  // Sources the notifier could send now, in the model's state.
  function int unsigned sendable_sources();
    int unsigned n;
    int unsigned o;
    n = 1;  // a genmsi
    for (int unsigned i = 1; i <= cfg.NumSources; i++) begin
      o = model.aplic.owner[i];
      if (model.aplic.sm[i] != esk_model_pkg::MSmInactive && model.aplic.en[i] &&
          model.aplic.ie[o] && model.aplic.dm[o]) begin
        n++;
      end
    end
    return n;
  endfunction

  function longint unsigned aplic_bound();
    return (40 + 4 * longint'(sendable_sources())) * fabric_ps + 6 * hart_ps;
  endfunction

  function longint unsigned csr_bound();
    return 50 * fabric_ps + 8 * hart_ps;
  endfunction

  // 64-bit source words of the IDC unit (word w holds sources 64w..64w+63, source 0 included).
  function int unsigned idc_words();
    return (cfg.NumSources + 1 + 63) / 64;
  endfunction

  // From a change of the IDC's inputs (idc_pend, a configuration pulse, a claim pulse) to the
  // IDC line at the unit's output: one rescan, one drain and the top's line register.
  function int unsigned idc_settle_cycles();
    return 2 * (idc_words() + IdcWordStages) + IdcTopLineReg;
  endfunction

  // Longest time one APLIC register access may occupy the front end: its pipeline, a target RAM
  // wait and, for a topi or claimi read, the IDC's read wait.
  function int unsigned aplic_reg_cycles();
    return AplicAccessMax + AplicGuardCycles + idc_words() + IdcWordStages;
  endfunction

  // Bound of the IDC-driven lines after an event of the given kind, in ps from now (section
  // "Direct-mode line bounds" above). APLIC accesses already waiting at the slave (the expected
  // responses, less own: the event's own entries) are counted ahead of this one, each with up
  // to two registers.
  function int unsigned idc_to_inputs(idc_event_e kind, int unsigned own);
    int unsigned to_inputs;
    int unsigned ahead;
    ahead = exp_r[PortAplic].size() + exp_b[PortAplic].size();
    ahead = (ahead > own) ? ahead - own : 0;
    case (kind)
      IdcEvWire: to_inputs = IdcWireToPend;
      IdcEvWrite: begin
        to_inputs = IdcSliceReq + AplicAccessMax + AplicGuardCycles + AplicEffect +
            AplicRegsPerBeat * ahead * aplic_reg_cycles();
      end
      default: begin
        to_inputs = IdcSliceReq + AplicToIdcReq + idc_words() + IdcWordStages + IdcClaimPulse +
            AplicRegsPerBeat * ahead * aplic_reg_cycles();
      end
    endcase
    return to_inputs;
  endfunction

  function longint unsigned idc_bound(idc_event_e kind, int unsigned own = 0);
    int unsigned total;
    total = idc_to_inputs(kind, own) + idc_settle_cycles() + IdcTopIdentityReg;
    return 64'(total) * fabric_ps + 64'(IdcHartSync) * hart_ps;
  endfunction

  // Bound of an IDC-driven line's fall when no source at all is left eligible for the hart's
  // IDCs at the line's level (IDC unit page, "Line": the line output is low 3 cycles after the
  // last eligible source left idc_pend, whatever rescans or configuration pulses are going on;
  // a claimi's source leaves idc_pend one cycle after its claim pulse), then the top-identity
  // engine's line register and the hart's synchronizer. No trigger extends it.
  function longint unsigned idc_fall_bound(idc_event_e kind, int unsigned own = 0);
    int unsigned total;
    total = idc_to_inputs(kind, own) + ((kind == IdcEvRead) ? AplicFrontEnd + IdcClaimToPend : 0) +
        IdcPendToLineLow + IdcTopIdentityReg;
    return 64'(total) * fabric_ps + 64'(IdcHartSync) * hart_ps;
  endfunction

  // Some source is eligible for direct delivery (pending, enabled, active in a direct-mode
  // domain, aimed at hart h) in a domain of line k's level (k = 0 meip: machine-level domains).
  function bit idc_any_source(int unsigned h, int unsigned k);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (cfg.DomainIsMachine[d] != (k == 0)) continue;
      for (int unsigned i = 1; i <= cfg.NumSources; i++) begin
        if (model.aplic.idc_candidate(d, h, i)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // meip (k = 0) or seip (k = 1) of hart h is the IDC line now (eidelivery 0x40000000 in the
  // model's machine or supervisor file).
  function bit idc_driven(int unsigned h, int unsigned k);
    if (k > 1 || h >= cfg.NumIdcHarts) return 1'b0;
    return model.file_of(
        h, (k == 0) ? esk_model_pkg::MFileM : esk_model_pkg::MFileS
    ).aplic_direct();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------------------------
  function logic [MaxLines-1:0] model_lines(int unsigned h);
    logic [                 MaxLines-1:0] v;
    logic [esk_model_pkg::MMaxGuests-1:0] g;
    v    = '0;
    v[0] = model.meip(h);
    v[1] = model.seip(h);
    g    = model.geip(h);
    for (int unsigned k = 1; k <= num_guests; k++) v[k+1] = g[k-1];
    v[num_guests+2] = model.sgeip(h);
    return v;
  endfunction

  // Recomputes hart h's expected lines after a stimulus; touched reopens every line's window.
  // A nonzero bound_idc replaces bound for the lines that are IDC lines now (idc_driven).
  // idc_trig: the event may be a rescan trigger of the IDCs (IDC unit page, "Rescan triggers"),
  // during which an IDC line holds its value: an IDC line still on its way to the expected level
  // gets the bound again from now. An IDC line whose expected level changes before it reached
  // the previous one may still show the previous transition (a late fall, then the rise of the
  // new source, or the reverse) until that transition's deadline: it is free until then.
  function void update_hart(int unsigned h, longint unsigned bound, bit touched,
                            longint unsigned bound_idc = 0, bit idc_trig = 1'b0,
                            longint unsigned fall_idc = 0);
    logic            [MaxLines-1:0] v;
    logic            [MaxLines-1:0] free;
    longint unsigned                deadline;
    int unsigned                    idx;
    bit                             idc;
    bit                             no_src;
    bit                             any_src;
    bit                             src_left;
    take_sets(1'b0);
    v    = model_lines(h);
    free = '0;
    if (int'(h) == order_hart) free = order_free_lines(v);
    if (touched) line_touch_open[h] = 1'b1;
    for (int unsigned k = 0; k < num_lines; k++) begin
      idx      = h * MaxLines + k;
      idc      = bound_idc != 0 && idc_driven(h, k);
      deadline = longint'($time) + (idc ? bound_idc : bound);
      // An IDC line expected low with no eligible source left falls by idc_fall_bound, from
      // the event that took the last source away (src_left), not from a later one.
      any_src  = 1'b0;
      src_left = 1'b0;
      if (k < 2 && idc_driven(h, k)) begin
        any_src         = idc_any_source(h, k);
        src_left        = idc_src_q[h][k] && !any_src;
        idc_src_q[h][k] = any_src;
      end
      no_src = idc && fall_idc != 0 && !v[k] && !any_src;
      // A line whose level depends on an open order is not judged; when the order closes, the
      // line must reach the model's level within order_close_bound() and may move until then.
      if (free[k]) begin
        line_open[h][k]    = 1'b1;
        line_reached[h][k] = 1'b1;
        line_failed[h][k]  = 1'b0;
        continue;
      end
      if (line_open[h][k]) begin
        line_open[h][k]        = 1'b0;
        line_exp[h][k]         = v[k];
        line_reached[h][k]     = 1'b0;
        line_failed[h][k]      = 1'b0;
        line_deadline[idx]     = longint'($time) + order_close_bound();
        line_change_due[idx]   = line_deadline[idx];
        line_toggle_until[idx] = line_deadline[idx];
        continue;
      end
      if (idc && !line_reached[h][k] && v[k] != line_exp[h][k] &&
          line_deadline[idx] > line_free[idx]) begin
        line_free[idx] = line_deadline[idx];
      end
      if (no_src) begin
        // From now, or from the end of a previous transition that may still show.
        deadline = ((longint'($time) > line_free[idx]) ? longint'($time) : line_free[idx]) +
            fall_idc;
        if (v[k] != line_exp[h][k] || (src_left && !line_reached[h][k])) idc_fall_rules++;
      end
      if (touched || v[k] != line_exp[h][k]) begin
        if (v[k] != line_exp[h][k]) begin
          if (longint'($time) <= line_change_due[idx]) line_toggle_until[idx] = deadline;
          line_change_due[idx] = deadline;
        end
        if (line_reached[h][k] || deadline > line_deadline[idx] || no_src) begin
          line_deadline[idx] = deadline;
        end
        line_exp[h][k]     = v[k];
        line_reached[h][k] = 1'b0;
        line_failed[h][k]  = 1'b0;
      end else if (no_src && src_left && !line_reached[h][k] && !line_failed[h][k]) begin
        // The last eligible source has left: no rescan holds the line any longer.
        if (deadline < line_deadline[idx]) line_deadline[idx] = deadline;
        if (deadline < line_change_due[idx]) line_change_due[idx] = deadline;
      end else if (idc && idc_trig && !line_reached[h][k] && !line_failed[h][k]) begin
        if (deadline > line_deadline[idx]) line_deadline[idx] = deadline;
        if (longint'($time) <= line_free[idx] && deadline > line_free[idx]) begin
          line_free[idx] = deadline;
        end
      end
    end
  endfunction

  function void update_all(longint unsigned bound, longint unsigned bound_idc = 0,
                           bit idc_trig = 1'b0, longint unsigned fall_idc = 0);
    for (int unsigned h = 0; h < num_harts; h++) begin
      update_hart(h, bound, 1'b0, bound_idc, idc_trig, fall_idc);
    end
  endfunction

  // An APLIC register write that can be a rescan trigger of the IDCs: a configuration pulse
  // (domaincfg, sourcecfg, msiaddrcfg, target) or the loss of a cached source (in_clrip,
  // clripnum, clrie, clrienum). The set registers, genmsi and the IDC registers are not.
  static function bit idc_trigger_write(logic [14:0] off);
    return off == esk_model_pkg::MOffDomaincfg ||
        (off >= esk_model_pkg::MOffSourcecfg1 && off <= esk_model_pkg::MOffSourcecfgEnd) ||
        (off >= esk_model_pkg::MOffMmsiaddrcfg && off <= esk_model_pkg::MOffSmsiaddrcfgh) ||
        (off >= esk_model_pkg::MOffInClrip && off <= esk_model_pkg::MOffInClripEnd) ||
        off == esk_model_pkg::MOffClripnum ||
        (off >= esk_model_pkg::MOffClrie && off <= esk_model_pkg::MOffClrieEnd) ||
        off == esk_model_pkg::MOffClrienum ||
        (off >= esk_model_pkg::MOffTarget1 && off <= esk_model_pkg::MOffTargetEnd);
  endfunction

  virtual function void line_sample(int unsigned hart, bit meip, bit seip,
                                    logic [esk_model_pkg::MMaxGuests-1:0] geip, bit sgeip);
    logic            [MaxLines-1:0] dut;
    longint unsigned                now;
    int unsigned                    idx;
    if (aplic_osets.size() != 0) poll_osets();
    if (!lines_armed) return;
    now    = longint'($time);
    dut    = '0;
    dut[0] = meip;
    dut[1] = seip;
    for (int unsigned k = 1; k <= num_guests; k++) dut[k+1] = geip[k-1];
    dut[num_guests+2] = sgeip;
    port_lines[hart]  = dut;
    if (maybes.size() != 0) maybe_line_poll(hart);
    if (!lines_armed || hold_lines[hart]) return;
    if (trace && dut != line_last[hart]) begin
      $display("TRACE [%0t ps] hart %0d lines 0x%0h (expected 0x%0h)", $time, hart, dut,
               line_exp[hart]);
    end
    line_last[hart] = dut;
    // Deep idle: the fabric flops that drive the lines are static while the fabric clock is
    // stopped, so once the synchronizers have passed the last value on, every line holds its
    // level until the clock restarts (also for a hart whose lines a test holds).
    if (fabric_stopped) begin
      if (now >= freeze_from[hart]) begin
        if (!frozen_ok[hart]) begin
          frozen[hart]    = dut;
          frozen_ok[hart] = 1'b1;
        end else if (dut != frozen[hart]) begin
          mismatch($sformatf(
                   "hart %0d lines 0x%0h changed from 0x%0h with the fabric clock stopped",
                   hart,
                   dut,
                   frozen[hart]
                   ));
          frozen[hart] = dut;
        end else begin
          freeze_checks++;
        end
      end
      return;
    end
    // From the restart to the return to Q_RUN the exit handshake runs; the windows reopen from
    // the model at Q_RUN (fabric_resumed).
    if (fabric_exiting || hold_lines[hart]) return;
    for (int unsigned k = 0; k < num_lines; k++) begin
      idx = hart * MaxLines + k;
      if (line_open[hart][k]) begin
        // its level depends on an open order (update_hart)
      end else if (now <= line_free[idx]) begin
        // an IDC line finishing the previous transition (update_hart): not judged yet
      end else if (line_touch_open[hart] || now < line_settle[hart]) begin
        // A rescan of a CSR write may still hold the line low: only the deadline applies, and
        // only once the access has answered (the shared CSR row port makes the answer wait
        // behind the other harts' accesses, for which no bound is specified).
        if (!line_touch_open[hart] && !line_reached[hart][k] && !line_failed[hart][k] &&
            now > line_deadline[idx] &&
            dut[k] != line_exp[hart][k]) begin
          mismatch($sformatf(
                   "hart %0d %s is %0d: expected %0d by %0d ps",
                   hart,
                   line_name(
                       k, num_guests
                   ),
                   dut[k],
                   line_exp[hart][k],
                   line_deadline[idx]
                   ));
          line_failed[hart][k] = 1'b1;
        end
      end else if (dut[k] == line_exp[hart][k]) begin
        if (!line_reached[hart][k]) begin
          line_reached[hart][k] = 1'b1;
          line_failed[hart][k]  = 1'b0;
          checks[ChkLine]++;
        end
      end else if (line_reached[hart][k] && now <= line_toggle_until[idx]) begin
        // The level changed and changed back within one bound: the earlier change may reach
        // the port after the line had reached the later level (a pulse); wait for the deadline.
        line_reached[hart][k] = 1'b0;
      end else if (line_reached[hart][k]) begin
        mismatch($sformatf(
                 "hart %0d %s is %0d: it left the expected level %0d without a change",
                 hart,
                 line_name(
                     k, num_guests
                 ),
                 dut[k],
                 line_exp[hart][k]
                 ));
        line_reached[hart][k] = 1'b0;
        line_failed[hart][k]  = 1'b1;
      end else if (!line_failed[hart][k] && !line_csr_wait[hart] && now > line_deadline[idx]) begin
        mismatch($sformatf(
                 "hart %0d %s is %0d: expected %0d by %0d ps",
                 hart,
                 line_name(
                     k, num_guests
                 ),
                 dut[k],
                 line_exp[hart][k],
                 line_deadline[idx]
                 ));
        line_failed[hart][k] = 1'b1;
      end
    end
  endfunction

  // Every line has reached its expected level (no window is open).
  function bit lines_settled();
    for (int unsigned h = 0; h < num_harts; h++) begin
      if (line_in_reset[h]) continue;  // no sample: judged from its release (lines_reset)
      for (int unsigned k = 0; k < num_lines; k++) begin
        if (!line_reached[h][k]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The latest deadline of a line that has not reached its level yet (0 when none).
  function longint unsigned lines_deadline();
    longint unsigned d;
    d = 0;
    for (int unsigned h = 0; h < num_harts; h++) begin
      if (line_in_reset[h]) continue;
      for (int unsigned k = 0; k < num_lines; k++) begin
        if (!line_reached[h][k] && line_deadline[h*MaxLines+k] > d) begin
          d = line_deadline[h*MaxLines+k];
        end
      end
    end
    return d;
  endfunction

  // Reports every line that has not reached its expected level.
  function void report_unsettled_lines();
    for (int unsigned h = 0; h < num_harts; h++) begin
      if (line_in_reset[h]) continue;
      for (int unsigned k = 0; k < num_lines; k++) begin
        if (!line_reached[h][k] && !line_failed[h][k]) begin
          mismatch($sformatf(
                   "hart %0d %s never reached the expected level %0d",
                   h,
                   line_name(
                       k, num_guests
                   ),
                   line_exp[h][k]
                   ));
          line_failed[h][k] = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------------------------
  static function logic [63:0] lane_bits(logic [7:0] lanes);
    logic [63:0] m;
    for (int unsigned l = 0; l < 8; l++) m[8*l+:8] = {8{lanes[l]}};
    return m;
  endfunction

  function void add_beat_resp(int unsigned p, esk_pkg::axi_id_t id, int unsigned n,
                              logic [1:0] resp);
    exp_b_t e;
    if (n == 0) begin
      e.id   = id;
      e.resp = resp;
      e.sets.delete();
      exp_b[p].push_back(e);
    end else if (exp_b[p].size() != 0) begin
      exp_b[p][$].resp = esk_model_pkg::resp_max(exp_b[p][$].resp, resp);
    end
  endfunction

  virtual function void axi_write_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       int unsigned n, esk_pkg::axi_w_chan_t w);
    logic                               [63:0] a;
    logic                               [63:0] dq        [$];
    logic                               [ 7:0] sq        [$];
    logic                               [ 1:0] resp;
    int unsigned                               hart;
    int unsigned                               file;
    bit                                        pend_save;
    esk_model_pkg::esk_imsic_file_model        fm;
    int unsigned                               d;
    logic                               [14:0] off;
    bit                                        trig;
    int                                        gm_d;
    bit                                        gm_take;
    if ((port == PortImsic && hold_imsic) || (port == PortAplic && hold_aplic)) begin
      if (n == 0) held_b[port].push_back(aw.id);
      return;
    end
    // A timeout due by now re-pends its source before the write is applied.
    if (port == PortAplic) msi_timeout_poll();
    a = esk_model_pkg::beat_addr(aw.addr, aw.burst, 32'(aw.len), 32'(aw.size), n);
    dq.push_back(w.data);
    sq.push_back(w.strb);
    if (trace) begin
      $display("TRACE [%0t ps] %s write beat %0d addr 0x%0h data 0x%016h strb 0x%02h burst %0d",
               $time, port_name(port), n, a, w.data, w.strb, aw.burst);
    end
    case (port)
      PortImsic: begin
        if (oracle_on && model.map.decode(
                a, hart, file
            ) == esk_model_pkg::ApFile && hart == o_hart && file == o_file &&
                aw.burst == esk_model_pkg::MBurstIncr && oracle_beat(
                a, w
            )) begin
          // The oracle owns the identity's pending bit: the model applies the rest of the beat.
          fm           = model.file_of(o_hart, o_file);
          pend_save    = fm.eip[o_id];
          resp         = model.imsic_write(a, dq, sq, aw.burst, 0, 32'(aw.size));
          fm.eip[o_id] = pend_save;
          add_beat_resp(PortImsic, aw.id, n, resp);
          if (exp_b[PortImsic].size() != 0) begin
            exp_b[PortImsic][$].sets.push_back(oracle.set_accept(longint'($time)));
          end
          return;
        end
        resp = model.imsic_write(a, dq, sq, aw.burst, 0, 32'(aw.size));
        add_beat_resp(PortImsic, aw.id, n, resp);
        take_sets(1'b1);
        if (model.map.decode(a, hart, file) == esk_model_pkg::ApFile) begin
          update_hart(hart, aperture_bound(), 1'b0);
        end
      end
      PortAplic: begin
        // The model takes one beat at a time: a beat past the burst's 4 KiB page is judged here.
        if (model.aplic_beat_past_page(aw.addr, a, aw.burst)) begin
          add_beat_resp(PortAplic, aw.id, n, esk_model_pkg::MRespSlverr);
          return;
        end
        note_sends();
        clear_window_beat(aw.id, a, w, aw.burst);
        gm_d    = genmsi_beat(a, aw.size, w.strb);
        gm_take = gm_d >= 0 && aw.burst == esk_model_pkg::MBurstIncr && model.aplic.dm[gm_d];
        resp    = model.aplic_write(a, dq, sq, aw.burst, 0, 32'(aw.size));
        if (gm_take) genmsi_taken(gm_d, aw.id);
        note_sends();
        add_beat_resp(PortAplic, aw.id, n, resp);
        trig = model.aplic_decode(a, d, off) &&
            (idc_trigger_write({off[14:3], 3'b000}) || idc_trigger_write({off[14:3], 3'b100}));
        update_all(aplic_bound(), idc_bound(IdcEvWrite, 1), trig, idc_fall_bound(IdcEvWrite, 1));
      end
      default: begin
        if (n == 0 && hold_msi_out) begin
          held_msi_writes.push_back(aw);
          held_msi_data.push_back(w);
        end else if (n == 0) begin
          match_external_msi(aw, w);
          if (log_msi_out) begin
            held_msi_writes.push_back(aw);
            held_msi_data.push_back(w);
          end
        end
      end
    endcase
  endfunction

  function void match_external_msi(esk_pkg::axi_ax_chan_t aw, esk_pkg::axi_w_chan_t w);
    int unsigned        lane;
    logic        [31:0] data;
    logic        [ 3:0] strb;
    logic        [ 3:0] other;
    int                 idx;
    ext_out_t           eo;
    lane  = 32'(aw.addr[2]);
    data  = w.data[32*lane+:32];
    strb  = w.strb[4*lane+:4];
    other = w.strb[4*(1-lane)+:4];
    if (aw.len != 0 || aw.burst != esk_model_pkg::MBurstIncr || strb != 4'hF || other != 4'h0) begin
      mismatch($sformatf(
               {
                 "external MSI write to 0x%0h: len %0d burst %0d strobes 0x%02h, ",
                 "expected one INCR beat with the 4 strobes of its 32-bit word"
               },
               aw.addr,
               aw.len,
               aw.burst,
               w.strb
               ));
    end
    maybe_poll();
    idx = -1;
    foreach (model.ext_msis[k]) begin
      if (model.ext_msis[k].addr == aw.addr && model.ext_msis[k].data == data) begin
        idx = k;
        break;
      end
    end
    if (idx < 0 && late_cancelled(aw.addr, data)) begin
      // reported by late_cancelled
    end else if (idx < 0) begin
      mismatch($sformatf(
               "external MSI to 0x%0h data 0x%0h: the model sent no such MSI (%0d %s)",
               aw.addr,
               data,
               model.ext_msis.size(),
               "unmatched model MSIs"
               ));
      foreach (model.ext_msis[k]) begin
        if (k < 8) begin
          $display("  model MSI %0d: addr 0x%0h data 0x%0h", k, model.ext_msis[k].addr,
                   model.ext_msis[k].data);
        end
      end
    end else begin
      eo.id        = aw.id;
      eo.msg       = model.ext_msis[idx];
      eo.t_aw      = longint'($time);
      eo.timed_out = 1'b0;
      ext_out.push_back(eo);
      maybe_seen(model.ext_msis[idx]);
      model.ext_msis.delete(idx);
      checks[ChkMsiOut]++;
    end
    if (msi_attr_check && (aw.prot != model.csp.aw_prot || aw.cache != model.csp.aw_cache ||
                           aw.qos != model.csp.aw_qos)) begin
      mismatch($sformatf(
               "external MSI to 0x%0h: AWPROT %0d AWCACHE %0d AWQOS %0d, msiaxattr %0d %0d %0d",
               aw.addr,
               aw.prot,
               aw.cache,
               aw.qos,
               model.csp.aw_prot,
               model.csp.aw_cache,
               model.csp.aw_qos
               ));
    end
  endfunction

  virtual function void axi_write_resp(esk_axi_port_e port, esk_pkg::axi_ax_chan_t aw,
                                       esk_pkg::axi_b_chan_t b);
    int    idx;
    string what;
    if (port == PortMsi) begin
      ext_msi_resp(b);
      return;
    end
    foreach (held_b[port][k]) begin
      if (held_b[port][k] == b.id) begin
        held_b[port].delete(k);
        return;
      end
    end
    idx = -1;
    foreach (exp_b[port][k]) begin
      if (exp_b[port][k].id == b.id) begin
        idx = k;
        break;
      end
    end
    if (idx < 0) begin
      mismatch($sformatf(
               "%s B id 0x%02h: no write of that ID awaits a response", port_name(port), b.id));
      return;
    end
    what = $sformatf("%s B id 0x%02h of the write to 0x%0h", port_name(port), b.id, aw.addr);
    if (b.resp != exp_b[port][idx].resp) begin
      mismatch($sformatf(
               "%s (len %0d burst %0d): resp %0d, expected %0d",
               what,
               aw.len,
               aw.burst,
               b.resp,
               exp_b[port][idx].resp
               ));
    end
    checks[ChkAxiB]++;
    if (exp_b[port][idx].osets.size() != 0 && order_hart >= 0) begin
      foreach (exp_b[port][idx].osets[k]) begin
        orders[exp_b[port][idx].osets[k].file].set_done(exp_b[port][idx].osets[k].h);
      end
      update_hart(32'(order_hart), aperture_bound(), 1'b0);
    end
    if (oracle_on) begin
      foreach (exp_b[port][idx].sets[k]) oracle.set_b(exp_b[port][idx].sets[k], longint'($time));
    end
    exp_b[port].delete(idx);
    if (port == PortAplic) begin
      foreach (gm_on[d]) begin
        if (gm_on[d] && gm_wb_ps[d] == 0 && gm_wid[d] == b.id) gm_wb_ps[d] = longint'($time);
      end
      foreach (maybes[k]) begin
        if (!maybes[k].b_seen && maybes[k].b_id == b.id) begin
          maybes[k].b_seen   = 1'b1;
          maybes[k].due      = longint'($time) + 64'(ClearToAw) * fabric_ps;
          maybes[k].line_due = longint'($time) + clear_to_line();
        end
      end
    end
  endfunction

  virtual function void axi_read_addr(esk_axi_port_e port, esk_pkg::axi_ax_chan_t ar);
    logic        [ 1:0] rq                                                                  [$];
    logic        [63:0] dq                                                                  [$];
    logic        [63:0] a;
    int unsigned        d;
    logic        [14:0] off;
    exp_r_t             e;
    logic        [11:0] coff;
    logic        [31:0] lo_mask;
    logic        [31:0] hi_mask;
    bit                 claims;  // the read reaches an IDC structure (a claimi read claims)
    bit                 claim_trig;  // it reads claimi: a claim is a rescan trigger
    claims     = 1'b0;
    claim_trig = 1'b0;
    if (port == PortAplic) msi_timeout_poll();
    if (port != PortMsi && hold_reads[port]) begin
      for (int unsigned n = 0; n <= 32'(ar.len); n++) held_r[port].push_back(ar.id);
      return;
    end
    case (port)
      PortImsic: model.imsic_read(ar.addr, ar.burst, 32'(ar.len), 32'(ar.size), rq, dq);
      PortAplic: begin
        maybe_poll();
        model.aplic_read(ar.addr, ar.burst, 32'(ar.len), 32'(ar.size), rq, dq);
        note_sends();
        take_sets(1'b0);
      end
      default: begin
        mismatch($sformatf("read of 0x%0h on the MSI manager port", ar.addr));
        return;
      end
    endcase
    for (int unsigned n = 0; n <= 32'(ar.len); n++) begin
      a      = esk_model_pkg::beat_addr(ar.addr, ar.burst, 32'(ar.len), 32'(ar.size), n);
      e.id   = ar.id;
      e.resp = rq[n];
      e.data = dq[n];
      e.mask = lane_bits(esk_axi_item::active_lanes(a, ar.size));
      if (port == PortAplic) begin
        if (!aplic_rdata_check) e.mask = e.mask & ~inflight_mask(a, ar.size);
        if (model.aplic_decode(
                a, d, off
            ) && {off[14:3], 3'b000} == esk_model_pkg::MOffGenmsi &&
                (!a[2] || ar.size == 3'd3)) begin
          e.mask[12] = 1'b0;  // genmsi Busy: judged at the R by genmsi_read_check
          if (rq[n] == esk_model_pkg::MRespOkay && model.aplic.dm[d]) genmsi_read(ar.id, n, d);
        end
        if (model.aplic_decode(a, d, off) && off >= esk_model_pkg::MOffIdc) claims = 1'b1;
        // a beat that covers claimi: at its offset, or a 64-bit beat at topi
        if (model.aplic_decode(
                a, d, off
            ) && off >= esk_model_pkg::MOffIdc &&
                (off[4:0] == esk_model_pkg::MIdcClaimi ||
                 (off[4:0] == esk_model_pkg::MIdcTopi && ar.size == 3'd3))) begin
          claim_trig = 1'b1;
        end
        if (model.csp_decode(a, coff)) begin
          lo_mask = csp_mask({coff[11:3], 3'b000});
          hi_mask = csp_mask({coff[11:3], 3'b100});
          e.mask  = e.mask & ~{hi_mask, lo_mask};
        end
      end
      exp_r[port].push_back(e);
    end
    // A claimi read claims: the lines may change.
    if (claims) begin
      update_all(aplic_bound(), idc_bound(IdcEvRead, 32'(ar.len) + 1), claim_trig, idc_fall_bound(
                 IdcEvRead, 32'(ar.len) + 1));
    end
  endfunction

  // The clstatus PENDING bits of beat n of a page read that are not compared at its R: PENDING
  // follows the lines of the cluster's harts, so while one of them is within its bound and has
  // not reached the model's level (or its level depends on an open order) the block may still
  // show the level before.
  function logic [63:0] pending_unsettled(esk_pkg::axi_ax_chan_t ar, int unsigned n);
    logic [63:0] a;
    logic [11:0] coff;
    logic [11:0] woff;
    logic [63:0] m;
    m = '0;
    a = esk_model_pkg::beat_addr(ar.addr, ar.burst, 32'(ar.len), 32'(ar.size), n);
    if (!model.csp_decode(a, coff)) return m;
    for (int unsigned w = 0; w < 2; w++) begin
      woff = {coff[11:3], w[0], 2'b00};
      if (model.csp.is_clstatus(woff) && !cluster_lines_settled(model.csp.cluster_of(woff))) begin
        m[32*w+esk_model_pkg::MClPending] = 1'b1;
      end
    end
    return m;
  endfunction

  // No line of a hart of cluster c is still within its bound before reaching the model's level,
  // and none depends on an open order.
  function bit cluster_lines_settled(int c);
    int unsigned h;
    for (int unsigned k = 0; k < cfg.HartsPerCluster; k++) begin
      h = 32'(c) * cfg.HartsPerCluster + k;
      if (h >= num_harts) break;
      for (int unsigned l = 0; l < num_lines; l++) begin
        if (line_open[h][l]) return 1'b0;
        if (!line_reached[h][l] && longint'($time) <= line_deadline[h*MaxLines+l]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // clstatus WAKE of cluster c is not compared: requests may follow one another (the model's
  // wake_free), or the wake request at the port is high or changed within WakeReadSlack fabric
  // cycles (WAKE is that request through a synchronizer, sampled a few cycles before the R, and
  // a request in progress when the cluster is released completes its handshake).
  function bit wake_free(int unsigned c);
    if (model.wake_free(c)) return 1'b1;
    return wake_port_q[c] || longint'($time) < wake_change[c] + WakeReadSlack * fabric_ps;
  endfunction

  virtual function void wake_level(int unsigned cluster, bit wake_req);
    if (wake_req != wake_port_q[cluster]) wake_change[cluster] = longint'($time);
    wake_port_q[cluster] = wake_req;
  endfunction

  // Bits of the page register at off that are not compared.
  function logic [31:0] csp_mask(logic [11:0] off);
    logic [31:0] m;
    m = model.csp.unchecked_mask(off);
    if (model.csp.is_clstatus(off) && wake_free(32'(model.csp.cluster_of(off)))) begin
      m[esk_model_pkg::MClWake] = 1'b1;
    end
    if (msierr_uncertain && (off == esk_model_pkg::MCspMsierrstatus ||
                             off == esk_model_pkg::MCspMsierraddrlo ||
                             off == esk_model_pkg::MCspMsierraddrhi ||
                             off == esk_model_pkg::MCspMsierrcount)) begin
      m = '1;
    end
    return m;
  endfunction

  virtual function void axi_read_beat(esk_axi_port_e port, esk_pkg::axi_ax_chan_t ar,
                                      int unsigned n, esk_pkg::axi_r_chan_t r);
    int     idx;
    exp_r_t e;
    string  what;
    if (port == PortMsi) return;
    foreach (held_r[port][k]) begin
      if (held_r[port][k] == r.id) begin
        held_r[port].delete(k);
        return;
      end
    end
    idx = -1;
    foreach (exp_r[port][k]) begin
      if (exp_r[port][k].id == r.id) begin
        idx = k;
        break;
      end
    end
    if (idx < 0) begin
      mismatch($sformatf("%s R id 0x%02h: no read of that ID awaits data", port_name(port), r.id));
      return;
    end
    e = exp_r[port][idx];
    if (port == PortAplic) e.mask = e.mask & ~pending_unsettled(ar, n);
    what = $sformatf("%s R id 0x%02h beat %0d of the read of 0x%0h", port_name(port), r.id, n,
                     ar.addr);
    what = $sformatf("%s (len %0d size %0d burst %0d)", what, ar.len, ar.size, ar.burst);
    if (r.resp != e.resp) begin
      mismatch($sformatf("%s: resp %0d, expected %0d", what, r.resp, e.resp));
    end else if (r.resp == esk_model_pkg::MRespOkay && ((r.data ^ e.data) & e.mask) != '0) begin
      mismatch(
          $sformatf(
          "%s: data 0x%016h, expected 0x%016h in the lanes 0x%016h", what, r.data, e.data, e.mask));
    end
    if (port == PortAplic) genmsi_read_check(r.id, n, r.resp, r.data, what);
    checks[ChkAxiR]++;
    exp_r[port].delete(idx);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // CSR ports
  // ---------------------------------------------------------------------------------------------
  virtual function void csr_req(int unsigned hart, esk_pkg::csr_req_t req);
    if (hold_csr[hart]) begin
      held_csr_out[hart] = 1'b1;
      return;
    end
    if (oracle_on && hart == o_hart && req.csr == esk_pkg::CsrRegTopei && csr_file(
            req
        ) == int'(o_file)) begin
      // A claim (or topei read) of the oracle's file: judged at its response.
      if (req.op != esk_pkg::CsrOpRead) o_claim_out = 1'b1;
      else o_read_out = 1'b1;
      o_req_t         = longint'($time);
      csr_req_q[hart] = req;
      csr_out[hart]   = 1'b1;
      return;
    end
    if (trace) begin
      $display(
          "TRACE [%0t ps] hart %0d CSR op %0d csr %0d priv %0d vgein %0d isel 0x%03h wdata 0x%0h",
          $time, hart, 32'(req.op), 32'(req.csr), 32'(req.priv), 32'(req.vgein), 32'(req.isel),
          req.wdata);
    end
    if (int'(hart) == order_hart) order_csr_req(req);
    // A tracked file's access with an open order is judged at its response (order_csr_rsp).
    if (int'(hart) != order_hart || order_file < 0 || orders[order_file].exact_access()) begin
      csr_exp[hart] = model.csr_access(hart, req);
    end
    csr_req_q[hart] = req;
    csr_out[hart]   = 1'b1;
    if (stable_lines && req.op != esk_pkg::CsrOpRead) line_csr_wait[hart] = 1'b1;
    update_hart(hart, csr_bound(), req.op != esk_pkg::CsrOpRead && !stable_lines);
  endfunction

  // A CSR request of order_hart: an access of a file begins in its order tracking (order_file);
  // an hgeip read notes the guest files whose line may be read either way.
  function void order_csr_req(esk_pkg::csr_req_t req);
    order_file = -1;
    if (req.csr == esk_pkg::CsrRegIreg || req.csr == esk_pkg::CsrRegTopei) begin
      order_file = csr_file(req);
      if (order_file >= 0) void'(orders[order_file].begin_access());
    end else if (req.csr == esk_pkg::CsrRegHgeip) begin
      hgeip_free = '0;
      for (int unsigned f = esk_model_pkg::MFileS + 1; f < model.fph; f++) begin
        hgeip_events[f] = orders[f].events;
        if (!orders[f].clean()) hgeip_free[f-esk_model_pkg::MFileS] = 1'b1;
      end
    end
  endfunction

  // The response of a tracked access with an open order: the orders that answer so survive.
  function void order_csr_rsp(int unsigned hart, esk_pkg::csr_req_t q, esk_pkg::csr_rsp_t rsp);
    string why;
    int    f;
    f = order_file;
    if (!orders[f].resolve(q, rsp, why)) begin
      mismatch($sformatf(
               {
                 "hart %0d file %0d CSR op %0d csr %0d isel 0x%03h wdata 0x%0h: rdata 0x%0h ",
                 "error %0d: %s"
               },
               hart,
               f,
               32'(q.op),
               32'(q.csr),
               32'(q.isel),
               q.wdata,
               rsp.rdata,
               32'(rsp.error),
               why
               ));
    end
    model.set_file(hart, 32'(f), orders[f].rep());
  endfunction

  // The file (model numbering) of an Ireg or Topei access; -1 for an access that answers error.
  function int csr_file(esk_pkg::csr_req_t req);
    case (req.priv)
      esk_pkg::PrivM: return int'(esk_model_pkg::MFileM);
      esk_pkg::PrivS: return int'(esk_model_pkg::MFileS);
      esk_pkg::PrivVs: begin
        if (req.vgein == '0 || 32'(req.vgein) > cfg.NumGuests) return -1;
        return int'(esk_model_pkg::MFileS) + int'(req.vgein);
      end
      default:        return -1;
    endcase
  endfunction

  // The response of a claim or topei read of the claim oracle's file.
  function void oracle_csr_rsp(int unsigned hart, esk_pkg::csr_rsp_t rsp);
    logic  [63:0] v;
    bit           got;
    string        why;
    v   = {37'd0, 11'(o_id), 5'd0, 11'(o_id)};
    got = (rsp.rdata == v);
    if (rsp.error || !(got || rsp.rdata == '0)) begin
      mismatch($sformatf(
               "hart %0d claim oracle: topei 0x%0h error %0d, expected 0x%0h or 0",
               hart,
               rsp.rdata,
               32'(rsp.error),
               v
               ));
    end else if (o_claim_out && !oracle.claim(o_req_t, longint'($time), got, why)) begin
      mismatch($sformatf(
               "hart %0d claim of identity %0d (request %0d ps): %s", hart, o_id, o_req_t, why));
    end
    checks[ChkCsr]++;
    o_claim_out   = 1'b0;
    o_read_out    = 1'b0;
    csr_out[hart] = 1'b0;
  endfunction

  virtual function void csr_rsp(int unsigned hart, esk_pkg::csr_rsp_t rsp);
    esk_pkg::csr_req_t        q;
    logic              [63:0] mask;
    bit                       tracked;
    if (held_csr_out[hart]) begin
      held_csr_out[hart] = 1'b0;
      return;
    end
    if (!csr_out[hart]) begin
      mismatch($sformatf("hart %0d CSR response without a request", hart));
      return;
    end
    if (oracle_on && hart == o_hart && (o_claim_out || o_read_out)) begin
      oracle_csr_rsp(hart, rsp);
      return;
    end
    q    = csr_req_q[hart];
    mask = '1;
    if (int'(hart) == order_hart && q.csr == esk_pkg::CsrRegHgeip) begin
      // hgeip bits of guest files whose line depends on an open order, or that took a set
      // during the read, may read either way.
      for (int unsigned f = esk_model_pkg::MFileS + 1; f < model.fph; f++) begin
        if (hgeip_free[f-esk_model_pkg::MFileS] || !orders[f].clean() ||
            orders[f].events != hgeip_events[f]) begin
          mask[f-esk_model_pkg::MFileS] = 1'b0;
        end
      end
    end
    tracked = int'(hart) == order_hart && order_file >= 0;
    if (tracked && !orders[order_file].exact_access()) begin
      order_csr_rsp(hart, q, rsp);
    end else if (rsp.error != csr_exp[hart].error ||
                 ((rsp.rdata ^ csr_exp[hart].rdata) & mask) != '0) begin
      mismatch($sformatf(
               {
                 "hart %0d CSR op %0d csr %0d priv %0d vgein %0d isel 0x%03h wdata ",
                 "0x%0h: rdata 0x%0h error %0d, expected rdata 0x%0h error %0d"
               },
               hart,
               32'(q.op),
               32'(q.csr),
               32'(q.priv),
               32'(q.vgein),
               32'(q.isel),
               q.wdata,
               rsp.rdata,
               32'(rsp.error),
               csr_exp[hart].rdata,
               32'(csr_exp[hart].error)
               ));
    end
    if (tracked && orders[order_file].exact_access()) orders[order_file].end_exact();
    if (int'(hart) == order_hart) order_file = -1;
    checks[ChkCsr]++;
    csr_out[hart] = 1'b0;
    if (tracked) update_hart(hart, csr_bound(), 1'b0);
    // After the response the next top identity is valid within 12 fabric cycles (claim
    // response and next top identity budgets), then the lines' synchronizers.
    if (line_touch_open[hart]) begin
      line_touch_open[hart] = 1'b0;
      line_settle[hart]     = longint'($time) + 16 * fabric_ps + 4 * hart_ps;
      for (int unsigned k = 0; k < num_lines; k++) begin
        if (!line_reached[hart][k] && line_deadline[hart*MaxLines+k] < line_settle[hart] + 8 *
            fabric_ps) begin
          line_deadline[hart*MaxLines+k] = line_settle[hart] + 8 * fabric_ps;
        end
      end
    end
    // Stable-line mode: after a write's response its lines are due within the same settling
    // time (they were never free to move meanwhile).
    if (line_csr_wait[hart]) begin
      line_csr_wait[hart] = 1'b0;
      for (int unsigned k = 0; k < num_lines; k++) begin
        if (!line_reached[hart][k] && line_deadline[hart*MaxLines+k] < longint'($time) + 24 *
            fabric_ps + 4 * hart_ps) begin
          line_deadline[hart*MaxLines+k] = longint'($time) + 24 * fabric_ps + 4 * hart_ps;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Wired inputs and protocol errors
  // ---------------------------------------------------------------------------------------------
  virtual function void wire_change(int unsigned src, bit level);
    bit pend_was;
    wire_prev_ps[src] = wire_ps[src];
    wire_ps[src]      = longint'($time);
    if (hold_wires) return;
    if (trace) $display("TRACE [%0t ps] wire %0d = %0d", $time, src, level);
    pend_was = model.aplic.pend[src];
    model.wire_set(src, level);
    note_sends();
    src_busy(src);
    update_all(aplic_bound(), idc_bound(IdcEvWire), pend_was && !model.aplic.pend[src],
               idc_fall_bound(IdcEvWire));
  endfunction

  virtual function void protocol_error(string where, string what);
    mismatch($sformatf("protocol %s: %s", where, what));
  endfunction

  // Reset of the block: the model back to its reset state, every expectation dropped, every
  // line expected low (after reset every file reads zero) from the next arming of the lines.
  // fabric_only: a fabric reset alone, which keeps the model's always-on state (the cluster sleep
  // and wake state, the denial cause) and the wake pairs' checks.
  function void reset(bit fabric_only = 1'b0);
    if (fabric_only) model.fabric_reset();
    else model.reset();
    for (int unsigned p = 0; p < 2; p++) begin
      exp_b[p].delete();
      exp_r[p].delete();
      held_b[p].delete();
      held_r[p].delete();
    end
    hold_imsic = 1'b0;
    hold_aplic = 1'b0;
    hold_wires = 1'b0;
    for (int unsigned h = 0; h < num_harts; h++) begin
      csr_out[h]         = 1'b0;
      held_csr_out[h]    = 1'b0;
      hold_csr[h]        = 1'b0;
      hold_lines[h]      = 1'b0;
      line_exp[h]        = '0;
      line_reached[h]    = '0;
      line_failed[h]     = '0;
      line_touch_open[h] = 1'b0;
      line_csr_wait[h]   = 1'b0;
      line_settle[h]     = 0;
    end
    foreach (line_change_due[k]) begin
      line_change_due[k]   = 0;
      line_toggle_until[k] = 0;
    end
    oracle_on        = 1'b0;
    o_claim_out      = 1'b0;
    o_read_out       = 1'b0;
    msierr_uncertain = 1'b0;
    ext_out.delete();
    foreach (gm_on[d]) gm_on[d] = 1'b0;
    gm_chk.delete();
    foreach (recent_due[i]) recent_due[i] = 0;
    maybes.delete();
    cancelled_ext.delete();
    aplic_osets.delete();
    order_file = -1;
    foreach (line_open[h]) line_open[h] = '0;
    if (order_hart >= 0) begin
      foreach (orders[f]) orders[f].reset(model.file_of(32'(order_hart), f));
    end
    // The wake pairs and the cluster sleep state are always-on: a fabric reset alone keeps them.
    if (!fabric_only) reset_wake();
    // The deadlines count from the end of the reset (wait_reset_done arms the lines).
    foreach (line_deadline[k]) line_deadline[k] = longint'($time) + 400000 + csr_bound();
    foreach (line_free[k]) line_free[k] = 0;
  endfunction

  // Ends a hold of hart h's lines: every line's window reopens from the model's state now.
  function void release_lines(int unsigned h, longint unsigned bound);
    hold_lines[h] = 1'b0;
    reopen_lines(h, bound);
  endfunction

  // Every line window of hart h reopens from now with the model's level, within bound.
  function void reopen_lines(int unsigned h, longint unsigned bound);
    update_hart(h, bound, 1'b1);
    line_touch_open[h] = 1'b0;
    line_settle[h]     = longint'($time);
  endfunction

  // The block's fabric clock (esk_clk_if.fabric_en) stopped or started. A stop starts the
  // deep-idle hold rule: the last fabric edge comes no later than the stop, and the lines'
  // synchronizers pass its value on within LineSyncEdges hart edges.
  function void fabric_clock(bit running);
    if (!running && !fabric_stopped) begin
      fabric_stopped = 1'b1;
      fabric_exiting = 1'b0;
      fabric_stops_seen++;
      foreach (frozen_ok[h]) begin
        frozen_ok[h]   = 1'b0;
        freeze_from[h] = longint'($time) + 64'(LineSyncEdges) * hart_ps;
      end
    end else if (running && fabric_stopped) begin
      fabric_stopped = 1'b0;
      fabric_exiting = 1'b1;
    end
  endfunction

  // The Q-channel is back in Q_RUN after a restart of the fabric clock: the windows of every
  // hart whose lines are not held reopen from the model with the APLIC bound (a wired edge of
  // deep idle is delivered after the restart).
  function void fabric_resumed();
    if (!fabric_exiting) return;
    fabric_exiting = 1'b0;
    for (int unsigned h = 0; h < num_harts; h++) begin
      if (lines_armed && !hold_lines[h]) reopen_lines(h, aplic_bound());
    end
  endfunction

  // The cluster reset of hart h asserted, or released at this hart edge (the line monitor).
  // In reset the synchronizers read 0 and nothing is sampled; from the release they show the
  // fabric's lines within the reset synchronizer's and the line synchronizer's edges, so every
  // window reopens with that bound (or a later deadline it already had).
  virtual function void lines_reset(int unsigned hart, bit in_reset);
    longint unsigned bound;
    line_in_reset[hart] = in_reset;
    if (in_reset) return;
    bound             = 64'(ReleaseToLinesEdges) * hart_ps;
    frozen_ok[hart]   = 1'b0;
    freeze_from[hart] = longint'($time) + bound;
    if (lines_armed && !fabric_stopped && !fabric_exiting && !hold_lines[hart]) begin
      reopen_lines(hart, bound);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // External MSI responses and timeouts
  // ---------------------------------------------------------------------------------------------
  function void ext_msi_resp(esk_pkg::axi_b_chan_t b);
    int idx;
    idx = -1;
    foreach (ext_out[k]) begin
      if (ext_out[k].id == b.id) begin
        idx = k;
        break;
      end
    end
    if (idx < 0) return;  // a write the model did not send was reported at its AW
    if (trace) begin
      $display("TRACE [%0t ps] MSI manager B id 0x%02h resp %0d: source %0d domain %0d%s", $time,
               b.id, b.resp, ext_out[idx].msg.src, ext_out[idx].msg.dom,
               ext_out[idx].msg.genmsi ? " (genmsi)" : "");
    end
    msi_timeout_poll();
    if (ext_out[idx].timed_out) begin
      // A timeout retired the write: its late B completes nothing (architecture specification,
      // "AXI master to notifier").
      late_b++;
      ext_out.delete(idx);
      return;
    end
    if (!ext_out[idx].timed_out && model.csp.msi_timeout != '0 && age_cycles(
            ext_out[idx].t_aw
        ) + 64'(TimeoutSlack) >= 64'(model.csp.msi_timeout)) begin
      msierr_uncertain = 1'b1;  // the B came about when the timeout is due: either is right
    end
    model.ext_msi_done(ext_out[idx].msg, b.resp, 1'b0);
    if (ext_out[idx].msg.genmsi) genmsi_end(ext_out[idx].msg.dom);
    if (!ext_out[idx].msg.genmsi && ext_out[idx].msg.src <= cfg.NumSources) begin
      src_busy(ext_out[idx].msg.src);
    end
    note_sends();
    ext_out.delete(idx);
    update_all(aplic_bound());
  endfunction

  function longint unsigned age_cycles(longint unsigned t);
    return (longint'($time) - t) / fabric_ps;
  endfunction

  function void msi_timeout_poll();
    longint unsigned to;
    to = 64'(model.csp.msi_timeout);
    if (to == 0) return;
    foreach (ext_out[k]) begin
      if (!ext_out[k].timed_out) begin
        if (age_cycles(ext_out[k].t_aw) > to + 64'(TimeoutSlack)) begin
          model.ext_msi_done(ext_out[k].msg, 2'b00, 1'b1);
          ext_out[k].timed_out = 1'b1;
          if (ext_out[k].msg.genmsi) genmsi_end(ext_out[k].msg.dom);
          if (!ext_out[k].msg.genmsi && ext_out[k].msg.src <= cfg.NumSources) begin
            src_busy(ext_out[k].msg.src);
          end
        end else if (age_cycles(ext_out[k].t_aw) + 64'(TimeoutSlack) >= to) begin
          msierr_uncertain = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cluster reset with a CSR access outstanding
  // ---------------------------------------------------------------------------------------------
  function void csr_abandon(int unsigned hart);
    esk_pkg::csr_req_t q;
    int                f;
    if (!csr_out[hart]) return;
    q = csr_req_q[hart];
    f = csr_file(q);
    if (q.csr == esk_pkg::CsrRegTopei && q.op != esk_pkg::CsrOpRead && f >= 0 &&
        !csr_exp[hart].error) begin
      model.claim_rollback(hart, f, 32'(csr_exp[hart].rdata[26:16]));
    end
    if (int'(hart) == order_hart && order_file >= 0) begin
      if (orders[order_file].exact_access()) orders[order_file].end_exact();
      else mismatch($sformatf("hart %0d: an access with an open order was abandoned", hart));
      order_file = -1;
    end
    csr_out[hart]       = 1'b0;
    line_csr_wait[hart] = 1'b0;
    update_hart(hart, csr_bound(), 1'b1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Wake pairs
  // ---------------------------------------------------------------------------------------------
  function void reset_wake();
    foreach (wake_q[c]) begin
      wake_q[c]         = 1'b0;
      wake_exp_q[c]     = 1'b0;
      wake_raised[c]    = 1'b0;
      sleep_q[c]        = 1'b0;
      wake_exp_since[c] = 0;
      wake_exp_last[c]  = 0;
    end
  endfunction

  function void wake_sample(int unsigned c, bit wake_req);
    longint unsigned now;
    bit              exp;
    bit              slp;
    now = longint'($time);
    exp = model.wake_expected(c);
    slp = model.cluster_sleep(c);
    if (slp && !sleep_q[c]) wake_raised[c] = 1'b0;  // a new sleep
    sleep_q[c] = slp;
    if (exp && !wake_exp_q[c]) wake_exp_since[c] = now;
    if (exp || hold_wake[c]) wake_exp_last[c] = now;
    wake_exp_q[c] = exp;
    if (hold_wake[c]) begin
      wake_q[c]      = wake_req;
      wake_raised[c] = 1'b1;
      return;
    end
    if (wake_req && !wake_q[c]) begin
      checks[ChkLine]++;
      if (!exp && (wake_exp_last[c] == 0 || now > wake_exp_last[c] + wake_bound_ps)) begin
        mismatch($sformatf("cluster %0d wake request without a deliverable interrupt", c));
      end
      wake_raised[c] = 1'b1;
    end
    wake_q[c] = wake_req;
    if (exp && !wake_raised[c] && !wake_req && now > wake_exp_since[c] + wake_bound_ps) begin
      mismatch($sformatf(
               "cluster %0d asleep with a deliverable interrupt since %0d ps: no wake",
               c,
               wake_exp_since[c]
               ));
      wake_raised[c] = 1'b1;  // reported once per sleep
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Claim oracle
  // ---------------------------------------------------------------------------------------------
  // The aperture beat w of an INCR burst at address a sets the oracle's identity (seteipnum_le
  // or _be).
  function bit oracle_beat(logic [63:0] a, esk_pkg::axi_w_chan_t w);
    if (a[11:3] != 9'd0) return 1'b0;
    if (w.strb[3:0] == 4'hF && w.data[31:0] == 32'(o_id)) return 1'b1;
    return w.strb[7:4] == 4'hF && esk_model_pkg::bswap32(w.data[63:32]) == 32'(o_id);
  endfunction

  function void claim_oracle_begin(int unsigned hart, int unsigned file, int unsigned id);
    esk_model_pkg::esk_imsic_file_model fm;
    fm               = model.file_of(hart, file);
    oracle           = new(fm.eip[id]);
    oracle_on        = 1'b1;
    o_hart           = hart;
    o_file           = file;
    o_id             = id;
    o_claim_out      = 1'b0;
    o_read_out       = 1'b0;
    hold_lines[hart] = 1'b1;
  endfunction

  function int unsigned claim_oracle_end();
    int unsigned                        st;
    esk_model_pkg::esk_imsic_file_model fm;
    if (!oracle_on) return 0;
    if (o_claim_out || !oracle.all_b_seen()) begin
      mismatch("claim_oracle_end with a claim or a set's B outstanding");
    end
    st = oracle.final_state();
    if (st == 2) return st;
    fm           = model.file_of(o_hart, o_file);
    fm.eip[o_id] = st[0];
    oracle_on    = 1'b0;
    release_lines(o_hart, csr_bound());
    return st;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // genmsi Busy
  // ---------------------------------------------------------------------------------------------
  // The untimed model commits a genmsi at once, so its Busy always reads 0; the block's Busy is 1
  // from the write until that MSI and every MSI of the domain issued before it have committed
  // (register specification, section "genmsi"). The scoreboard judges Busy at the ports instead:
  // per domain it follows the genmsi the model took (a write with DM = 1) and, at each genmsi
  // read of the domain in MSI mode,
  //   * Busy must read 1 when the read's AR came after the genmsi write's B and its MSI is
  //     external and has not been answered (nor timed out, nor come within TimeoutSlack cycles of
  //     msitimeout) at the MSI manager port by the read's R: it cannot have committed;
  //   * Busy must read 0 when, at the read's AR, no genmsi of the domain is followed, or the APLIC
  //     bound of the write has passed, no external MSI of the domain is predicted or unanswered,
  //     and an external genmsi's B (or time-out) came at least GenmsiDoneSlack cycles before;
  //   * either value otherwise.
  // genmsi_busy_checks counts the reads so judged.

  // The domain of a write beat at a (size sz, strobes st) that writes genmsi, or -1 (genmsi is
  // 8-byte aligned: byte lanes 0..3).
  function int genmsi_beat(logic [63:0] a, logic [2:0] sz, logic [7:0] st);
    int unsigned        d;
    logic        [14:0] off;
    if (!model.aplic_decode(a, d, off) || {off[14:3], 3'b000} != esk_model_pkg::MOffGenmsi) begin
      return -1;
    end
    if (a[2] && sz != 3'd3) return -1;  // the beat covers target[1] only
    if (st[3:0] != 4'hF) return -1;
    return int'(d);
  endfunction

  // The model took a genmsi write of domain d (write ID id): follow it.
  function void genmsi_taken(int unsigned d, esk_pkg::axi_id_t id);
    gm_on[d]     = 1'b1;
    gm_wid[d]    = id;
    gm_ext[d]    = 1'b0;
    gm_due[d]    = longint'($time) + aplic_bound();
    gm_wb_ps[d]  = 0;
    gm_end_ps[d] = 0;
    foreach (model.ext_msis[k]) begin
      if (model.ext_msis[k].genmsi && model.ext_msis[k].dom == d) gm_ext[d] = 1'b1;
    end
  endfunction

  // The external genmsi write of domain d was answered or timed out.
  function void genmsi_end(int unsigned d);
    if (gm_on[d] && gm_ext[d] && gm_end_ps[d] == 0) gm_end_ps[d] = longint'($time);
  endfunction

  // The external genmsi write of domain d is within TimeoutSlack cycles of msitimeout: the block
  // may have retired it already.
  function bit genmsi_timeout_near(int unsigned d);
    if (model.csp.msi_timeout == '0) return 1'b0;
    foreach (ext_out[k]) begin
      if (ext_out[k].msg.genmsi && ext_out[k].msg.dom == d && age_cycles(
              ext_out[k].t_aw
          ) + 64'(TimeoutSlack) >= 64'(model.csp.msi_timeout)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An external MSI of domain d is predicted by the model or unanswered at the port.
  function bit dom_ext_open(int unsigned d);
    foreach (model.ext_msis[k]) if (model.ext_msis[k].dom == d) return 1'b1;
    foreach (ext_out[k]) if (ext_out[k].msg.dom == d && !ext_out[k].timed_out) return 1'b1;
    return 1'b0;
  endfunction

  // A genmsi read beat of domain d (MSI mode, OKAY) at its AR: what its R must show.
  function void genmsi_read(esk_pkg::axi_id_t id, int unsigned beat, int unsigned d);
    gm_chk_t         c;
    longint unsigned now;
    now        = longint'($time);
    c.id       = id;
    c.beat     = beat;
    c.dom      = d;
    c.after_wb = gm_on[d] && gm_wb_ps[d] != 0;
    c.must0    = !gm_on[d];
    if (gm_on[d] && now > gm_due[d] && !dom_ext_open(
            d
        ) && (!gm_ext[d] ||
              (gm_end_ps[d] != 0 && now >= gm_end_ps[d] + 64'(GenmsiDoneSlack) * fabric_ps))) begin
      c.must0  = 1'b1;
      gm_on[d] = 1'b0;  // completed: from now on Busy must read 0 until the next genmsi
    end
    gm_chk.push_back(c);
  endfunction

  // R beat n of a read with ID id: the Busy bit of its genmsi (bit 12: genmsi is 8-byte
  // aligned, so always in byte lanes 0..3), if the beat covers it.
  function void genmsi_read_check(esk_pkg::axi_id_t id, int unsigned n, logic [1:0] resp,
                                  logic [63:0] data, string what);
    gm_chk_t c;
    bit      busy;
    bit      must1;
    foreach (gm_chk[k]) begin
      if (gm_chk[k].id != id || gm_chk[k].beat != n) continue;
      c = gm_chk[k];
      gm_chk.delete(k);
      if (resp != esk_model_pkg::MRespOkay) return;
      busy = data[12];
      must1 = !c.must0 && c.after_wb && gm_on[c.dom] && gm_ext[c.dom] && gm_end_ps[c.dom] == 0 &&
          !genmsi_timeout_near(c.dom);
      if (c.must0 && busy) begin
        mismatch($sformatf(
                 {
                   "%s: genmsi Busy 1 with no genmsi of domain %0d outstanding (its MSI and the ",
                   "domain's earlier MSIs committed)"
                 },
                 what,
                 c.dom
                 ));
      end else if (must1 && !busy) begin
        mismatch($sformatf(
                 {
                   "%s: genmsi Busy 0 while the external genmsi MSI of domain %0d has not been ",
                   "answered at the MSI manager port"
                 },
                 what,
                 c.dom
                 ));
      end
      if (c.must0 || must1) gm_busy_checks++;
      return;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reads with events in flight (aplic_rdata_check = 0)
  // ---------------------------------------------------------------------------------------------
  // Source s has an event in flight for the next APLIC bound from now.
  function void src_busy(int unsigned s);
    longint unsigned busy_to;
    busy_to = longint'($time) + aplic_bound();
    if (s >= 1 && s <= cfg.NumSources && src_busy_until[s] < busy_to) src_busy_until[s] = busy_to;
  endfunction

  // Source s has an event in flight: within the APLIC bound of its last wire change, of a
  // message the model sent for it or of the end of an external write of it, or with an external
  // MSI of it predicted by the model and not yet seen, or seen and not yet answered (its B may
  // re-pend it). The block may show its pending bit and rectified input from before the event.
  function bit src_in_flight(int unsigned s);
    if (longint'($time) <= src_busy_until[s]) return 1'b1;
    foreach (model.ext_msis[k]) begin
      if (!model.ext_msis[k].genmsi && model.ext_msis[k].src == s) return 1'b1;
    end
    foreach (ext_out[k]) if (!ext_out[k].msg.genmsi && ext_out[k].msg.src == s) return 1'b1;
    return 1'b0;
  endfunction

  // The bits of an APLIC read beat at a (size sz) that are not compared while aplic_rdata_check
  // is 0: in setip and in_clrip the bits of sources with an event in flight, and the whole target
  // register of such a source. Every other register and bit is compared.
  function logic [63:0] inflight_mask(logic [63:0] a, logic [2:0] sz);
    logic        [63:0] m;
    int unsigned        d;
    logic        [14:0] off;
    logic        [14:0] woff;
    int unsigned        w;
    int unsigned        s;
    m = '0;
    if (!model.aplic_decode(a, d, off)) return m;
    for (int unsigned half = 0; half < 2; half++) begin
      if (half == 0 && a[2]) continue;
      if (half == 1 && !a[2] && sz != 3'd3) continue;
      woff = {off[14:3], half[0], 2'b00};
      if ((woff >= esk_model_pkg::MOffSetip && woff <= esk_model_pkg::MOffSetipEnd) ||
          (woff >= esk_model_pkg::MOffInClrip && woff <= esk_model_pkg::MOffInClripEnd)) begin
        w = 32'(woff[6:2]);
        for (int unsigned b = 0; b < 32; b++) begin
          s = 32 * w + b;
          if (s >= 1 && s <= cfg.NumSources && src_in_flight(s)) m[32*half+b] = 1'b1;
        end
      end else if (woff >= esk_model_pkg::MOffTarget1 && woff <= esk_model_pkg::MOffTargetEnd) begin
        s = 32'((woff - esk_model_pkg::MOffTarget1) >> 2) + 1;
        if (s <= cfg.NumSources && src_in_flight(s)) m[32*half+:32] = '1;
      end
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clear window
  // ---------------------------------------------------------------------------------------------
  // Takes the model's log of sent source messages: each is remembered until the APLIC bound of
  // the event that sent it (only while clear_window is set).
  function void note_sends();
    esk_model_pkg::esk_model_sent_t st;
    while (model.sent_log.size() != 0) begin
      st = model.sent_log.pop_front();
      if (trace) begin
        $display("TRACE [%0t ps] model sent source %0d domain %0d (%s)", $time, st.msg.src,
                 st.msg.dom, st.msg.internal ? "internal" : "external");
      end
      if (st.msg.src <= cfg.NumSources) src_busy(st.msg.src);
      if ((!clear_window && !st.msg.internal) || st.msg.src > cfg.NumSources) continue;
      recent_due[st.msg.src]  = longint'($time) + aplic_bound();
      recent_sent[st.msg.src] = st;
    end
  endfunction

  function int maybe_index(int unsigned src);
    foreach (maybes[k]) if (maybes[k].sent.msg.src == src) return k;
    return -1;
  endfunction

  // An APLIC write beat, before the model applies it: opens a record for each remembered
  // message whose source the write would make ineligible, and carries the open records along.
  function void clear_window_beat(esk_pkg::axi_id_t id, logic [63:0] a, esk_pkg::axi_w_chan_t w,
                                  logic [1:0] burst);
    int unsigned     srcs    [$];
    bit              pend_in [$];
    bit              cancels [$];
    bit              pend_out[$];
    int              rec     [$];
    int              k_open;
    int              drop    [$];
    longint unsigned now;
    maybe_t          m;
    now = longint'($time);
    foreach (maybes[k]) begin
      srcs.push_back(maybes[k].sent.msg.src);
      pend_in.push_back(maybes[k].pend_after);
      rec.push_back(k);
    end
    for (int unsigned i = 1; i <= cfg.NumSources; i++) begin
      if (recent_due[i] != 0 && now <= recent_due[i] && maybe_index(i) < 0) begin
        srcs.push_back(i);
        pend_in.push_back(1'b1);
        rec.push_back(-1);
      end
    end
    if (srcs.size() == 0) return;
    model.aplic_write_cancels(a, w.data, w.strb, burst, srcs, pend_in, cancels, pend_out);
    foreach (srcs[k]) begin
      k_open = rec[k];
      if (k_open >= 0) begin
        if (!cancels[k] && !clear_window) begin
          // Outside clear_window nothing resolves the record in time: taken as sent, the model
          // as it was before these records existed.
          maybe_unjudged++;
          drop.push_back(k_open);
          continue;
        end
        if (!cancels[k]) begin
          mismatch($sformatf(
                   {
                     "clear window: the write to 0x%0h makes source %0d eligible again before ",
                     "its record was resolved (the test must resolve it first)"
                   },
                   a,
                   srcs[k]
                   ));
        end
        maybes[k_open].pend_after = pend_out[k];
      end else if (cancels[k]) begin
        m.sent       = recent_sent[srcs[k]];
        m.pend_after = pend_out[k];
        m.b_id       = id;
        m.b_seen     = 1'b0;
        m.due        = 0;
        m.t_write    = now;
        m.shows      = m.sent.msg.internal && line_shows(m.sent);
        m.rise_ps    = 0;
        m.line_due   = 0;
        maybes.push_back(m);
        recent_due[srcs[k]] = 0;
        maybe_opened++;
        if (trace) begin
          $display("TRACE [%0t ps] clear window: source %0d may have been sent (%s)", $time,
                   srcs[k], m.sent.msg.internal ? "internal" : "external");
        end
      end
    end
    // Records taken as sent, highest index first (the indices above stay valid until here)
    drop.rsort();
    foreach (drop[k]) maybes.delete(drop[k]);
  endfunction

  // The cancelled outcome of record k: the model as if the message had not been sent.
  function void maybe_cancel(int unsigned k);
    esk_model_pkg::esk_model_msg_t      msg;
    esk_model_pkg::esk_imsic_file_model fm;
    msg = maybes[k].sent.msg;
    if (msg.internal) begin
      fm             = model.file_of(msg.hart, msg.file);
      fm.eip[msg.id] = maybes[k].sent.prior;
    end else begin
      foreach (model.ext_msis[j]) begin
        if (model.ext_msis[j].addr == msg.addr && model.ext_msis[j].data == msg.data) begin
          model.ext_msis.delete(j);
          break;
        end
      end
      cancelled_ext.push_back(maybes[k]);
    end
    model.aplic.pend[msg.src] = maybes[k].pend_after;
    maybe_cancelled++;
    maybes.delete(k);
  endfunction

  // Resolves every external record whose deadline has passed without its AW: cancelled.
  function void maybe_poll();
    longint unsigned now;
    now = longint'($time);
    for (int k = int'(maybes.size()) - 1; k >= 0; k--) begin
      if (!maybes[k].sent.msg.internal && maybes[k].b_seen && now > maybes[k].due) begin
        maybe_cancel(k);
      end
    end
  endfunction

  // The external message msg was seen at the MSI manager port: its record, if any, is resolved
  // as sent, and it is no longer remembered.
  function void maybe_seen(esk_model_pkg::esk_model_msg_t msg);
    if (msg.src <= cfg.NumSources && !msg.genmsi) recent_due[msg.src] = 0;
    foreach (maybes[k]) begin
      if (!maybes[k].sent.msg.internal && maybes[k].sent.msg.addr == msg.addr &&
          maybes[k].sent.msg.data == msg.data) begin
        maybe_sent++;
        if (maybes[k].b_seen) maybe_sent_after_b++;
        maybes.delete(k);
        return;
      end
    end
  endfunction

  // An external write with no model MSI that matches a message resolved as cancelled: it left
  // after its deadline. Reported here; returns 1 when it was such a message.
  function bit late_cancelled(logic [63:0] addr, logic [31:0] data);
    foreach (cancelled_ext[k]) begin
      if (cancelled_ext[k].sent.msg.addr == addr && cancelled_ext[k].sent.msg.data == data) begin
        mismatch($sformatf(
                 {
                   "external MSI of source %0d to 0x%0h data 0x%0h left %0d fabric cycles after ",
                   "the B of the write that made it ineligible (at most %0d: a message not yet ",
                   "issued when that write took effect is cancelled by the commit point)"
                 },
                 cancelled_ext[k].sent.msg.src,
                 addr,
                 data,
                 (longint'($time) - (cancelled_ext[k].due - 64'(ClearToAw) * fabric_ps)) /
                     fabric_ps,
                 ClearToAw
                 ));
        cancelled_ext.delete(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The sources of the open internal records.
  function void maybe_internal(output int unsigned srcs[$]);
    srcs.delete();
    foreach (maybes[k]) if (maybes[k].sent.msg.internal) srcs.push_back(maybes[k].sent.msg.src);
  endfunction

  // The message of the open internal record of src, for the test's read at the hart port.
  function bit maybe_msg(int unsigned src, output esk_model_pkg::esk_model_msg_t msg);
    int k;
    k = maybe_index(src);
    if (k < 0) return 1'b0;
    msg = maybes[k].sent.msg;
    return 1'b1;
  endfunction

  // Resolves the open internal record of src as the test read it at the port.
  function void maybe_resolve(int unsigned src, bit sent);
    int k;
    k = maybe_index(src);
    if (k < 0 || !maybes[k].sent.msg.internal) begin
      mismatch($sformatf("clear window: no open internal record of source %0d", src));
      return;
    end
    if (sent && maybes[k].shows && maybes[k].b_seen && maybes[k].rise_ps > maybes[k].line_due) begin
      late_rise(k);
    end
    if (maybes[k].shows && maybes[k].b_seen) maybe_line_judged++;
    if (sent) begin
      maybe_sent++;
      maybes.delete(k);
    end else begin
      maybe_cancel(k);
    end
  endfunction

  // The bound of clear_to_line in ps from now.
  function longint unsigned clear_to_line();
    return longint'(ClearToLine + 2 * cfg.MsiInFlight + 2 * exp_b[PortImsic].size()) * fabric_ps +
        4 * hart_ps;
  endfunction

  // Whether the line of the file of the internal message st shows it at the hart port: the port
  // line is low now, and in the model the line is high with the message and low without it.
  function bit line_shows(esk_model_pkg::esk_model_sent_t st);
    esk_model_pkg::esk_imsic_file_model                fm;
    logic                               [MaxLines-1:0] with_msg;
    logic                               [MaxLines-1:0] without;
    bit                                                save;
    // A file whose sets an open order queues (order_track) is never judged here.
    if (st.prior || st.msg.file >= num_lines || port_lines[st.msg.hart][st.msg.file] !== 1'b0 ||
        model.defer[st.msg.hart*model.fph+st.msg.file]) begin
      return 1'b0;
    end
    fm                = model.file_of(st.msg.hart, st.msg.file);
    with_msg          = model_lines(st.msg.hart);
    save              = fm.eip[st.msg.id];
    fm.eip[st.msg.id] = 1'b0;
    without           = model_lines(st.msg.hart);
    fm.eip[st.msg.id] = save;
    return with_msg[st.msg.file] && !without[st.msg.file];
  endfunction

  function void late_rise(int unsigned k);
    mismatch($sformatf(
             {
               "internal message of source %0d to hart %0d file %0d identity %0d: its line rose ",
               "at the hart port %0d ps after the B of the write that made the source ineligible, ",
               "later than a message issued before that write took effect (%0d ps)"
             },
             maybes[k].sent.msg.src,
             maybes[k].sent.msg.hart,
             maybes[k].sent.msg.file,
             maybes[k].sent.msg.id,
             maybes[k].rise_ps - (maybes[k].line_due - clear_to_line()),
             clear_to_line()
             ));
  endfunction

  // At a clock edge of hart h: the first rise of the line of each open internal record of h,
  // and, outside clear_window (every test), the records whose line deadline has passed resolved
  // by the port: the line rose by then, sent; it did not, cancelled (the model as if the message
  // had not been sent, so a later rise is a line mismatch); a record whose line does not show it
  // (it was high at the write, or another pending identity now keeps it high) is taken as sent.
  function void maybe_line_poll(int unsigned h);
    longint unsigned                now;
    esk_model_pkg::esk_model_sent_t st;
    now = longint'($time);
    for (int k = int'(maybes.size()) - 1; k >= 0; k--) begin
      st = maybes[k].sent;
      if (!st.msg.internal || st.msg.hart != h) continue;
      if (maybes[k].shows && maybes[k].rise_ps == 0 && port_lines[h][st.msg.file] === 1'b1) begin
        maybes[k].rise_ps = now;
      end
      if (clear_window || !maybes[k].b_seen || now <= maybes[k].line_due) continue;
      if (maybes[k].shows && line_shows_now(k)) begin
        maybe_line_judged++;
        if (maybes[k].rise_ps != 0) begin
          maybe_sent++;
          maybes.delete(k);
        end else begin
          maybe_cancel(k);
          update_hart(h, aplic_bound(), 1'b0);
        end
      end else begin
        maybe_unjudged++;
        maybe_sent++;
        maybes.delete(k);
      end
    end
  endfunction

  // Record k still shows at the port: in the model the file's line is high with its message
  // and no other pending identity would keep it high without it.
  function bit line_shows_now(int unsigned k);
    esk_model_pkg::esk_model_sent_t                    st;
    esk_model_pkg::esk_imsic_file_model                fm;
    logic                               [MaxLines-1:0] with_msg;
    logic                               [MaxLines-1:0] without;
    bit                                                save;
    st                = maybes[k].sent;
    fm                = model.file_of(st.msg.hart, st.msg.file);
    with_msg          = model_lines(st.msg.hart);
    save              = fm.eip[st.msg.id];
    fm.eip[st.msg.id] = 1'b0;
    without           = model_lines(st.msg.hart);
    fm.eip[st.msg.id] = save;
    return with_msg[st.msg.file] && !without[st.msg.file];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Open orders of one hart's files
  // ---------------------------------------------------------------------------------------------
  // Tracks the files of hart h (none when h < 0): from now on their sets are ordered against the
  // hart's CSR accesses by port times (esk_file_orders). The previous hart's files must have
  // left every open order by then (the test reads them back); their open sets are applied.
  function void order_track(int h);
    int unsigned fph;
    fph = model.fph;
    if (order_hart >= 0) begin
      foreach (aplic_osets[k]) orders[aplic_osets[k].file].set_done(aplic_osets[k].h);
      aplic_osets.delete();
      for (int unsigned f = 0; f < fph; f++) begin
        orders[f].commit_all();
        if (orders[f].acc_on || !orders[f].clean()) begin
          mismatch($sformatf(
                   "hart %0d file %0d: %0d states of an open order are left at the end of its %s",
                   order_hart,
                   f,
                   orders[f].cands.size(),
                   "tracking (the test reads them back)"
                   ));
        end
        model.set_file(32'(order_hart), f, orders[f].rep());
        model.set_defer(32'(order_hart), f, 1'b0);
        order_branched += orders[f].branched;
        order_resolved += orders[f].resolved;
      end
      update_hart(32'(order_hart), csr_bound(), 1'b0);
    end
    order_hart = h;
    order_file = -1;
    if (h < 0) return;
    orders       = new[fph];
    hgeip_events = new[fph];
    for (int unsigned f = 0; f < fph; f++) begin
      orders[f] = new(model.file_of(32'(h), f));
      model.set_defer(32'(h), f, 1'b1);
    end
  endfunction

  // The sets the model queued for the tracked files (esk_aia_model::file_set) become open sets,
  // one per identity (a beat that writes both seteipnum registers is two register writes, which
  // the block may apply on either side of an access): an aperture beat's (done at its B) or a
  // message's of the APLIC (done when the APLIC bound from now has passed).
  function void take_sets(bit aperture);
    int unsigned ids[$];
    oset_t       o;
    if (model.deferred_sets.size() == 0) return;
    foreach (model.deferred_sets[k]) begin
      o.file = model.deferred_sets[k].file;
      ids.delete();
      ids.push_back(model.deferred_sets[k].id);
      o.h   = orders[o.file].add_set(ids);
      o.due = longint'($time) + aplic_bound();
      if (trace) begin
        $display("TRACE [%0t ps] hart %0d file %0d: open set %0d of identity %0d (%s)", $time,
                 order_hart, o.file, o.h, ids[0], aperture ? "aperture" : "APLIC");
      end
      if (aperture && exp_b[PortImsic].size() != 0) begin
        exp_b[PortImsic][$].osets.push_back(o);
        order_ap_sets++;
      end else begin
        aplic_osets.push_back(o);
        order_msg_sets++;
      end
    end
    model.deferred_sets.delete();
  endfunction

  // Messages of the APLIC to the tracked files whose bound has passed have committed.
  function void poll_osets();
    bit any;
    any = 1'b0;
    for (int k = aplic_osets.size() - 1; k >= 0; k--) begin
      if (longint'($time) > aplic_osets[k].due) begin
        orders[aplic_osets[k].file].set_done(aplic_osets[k].h);
        aplic_osets.delete(k);
        any = 1'b1;
      end
    end
    if (any) update_hart(32'(order_hart), aperture_bound(), 1'b0);
  endfunction

  // Lines of order_hart whose level depends on an open order: a file's line when its level
  // differs between orders (an IDC line of an M or S file with eidelivery 0x40000000 does not
  // depend on the file), sgeip when a guest file with hgeie set is such and none with hgeie set
  // is high in every order. The other lines of the files get in v the level they reach once the
  // open sets have landed (esk_file_orders::determined).
  function logic [MaxLines-1:0] order_free_lines(ref logic [MaxLines-1:0] v);
    logic [MaxLines-1:0] free;
    bit                  lvl;
    bit                  det;
    bit                  idc;
    bit                  sg_one;
    bit                  sg_free;
    free    = '0;
    sg_one  = 1'b0;
    sg_free = 1'b0;
    for (int unsigned f = 0; f < model.fph; f++) begin
      det = orders[f].determined(lvl);
      idc = f <= esk_model_pkg::MFileS && orders[f].rep().aplic_direct() && !orders[f].acc_on;
      if (!det && !idc) free[f] = 1'b1;
      else if (!idc) v[f] = lvl;
      if (f > esk_model_pkg::MFileS && model.hgeie[order_hart][f-esk_model_pkg::MFileS]) begin
        if (!det) sg_free = 1'b1;
        else if (lvl) sg_one = 1'b1;
      end
    end
    free[num_guests+2] = sg_free && !sg_one;
    if (!free[num_guests+2]) v[num_guests+2] = sg_one;
    return free;
  endfunction

  // A line whose open order closed reaches the model's level within this bound: the CSR path's
  // and the aperture path's.
  function longint unsigned order_close_bound();
    return csr_bound() + aperture_bound();
  endfunction

  // The line of file f of hart h is high in every order of its open sets and access: before an
  // access of the test (line_floor) and right after the last one answered (line_floor_after),
  // whatever sets come after it.
  function bit line_floor(int unsigned h, int unsigned f);
    if (int'(h) != order_hart) return model.file_of(h, f).line();
    return orders[f].floor();
  endfunction

  function bit line_floor_after(int unsigned h, int unsigned f);
    if (int'(h) != order_hart) return model.file_of(h, f).line();
    return orders[f].floor_after;
  endfunction

  // Responses judged over more than one order, and of those the ones that left one state.
  function void order_counts(output int unsigned branched, output int unsigned resolved);
    branched = order_branched;
    resolved = order_resolved;
    if (order_hart < 0) return;
    foreach (orders[f]) begin
      branched += orders[f].branched;
      resolved += orders[f].resolved;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  function int unsigned ext_msis_pending();
    maybe_poll();
    return model.ext_msis.size();
  endfunction

  // Every expected response has arrived and every model MSI has been matched.
  function void check_final();
    for (int unsigned p = 0; p < 2; p++) begin
      if (exp_b[p].size() != 0) begin
        mismatch(
            $sformatf(
            "%0d %s write responses never arrived", exp_b[p].size(), port_name(esk_axi_port_e'(p))
            ));
      end
      if (exp_r[p].size() != 0) begin
        mismatch($sformatf(
                 "%0d %s read beats never arrived", exp_r[p].size(), port_name(esk_axi_port_e'(p))
                 ));
      end
    end
    for (int unsigned h = 0; h < num_harts; h++) begin
      if (csr_out[h]) mismatch($sformatf("hart %0d CSR response never arrived", h));
    end
    foreach (model.ext_msis[k]) begin
      mismatch($sformatf(
               "external MSI to 0x%0h data 0x%0h was never sent",
               model.ext_msis[k].addr,
               model.ext_msis[k].data
               ));
    end
    if (oracle_on) mismatch("the claim oracle was never closed (claim_oracle_end)");
    maybe_poll();
    // Outside clear_window an internal record still open at the end was not judged: as sent.
    for (int k = int'(maybes.size()) - 1; k >= 0; k--) begin
      if (!clear_window && maybes[k].sent.msg.internal) begin
        maybe_unjudged++;
        maybes.delete(k);
      end
    end
    if (maybe_line_judged + maybe_unjudged != 0) begin
      $display("SCOREBOARD clear records of internal messages: %0d judged by the line, %0d %s",
               maybe_line_judged, maybe_unjudged, "taken as sent");
    end
    foreach (maybes[k]) begin
      mismatch($sformatf(
               "clear window: the record of source %0d (write at %0d ps) was never resolved",
               maybes[k].sent.msg.src,
               maybes[k].t_write
               ));
    end
    report_unsettled_lines();
  endfunction

  function string summary();
    return $sformatf(
        "checks: B %0d, R %0d, CSR %0d, external MSI %0d, line %0d; mismatches %0d",
        checks[ChkAxiB],
        checks[ChkAxiR],
        checks[ChkCsr],
        checks[ChkMsiOut],
        checks[ChkLine],
        mismatches
    );
  endfunction

endclass
