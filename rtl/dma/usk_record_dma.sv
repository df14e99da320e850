// =============================================================================
// usk_record_dma.sv : AXI4 write manager for the record rings
// =============================================================================

module usk_record_dma
  import usk_pkg::*;
#(
    parameter int unsigned OUTSTANDING         = 16,
    parameter int unsigned QUEUE_DEPTH         = 4,
    parameter int unsigned LIMG_PORTS          = 2,
    parameter int unsigned RELABEL_IDLE        = 32,
    parameter int unsigned RELABEL_OUTSTANDING = 8
) (
    input logic clk,
    input logic rst_n,

    usk_rec_if.dst    rec,
    usk_axi_wr_if.mgr axi,

    input  usk_cam_cfg_t  [CAMERAS-1:0] cam_cfg,
    output usk_cam_stat_t [CAMERAS-1:0] cam_stat,
    output logic          [CAMERAS-1:0] cam_trunc_pub,

    usk_slot_if.dma slots,
    usk_err_if.src  err,

    // Label image and remap table bursts, each with all its beats ready
    input  logic [LIMG_PORTS-1:0]                 limg_aw_valid,
    output logic [LIMG_PORTS-1:0]                 limg_aw_ready,
    input  logic [LIMG_PORTS-1:0][  AXI_ID_W-1:0] limg_aw_id,
    input  logic [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] limg_aw_addr,
    input  logic [LIMG_PORTS-1:0][           7:0] limg_aw_len,
    input  logic [LIMG_PORTS-1:0][    SLOT_W-1:0] limg_aw_slot,
    input  logic [LIMG_PORTS-1:0]                 limg_w_valid,
    output logic [LIMG_PORTS-1:0]                 limg_w_ready,
    input  logic [LIMG_PORTS-1:0][AXI_DATA_W-1:0] limg_w_data,
    input  logic [LIMG_PORTS-1:0][AXI_STRB_W-1:0] limg_w_strb,
    input  logic [LIMG_PORTS-1:0]                 limg_w_last,
    input  logic [     SLOTS-1:0]                 limg_done,

    // Frame publication and first label image bursts, seen by the relabel engine
    output logic              publish_valid,
    output logic [SLOT_W-1:0] publish_slot,
    output logic              limg_start_valid,
    output logic [SLOT_W-1:0] limg_start_slot,

    // Final-image bursts at the lowest priority, each with all its beats ready
    input  logic                  relabel_aw_valid,
    output logic                  relabel_aw_ready,
    input  logic [AXI_ADDR_W-1:0] relabel_aw_addr,
    input  logic [           7:0] relabel_aw_len,
    input  logic                  relabel_w_valid,
    output logic                  relabel_w_ready,
    input  logic [AXI_DATA_W-1:0] relabel_w_data,
    input  logic [AXI_STRB_W-1:0] relabel_w_strb,
    input  logic                  relabel_w_last,
    output logic                  relabel_b_valid,
    output logic [           1:0] relabel_b_resp
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned PEND_W = $clog2(OUTSTANDING + QUEUE_DEPTH + 4) + 1;
  localparam int unsigned WRITERS = 1 + LIMG_PORTS + (RELABEL ? 1 : 0);
  localparam int unsigned REC_WRITER = 0;
  localparam int unsigned LIMG_WRITER = 1;
  localparam int unsigned RELABEL_WRITER = 1 + LIMG_PORTS;
  localparam logic [7:0] REC_LEN = 8'(REC_BITS / AXI_DATA_W - 1);

  // ===========================================================================
  // Record admission and ring state
  // ===========================================================================
  logic                    rec_ready;
  logic                    issue_room;
  logic                    issue_reserve;
  logic                    issue_valid;
  logic     [   CAM_W-1:0] issue_cam;
  logic     [  SLOT_W-1:0] issue_slot;
  logic     [  RING_W-1:0] issue_index;
  logic     [REC_BITS-1:0] issue_data;
  logic                    done_valid;
  logic     [   CAM_W-1:0] done_cam;
  logic     [  SLOT_W-1:0] done_slot;
  logic     [         1:0] done_resp;
  logic                    full_busy;
  logic                    full_valid;
  usk_err_t                full_event;
  logic                    bus_valid;
  usk_err_t                bus_event;
  logic     [   SLOTS-1:0] restart_valid;
  usk_err_t [   SLOTS-1:0] restart_event;
  logic                    limg_issue_valid;
  logic     [  SLOT_W-1:0] limg_issue_slot;
  logic     [   SLOTS-1:0] limg_done_clear;

  // Nothing is taken while rst_n is low
  assign rec.ready = rec_ready && rst_n;

  usk_dma_ring #(
      .PEND_W(PEND_W)
  ) u_ring (
      .clk                (clk),
      .rst_n              (rst_n),
      .rec_valid          (rec.valid),
      .rec_ready          (rec_ready),
      .rec_entry          (rec.data),
      .cam_cfg            (cam_cfg),
      .cam_stat           (cam_stat),
      .cam_trunc_pub      (cam_trunc_pub),
      .slot_info          (slots.info),
      .release_valid      (slots.release_valid),
      .release_slot       (slots.release_slot),
      .publish_valid      (publish_valid),
      .issue_room         (issue_room),
      .issue_reserve      (issue_reserve),
      .issue_valid        (issue_valid),
      .issue_cam          (issue_cam),
      .issue_slot         (issue_slot),
      .issue_index        (issue_index),
      .issue_data         (issue_data),
      .done_valid         (done_valid),
      .done_cam           (done_cam),
      .done_slot          (done_slot),
      .done_resp          (done_resp),
      .limg_issue_valid   (limg_issue_valid),
      .limg_issue_slot    (limg_issue_slot),
      .limg_done          (limg_done_clear),
      .full_busy          (full_busy),
      .full_event_valid   (full_valid),
      .full_event         (full_event),
      .bus_event_valid    (bus_valid),
      .bus_event          (bus_event),
      .restart_event_valid(restart_valid),
      .restart_event      (restart_event)
  );

  // ===========================================================================
  // Record bursts
  // ===========================================================================
  logic                  track_room;
  logic                  rec_aw_valid;
  logic                  rec_aw_ready;
  logic [  AXI_ID_W-1:0] rec_aw_id;
  logic [AXI_ADDR_W-1:0] rec_aw_addr;
  logic [    SLOT_W-1:0] rec_aw_slot;
  logic                  rec_w_valid;
  logic                  rec_w_ready;
  logic [AXI_DATA_W-1:0] rec_w_data;
  logic                  rec_w_last;

  usk_dma_issue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .cam_cfg   (cam_cfg),
      .reserve   (issue_reserve),
      .room      (issue_room),
      .in_valid  (issue_valid),
      .in_cam    (issue_cam),
      .in_slot   (issue_slot),
      .in_index  (issue_index),
      .in_data   (issue_data),
      .track_room(track_room),
      .aw_valid  (rec_aw_valid),
      .aw_ready  (rec_aw_ready),
      .aw_id     (rec_aw_id),
      .aw_addr   (rec_aw_addr),
      .aw_slot   (rec_aw_slot),
      .w_valid   (rec_w_valid),
      .w_ready   (rec_w_ready),
      .w_data    (rec_w_data),
      .w_last    (rec_w_last)
  );

  // ===========================================================================
  // Write channel arbiter
  // ===========================================================================
  // Writer 0 carries the records and has priority over the label image and
  // remap table writers that follow it.
  logic [WRITERS-1:0]                 arb_aw_valid;
  logic [WRITERS-1:0]                 arb_aw_ready;
  logic [WRITERS-1:0][  AXI_ID_W-1:0] arb_aw_id;
  logic [WRITERS-1:0][AXI_ADDR_W-1:0] arb_aw_addr;
  logic [WRITERS-1:0][           7:0] arb_aw_len;
  logic [WRITERS-1:0]                 arb_w_valid;
  logic [WRITERS-1:0]                 arb_w_ready;
  logic [WRITERS-1:0][AXI_DATA_W-1:0] arb_w_data;
  logic [WRITERS-1:0][AXI_STRB_W-1:0] arb_w_strb;
  logic [WRITERS-1:0]                 arb_w_last;
  logic                               aw_free;
  logic                               w_room;
  logic                               relabel_take;

  assign arb_aw_valid[REC_WRITER] = rec_aw_valid;
  assign arb_aw_id[REC_WRITER]    = rec_aw_id;
  assign arb_aw_addr[REC_WRITER]  = rec_aw_addr;
  assign arb_aw_len[REC_WRITER]   = REC_LEN;
  assign arb_w_valid[REC_WRITER]  = rec_w_valid;
  assign arb_w_data[REC_WRITER]   = rec_w_data;
  assign arb_w_strb[REC_WRITER]   = '1;
  assign arb_w_last[REC_WRITER]   = rec_w_last;
  assign rec_aw_ready             = arb_aw_ready[REC_WRITER];
  assign rec_w_ready              = arb_w_ready[REC_WRITER];

  // Each label image writer meets a bypass buffer on both channels, so its
  // readies come from flops and never from the grant.
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [SLOT_W-1:0]     slot;
  } usk_dma_limg_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } usk_dma_w_t;

  logic             [LIMG_PORTS-1:0] limg_aw_held;
  logic             [LIMG_PORTS-1:0] limg_aw_offer;
  usk_dma_limg_aw_t [LIMG_PORTS-1:0] limg_aw_head;

  for (genvar p = 0; p < LIMG_PORTS; p++) begin : g_limg_writer
    usk_dma_limg_aw_t limg_aw_in;
    usk_dma_w_t       limg_w_in;
    usk_dma_w_t       limg_w_head;

    assign limg_aw_in.id   = limg_aw_id[p];
    assign limg_aw_in.addr = limg_aw_addr[p];
    assign limg_aw_in.len  = limg_aw_len[p];
    assign limg_aw_in.slot = limg_aw_slot[p];

    usk_dma_skid #(
        .WIDTH($bits(usk_dma_limg_aw_t))
    ) u_aw_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (limg_aw_valid[p]),
        .in_ready (limg_aw_ready[p]),
        .in_data  (limg_aw_in),
        .out_valid(limg_aw_offer[p]),
        .out_ready(arb_aw_ready[LIMG_WRITER+p]),
        .out_data (limg_aw_head[p])
    );

    assign limg_aw_held[p] = !limg_aw_ready[p];

    assign limg_w_in.data  = limg_w_data[p];
    assign limg_w_in.strb  = limg_w_strb[p];
    assign limg_w_in.last  = limg_w_last[p];

    usk_dma_skid #(
        .WIDTH($bits(usk_dma_w_t))
    ) u_w_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (limg_w_valid[p]),
        .in_ready (limg_w_ready[p]),
        .in_data  (limg_w_in),
        .out_valid(arb_w_valid[LIMG_WRITER+p]),
        .out_ready(arb_w_ready[LIMG_WRITER+p]),
        .out_data (limg_w_head)
    );

    // Like the records, a label image burst waits for room in the response
    // tracker before its address is taken. It also yields to a final-image
    // address taken in the same cycle.
    assign arb_aw_valid[LIMG_WRITER+p] = limg_aw_offer[p] && track_room && !relabel_take;
    assign arb_aw_id[LIMG_WRITER+p]    = limg_aw_head[p].id;
    assign arb_aw_addr[LIMG_WRITER+p]  = limg_aw_head[p].addr;
    assign arb_aw_len[LIMG_WRITER+p]   = limg_aw_head[p].len;
    assign arb_w_data[LIMG_WRITER+p]   = limg_w_head.data;
    assign arb_w_strb[LIMG_WRITER+p]   = limg_w_head.strb;
    assign arb_w_last[LIMG_WRITER+p]   = limg_w_head.last;
  end

  // The writer reports a frame's last burst when its address is handed
  // over. Such a burst still held in a buffer has not reached the pending
  // count of its slot, so the report is kept from the ring until it has.
  // The report is registered to keep the input off the ring's retire
  // logic, and the held slot is copied to keep the input mux off it.
  logic [LIMG_PORTS-1:0][SLOT_W-1:0] limg_held_slot;
  logic [     SLOTS-1:0]             limg_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limg_done_q <= '0;
    end else begin
      limg_done_q <= limg_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LIMG_PORTS; p++) begin
      if (limg_aw_ready[p]) limg_held_slot[p] <= limg_aw_slot[p];
    end
  end

  always_comb begin
    limg_done_clear = limg_done_q;
    for (int p = 0; p < LIMG_PORTS; p++) begin
      if (limg_aw_held[p]) limg_done_clear[limg_held_slot[p]] = 1'b0;
    end
  end

  // The relabel engine's bursts wait until no other writer has asked for the
  // channels for RELABEL_IDLE cycles. A lower priority alone let them take
  // every short gap between label-image bursts, and each one then held the
  // label image for up to 16 beats.
  if (RELABEL) begin : g_relabel_writer
    localparam int unsigned IDLE_W = $clog2(RELABEL_IDLE + 1);

    logic       [IDLE_W-1:0] idle;
    logic                    idle_done;
    usk_dma_w_t              w_in;
    usk_dma_w_t              w_head;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle <= '0;
      end else if (rec_aw_valid || |limg_aw_offer) begin
        idle <= '0;
      end else if (!idle_done) begin
        idle <= idle + 1'b1;
      end
    end

    assign idle_done = idle == IDLE_W'(RELABEL_IDLE);

    // The address is granted from registered state alone, so that its ready
    // is a flop. It then wins over a label image address that arrives in the
    // same cycle, which waits in its buffer for one cycle. Granting only
    // while the data buffer is empty and the arbiter holds at most one beat
    // keeps at most one beat of the previous burst ahead of it on the bus.
    assign relabel_aw_ready = idle_done && aw_free && !rec_aw_valid && limg_aw_held == '0 &&
        relabel_w_ready && w_room;
    assign relabel_take = relabel_aw_valid && relabel_aw_ready;

    assign w_in.data = relabel_w_data;
    assign w_in.strb = relabel_w_strb;
    assign w_in.last = relabel_w_last;

    usk_dma_skid #(
        .WIDTH($bits(usk_dma_w_t))
    ) u_w_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (relabel_w_valid),
        .in_ready (relabel_w_ready),
        .in_data  (w_in),
        .out_valid(arb_w_valid[RELABEL_WRITER]),
        .out_ready(arb_w_ready[RELABEL_WRITER]),
        .out_data (w_head)
    );

    assign arb_aw_valid[RELABEL_WRITER] = relabel_take;
    assign arb_aw_id[RELABEL_WRITER]    = RELABEL_ID;
    assign arb_aw_addr[RELABEL_WRITER]  = relabel_aw_addr;
    assign arb_aw_len[RELABEL_WRITER]   = relabel_aw_len;
    assign arb_w_data[RELABEL_WRITER]   = w_head.data;
    assign arb_w_strb[RELABEL_WRITER]   = w_head.strb;
    assign arb_w_last[RELABEL_WRITER]   = w_head.last;
  end else begin : g_no_relabel_writer
    assign relabel_aw_ready = 1'b0;
    assign relabel_w_ready  = 1'b0;
    assign relabel_take     = 1'b0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_relabel;
    assign unused_relabel = ^{relabel_aw_valid, relabel_aw_addr, relabel_aw_len, relabel_w_valid,
                              relabel_w_data, relabel_w_strb, relabel_w_last, aw_free,
                              w_room};
    // verilator lint_on UNUSEDSIGNAL
  end

  // The first label image burst of a frame is passed on a cycle after its
  // grant, so that the port is driven from flops.
  assign publish_slot = slots.release_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limg_start_valid <= 1'b0;
    end else begin
      limg_start_valid <= limg_issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (limg_issue_valid) limg_start_slot <= limg_issue_slot;
  end

  // At most one writer is granted per cycle. Its burst is tracked from then.
  logic              track_valid;
  logic [ CAM_W-1:0] track_cam;
  logic [SLOT_W-1:0] track_slot;

  always_comb begin
    track_valid      = rec_aw_valid && rec_aw_ready;
    track_cam        = CAM_W'(rec_aw_id);
    track_slot       = rec_aw_slot;
    limg_issue_valid = 1'b0;
    limg_issue_slot  = '0;
    for (int p = 0; p < LIMG_PORTS; p++) begin
      if (arb_aw_valid[LIMG_WRITER+p] && arb_aw_ready[LIMG_WRITER+p]) begin
        track_valid      = 1'b1;
        track_cam        = CAM_W'(limg_aw_head[p].id);
        track_slot       = limg_aw_head[p].slot;
        limg_issue_valid = 1'b1;
        limg_issue_slot  = limg_aw_head[p].slot;
      end
    end
  end

  usk_dma_arb #(
      .WRITERS(WRITERS)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(arb_aw_valid),
      .aw_ready(arb_aw_ready),
      .aw_id   (arb_aw_id),
      .aw_addr (arb_aw_addr),
      .aw_len  (arb_aw_len),
      .aw_free (aw_free),
      .w_valid (arb_w_valid),
      .w_ready (arb_w_ready),
      .w_data  (arb_w_data),
      .w_strb  (arb_w_strb),
      .w_last  (arb_w_last),
      .w_room  (w_room),
      .awvalid (axi.awvalid),
      .awready (axi.awready),
      .awid    (axi.awid),
      .awaddr  (axi.awaddr),
      .awlen   (axi.awlen),
      .awsize  (axi.awsize),
      .awburst (axi.awburst),
      .awcache (axi.awcache),
      .awprot  (axi.awprot),
      .wvalid  (axi.wvalid),
      .wready  (axi.wready),
      .wdata   (axi.wdata),
      .wstrb   (axi.wstrb),
      .wlast   (axi.wlast)
  );

  // ===========================================================================
  // Responses
  // ===========================================================================
  logic     resp_busy;
  logic     stray_valid;
  usk_err_t stray_event;

  usk_dma_resp #(
      .OUTSTANDING        (OUTSTANDING),
      .RELABEL_OUTSTANDING(RELABEL_OUTSTANDING)
  ) u_resp (
      .clk          (clk),
      .rst_n        (rst_n),
      .track_valid  (track_valid),
      .track_cam    (track_cam),
      .track_slot   (track_slot),
      .track_room   (track_room),
      .bid          (axi.bid),
      .bresp        (axi.bresp),
      .bvalid       (axi.bvalid),
      .bready       (axi.bready),
      .done_valid   (done_valid),
      .done_cam     (done_cam),
      .done_slot    (done_slot),
      .done_resp    (done_resp),
      .relabel_issue(relabel_take),
      .relabel_valid(relabel_b_valid),
      .relabel_resp (relabel_b_resp),
      .event_busy   (resp_busy),
      .stray_valid  (stray_valid),
      .stray_event  (stray_event)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================
  // A bus error and a stray response come from different responses, so they
  // never meet in one cycle.
  usk_dma_err u_err (
      .clk          (clk),
      .rst_n        (rst_n),
      .resp_valid   (bus_valid || stray_valid),
      .resp_event   (stray_valid ? stray_event : bus_event),
      .resp_busy    (resp_busy),
      .full_valid   (full_valid),
      .full_event   (full_event),
      .full_busy    (full_busy),
      .restart_valid(restart_valid),
      .restart_event(restart_event),
      .err          (err)
  );

endmodule
