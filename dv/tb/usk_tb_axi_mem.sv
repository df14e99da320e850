// =============================================================================
// usk_tb_axi_mem.sv : AXI4 memory with latency, errors and checks
// =============================================================================

module usk_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import usk_tb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned latency_min = 2;
  int unsigned latency_max = 12;
  int unsigned ar_ready_percent = 100;
  int unsigned r_valid_percent = 100;
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 12;
  // Read data of bursts with different IDs may interleave beat by beat
  bit          read_interleave = 1;
  // AXI ID of relabel writes, and the longest burst they may use
  int          relabel_id = -1;
  int unsigned relabel_max_beats = 16;
  int unsigned relabel_max_writes = 8;
  int unsigned relabel_max_reads = 4;
  int unsigned relabel_boundary = 256;
  // Responses of bursts to these addresses wait until released, and with
  // them every later response of the same ID
  longint unsigned hold_addrs[$];

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0]      resp;
    int              uses;
  } err_range_t;
  err_range_t            error_ranges     [$];
  err_range_t            read_error_ranges[$];
  // Read bursts by their number from the last reset, and the response each gets
  logic            [1:0] read_error_bursts[int];

  // Rings as programmed, and the part software has not read yet
  longint unsigned       ring_base        [4];
  int unsigned           ring_size        [4];
  bit                    ring_valid       [4];
  int unsigned           unread_from      [4];
  int unsigned           unread_to        [4];

  // Label image and remap areas, each given to one frame
  typedef struct {
    int              kind;
    int              camera;
    longint unsigned base;
    longint unsigned size;
    longint unsigned stride;
    longint unsigned row_bytes;
    string           name;
    bit              closed;
    bit              forbidden;
    bit              retired;
    int              reads;
    longint unsigned read_beats;
    longint unsigned write_beats;
    longint unsigned first_aw;
    longint unsigned first_read;
    longint unsigned last_read;
    int              outstanding;
    int              bursts;
    longint          max_offset;
    longint unsigned last_aw;
    longint unsigned last_resp;
    int              error_resps;
    longint unsigned error_time;
  } area_t;
  area_t areas         [int];
  int    next_area = 0;

  // ===========================================================================
  // State
  // ===========================================================================
  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int              len;
    int              area;
    bit              ring;
    longint unsigned when;
  } aw_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    int              area;
    longint unsigned due;
    bit              held;
  } resp_t;

  logic            [127:0] mem                     [longint unsigned];
  logic            [ 15:0] wmask                   [longint unsigned];
  longint unsigned         written_at              [longint unsigned];
  bit                      fresh                   [longint unsigned];

  // Write data: beats of whole bursts, then the burst in progress
  aw_t                     aw_queue                [$];
  logic            [127:0] w_data                  [$];
  logic            [ 15:0] w_strb                  [$];
  int                      w_counts                [$];
  longint unsigned         w_times                 [$];
  int                      w_open = 0;
  resp_t                   pending                 [$];
  int                      b_area = -1;
  longint unsigned         cycle = 0;
  int                      errors = 0;
  int                      outstanding = 0;
  int                      bursts = 0;
  int                      error_responses = 0;
  event                    w_mid_burst;
  bit                      relabel_w_open = 0;
  int                      relabel_writes_open = 0;
  // Cycles in which each relabel read and write address was first offered,
  // for the end of an abort
  longint unsigned         ar_valid_since = 0;
  longint unsigned         aw_valid_since = 0;
  longint unsigned         relabel_ar_times        [$];
  longint unsigned         relabel_ar_addrs        [$];
  longint unsigned         relabel_aw_times        [$];
  longint unsigned         relabel_aw_addrs        [$];

  logic                    prev_awvalid;
  logic                    prev_awready;
  logic                    prev_wvalid;
  logic                    prev_wready;
  logic            [ 63:0] prev_aw;
  logic            [145:0] prev_w;
  logic                    prev_rst_n;

  // The first errors are shown, and the rest only counted, so a runaway
  // writer does not bury the log
  function void fail(string msg);
    errors++;
    if (errors <= 40) $error("axi_mem: %s", msg);
    else if (errors == 41) $error("axi_mem: further errors are counted only");
  endfunction

  function void add_error_range(longint unsigned low, longint unsigned high, logic [1:0] resp,
                                int uses);
    err_range_t r;
    r.low  = low;
    r.high = high;
    r.resp = resp;
    r.uses = uses;
    error_ranges.push_back(r);
  endfunction

  function void clear_error_ranges();
    error_ranges.delete();
    read_error_ranges.delete();
    read_error_bursts.delete();
  endfunction

  function void add_read_error_range(longint unsigned low, longint unsigned high, logic [1:0] resp,
                                     int uses);
    err_range_t r;
    r.low  = low;
    r.high = high;
    r.resp = resp;
    r.uses = uses;
    read_error_ranges.push_back(r);
  endfunction

  // Error response on read burst number n counted from the last reset
  function void add_read_error_burst(int n, logic [1:0] resp);
    read_error_bursts[n] = resp;
  endfunction

  function int add_area(int kind, int camera, longint unsigned base, longint unsigned size,
                        longint unsigned stride, longint unsigned row_bytes, string name);
    area_t a;
    a.kind           = kind;
    a.camera         = camera;
    a.base           = base;
    a.size           = size;
    a.stride         = stride;
    a.row_bytes      = row_bytes;
    a.name           = name;
    a.closed         = 0;
    a.forbidden      = 0;
    a.retired        = 0;
    a.reads          = 0;
    a.read_beats     = 0;
    a.write_beats    = 0;
    a.first_aw       = 0;
    a.first_read     = 0;
    a.last_read      = 0;
    a.outstanding    = 0;
    a.bursts         = 0;
    a.max_offset     = -1;
    a.last_aw        = 0;
    a.last_resp      = 0;
    a.error_resps    = 0;
    a.error_time     = 0;
    areas[next_area] = a;
    return next_area++;
  endfunction

  // Newest area holding the whole span, -1 when none does. A retired area
  // was handed on to a later frame, which now owns its writes.
  function int find_area(longint unsigned low, longint unsigned high);
    int found;
    found = -1;
    foreach (areas[i])
    if (!areas[i].retired && low >= areas[i].base && high < areas[i].base + areas[i].size)
      found = i;
    return found;
  endfunction

  // Any area, retired or not, holding the whole span, for reads
  // A read goes to the newest area holding it whose frame began writing it
  // more than 16 cycles before the read was offered. Until then an older
  // job's reads of the same addresses may still be on their way.
  function int find_read_area(longint unsigned low, longint unsigned high);
    int found;
    int settled;
    found   = -1;
    settled = -1;
    foreach (areas[i]) begin
      if (areas[i].kind == AREA_FINAL || low < areas[i].base ||
          high >= areas[i].base + areas[i].size)
        continue;
      found = i;
      if (areas[i].first_aw != 0 && ar_valid_since > areas[i].first_aw + 16) settled = i;
    end
    return settled >= 0 ? settled : found;
  endfunction

  // The camera's area starting closest below an address, for messages
  function automatic string nearest_area(int camera, longint unsigned addr);
    int best;
    best = -1;
    foreach (areas[i])
    if (areas[i].camera == camera && areas[i].base <= addr &&
        (best < 0 || areas[i].base > areas[best].base))
      best = i;
    if (best < 0) return "";
    return $sformatf(
        " (nearest: %s at %h to %h, stride %0d)",
        areas[best].name,
        areas[best].base,
        areas[best].base + areas[best].size - 1,
        areas[best].stride
    );
  endfunction

  // Hand every area of a kind that overlaps a span on to a later frame
  function void retire_overlaps(int kind, longint unsigned base, longint unsigned size);
    foreach (areas[i])
    if (areas[i].kind == kind && areas[i].base < base + size && base < areas[i].base + areas[i].size)
      areas[i].retired = 1;
  endfunction

  // Drop the data of a checked area, keeping it closed to later writes
  function void release_area(int index);
    longint unsigned first;
    longint unsigned last;
    if (!areas.exists(index) || areas[index].retired) return;
    first = areas[index].base >> 4;
    last  = (areas[index].base + areas[index].size - 1) >> 4;
    for (longint unsigned word = first; word <= last; word++) begin
      if (mem.exists(word)) mem.delete(word);
      if (wmask.exists(word)) wmask.delete(word);
    end
  endfunction

  function void set_ring(int c, longint unsigned base, int unsigned size);
    ring_base[c]   = base;
    ring_size[c]   = size;
    ring_valid[c]  = 1;
    unread_from[c] = 0;
    unread_to[c]   = 0;
  endfunction

  // A response for an ID with no write outstanding
  function void send_stray(logic [3:0] id);
    resp_t r;
    r.id   = id;
    r.resp = 2'b00;
    r.area = -1;
    r.due  = cycle;
    r.held = 0;
    pending.push_back(r);
  endfunction

  function logic [1:0] response_for(longint unsigned addr);
    foreach (error_ranges[i]) begin
      if (addr >= error_ranges[i].low && addr <= error_ranges[i].high) begin
        logic [1:0] resp;
        resp = error_ranges[i].resp;
        if (error_ranges[i].uses > 0) begin
          error_ranges[i].uses--;
          if (error_ranges[i].uses == 0) error_ranges.delete(i);
        end
        return resp;
      end
    end
    return 2'b00;
  endfunction

  // Classify a burst by its address and check it against its kind
  function automatic void check_aw(ref aw_t a);
    int              c;
    longint unsigned slot;
    longint unsigned last;
    a.ring = 0;
    a.area = -1;
    last   = awaddr + 16 * (longint'(awlen) + 1) - 1;
    if (awsize != 3'd4) fail($sformatf("AWSIZE %0d", awsize));
    if (awburst != 2'b01) fail($sformatf("AWBURST %0d", awburst));
    if (awcache != 4'b0011) fail($sformatf("AWCACHE %b", awcache));
    if (awprot != 3'b000) fail($sformatf("AWPROT %b", awprot));
    if (awaddr[3:0] != 0) fail($sformatf("AWADDR %h not 16-byte aligned", awaddr));
    if ((awaddr >> 12) != (last >> 12))
      fail($sformatf("burst at %h of %0d beats crosses 4 KB", awaddr, awlen + 1));
    c = awid;

    // Final images of relabel jobs
    if (relabel_id >= 0 && int'(awid) == relabel_id) begin
      a.area = find_area(awaddr, last);
      if (awlen >= relabel_max_beats)
        fail($sformatf(
             "relabel burst at %h of %0d beats, more than %0d", awaddr, awlen + 1, relabel_max_beats
             ));
      if (awaddr / relabel_boundary != last / relabel_boundary)
        fail($sformatf(
             "relabel burst at %h of %0d beats crosses %0d bytes",
             awaddr,
             awlen + 1,
             relabel_boundary
             ));
      if (relabel_writes_open >= relabel_max_writes)
        fail($sformatf(
             "relabel burst at %h with %0d final-image bursts outstanding",
             awaddr,
             relabel_writes_open
             ));
      if (a.area < 0 || areas[a.area].kind != AREA_FINAL) begin
        fail($sformatf(
             "relabel write at %h of %0d beats outside every final image", awaddr, awlen + 1));
        a.area = -1;
        return;
      end
      if (areas[a.area].bursts == 0) areas[a.area].first_aw = cycle;
      areas[a.area].write_beats += longint'(awlen) + 1;
      if (areas[a.area].forbidden)
        fail($sformatf(
             "relabel write at %h in the %s, which must not be written", awaddr, areas[a.area].name
             ));
      else if (areas[a.area].closed)
        fail($sformatf(
             "relabel write at %h in the %s after its job ended", awaddr, areas[a.area].name));
      areas[a.area].last_aw = cycle;
      areas[a.area].bursts++;
      areas[a.area].outstanding++;
      return;
    end
    if (c > 3) begin
      fail($sformatf("AWID %0d names no camera", awid));
      return;
    end

    // Label image and remap writes
    a.area = find_area(awaddr, last);
    if (a.area >= 0 && areas[a.area].kind == AREA_FINAL) begin
      fail($sformatf("AWID %0d writes %h in the %s", awid, awaddr, areas[a.area].name));
      a.area = -1;
      return;
    end
    if (a.area >= 0) begin
      if (areas[a.area].camera != c)
        fail($sformatf(
             "AWID %0d writes %h in the %s of camera %0d",
             awid,
             awaddr,
             areas[a.area].name,
             areas[a.area].camera
             ));
      if (areas[a.area].forbidden)
        fail($sformatf(
             "camera %0d wrote %h in the %s, which must not be written",
             c,
             awaddr,
             areas[a.area].name
             ));
      else if (areas[a.area].closed)
        fail($sformatf(
             "camera %0d wrote %h in the %s after its frame was published",
             c,
             awaddr,
             areas[a.area].name
             ));
      if (areas[a.area].bursts == 0) areas[a.area].first_aw = cycle;
      areas[a.area].last_aw = cycle;
      areas[a.area].bursts++;
      areas[a.area].outstanding++;
      return;
    end

    // Records
    if (!ring_valid[c]) return;
    if (awaddr < ring_base[c] || awaddr >= ring_base[c] + 64 * longint'(ring_size[c])) begin
      fail($sformatf(
           "AWADDR %h AWLEN %0d outside the ring and areas of camera %0d%s",
           awaddr,
           awlen,
           c,
           nearest_area(
               c, awaddr
           )
           ));
      return;
    end
    a.ring = 1;
    if (awlen != 8'd3) fail($sformatf("AWLEN %0d for a record", awlen));
    if (awaddr[5:0] != 0) fail($sformatf("AWADDR %h not 64-byte aligned", awaddr));
    slot = (awaddr - ring_base[c]) / 64;
    if (unread_from[c] != unread_to[c]) begin
      bit hit;
      if (unread_from[c] < unread_to[c]) hit = slot >= unread_from[c] && slot < unread_to[c];
      else hit = slot >= unread_from[c] || slot < unread_to[c];
      if (hit)
        fail($sformatf(
             "camera %0d wrote unread slot %0d (unread %0d to %0d)",
             c,
             slot,
             unread_from[c],
             unread_to[c]
             ));
    end
  endfunction

  // One beat into an area, byte by byte under its strobes
  function automatic void write_area_beat(int index, longint unsigned addr, logic [127:0] data,
                                          logic [15:0] strb);
    longint unsigned         word;
    longint unsigned         offset;
    longint unsigned         column;
    logic            [127:0] keep;
    word   = addr >> 4;
    offset = addr - areas[index].base;
    if (areas[index].kind == AREA_FINAL)
      for (int j = 0; j < 16; j++)
      if (!strb[j] && (offset + j) % areas[index].stride < areas[index].row_bytes)
        fail($sformatf(
             "%s: strobe of byte %0d of row %0d clear",
             areas[index].name,
             (offset + j) % areas[index].stride,
             (offset + j) / areas[index].stride
             ));
    for (int j = 0; j < 16; j++) begin
      if (!strb[j]) continue;
      if (areas[index].kind == AREA_IMAGE || areas[index].kind == AREA_FINAL) begin
        column = (offset + j) % areas[index].stride;
        if (column >= areas[index].row_bytes) begin
          fail($sformatf(
               "%s: byte %0d of row %0d written, past 2W = %0d",
               areas[index].name,
               column,
               (offset + j) / areas[index].stride,
               areas[index].row_bytes
               ));
          continue;
        end
      end
      if (longint'(offset + j) > areas[index].max_offset) areas[index].max_offset = offset + j;
    end
    keep = '0;
    for (int j = 0; j < 16; j++) if (strb[j]) keep[8*j+:8] = 8'hff;
    if (!mem.exists(word)) mem[word] = '0;
    if (!wmask.exists(word)) wmask[word] = '0;
    mem[word]   = (mem[word] & ~keep) | (data & keep);
    wmask[word] = wmask[word] | strb;
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================
  // Seeded from the plusarg, so one number fixes every random choice
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed + 17);
    forever begin
      @(posedge clk);
      cycle      <= cycle + 1;
      prev_rst_n <= rst_n;

      if (!rst_n) begin
        if (prev_rst_n === 1'b0 && (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0))
          fail("AWVALID, WVALID or BREADY not low in reset");
        aw_queue.delete();
        w_data.delete();
        w_strb.delete();
        w_counts.delete();
        w_times.delete();
        w_open              = 0;
        relabel_w_open      = 0;
        relabel_writes_open = 0;
        pending.delete();
        outstanding = 0;
        b_area      = -1;
        areas.delete();
        awready      <= 1'b0;
        wready       <= 1'b0;
        bvalid       <= 1'b0;
        prev_awvalid <= 1'b0;
        prev_wvalid  <= 1'b0;
      end else begin
        if ($isunknown(awvalid) || $isunknown(wvalid) || $isunknown(bready))
          fail("AWVALID, WVALID or BREADY unknown");

        // Stability while held
        if (prev_awvalid && !prev_awready) begin
          if (!awvalid) fail("AWVALID dropped before AWREADY");
          else if ({awid, awaddr, awlen, awsize, awburst, awcache, awprot} != prev_aw)
            fail("AW changed before AWREADY");
        end
        if (prev_wvalid && !prev_wready) begin
          if (!wvalid) fail("WVALID dropped before WREADY");
          else if ({wdata, wstrb, wlast} != prev_w) fail("W changed before WREADY");
        end
        if (awvalid && !(prev_awvalid && !prev_awready)) aw_valid_since = cycle;
        prev_awvalid <= awvalid;
        prev_awready <= awready;
        prev_wvalid  <= wvalid;
        prev_wready  <= wready;
        prev_aw      <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
        prev_w       <= {wdata, wstrb, wlast};

        // Address
        if (awvalid && awready) begin
          aw_t a;
          check_aw(a);
          if (relabel_id >= 0 && int'(awid) == relabel_id) begin
            relabel_writes_open++;
            relabel_aw_times.push_back(aw_valid_since);
            relabel_aw_addrs.push_back(awaddr);
            if (relabel_aw_times.size() > 200_000) begin
              void'(relabel_aw_times.pop_front());
              void'(relabel_aw_addrs.pop_front());
            end
          end
          a.id   = awid;
          a.addr = awaddr;
          a.len  = int'(awlen) + 1;
          a.when = cycle;
          aw_queue.push_back(a);
          outstanding++;
        end

        // A relabel burst is buffered before its address, so its beats follow
        // one another without a gap in WVALID
        if (relabel_w_open && !wvalid) fail("WVALID low inside a relabel burst");

        // Data, a burst ends at WLAST
        if (wvalid && wready) begin
          w_data.push_back(wdata);
          w_strb.push_back(wstrb);
          w_open++;
          if (!wlast)->w_mid_burst;
          if (wlast || w_open == 256) begin
            w_counts.push_back(w_open);
            w_times.push_back(cycle);
            w_open = 0;
          end
        end

        relabel_w_open = relabel_id >= 0 && w_open > 0 && w_counts.size() == 0 &&
            aw_queue.size() > 0 && int'(aw_queue[0].id) == relabel_id;

        // Burst complete once both halves are in
        while (aw_queue.size() > 0 && w_counts.size() > 0) begin
          aw_t                     a;
          resp_t                   r;
          int                      count;
          longint unsigned         w_when;
          logic            [127:0] data   [$];
          logic            [ 15:0] strb   [$];
          a      = aw_queue.pop_front();
          count  = w_counts.pop_front();
          w_when = w_times.pop_front();
          data.delete();
          strb.delete();
          for (int k = 0; k < count; k++) begin
            data.push_back(w_data.pop_front());
            strb.push_back(w_strb.pop_front());
          end
          if (count != a.len)
            fail($sformatf(
                 "burst at %h: AWLEN gives %0d beats, WLAST came on beat %0d", a.addr, a.len, count
                 ));
          r.id   = a.id;
          r.resp = response_for(a.addr);
          r.area = a.area;
          r.due  = cycle + $urandom_range(latency_max, latency_min);
          r.held = 0;
          foreach (hold_addrs[k]) if (hold_addrs[k] == a.addr) r.held = 1;
          pending.push_back(r);
          bursts++;
          if (a.ring)
            foreach (strb[k]) if (strb[k] != 16'hffff) fail($sformatf("WSTRB %h", strb[k]));
          if (r.resp == 2'b00) begin
            if (a.area >= 0) begin
              for (int k = 0; k < count && k < a.len; k++)
              write_area_beat(a.area, a.addr + 16 * k, data[k], strb[k]);
            end else begin
              for (int k = 0; k < count && k < a.len; k++) mem[(a.addr>>4)+k] = data[k];
              written_at[a.addr] = (a.when > w_when) ? a.when : w_when;
              fresh[a.addr]      = 1;
            end
          end else error_responses++;
        end

        // Response, oldest first within an ID; an area notes when its last one is taken
        if (bvalid && bready) begin
          bvalid <= 1'b0;
          if (relabel_id >= 0 && int'(bid) == relabel_id && relabel_writes_open > 0)
            relabel_writes_open--;
          if (b_area >= 0 && areas.exists(b_area)) begin
            areas[b_area].outstanding--;
            areas[b_area].last_resp = cycle;
            if (bresp != 2'b00) begin
              areas[b_area].error_resps++;
              areas[b_area].error_time = cycle;
            end
          end
          b_area = -1;
        end
        if (!bvalid || bready) begin
          int pick;
          int eligible[ $];
          bit seen_id [16];
          eligible.delete();
          foreach (seen_id[i]) seen_id[i] = 0;
          foreach (pending[i]) begin
            if (!seen_id[pending[i].id] && !pending[i].held && pending[i].due <= cycle)
              eligible.push_back(i);
            seen_id[pending[i].id] = 1;
          end
          if (eligible.size() > 0 && $urandom_range(99, 0) < b_valid_percent) begin
            pick = eligible[$urandom_range(eligible.size()-1, 0)];
            bvalid <= 1'b1;
            bid    <= pending[pick].id;
            bresp  <= pending[pick].resp;
            b_area = pending[pick].area;
            pending.delete(pick);
            outstanding--;
          end
        end

        awready <= $urandom_range(99, 0) < aw_ready_percent;
        wready  <= $urandom_range(99, 0) < w_ready_percent;
      end
    end
  end

  // ===========================================================================
  // Read channels
  // ===========================================================================
  typedef struct {
    int              serial;
    logic [3:0]      id;
    longint unsigned addr;
    int              len;
    int              sent;
    logic [1:0]      resp;
    int              area;
    longint unsigned due;
  } ar_t;

  ar_t read_queue               [$];
  int  read_serial = 0;
  int  read_bursts = 0;
  int  read_beats = 0;
  int  read_error_responses = 0;
  int  read_outstanding = 0;
  int  read_id = -1;

  // Relabel addresses first offered between two cycles inside the spans of
  // one job's areas
  function automatic int relabel_addresses_between(longint unsigned low, longint unsigned high,
                                                   int read_areas[$], int write_area);
    int count;
    count = 0;
    foreach (relabel_ar_times[i]) begin
      if (relabel_ar_times[i] <= low || relabel_ar_times[i] >= high) continue;
      foreach (read_areas[k])
      if (areas.exists(
              read_areas[k]
          ) && relabel_ar_addrs[i] >= areas[read_areas[k]].base &&
              relabel_ar_addrs[i] < areas[read_areas[k]].base + areas[read_areas[k]].size)
        count++;
    end
    foreach (relabel_aw_times[i])
    if (relabel_aw_times[i] > low && relabel_aw_times[i] < high && areas.exists(
            write_area
        ) && relabel_aw_addrs[i] >= areas[write_area].base &&
            relabel_aw_addrs[i] < areas[write_area].base + areas[write_area].size)
      count++;
    return count;
  endfunction
  int          r_current = -1;
  logic        prev_arvalid;
  logic        prev_arready;
  logic [63:0] prev_ar;

  function automatic logic [1:0] read_response_for(longint unsigned low, longint unsigned high);
    if (read_error_bursts.exists(read_bursts)) return read_error_bursts[read_bursts];
    foreach (read_error_ranges[i]) begin
      if (low <= read_error_ranges[i].high && high >= read_error_ranges[i].low) begin
        logic [1:0] resp;
        resp = read_error_ranges[i].resp;
        if (read_error_ranges[i].uses > 0) begin
          read_error_ranges[i].uses--;
          if (read_error_ranges[i].uses == 0) read_error_ranges.delete(i);
        end
        return resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic void check_ar(ref ar_t a);
    longint unsigned last;
    last = araddr + 16 * (longint'(arlen) + 1) - 1;
    if (arsize != 3'd4) fail($sformatf("ARSIZE %0d", arsize));
    if (arburst != 2'b01) fail($sformatf("ARBURST %0d", arburst));
    if (arcache != 4'b0011) fail($sformatf("ARCACHE %b", arcache));
    if (arprot != 3'b000) fail($sformatf("ARPROT %b", arprot));
    if (araddr[3:0] != 0) fail($sformatf("ARADDR %h not 16-byte aligned", araddr));
    if ((araddr >> 12) != (last >> 12))
      fail($sformatf("read burst at %h of %0d beats crosses 4 KB", araddr, arlen + 1));
    if (read_id >= 0 && int'(arid) != read_id) fail($sformatf("ARID %0d", arid));
    if (read_id >= 0 && arlen >= relabel_max_beats)
      fail($sformatf(
           "read burst at %h of %0d beats, more than %0d", araddr, arlen + 1, relabel_max_beats));
    if (read_id >= 0 && araddr / relabel_boundary != last / relabel_boundary)
      fail($sformatf(
           "read burst at %h of %0d beats crosses %0d bytes", araddr, arlen + 1, relabel_boundary));
    if (read_id >= 0 && read_outstanding >= relabel_max_reads)
      fail($sformatf("read burst at %h with %0d read bursts outstanding", araddr, read_outstanding
           ));
    a.area = find_read_area(araddr, last);
    if (a.area < 0)
      fail($sformatf(
           "read burst at %h of %0d beats outside every label image and remap table",
           araddr,
           arlen + 1
           ));
    else begin
      if (areas[a.area].reads == 0) areas[a.area].first_read = cycle;
      areas[a.area].reads++;
      areas[a.area].read_beats += longint'(arlen) + 1;
      if (areas[a.area].kind == AREA_IMAGE &&
          (araddr - areas[a.area].base) % areas[a.area].stride + 16 * (longint'(arlen) + 1) >
          (areas[a.area].row_bytes + 15) / 16 * 16)
        fail($sformatf(
             "read burst at %h of %0d beats past the pixels of its row in the %s",
             araddr,
             arlen + 1,
             areas[a.area].name
             ));
      areas[a.area].last_read = cycle;
    end
    a.resp = read_response_for(araddr, last);
  endfunction

  // A beat read from memory. Bytes that were never written read as noise.
  function automatic logic [127:0] read_word(longint unsigned word);
    logic [127:0] d;
    for (int j = 0; j < 16; j++) begin
      if (mem.exists(word) && wmask.exists(word) && wmask[word][j]) d[8*j+:8] = mem[word][8*j+:8];
      else d[8*j+:8] = 8'($urandom_range(255, 0));
    end
    return d;
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed + 29);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (prev_rst_n === 1'b0 && (arvalid !== 1'b0 || rready !== 1'b0))
          fail("ARVALID or RREADY not low in reset");
        read_queue.delete();
        read_bursts      = 0;
        read_outstanding = 0;
        r_current        = -1;
        arready      <= 1'b0;
        rvalid       <= 1'b0;
        rlast        <= 1'b0;
        prev_arvalid <= 1'b0;
      end else begin
        if ($isunknown(arvalid) || $isunknown(rready)) fail("ARVALID or RREADY unknown");

        // Stability while held
        if (prev_arvalid && !prev_arready) begin
          if (!arvalid) fail("ARVALID dropped before ARREADY");
          else if ({arid, araddr, arlen, arsize, arburst, arcache, arprot} != prev_ar)
            fail("AR changed before ARREADY");
        end
        if (arvalid && !(prev_arvalid && !prev_arready)) ar_valid_since = cycle;
        prev_arvalid <= arvalid;
        prev_arready <= arready;
        prev_ar      <= {arid, araddr, arlen, arsize, arburst, arcache, arprot};

        // Address
        if (arvalid && arready) begin
          ar_t a;
          check_ar(a);
          relabel_ar_times.push_back(ar_valid_since);
          relabel_ar_addrs.push_back(araddr);
          if (relabel_ar_times.size() > 200_000) begin
            void'(relabel_ar_times.pop_front());
            void'(relabel_ar_addrs.pop_front());
          end
          a.serial = read_serial++;
          a.id     = arid;
          a.addr   = araddr;
          a.len    = int'(arlen) + 1;
          a.sent   = 0;
          a.due    = cycle + $urandom_range(read_latency_max, read_latency_min);
          read_queue.push_back(a);
          read_bursts++;
          read_outstanding++;
          if (a.resp != 2'b00) read_error_responses++;
        end

        // Beat taken
        if (rvalid && rready) begin
          rvalid <= 1'b0;
          read_beats++;
          foreach (read_queue[i]) begin
            if (read_queue[i].serial == r_current) begin
              read_queue[i].sent++;
              if (read_queue[i].sent == read_queue[i].len) begin
                read_queue.delete(i);
                read_outstanding--;
                r_current = -1;
              end
              break;
            end
          end
        end

        // Next beat: the oldest due burst of an ID, the open one first unless
        // bursts may interleave
        if (!rvalid || rready) begin
          int eligible[ $];
          bit seen_id [16];
          int pick;
          eligible.delete();
          foreach (seen_id[i]) seen_id[i] = 0;
          foreach (read_queue[i]) begin
            if (!read_interleave && r_current >= 0 && read_queue[i].serial != r_current) continue;
            if (!seen_id[read_queue[i].id] && read_queue[i].due <= cycle) eligible.push_back(i);
            seen_id[read_queue[i].id] = 1;
          end
          if (eligible.size() > 0 && $urandom_range(99, 0) < r_valid_percent) begin
            ar_t b;
            pick      = eligible[$urandom_range(eligible.size()-1, 0)];
            b         = read_queue[pick];
            r_current = b.serial;
            rvalid <= 1'b1;
            rid    <= b.id;
            rresp  <= b.resp;
            rlast  <= b.sent + 1 == b.len;
            rdata  <= b.resp == 2'b00 ? read_word((b.addr >> 4) + b.sent) : {4{32'($urandom())}};
          end
        end

        arready <= $urandom_range(99, 0) < ar_ready_percent;
      end
    end
  end

  initial begin
    arready = 1'b0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  end

  initial begin
    awready    = 1'b0;
    wready     = 1'b0;
    bvalid     = 1'b0;
    bid        = '0;
    bresp      = '0;
    prev_rst_n = 1'b0;
  end

  // ===========================================================================
  // Software side
  // ===========================================================================
  function automatic bit [511:0] read_slot(longint unsigned addr, output bit was_fresh);
    bit [511:0] d;
    for (int k = 0; k < 4; k++) d[128*k+:128] = mem.exists((addr >> 4) + k) ? mem[(addr>>4)+k] : '0;
    was_fresh = fresh.exists(addr) && fresh[addr];
    if (fresh.exists(addr)) fresh[addr] = 0;
    return d;
  endfunction

  function automatic longint unsigned slot_time(longint unsigned addr);
    return written_at.exists(addr) ? written_at[addr] : 0;
  endfunction

  // Record slot without marking it read
  function automatic bit [511:0] peek_slot(longint unsigned addr);
    bit [511:0] d;
    for (int k = 0; k < 4; k++) d[128*k+:128] = mem.exists((addr >> 4) + k) ? mem[(addr>>4)+k] : '0;
    return d;
  endfunction

  // Halfword of an area, and whether both of its bytes were written
  function automatic bit [15:0] read_half(longint unsigned addr, output bit written);
    longint unsigned word;
    int              lane;
    word = addr >> 4;
    lane = addr % 16;
    if (!wmask.exists(word)) begin
      written = 0;
      return 16'h0;
    end
    written = wmask[word][lane] && wmask[word][lane+1];
    return mem[word][8*lane+:16];
  endfunction

  // Let every held response go from the next cycle on
  function void release_held();
    hold_addrs.delete();
    foreach (pending[i]) pending[i].held = 0;
  endfunction

  function bit quiet();
    return aw_queue.size() == 0 && w_counts.size() == 0 && w_open == 0 && pending.size() == 0 &&
        !bvalid && read_queue.size() == 0 && !rvalid;
  endfunction

endmodule
