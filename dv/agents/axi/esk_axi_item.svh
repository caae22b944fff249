// esk_axi_item: one AXI4 transaction of the manager agent: a write burst (AW, its W beats, B) or
// a read burst (AR, its R beats).
//
// Function: the request fields (ID, address, length, size, burst type, per-beat data and
// strobes), the order and spacing knobs of the driver (W before AW, the delay between the first
// valid of one channel and the other) and, once the driver has finished it, the response
// (B, or every R beat). The static constructors build the common shapes; beat_addr and
// active_lanes give each beat's address and its byte lanes by the AXI burst rules.
// Timing: none. The driver sets aw_started, w_started, done and the handshake times at the clock
// edge where they happen; a caller waits for done.
class esk_axi_item;

  // Request
  bit write;
  esk_pkg::axi_id_t id;
  esk_pkg::axi_addr_t addr;
  logic [7:0] len;  // beats - 1
  logic [2:0] size;  // bytes per beat: 1 << size
  logic [1:0] burst;
  logic [63:0] data[$];  // one per beat (writes)
  logic [7:0] strb[$];
  // Driver knobs
  bit w_first;  // W valid is raised before AW valid
  int unsigned chan_delay;  // cycles between the first valid and the other
  // Progress and response
  bit aw_started;  // AW (or AR) valid has been raised
  bit w_started;  // the first W valid has been raised
  bit done;  // B, or the last R beat, has been handshaken
  bit aborted;  // dropped by a reset of the block: no response
  logic [1:0] bresp;
  logic [1:0] rresp[$];
  logic [63:0] rdata[$];
  // Handshake times (ps) at the port, for port-level ordering oracles: AW (or AR), the last W
  // beat, and B (or the last R beat); 0 until the handshake has happened.
  longint unsigned aw_time;
  longint unsigned w_time;
  longint unsigned resp_time;

  function new();
    write      = 1'b0;
    id         = '0;
    addr       = '0;
    len        = '0;
    size       = 3'd3;
    burst      = esk_pkg::AxiBurstIncr;
    w_first    = 1'b0;
    chan_delay = 0;
    aw_started = 1'b0;
    w_started  = 1'b0;
    done       = 1'b0;
    aborted    = 1'b0;
    bresp      = '0;
    aw_time    = 0;
    w_time     = 0;
    resp_time  = 0;
  endfunction

  // The time at which both AW and the last W beat had been handshaken (the write was
  // accepted), 0 before.
  function longint unsigned accept_time();
    if (aw_time == 0 || w_time == 0) return 0;
    return (aw_time > w_time) ? aw_time : w_time;
  endfunction

  // Address of beat n (AMBA AXI and ACE Protocol Specification, section on burst addressing):
  // the reference model's own rule, so that both sides agree on it.
  function esk_pkg::axi_addr_t beat_addr(int unsigned n);
    return esk_model_pkg::beat_addr(addr, burst, 32'(len), 32'(size), n);
  endfunction

  // Byte lanes of a beat at address a with the transfer size: from a's lane to the end of its
  // size-aligned container within the 8-byte word.
  static function logic [7:0] active_lanes(esk_pkg::axi_addr_t a, logic [2:0] beat_size);
    int unsigned       first;
    int unsigned       last;
    int unsigned       mask;
    logic        [7:0] lanes;
    mask  = (1 << beat_size) - 1;
    first = 32'(a[2:0]);
    last  = (first & ~mask) + mask;
    if (last > 7) last = 7;
    lanes = '0;
    for (int unsigned l = first; l <= last; l++) lanes[l] = 1'b1;
    return lanes;
  endfunction

  // A write burst; data and strobes are filled by the caller (one entry per beat).
  static function esk_axi_item new_write(esk_pkg::axi_id_t id_in, esk_pkg::axi_addr_t addr_in,
                                         logic [7:0] len_in, logic [2:0] size_in,
                                         logic [1:0] burst_in);
    esk_axi_item it;
    it       = new();
    it.write = 1'b1;
    it.id    = id_in;
    it.addr  = addr_in;
    it.len   = len_in;
    it.size  = size_in;
    it.burst = burst_in;
    return it;
  endfunction

  // A single-beat INCR write of one 64-bit word with the given strobes.
  static function esk_axi_item new_write1(esk_pkg::axi_id_t id_in, esk_pkg::axi_addr_t addr_in,
                                          logic [2:0] size_in, logic [63:0] data_in,
                                          logic [7:0] strb_in);
    esk_axi_item it;
    it = new_write(id_in, addr_in, 8'd0, size_in, esk_pkg::AxiBurstIncr);
    it.data.push_back(data_in);
    it.strb.push_back(strb_in);
    return it;
  endfunction

  static function esk_axi_item new_read(esk_pkg::axi_id_t id_in, esk_pkg::axi_addr_t addr_in,
                                        logic [7:0] len_in, logic [2:0] size_in,
                                        logic [1:0] burst_in);
    esk_axi_item it;
    it       = new();
    it.write = 1'b0;
    it.id    = id_in;
    it.addr  = addr_in;
    it.len   = len_in;
    it.size  = size_in;
    it.burst = burst_in;
    return it;
  endfunction

  // Fills every beat's strobes with all of its active lanes and its data with random values.
  function void fill_random_data();
    data.delete();
    strb.delete();
    for (int unsigned n = 0; n <= 32'(len); n++) begin
      data.push_back({$urandom(), $urandom()});
      strb.push_back(active_lanes(beat_addr(n), size));
    end
  endfunction

  function string sprint();
    return $sformatf(
        "%s id 0x%02h addr 0x%0h len %0d size %0d burst %0d",
        write ? "write" : "read",
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction

endclass
