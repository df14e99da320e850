// =============================================================================
// usk_tb_axi_mem.sv : AXI4 write memory with latency, errors and checks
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
    input  logic         bready
);

  // ===========================================================================
  // Settings
  // ===========================================================================
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned latency_min = 2;
  int unsigned latency_max = 12;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0]      resp;
    int              uses;
  } err_range_t;
  err_range_t      error_ranges[$];

  // Rings as programmed, and the part software has not read yet
  longint unsigned ring_base   [4];
  int unsigned     ring_size   [4];
  bit              ring_valid  [4];
  int unsigned     unread_from [4];
  int unsigned     unread_to   [4];

  // ===========================================================================
  // State
  // ===========================================================================
  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    longint unsigned when;
  } aw_t;

  typedef struct {
    logic [127:0]    data[4];
    longint unsigned when;
  } wburst_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
  } resp_t;

  logic            [127:0] mem                 [longint unsigned];
  longint unsigned         written_at          [longint unsigned];
  bit                      fresh               [longint unsigned];

  aw_t                     aw_queue            [$];
  wburst_t                 w_queue             [$];
  logic            [127:0] w_beats             [$];
  resp_t                   pending             [$];
  longint unsigned         cycle = 0;
  int                      errors = 0;
  int                      outstanding = 0;
  int                      bursts = 0;
  int                      error_responses = 0;
  event                    w_mid_burst;

  logic                    prev_awvalid;
  logic                    prev_awready;
  logic                    prev_wvalid;
  logic                    prev_wready;
  logic            [ 63:0] prev_aw;
  logic            [145:0] prev_w;
  logic                    prev_rst_n;

  function void fail(string msg);
    errors++;
    $error("axi_mem: %s", msg);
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
    r.due  = cycle;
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

  function void check_aw();
    int              c;
    longint unsigned slot;
    if (awlen != 8'd3) fail($sformatf("AWLEN %0d", awlen));
    if (awsize != 3'd4) fail($sformatf("AWSIZE %0d", awsize));
    if (awburst != 2'b01) fail($sformatf("AWBURST %0d", awburst));
    if (awcache != 4'b0011) fail($sformatf("AWCACHE %b", awcache));
    if (awprot != 3'b000) fail($sformatf("AWPROT %b", awprot));
    if (awaddr[5:0] != 0) fail($sformatf("AWADDR %h not 64-byte aligned", awaddr));
    c = awid;
    if (c > 3) begin
      fail($sformatf("AWID %0d names no camera", awid));
      return;
    end
    if (!ring_valid[c]) return;
    if (awaddr < ring_base[c] || awaddr >= ring_base[c] + 64 * longint'(ring_size[c])) begin
      fail($sformatf("AWADDR %h outside the ring of camera %0d", awaddr, c));
      return;
    end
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
        w_queue.delete();
        w_beats.delete();
        pending.delete();
        outstanding = 0;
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
        prev_awvalid <= awvalid;
        prev_awready <= awready;
        prev_wvalid  <= wvalid;
        prev_wready  <= wready;
        prev_aw      <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
        prev_w       <= {wdata, wstrb, wlast};

        // Address
        if (awvalid && awready) begin
          aw_t a;
          check_aw();
          a.id   = awid;
          a.addr = awaddr;
          a.when = cycle;
          aw_queue.push_back(a);
          outstanding++;
        end

        // Data
        if (wvalid && wready) begin
          if (wstrb != 16'hffff) fail($sformatf("WSTRB %h", wstrb));
          w_beats.push_back(wdata);
          if (wlast != (w_beats.size() == 4))
            fail($sformatf("WLAST %0d on beat %0d", wlast, w_beats.size()));
          if (!wlast)->w_mid_burst;
          if (wlast || w_beats.size() == 4) begin
            wburst_t wb;
            foreach (wb.data[k]) wb.data[k] = k < w_beats.size() ? w_beats[k] : 'x;
            wb.when = cycle;
            w_queue.push_back(wb);
            w_beats.delete();
          end
        end

        // Burst complete once both halves are in
        while (aw_queue.size() > 0 && w_queue.size() > 0) begin
          aw_t     a;
          wburst_t wb;
          resp_t   r;
          a      = aw_queue.pop_front();
          wb     = w_queue.pop_front();
          r.id   = a.id;
          r.resp = response_for(a.addr);
          r.due  = cycle + $urandom_range(latency_max, latency_min);
          pending.push_back(r);
          bursts++;
          if (r.resp == 2'b00) begin
            for (int k = 0; k < 4; k++) mem[(a.addr>>4)+k] = wb.data[k];
            written_at[a.addr] = (a.when > wb.when) ? a.when : wb.when;
            fresh[a.addr]      = 1;
          end else error_responses++;
        end

        // Response, oldest first within an ID
        if (bvalid && bready) bvalid <= 1'b0;
        if (!bvalid || bready) begin
          int pick;
          int eligible[ $];
          bit seen_id [16];
          eligible.delete();
          foreach (seen_id[i]) seen_id[i] = 0;
          foreach (pending[i]) begin
            if (!seen_id[pending[i].id] && pending[i].due <= cycle) eligible.push_back(i);
            seen_id[pending[i].id] = 1;
          end
          if (eligible.size() > 0 && $urandom_range(99, 0) < b_valid_percent) begin
            pick = eligible[$urandom_range(eligible.size()-1, 0)];
            bvalid <= 1'b1;
            bid    <= pending[pick].id;
            bresp  <= pending[pick].resp;
            pending.delete(pick);
            outstanding--;
          end
        end

        awready <= $urandom_range(99, 0) < aw_ready_percent;
        wready  <= $urandom_range(99, 0) < w_ready_percent;
      end
    end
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

  function bit quiet();
    return aw_queue.size() == 0 && w_queue.size() == 0 && w_beats.size() == 0 &&
        pending.size() == 0 && !bvalid;
  endfunction

endmodule
