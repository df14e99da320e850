// =============================================================================
// usk_record_dma_tb.sv : record DMA testbench with AXI4 memory and rings
// =============================================================================

`timescale 1ns / 1ps

module usk_record_dma_tb;
  import usk_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned MAX_FRAMES = 4096;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE0 = 40'h12_3400_0000;
  localparam logic [AXI_ADDR_W-1:0] RING_STEP = 40'h00_0010_0000;
  localparam int unsigned ID_LSB = 480;
  localparam int unsigned STATUS_LSB = 72;
  localparam int unsigned DROP_BIT = STATUS_LSB + 8;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_axi_wr_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_cam_cfg_t  [CAMERAS-1:0] cam_cfg;
  usk_cam_stat_t [CAMERAS-1:0] cam_stat;
  logic          [CAMERAS-1:0] cam_trunc_pub;

  localparam int unsigned LIMG_PORTS = 2;

  logic [LIMG_PORTS-1:0]                 limg_aw_valid;
  logic [LIMG_PORTS-1:0]                 limg_aw_ready;
  logic [LIMG_PORTS-1:0][  AXI_ID_W-1:0] limg_aw_id;
  logic [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] limg_aw_addr;
  logic [LIMG_PORTS-1:0][           7:0] limg_aw_len;
  logic [LIMG_PORTS-1:0][    SLOT_W-1:0] limg_aw_slot;
  logic [LIMG_PORTS-1:0]                 limg_w_valid;
  logic [LIMG_PORTS-1:0]                 limg_w_ready;
  logic [LIMG_PORTS-1:0][AXI_DATA_W-1:0] limg_w_data;
  logic [LIMG_PORTS-1:0][AXI_STRB_W-1:0] limg_w_strb;
  logic [LIMG_PORTS-1:0]                 limg_w_last;
  logic [     SLOTS-1:0]                 limg_done;

  usk_record_dma dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rec             (rec),
      .axi             (axi),
      .cam_cfg         (cam_cfg),
      .cam_stat        (cam_stat),
      .cam_trunc_pub   (cam_trunc_pub),
      .slots           (slots),
      .err             (err),
      .limg_aw_valid   (limg_aw_valid),
      .limg_aw_ready   (limg_aw_ready),
      .limg_aw_id      (limg_aw_id),
      .limg_aw_addr    (limg_aw_addr),
      .limg_aw_len     (limg_aw_len),
      .limg_aw_slot    (limg_aw_slot),
      .limg_w_valid    (limg_w_valid),
      .limg_w_ready    (limg_w_ready),
      .limg_w_data     (limg_w_data),
      .limg_w_strb     (limg_w_strb),
      .limg_w_last     (limg_w_last),
      .limg_done       (limg_done),
      .relabel_aw_valid(1'b0),
      .relabel_aw_addr ('0),
      .relabel_aw_len  ('0),
      .relabel_w_valid (1'b0),
      .relabel_w_data  ('0),
      .relabel_w_strb  ('0),
      .relabel_w_last  (1'b0)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int     errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Knobs
  // ===========================================================================
  int                    aw_stall = 0;
  int                    w_stall = 0;
  int                    b_stall = 0;
  int                    lat_min = 1;
  int                    lat_max = 1;
  int                    src_gap = 0;
  int                    read_delay = 4;
  bit     [ CAMERAS-1:0] reader_hold = '0;
  logic   [         1:0] bad_addr            [logic        [AXI_ADDR_W-1:0]];
  int                    stray_id = -1;
  bit                    verbose = 1'b0;

  // ===========================================================================
  // Frames
  // ===========================================================================
  int                    f_count = 0;
  int                    f_cam               [MAX_FRAMES];
  int                    f_seq               [MAX_FRAMES];
  int                    f_slot              [MAX_FRAMES];
  int                    f_nrec              [MAX_FRAMES];
  bit                    f_trunc             [MAX_FRAMES];
  bit                    f_end_taken         [MAX_FRAMES];
  bit                    f_released          [MAX_FRAMES];
  bit                    f_published         [MAX_FRAMES];
  bit                    f_logged_drop       [MAX_FRAMES];
  int                    f_open_bursts       [MAX_FRAMES];
  bit                    f_limg              [MAX_FRAMES];
  int                    f_limg_total        [MAX_FRAMES];
  int                    f_limg_taken        [MAX_FRAMES];
  int                    f_limg_written      [MAX_FRAMES];
  longint                f_limg_done_at      [MAX_FRAMES];
  logic   [REC_BITS-1:0] f_data              [MAX_FRAMES]                    [$];

  int                    cam_seq_next        [   CAMERAS];
  int                    slot_frame          [     SLOTS];
  int                    last_pub_seq        [   CAMERAS];
  int                    last_end_written_seq[   CAMERAS];
  int                    halts_seen          [   CAMERAS];
  int                    drops_seen          [   CAMERAS];
  int                    dones_seen          [   CAMERAS];
  int                    truncs_seen         [   CAMERAS];
  int                    published           [   CAMERAS];
  bit                    halt_window         [   CAMERAS];
  bit                    restarted           [   CAMERAS];

  function automatic int find_frame(input int cam, input int seq);
    for (int i = f_count - 1; i >= 0; i--) begin
      if (f_cam[i] == cam && f_seq[i] == seq) return i;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Slot table
  // ===========================================================================
  usk_slot_t [SLOTS-1:0] info;

  assign slots.info = info;

  always @(posedge clk) begin
    if (rst_n && slots.release_valid) begin
      int s;
      int f;
      s = slots.release_slot;
      f = slot_frame[s];
      if (!info[s].busy || f < 0) begin
        fail($sformatf("release of idle slot %0d", s));
      end else begin
        if (!f_end_taken[f]) fail($sformatf("slot %0d released before its frame end", s));
        if (f_open_bursts[f] != 0)
          fail($sformatf("slot %0d released with %0d bursts open", s, f_open_bursts[f]));
        f_released[f] = 1'b1;
        info[s].busy <= 1'b0;
      end
    end
  end

  // Commit a frame into a free slot, waiting while all are taken
  // Label image of the next committed frame, and the frame ends taken while
  // their label image was still being written
  bit next_limg = 1'b0;
  int limg_early = 0;

  task automatic commit_frame(input int cam, output int f);
    int s;
    s = -1;
    while (s < 0) begin
      @(posedge clk);
      for (int i = 0; i < SLOTS; i++) begin
        if (s < 0 && !info[i].busy && !slots.release_valid) s = i;
      end
    end
    f                 = f_count++;
    f_cam[f]          = cam;
    f_seq[f]          = cam_seq_next[cam];
    f_slot[f]         = s;
    cam_seq_next[cam] = (cam_seq_next[cam] + 1) % 65536;
    slot_frame[s]     = f;
    info[s].busy            <= 1'b1;
    info[s].tag.cam         <= CAM_W'(cam);
    info[s].tag.set         <= '0;
    info[s].tag.slot        <= SLOT_W'(s);
    info[s].tag.seq         <= SEQ_W'(f_seq[f]);
    info[s].ctx.label_image <= LABEL_IMAGE && next_limg;
    f_limg[f]         = LABEL_IMAGE && next_limg;
    f_limg_total[f]   = 0;
    f_limg_taken[f]   = 0;
    f_limg_written[f] = 0;
    f_limg_done_at[f] = -1;
  endtask

  // ===========================================================================
  // Record source
  // ===========================================================================
  usk_rec_entry_t src_q                [$];
  int             src_frame_q          [$];
  int             rec_frame;
  bit             preload_valid = 1'b0;
  usk_rec_entry_t preload_entry;
  int             preload_frame;

  function automatic logic [REC_BITS-1:0] make_data(input int f, input int index, input bit last);
    logic [REC_BITS-1:0] data;
    for (int k = 0; k < REC_BITS / 32; k++) data[32*k+:32] = $urandom();
    data[ID_LSB+:32] = {16'(f), 16'(index)};
    if (last) begin
      data[7:0]            = 8'h01;
      data[39:16]          = 24'(index);
      data[47:40]          = 8'(f_cam[f]);
      data[71:56]          = 16'(f_seq[f]);
      data[STATUS_LSB+:16] = {15'd0, f_trunc[f]};
    end else begin
      data[7:0] = 8'h00;
    end
    return data;
  endfunction

  task automatic push_entry(input int f, input int index);
    usk_rec_entry_t entry;
    entry.kind = (index == f_nrec[f]) ? ENTRY_FRAME_END : ENTRY_COMPONENT;
    entry.slot = SLOT_W'(f_slot[f]);
    entry.cam  = CAM_W'(f_cam[f]);
    entry.seq  = SEQ_W'(f_seq[f]);
    entry.data = make_data(f, index, index == f_nrec[f]);
    f_data[f].push_back(entry.data);
    src_q.push_back(entry);
    src_frame_q.push_back(f);
  endtask

  // Commit a frame and queue its component records, but not its frame end
  task automatic open_frame(input int cam, input int nrec, input bit trunc, output int f);
    commit_frame(cam, f);
    f_nrec[f]  = nrec;
    f_trunc[f] = trunc;
    for (int i = 0; i < nrec; i++) push_entry(f, i);
  endtask

  task automatic send_frame(input int cam, input int nrec, input bit trunc = 1'b0);
    int f;
    open_frame(cam, nrec, trunc, f);
    push_entry(f, nrec);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= preload_valid;
      if (preload_valid) begin
        rec.data  <= preload_entry;
        rec_frame <= preload_frame;
      end
    end else begin
      if (rec.valid && rec.ready) begin
        if (rec.data.kind == ENTRY_FRAME_END) begin
          f_end_taken[rec_frame] = 1'b1;
          if (f_limg[rec_frame] && f_limg_written[rec_frame] < f_limg_total[rec_frame]) begin
            limg_early++;
          end
        end
        rec.valid <= 1'b0;
      end
      if ((!rec.valid || rec.ready) && src_q.size() != 0 && $urandom_range(99) >= src_gap) begin
        rec.data  <= src_q.pop_front();
        rec_frame <= src_frame_q.pop_front();
        rec.valid <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Label image source
  // ===========================================================================
  // Stands in for the label-image unit. Each port sends whole bursts, address
  // first, and a frame's done bit rises some cycles after its last burst is
  // taken. A halted camera's bursts are dropped, as the unit does.
  localparam logic [AXI_ADDR_W-1:0] LIMG_REGION = 40'h40_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LIMG_SPAN = 40'h00_0010_0000;

  typedef struct {
    int                    frame;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    longint                start;
  } lburst_t;

  lburst_t limg_q              [LIMG_PORTS] [$];
  lburst_t limg_data_q         [LIMG_PORTS] [$];
  int      limg_beat           [LIMG_PORTS];
  int      limg_lat_min = 0;
  int      limg_lat_max = 0;
  int      limg_done_delay = 0;

  function automatic logic [AXI_DATA_W-1:0] limg_pattern(input logic [AXI_ADDR_W-1:0] addr);
    return {4{addr[31:0] ^ 32'h5A5A_0000}};
  endfunction

  function automatic logic [AXI_STRB_W-1:0] limg_strobes(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_STRB_W-1:0] strb;
    for (int j = 0; j < AXI_STRB_W / 2; j++) strb[2*j+:2] = {2{addr[4+j%4] ^ j[0]}};
    if (strb == '0) strb = '1;
    return strb;
  endfunction

  // Queues a frame's label image bursts, each held back until a random time
  task automatic queue_limg(input int f, input int bursts);
    logic [AXI_ADDR_W-1:0] addr;
    addr = LIMG_REGION + LIMG_SPAN * f;
    for (int i = 0; i < bursts; i++) begin
      lburst_t b;
      int      room;
      room    = 16 - int'(addr[7:4]);
      b.frame = f;
      b.addr  = addr;
      b.len   = $urandom_range(room - 1);
      b.start = cycle + $urandom_range(limg_lat_max, limg_lat_min);
      addr    = addr + 16 * (b.len + 1);
      limg_q[$urandom_range(LIMG_PORTS-1)].push_back(b);
      f_limg_total[f]++;
    end
    f_limg_done_at[f] = -1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      limg_aw_valid <= '0;
      limg_w_valid  <= '0;
      limg_done     <= '0;
      for (int p = 0; p < LIMG_PORTS; p++) begin
        limg_q[p].delete();
        limg_data_q[p].delete();
        limg_beat[p] = 0;
      end
    end else begin
      for (int p = 0; p < LIMG_PORTS; p++) begin
        // Address
        if (limg_aw_valid[p] && limg_aw_ready[p]) begin
          lburst_t b;
          b = limg_q[p].pop_front();
          limg_data_q[p].push_back(b);
          f_limg_taken[b.frame]++;
          limg_aw_valid[p] <= 1'b0;
        end else if (!limg_aw_valid[p] && limg_q[p].size() != 0 &&
                     limg_q[p][0].start <= cycle) begin
          lburst_t b;
          int      f;
          b = limg_q[p][0];
          f = b.frame;
          if (cam_stat[f_cam[f]].halted) begin
            void'(limg_q[p].pop_front());
            f_limg_taken[f]++;
          end else begin
            limg_aw_valid[p] <= 1'b1;
            limg_aw_id[p]    <= AXI_ID_W'(f_cam[f]);
            limg_aw_addr[p]  <= b.addr;
            limg_aw_len[p]   <= 8'(b.len);
            limg_aw_slot[p]  <= SLOT_W'(f_slot[f]);
          end
        end
        // Data, after the address
        if (limg_w_valid[p] && limg_w_ready[p]) begin
          if (limg_w_last[p]) begin
            void'(limg_data_q[p].pop_front());
            limg_beat[p] = 0;
          end else begin
            limg_beat[p]++;
          end
        end
        if (!limg_w_valid[p] || limg_w_ready[p]) limg_w_valid[p] <= 1'b0;
        if ((!limg_w_valid[p] || limg_w_ready[p]) && limg_data_q[p].size() != 0) begin
          lburst_t                  b;
          logic    [AXI_ADDR_W-1:0] a;
          b = limg_data_q[p][0];
          a = b.addr + 16 * limg_beat[p];
          limg_w_valid[p] <= 1'b1;
          limg_w_data[p]  <= limg_pattern(a);
          limg_w_strb[p]  <= limg_strobes(a);
          limg_w_last[p]  <= limg_beat[p] == b.len;
        end
      end
      // Done bits, cleared by the next commit of the slot
      for (int s = 0; s < SLOTS; s++) begin
        int f;
        f = slot_frame[s];
        if (f >= 0 && info[s].busy && f_limg[f] && !limg_done[s] &&
            f_limg_taken[f] == f_limg_total[f] && f_limg_total[f] > 0) begin
          if (f_limg_done_at[f] < 0) f_limg_done_at[f] = cycle + limg_done_delay;
          if (cycle >= f_limg_done_at[f]) limg_done[s] <= 1'b1;
        end
        if (!info[s].busy) limg_done[s] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Error log capture
  // ===========================================================================
  usk_err_t err_q[$];

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      int f;
      err_q.push_back(err.err);
      if (verbose)
        $display(
            "[%0d] error %s ring %0d seq %0d detail %0d",
            cycle,
            err.err.code.name(),
            err.err.cam,
            err.err.seq,
            err.err.detail
        );
      f = find_frame(err.err.cam, err.err.seq);
      if (err.err.code == ERR_RING_FULL || err.err.code == ERR_RESTART_DROP) begin
        if (f < 0)
          fail($sformatf("drop logged for unknown frame %0d/%0d", err.err.cam, err.err.seq));
        else f_logged_drop[f] = 1'b1;
      end
    end
  end

  function automatic int count_errors(input usk_err_code_e code, input int cam);
    int n = 0;
    foreach (err_q[i]) if (err_q[i].code == code && (cam < 0 || err_q[i].cam == cam)) n++;
    return n;
  endfunction

  // ===========================================================================
  // AXI4 memory model
  // ===========================================================================
  typedef struct {
    int                    id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    longint     ready_at;
    logic [1:0] resp;
    int         frame;
  } resp_t;

  aw_t                     aw_q         [ $];
  wbeat_t                  w_q          [ $];
  resp_t                   resp_q       [16]                     [$];
  logic   [AXI_DATA_W-1:0] mem          [logic [AXI_ADDR_W-1:0]];
  int                      b_frame;
  longint                  first_w = -1;
  longint                  last_w = -1;
  int                      w_bursts = 0;

  function automatic int slot_of(input int cam, input logic [AXI_ADDR_W-1:0] addr);
    return int'((addr - cam_cfg[cam].ring_base) >> 6);
  endfunction

  function automatic bit in_window(input int x, input int lo, input int hi, input int size);
    // x in [lo, hi) on a ring of size slots
    return ((x - lo + size) % size) < ((hi - lo + size) % size);
  endfunction

  // A burst is complete once its address and all its beats are in
  task automatic take_burst();
    aw_t                  aw;
    logic  [REC_BITS-1:0] data;
    int                   f;
    int                   index;
    int                   cam;
    int                   slot;
    resp_t                r;
    aw = aw_q.pop_front();
    if (aw.addr >= LIMG_REGION) begin
      f = int'((aw.addr - LIMG_REGION) / LIMG_SPAN);
      for (int k = 0; k <= aw.len; k++) begin
        wbeat_t b;
        b = w_q.pop_front();
        if (b.last != (k == aw.len)) fail("WLAST misplaced");
        if (b.data != limg_pattern(aw.addr + 16 * k) || b.strb != limg_strobes(aw.addr + 16 * k))
          fail($sformatf("label image beat at %h differs", aw.addr + 16 * k));
      end
      if (f >= f_count || !f_limg[f] || f_cam[f] != aw.id) begin
        fail($sformatf("label image burst at %h on ID %0d", aw.addr, aw.id));
        return;
      end
      if (f_released[f]) fail($sformatf("label image of frame %0d after its slot release", f));
      f_limg_written[f]++;
      f_open_bursts[f]++;
      r.ready_at = cycle + $urandom_range(lat_max, lat_min);
      r.resp     = bad_addr.exists(aw.addr) ? bad_addr[aw.addr] : RESP_OKAY;
      r.frame    = f;
      resp_q[aw.id].push_back(r);
      return;
    end
    for (int k = 0; k <= aw.len; k++) begin
      wbeat_t b;
      b = w_q.pop_front();
      if (b.last != (k == aw.len)) fail("WLAST misplaced");
      data[AXI_DATA_W*k+:AXI_DATA_W] = b.data;
      mem[(aw.addr>>4)+k]            = b.data;
    end
    f     = int'(data[ID_LSB+16+:16]);
    index = int'(data[ID_LSB+:16]);
    cam   = aw.id;
    if (f >= f_count || f_cam[f] != cam) begin
      fail($sformatf("burst of frame %0d on ID %0d", f, cam));
      return;
    end
    if (f_released[f]) fail($sformatf("burst of frame %0d after its slot release", f));
    if (aw.addr < cam_cfg[cam].ring_base ||
        aw.addr >= cam_cfg[cam].ring_base + 64 * cam_cfg[cam].ring_size)
      fail($sformatf("burst at %h outside ring %0d", aw.addr, cam));
    slot = slot_of(cam, aw.addr);
    if (in_window(
            slot,
            int'(cam_cfg[cam].ring_tail),
            int'(cam_stat[cam].head),
            int'(cam_cfg[cam].ring_size)
        ))
      fail($sformatf("ring %0d slot %0d written while unread", cam, slot));
    if ((slot + 1) % int'(cam_cfg[cam].ring_size) == int'(cam_cfg[cam].ring_tail))
      fail($sformatf("ring %0d slot before the tail written", cam));
    if (index == f_nrec[f]) begin
      bit expect_drop;
      expect_drop    = restarted[cam];
      restarted[cam] = 1'b0;
      for (int g = 0; g < f; g++) begin
        if (f_cam[g] == cam && f_logged_drop[g] && f_seq[g] > last_end_written_seq[cam])
          expect_drop = 1'b1;
      end
      // Frame ends written while the ring is halted are never published
      if (halt_window[cam]) expect_drop = data[DROP_BIT];
      if (verbose)
        $display(
            "[%0d] frame end of frame %0d ring %0d seq %0d slot %0d bit8 %0b",
            cycle,
            f,
            cam,
            f_seq[f],
            slot,
            data[DROP_BIT]
        );
      if (data[DROP_BIT] != expect_drop)
        fail($sformatf("frame %0d status bit 8 is %0b", f, data[DROP_BIT]));
      data[DROP_BIT]            = 1'b0;
      last_end_written_seq[cam] = f_seq[f];
    end
    if (data != f_data[f][index]) fail($sformatf("frame %0d record %0d data differs", f, index));
    f_open_bursts[f]++;
    r.ready_at = cycle + $urandom_range(lat_max, lat_min);
    r.resp     = bad_addr.exists(aw.addr) ? bad_addr[aw.addr] : RESP_OKAY;
    r.frame    = f;
    resp_q[aw.id].push_back(r);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      for (int i = 0; i < 16; i++) resp_q[i].delete();
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.bid     <= '0;
      axi.bresp   <= '0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        aw_t aw;
        aw.id   = axi.awid;
        aw.addr = axi.awaddr;
        aw.len  = axi.awlen;
        aw_q.push_back(aw);
      end
      if (axi.wvalid && axi.wready) begin
        wbeat_t b;
        b.data = axi.wdata;
        b.strb = axi.wstrb;
        b.last = axi.wlast;
        w_q.push_back(b);
        if (first_w < 0) first_w = cycle;
        last_w = cycle;
        if (axi.wlast) w_bursts++;
      end
      while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) take_burst();

      if (axi.bvalid && axi.bready) begin
        if (b_frame >= 0) f_open_bursts[b_frame]--;
        axi.bvalid <= 1'b0;
      end

      if ((!axi.bvalid || axi.bready) && $urandom_range(99) >= b_stall) begin
        int ids[$];
        if (stray_id >= 0) begin
          axi.bvalid <= 1'b1;
          axi.bid    <= AXI_ID_W'(stray_id);
          axi.bresp  <= RESP_OKAY;
          b_frame    <= -1;
          stray_id = -1;
        end else begin
          ids.delete();
          for (int i = 0; i < 16; i++) begin
            if (resp_q[i].size() != 0 && resp_q[i][0].ready_at <= cycle) ids.push_back(i);
          end
          if (ids.size() != 0) begin
            int    id;
            resp_t r;
            id = ids[$urandom_range(ids.size()-1)];
            r  = resp_q[id].pop_front();
            axi.bvalid <= 1'b1;
            axi.bid    <= AXI_ID_W'(id);
            axi.bresp  <= r.resp;
            b_frame    <= r.frame;
          end
        end
      end

      axi.awready <= $urandom_range(99) >= aw_stall;
      axi.wready  <= $urandom_range(99) >= w_stall;
    end
  end

  // ===========================================================================
  // Ring readers
  // ===========================================================================
  logic [CAMERAS-1:0][RING_W-1:0] seen_head;
  int                             wait_count[CAMERAS];

  task automatic check_publish(input int cam, input int from, input int to);
    int                  size;
    int                  n;
    int                  f;
    logic [REC_BITS-1:0] data;
    int                  last;
    size = int'(cam_cfg[cam].ring_size);
    n    = (to - from + size) % size;
    last = (to - 1 + size) % size;
    for (int k = 0; k < 4; k++) begin
      data[AXI_DATA_W*k+:AXI_DATA_W] = mem[(cam_cfg[cam].ring_base>>4)+4*last+k];
    end
    f = int'(data[ID_LSB+16+:16]);
    if (data[1:0] != 2'b01 || f >= f_count || f_cam[f] != cam) begin
      fail($sformatf("ring %0d published without a frame end at slot %0d", cam, last));
      return;
    end
    if (n != f_nrec[f] + 1) fail($sformatf("ring %0d frame %0d published %0d slots", cam, f, n));
    for (int i = 0; i < n && i <= f_nrec[f]; i++) begin
      int slot;
      slot = (from + i) % size;
      for (int k = 0; k < 4; k++) begin
        data[AXI_DATA_W*k+:AXI_DATA_W] = mem[(cam_cfg[cam].ring_base>>4)+4*slot+k];
      end
      if (i == f_nrec[f]) data[DROP_BIT] = 1'b0;
      if (data != f_data[f][i])
        fail($sformatf("ring %0d frame %0d slot %0d differs", cam, f, slot));
    end
    if (f_published[f]) fail($sformatf("frame %0d published twice", f));
    if (f_limg[f] && (f_open_bursts[f] != 0 || f_limg_written[f] != f_limg_total[f] ||
                      !limg_done[f_slot[f]])) begin
      fail($sformatf(
           "frame %0d published with %0d of %0d label image bursts, %0d open",
           f,
           f_limg_written[f],
           f_limg_total[f],
           f_open_bursts[f]
           ));
    end
    for (int g = 0; g < f; g++) begin
      if (f_cam[g] == cam && !f_published[g] && f_seq[g] > last_pub_seq[cam]) begin
        if (!f_logged_drop[g] && halts_seen[cam] == 0)
          fail($sformatf("frame %0d of ring %0d skipped without a drop", g, cam));
      end
    end
    if (verbose)
      $display(
          "[%0d] ring %0d published frame %0d seq %0d slots %0d to %0d",
          cycle,
          cam,
          f,
          f_seq[f],
          from,
          to
      );
    f_published[f]    = 1'b1;
    last_pub_seq[cam] = f_seq[f];
    published[cam]++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CAMERAS; c++) begin
        cam_cfg[c].ring_tail <= '0;
        seen_head[c]  = '0;
        wait_count[c] = 0;
      end
    end else begin
      for (int c = 0; c < CAMERAS; c++) begin
        if (cam_stat[c].head != seen_head[c]) begin
          check_publish(c, int'(seen_head[c]), int'(cam_stat[c].head));
          seen_head[c] = cam_stat[c].head;
        end
        if (cam_stat[c].halt) begin
          halts_seen[c]++;
          halt_window[c] = 1'b1;
        end
        if (cam_stat[c].drop) drops_seen[c]++;
        if (cam_stat[c].frame_done) dones_seen[c]++;
        if (cam_trunc_pub[c]) truncs_seen[c]++;
        if (cam_trunc_pub[c] && !cam_stat[c].frame_done) fail("TRUNC without a published frame");
        // Reader
        if (!reader_hold[c] && cam_cfg[c].ring_tail != cam_stat[c].head) begin
          if (wait_count[c] >= read_delay) begin
            cam_cfg[c].ring_tail <= cam_stat[c].head;
            wait_count[c] = 0;
          end else begin
            wait_count[c]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && cycle > WATCHDOG) begin
      fail("watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================
  task automatic reset_all(input int size = 64);
    clear_models(size);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_models(input int size);
    rst_n <= 1'b0;
    src_q.delete();
    src_frame_q.delete();
    aw_q.delete();
    w_q.delete();
    for (int i = 0; i < 16; i++) resp_q[i].delete();
    mem.delete();
    bad_addr.delete();
    stray_id = -1;
    for (int s = 0; s < SLOTS; s++) begin
      info[s] <= '0;
      slot_frame[s] = -1;
    end
    // Frames of the last run are closed, so no later check trips on them
    for (int f = 0; f < f_count; f++) begin
      f_released[f]    = 1'b1;
      f_published[f]   = 1'b1;
      f_logged_drop[f] = 1'b0;
    end
    for (int c = 0; c < CAMERAS; c++) begin
      cam_cfg[c].enable      <= 1'b1;
      cam_cfg[c].select      <= '0;
      cam_cfg[c].ring_base   <= RING_BASE0 + RING_STEP * c;
      cam_cfg[c].ring_size   <= RING_W'(size);
      cam_cfg[c].restart     <= 1'b0;
      cam_cfg[c].limg_base   <= '0;
      cam_cfg[c].limg_stride <= '0;
      cam_cfg[c].remap_base  <= '0;
      last_pub_seq[c]         = -1;
      last_end_written_seq[c] = -1;
      halts_seen[c]           = 0;
      drops_seen[c]           = 0;
      dones_seen[c]           = 0;
      truncs_seen[c]          = 0;
      published[c]            = 0;
      halt_window[c]          = 1'b0;
      restarted[c]            = 1'b0;
    end
    err_q.delete();
    first_w  = -1;
    last_w   = -1;
    w_bursts = 0;
  endtask

  task automatic wait_idle(input int quiet = 200);
    int still;
    still = 0;
    while (still < quiet) begin
      @(posedge clk);
      still++;
      if (src_q.size() != 0 || rec.valid || axi.awvalid || axi.wvalid || axi.bvalid) still = 0;
      for (int p = 0; p < LIMG_PORTS; p++) begin
        if (limg_q[p].size() != 0 || limg_data_q[p].size() != 0) still = 0;
      end
      for (int s = 0; s < SLOTS; s++) if (info[s].busy) still = 0;
    end
  endtask

  task automatic restart(input int cam);
    @(posedge clk);
    cam_cfg[cam].restart <= 1'b1;
    halt_window[cam] = 1'b0;
    restarted[cam]   = 1'b1;
    @(posedge clk);
    cam_cfg[cam].restart <= 1'b0;
  endtask

  function automatic void expect_all_published(input string name);
    for (int f = 0; f < f_count; f++) begin
      if (!f_published[f])
        fail($sformatf("%s: frame %0d (ring %0d) not published", name, f, f_cam[f]));
    end
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic test_normal();
    int first;
    int truncs;
    $display("test normal: four rings, random backpressure");
    aw_stall = 30;
    w_stall  = 30;
    b_stall  = 30;
    lat_min  = 1;
    lat_max  = 40;
    src_gap  = 20;
    reset_all(64);
    first = f_count;
    for (int i = 0; i < 60; i++)
      send_frame($urandom_range(CAMERAS - 1), $urandom_range(12), $urandom_range(3) == 0);
    wait_idle();
    for (int f = first; f < f_count; f++) begin
      if (!f_published[f]) fail($sformatf("normal: frame %0d not published", f));
    end
    if (err_q.size() != 0) fail("normal: unexpected error logged");
    truncs = 0;
    for (int f = first; f < f_count; f++) truncs += f_trunc[f];
    if (truncs_seen[0] + truncs_seen[1] + truncs_seen[2] + truncs_seen[3] != truncs)
      fail("normal: TRUNC pulses differ from truncated frames");
    for (int c = 0; c < CAMERAS; c++) begin
      if (drops_seen[c] != 0) fail("normal: drop counted");
      if (dones_seen[c] != published[c]) fail("normal: FRAME pulses differ from publications");
    end
  endtask

  task automatic test_ring_full();
    int f_drop;
    $display("test ring_full: frame dropped whole in mid-frame");
    aw_stall = 20;
    w_stall  = 20;
    b_stall  = 20;
    lat_min  = 1;
    lat_max  = 20;
    src_gap  = 10;
    reset_all(16);
    reader_hold[0] = 1'b1;
    // Slots 0 to 6 and 7 to 13, then the third frame reaches slot 15
    send_frame(0, 6);
    send_frame(1, 5);
    send_frame(0, 6);
    send_frame(2, 3);
    f_drop = f_count;
    send_frame(0, 6);
    send_frame(3, 8);
    while (!f_released[f_drop]) @(posedge clk);
    repeat (50) @(posedge clk);
    if (cam_stat[0].head != 14)
      fail($sformatf("ring_full: head %0d, expected 14", cam_stat[0].head));
    if (f_published[f_drop]) fail("ring_full: dropped frame published");
    if (count_errors(ERR_RING_FULL, 0) != 1) fail("ring_full: RING_FULL not logged once");
    if (drops_seen[0] != 1) fail("ring_full: drop not counted once");
    reader_hold[0] = 1'b0;
    while (cam_cfg[0].ring_tail != 14) @(posedge clk);
    send_frame(0, 4);
    send_frame(0, 2);
    send_frame(1, 2);
    wait_idle();
    for (int f = 0; f < f_count; f++) begin
      if (f != f_drop && !f_published[f]) fail($sformatf("ring_full: frame %0d not published", f));
    end
  endtask

  task automatic test_bus_error(input logic [1:0] code, input int cam);
    int            f_bad;
    int            f_before    [$];
    int            first_after;
    int            first;
    int            f_open;
    usk_err_code_e expect_code;
    expect_code = (code == RESP_SLVERR) ? ERR_SLVERR : ERR_DECERR;
    $display("test %s: ring %0d halts in mid-frame, then restarts",
             code == RESP_SLVERR ? "slverr" : "decerr", cam);
    aw_stall = 20;
    w_stall  = 20;
    b_stall  = 20;
    // Long latency lets the next frame end pass before the error returns
    lat_min  = 30;
    lat_max  = 60;
    src_gap  = 10;
    reset_all(64);
    first                                     = f_count;
    // The third record of the second frame fails
    bad_addr[cam_cfg[cam].ring_base+64*(6+2)] = code;
    send_frame(cam, 5);
    f_bad = f_count;
    send_frame(cam, 5);
    send_frame(cam, 3);
    send_frame((cam + 1) % CAMERAS, 4);
    send_frame((cam + 2) % CAMERAS, 4);
    while (!cam_stat[cam].halted) @(posedge clk);
    repeat (100) @(posedge clk);
    if (count_errors(expect_code, cam) != 1) fail("bus error not logged once");
    foreach (err_q[i]) begin
      if (err_q[i].code == expect_code && err_q[i].seq != SEQ_W'(f_seq[f_bad]))
        fail("bus error logged with the wrong sequence number");
    end
    send_frame(cam, 2);
    open_frame(cam, 3, 1'b0, f_open);
    repeat (200) @(posedge clk);
    if (f_published[f_bad]) fail("failed frame published");
    bad_addr.delete();
    for (int f = 0; f < f_count; f++) begin
      if (f_cam[f] == cam && !f_released[f]) f_before.push_back(f);
    end
    restart(cam);
    repeat (2) @(posedge clk);
    if (cam_stat[cam].halted) fail("restart did not clear HALTED");
    repeat (8) @(posedge clk);
    if (count_errors(ERR_RESTART_DROP, cam) != 1) fail("restart drop not logged once");
    push_entry(f_open, f_nrec[f_open]);
    first_after = f_count;
    send_frame(cam, 3);
    send_frame(cam, 1);
    send_frame((cam + 3) % CAMERAS, 2);
    wait_idle();
    foreach (f_before[i]) begin
      if (f_published[f_before[i]])
        fail($sformatf("frame %0d committed before restart published", f_before[i]));
      if (!f_logged_drop[f_before[i]])
        fail($sformatf("frame %0d not logged as restart drop", f_before[i]));
    end
    if (drops_seen[cam] != f_before.size())
      fail($sformatf("restart drops counted %0d, expected %0d", drops_seen[cam], f_before.size()));
    for (int f = first_after; f < f_count; f++) begin
      if (!f_published[f]) fail($sformatf("frame %0d after restart not published", f));
    end
    if (!f_published[first]) fail("frame before the error not published");
  endtask

  task automatic test_stray();
    $display("test stray: responses with no outstanding write");
    aw_stall = 10;
    w_stall  = 10;
    b_stall  = 10;
    lat_min  = 1;
    lat_max  = 10;
    src_gap  = 10;
    reset_all(64);
    send_frame(0, 5);
    send_frame(1, 5);
    repeat (20) @(posedge clk);
    stray_id = 9;
    while (stray_id >= 0) @(posedge clk);
    wait_idle();
    stray_id = 3;
    while (stray_id >= 0) @(posedge clk);
    send_frame(2, 5);
    send_frame(3, 5);
    wait_idle();
    if (count_errors(ERR_STRAY_RESP, -1) != 2) fail("stray responses not logged twice");
    foreach (err_q[i]) begin
      if (err_q[i].code == ERR_STRAY_RESP && !(err_q[i].detail inside {16'd9, 16'd3}))
        fail("stray response logged with the wrong ID");
    end
    if (published[0] + published[1] + published[2] + published[3] != 4)
      fail("stray: frames not published");
  endtask

  task automatic test_reset();
    int f;
    int first;
    $display("test reset: reset in mid-burst, record in the first cycle after");
    aw_stall = 10;
    w_stall  = 40;
    b_stall  = 10;
    lat_min  = 1;
    lat_max  = 10;
    src_gap  = 0;
    reset_all(64);
    send_frame(0, 10);
    send_frame(1, 10);
    while (!(axi.wvalid && !axi.wlast && w_bursts > 2)) @(posedge clk);
    clear_models(64);
    repeat (3) @(posedge clk);
    // The slot is committed as the reset ends, as the context unit would
    first           = f_count;
    f               = f_count++;
    f_cam[f]        = 2;
    f_seq[f]        = 0;
    f_slot[f]       = 0;
    f_nrec[f]       = 0;
    f_trunc[f]      = 1'b0;
    cam_seq_next[2] = 1;
    slot_frame[0]   = f;
    info[0].busy <= 1'b1;
    info[0].tag  <= '{cam: 2'd2, set: 3'd0, slot: 2'd0, seq: 16'd0};
    preload_entry.kind = ENTRY_FRAME_END;
    preload_entry.slot = '0;
    preload_entry.cam  = 2'd2;
    preload_entry.seq  = '0;
    preload_entry.data = make_data(f, 0, 1'b1);
    preload_frame      = f;
    preload_valid      = 1'b1;
    f_data[f].push_back(preload_entry.data);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    preload_valid = 1'b0;
    if (!(rec.valid && rec.ready)) fail("record in the first cycle after reset not taken");
    send_frame(3, 4);
    send_frame(2, 3);
    wait_idle();
    for (int g = first; g < f_count; g++) begin
      if (!f_published[g]) fail($sformatf("reset: frame %0d not published", g));
    end
  endtask

  task automatic test_queued();
    int first;
    $display("test queued: frame end behind many records on a stalled bus");
    aw_stall = 85;
    w_stall  = 60;
    b_stall  = 50;
    lat_min  = 10;
    lat_max  = 80;
    src_gap  = 0;
    reset_all(256);
    first = f_count;
    send_frame(0, 120);
    for (int i = 0; i < 12; i++) send_frame(1 + i % 3, $urandom_range(6));
    send_frame(0, 3);
    wait_idle();
    for (int f = first; f < f_count; f++) begin
      if (!f_published[f]) fail($sformatf("queued: frame %0d not published", f));
    end
    if (err_q.size() != 0) fail("queued: unexpected error logged");
  endtask

  // Write data waits for its address, so a held address channel uses up both
  // queues and the ring must hold its records until the channel opens.
  task automatic test_aw_hold();
    int first;
    $display("test aw_hold: address channel held, then opened");
    aw_stall = 100;
    w_stall  = 0;
    b_stall  = 0;
    lat_min  = 1;
    lat_max  = 8;
    src_gap  = 0;
    reset_all(64);
    first = f_count;
    send_frame(0, 20);
    send_frame(1, 4);
    repeat (400) @(posedge clk);
    aw_stall = 0;
    wait_idle();
    for (int f = first; f < f_count; f++) begin
      if (!f_published[f]) fail($sformatf("aw_hold: frame %0d not published", f));
    end
    if (err_q.size() != 0) fail("aw_hold: unexpected error logged");
  endtask

  task automatic test_throughput();
    int  first;
    real per_record;
    $display("test throughput: no backpressure");
    aw_stall = 0;
    w_stall  = 0;
    b_stall  = 0;
    lat_min  = 20;
    lat_max  = 20;
    src_gap  = 0;
    reset_all(4096);
    first = f_count;
    send_frame(0, 200);
    send_frame(1, 100);
    send_frame(2, 100);
    send_frame(3, 100);
    wait_idle();
    per_record = real'(last_w - first_w + 1) / real'(w_bursts);
    $display("throughput: %0d records in %0d cycles, %0.3f cycles per record", w_bursts,
             last_w - first_w + 1, per_record);
    if (per_record > 4.05) fail("throughput below one record per four cycles");
    for (int f = first; f < f_count; f++)
      if (!f_published[f]) fail("throughput: frame not published");
  endtask

  // Label image bursts start after the frame-end record has been taken, and
  // the frame is published only once every one of them has its response and
  // the label-image unit has said it is done
  task automatic test_limg_wait();
    int first;
    int early;
    $display("test limg_wait: publication waits for label image responses");
    aw_stall        = 20;
    w_stall         = 20;
    b_stall         = 20;
    lat_min         = 1;
    lat_max         = 60;
    src_gap         = 10;
    limg_lat_min    = 0;
    limg_lat_max    = 400;
    limg_done_delay = 40;
    reset_all(64);
    first      = f_count;
    limg_early = 0;
    for (int i = 0; i < 40; i++) begin
      int f;
      next_limg = $urandom_range(3) != 0;
      open_frame($urandom_range(CAMERAS - 1), $urandom_range(8), $urandom_range(3) == 0, f);
      push_entry(f, f_nrec[f]);
      if (f_limg[f]) queue_limg(f, 1 + $urandom_range(6));
    end
    next_limg = 1'b0;
    wait_idle();
    early = limg_early;
    for (int f = first; f < f_count; f++) begin
      if (!f_published[f]) fail($sformatf("limg_wait: frame %0d not published", f));
    end
    if (early == 0) fail("limg_wait: no frame end was taken ahead of its label image");
    if (err_q.size() != 0) fail("limg_wait: unexpected error logged");
    $display("limg_wait: %0d frames, %0d with the frame end ahead of the label image",
             f_count - first, early);
  endtask

  // A frame dropped for a full ring still writes its label image, and its
  // slot waits for those writes
  task automatic test_limg_drop();
    int f_keep;
    int f_drop;
    int f_next;
    $display("test limg_drop: frame dropped for a full ring still writes its label image");
    aw_stall        = 20;
    w_stall         = 20;
    b_stall         = 20;
    lat_min         = 1;
    lat_max         = 30;
    src_gap         = 10;
    limg_lat_min    = 0;
    limg_lat_max    = 200;
    limg_done_delay = 10;
    reset_all(16);
    reader_hold[0] = 1'b1;
    next_limg      = 1'b1;
    open_frame(0, 8, 1'b0, f_keep);
    push_entry(f_keep, f_nrec[f_keep]);
    queue_limg(f_keep, 3);
    open_frame(0, 10, 1'b0, f_drop);
    push_entry(f_drop, f_nrec[f_drop]);
    queue_limg(f_drop, 5);
    while (!f_released[f_drop]) @(posedge clk);
    if (f_published[f_drop]) fail("limg_drop: dropped frame published");
    if (f_limg_written[f_drop] != f_limg_total[f_drop])
      fail($sformatf(
           "limg_drop: %0d of %0d label image bursts of the dropped frame written",
           f_limg_written[f_drop],
           f_limg_total[f_drop]
           ));
    if (count_errors(ERR_RING_FULL, 0) != 1) fail("limg_drop: RING_FULL not logged once");
    reader_hold[0] = 1'b0;
    open_frame(0, 2, 1'b0, f_next);
    push_entry(f_next, f_nrec[f_next]);
    queue_limg(f_next, 2);
    wait_idle();
    next_limg = 1'b0;
    if (!f_published[f_keep] || !f_published[f_next]) fail("limg_drop: frame not published");
  endtask

  // An SLVERR on a label image burst halts the ring like one on a record
  task automatic test_limg_slverr();
    int f_ok;
    int f_bad;
    int f_after;
    int f_other;
    int f_restart;
    $display("test limg_slverr: SLVERR on a label image burst halts the ring");
    aw_stall        = 10;
    w_stall         = 10;
    b_stall         = 10;
    lat_min         = 20;
    lat_max         = 40;
    src_gap         = 10;
    limg_lat_min    = 0;
    limg_lat_max    = 50;
    limg_done_delay = 5;
    reset_all(64);
    next_limg = 1'b1;
    open_frame(1, 3, 1'b0, f_ok);
    push_entry(f_ok, f_nrec[f_ok]);
    queue_limg(f_ok, 2);
    while (!f_published[f_ok]) @(posedge clk);
    open_frame(1, 4, 1'b0, f_bad);
    queue_limg(f_bad, 3);
    bad_addr[LIMG_REGION+LIMG_SPAN*f_bad] = RESP_SLVERR;
    push_entry(f_bad, f_nrec[f_bad]);
    open_frame(1, 2, 1'b0, f_after);
    queue_limg(f_after, 2);
    push_entry(f_after, f_nrec[f_after]);
    open_frame(2, 3, 1'b0, f_other);
    queue_limg(f_other, 3);
    push_entry(f_other, f_nrec[f_other]);
    while (!cam_stat[1].halted) @(posedge clk);
    wait_idle();
    if (count_errors(ERR_SLVERR, 1) != 1) fail("limg_slverr: SLVERR not logged once");
    foreach (err_q[i]) begin
      if (err_q[i].code == ERR_SLVERR && err_q[i].seq != SEQ_W'(f_seq[f_bad]))
        fail("limg_slverr: SLVERR logged with the wrong sequence number");
    end
    if (f_published[f_bad]) fail("limg_slverr: failed frame published");
    if (f_published[f_after]) fail("limg_slverr: frame after the halt published");
    if (!f_published[f_other]) fail("limg_slverr: other ring's frame not published");
    bad_addr.delete();
    restart(1);
    repeat (4) @(posedge clk);
    open_frame(1, 2, 1'b0, f_restart);
    queue_limg(f_restart, 2);
    push_entry(f_restart, f_nrec[f_restart]);
    wait_idle();
    next_limg = 1'b0;
    if (!f_published[f_restart]) fail("limg_slverr: frame after the restart not published");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string name;
    rst_n = 1'b0;
    for (int c = 0; c < CAMERAS; c++) cam_seq_next[c] = 0;
    for (int s = 0; s < SLOTS; s++) slot_frame[s] = -1;
    if (!$value$plusargs("test=%s", name)) name = "all";
    verbose = $test$plusargs("verbose");
    if (name == "all" || name == "normal") test_normal();
    if (name == "all" || name == "ring_full") test_ring_full();
    if (name == "all" || name == "slverr") test_bus_error(RESP_SLVERR, 1);
    if (name == "all" || name == "decerr") test_bus_error(RESP_DECERR, 2);
    if (name == "all" || name == "stray") test_stray();
    if (name == "all" || name == "reset") test_reset();
    if (name == "all" || name == "queued") test_queued();
    if (name == "all" || name == "aw_hold") test_aw_hold();
    if (name == "all" || name == "throughput") test_throughput();
    if (LABEL_IMAGE && (name == "all" || name == "limg_wait")) test_limg_wait();
    if (LABEL_IMAGE && (name == "all" || name == "limg_slverr")) test_limg_slverr();
    if (LABEL_IMAGE && (name == "all" || name == "limg_drop")) test_limg_drop();
    if (errors == 0) $display("PASS usk_record_dma_tb %s", name);
    else $display("FAIL usk_record_dma_tb %s: %0d errors", name, errors);
    $finish;
  end

endmodule
