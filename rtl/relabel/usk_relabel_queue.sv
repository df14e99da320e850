// =============================================================================
// usk_relabel_queue.sv : relabel job queue and overwrite checks
// =============================================================================

module usk_relabel_queue
  import usk_pkg::*;
  import usk_relabel_pkg::*;
(
    input logic clk,
    input logic rst_n,

          usk_slot_if.user              slots,
          usk_rec_if.mon                rec,
    input logic                         release_valid,
    input logic            [SLOT_W-1:0] release_slot,
    input logic                         publish_valid,
    input logic            [SLOT_W-1:0] publish_slot,
    input logic                         limg_start_valid,
    input logic            [SLOT_W-1:0] limg_start_slot,

    output logic                                  head_valid,
    output usk_relabel_job_t                      head_job,
    output logic                                  head_aborted,
    input  logic                                  pop,
    output logic             [RELABEL_JOBS_W-1:0] held,

    output logic             drop_valid,
    output logic [CAM_W-1:0] drop_cam,
    output logic [SEQ_W-1:0] drop_seq
);

  localparam int unsigned JOB_W = $clog2(RELABEL_JOBS);
  localparam int unsigned HALF_W = (STRIDE_W - REMAP_BLOCK_LSB + 1) / 2;
  localparam int unsigned STRIDE_ROWS_W = STRIDE_W - REMAP_BLOCK_LSB;
  localparam int unsigned PRODUCT_W = HEIGHT_W + STRIDE_ROWS_W;
  localparam int unsigned LABEL_IMAGE_VALID_BIT = 7;

  // ===========================================================================
  // Frame-end records seen at the DMA
  // ===========================================================================
  // Only the frame size, IDs and status of the record are used here
  // verilator lint_off UNUSEDSIGNAL
  usk_end_rec_t                                    end_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic                                            end_offer;
  logic                                            end_taken;
  logic                                            taken_image_valid;
  logic         [     SLOT_W-1:0]                  taken_slot;
  logic         [      DIM_W-1:0]                  taken_width;
  logic         [   HEIGHT_W-1:0]                  taken_rows;
  logic         [PID_COUNT_W-1:0]                  taken_ids;
  logic         [      SLOTS-1:0][      DIM_W-1:0] end_width;
  logic         [      SLOTS-1:0][   HEIGHT_W-1:0] end_rows;
  logic         [      SLOTS-1:0][PID_COUNT_W-1:0] end_ids;
  logic         [      SLOTS-1:0]                  end_image_valid;

  assign end_rec   = usk_end_rec_t'(rec.data.data);
  assign end_offer = rec.valid && rec.data.kind == ENTRY_FRAME_END;

  // The fields of an offered frame end are held without rec.ready, which
  // sets only end_taken, because rec.ready is a port with half the period.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_taken <= 1'b0;
    end else begin
      end_taken <= end_offer && rec.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (end_offer) begin
      taken_slot        <= rec.data.slot;
      taken_width       <= DIM_W'(end_rec.width);
      taken_rows        <= HEIGHT_W'(end_rec.last_row) + 1'b1;
      taken_ids         <= PID_COUNT_W'(end_rec.ids);
      taken_image_valid <= end_rec.status[LABEL_IMAGE_VALID_BIT];
    end
  end

  // The slot's fields are written a cycle after the take. The record DMA
  // publishes a frame at the earliest three cycles after its frame-end record
  // is taken, because the record's own write must complete first, so they
  // are always written before they are read.
  always_ff @(posedge clk) begin
    if (end_taken) begin
      end_width[taken_slot]       <= taken_width;
      end_rows[taken_slot]        <= taken_rows;
      end_ids[taken_slot]         <= taken_ids;
      end_image_valid[taken_slot] <= taken_image_valid;
    end
  end

  // ===========================================================================
  // First label-image burst of each frame
  // ===========================================================================
  logic [ SLOTS-1:0] started;
  logic [ SLOTS-1:0] start_pending;
  logic [ SLOTS-1:0] range_valid;
  logic              start_take;
  logic [SLOT_W-1:0] start_pick;

  always_comb begin
    start_take = 1'b0;
    start_pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (start_pending[s]) begin
        start_take = 1'b1;
        start_pick = SLOT_W'(s);
      end
    end
  end

  // Publications go first, so that jobs are queued in publication order.
  // A start waits at most a few cycles behind them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started       <= '0;
      start_pending <= '0;
    end else begin
      if (start_take && !publish_valid) start_pending[start_pick] <= 1'b0;
      if (limg_start_valid && !started[limg_start_slot]) begin
        started[limg_start_slot]       <= 1'b1;
        start_pending[limg_start_slot] <= 1'b1;
      end
      if (release_valid) begin
        started[release_slot]       <= 1'b0;
        start_pending[release_slot] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Area pipeline
  // ===========================================================================
  // Stage 1 captures the event, stages 2 and 3 form rows times stride in two
  // halves, and stage 4 adds the base. The stride is a multiple of 64.
  // Only the tags, options and addresses of the slots are used here
  // verilator lint_off UNUSEDSIGNAL
  usk_slot_t                            publish_info;
  usk_slot_t                            start_info;
  // verilator lint_on UNUSEDSIGNAL

  logic                                 ev1_valid;
  logic                                 ev1_publish;
  logic                                 ev1_wanted;
  logic             [       SLOT_W-1:0] ev1_slot;
  usk_relabel_job_t                     ev1_job;
  logic             [     HEIGHT_W-1:0] ev1_rows;
  logic             [STRIDE_ROWS_W-1:0] ev1_stride;
  logic             [   AXI_ADDR_W-1:0] ev1_image_base;
  logic             [   AXI_ADDR_W-1:0] ev1_remap_base;
  logic             [       SPAN_W-1:0] ev1_remap_bytes;

  assign publish_info = slots.info[publish_slot];
  assign start_info   = slots.info[start_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev1_valid <= 1'b0;
    end else begin
      ev1_valid <= publish_valid || start_take;
    end
  end

  always_ff @(posedge clk) begin
    if (publish_valid) begin
      ev1_publish <= 1'b1;
      ev1_slot <= publish_slot;
      ev1_wanted <= publish_info.ctx.label_image && publish_info.ctx.relabel;
      ev1_job.cam <= publish_info.tag.cam;
      ev1_job.seq <= publish_info.tag.seq;
      ev1_job.image_valid <= end_image_valid[publish_slot];
      ev1_job.limg_base <= publish_info.limg_base;
      ev1_job.limg_stride <= publish_info.limg_stride;
      ev1_job.remap_base <= publish_info.remap_base;
      ev1_job.final_base <= publish_info.final_base;
      ev1_job.final_stride <= publish_info.final_stride;
      ev1_job.width <= end_width[publish_slot];
      ev1_job.rows <= end_rows[publish_slot];
      ev1_job.ids <= end_ids[publish_slot];
      ev1_rows <= end_rows[publish_slot];
      ev1_stride <= publish_info.limg_stride[STRIDE_W-1:REMAP_BLOCK_LSB];
      ev1_image_base <= publish_info.limg_base;
      ev1_remap_base <= publish_info.remap_base;
      // 64 bytes per started block of 32 IDs
      ev1_remap_bytes      <= SPAN_W'(PID_COUNT_W'(end_ids[publish_slot] + PID_COUNT_W'(31))
                                      >> REMAP_BLOCK_IDS_W) << REMAP_BLOCK_LSB;
    end else if (start_take) begin
      ev1_publish     <= 1'b0;
      ev1_slot        <= start_pick;
      ev1_wanted      <= 1'b0;
      ev1_rows        <= HEIGHT_W'(usk_ingress_pkg::last_row_of(start_info.ctx.height)) + 1'b1;
      ev1_stride      <= start_info.limg_stride[STRIDE_W-1:REMAP_BLOCK_LSB];
      ev1_image_base  <= start_info.limg_base;
      ev1_remap_base  <= start_info.remap_base;
      ev1_remap_bytes <= SPAN_W'(REMAP_AREA_BYTES);
    end
  end

  logic                                                 ev2_valid;
  logic                                                 ev2_publish;
  logic                                                 ev2_wanted;
  logic             [                       SLOT_W-1:0] ev2_slot;
  usk_relabel_job_t                                     ev2_job;
  logic             [              HEIGHT_W+HALF_W-1:0] ev2_low;
  logic             [HEIGHT_W+STRIDE_ROWS_W-HALF_W-1:0] ev2_high;
  logic             [                   AXI_ADDR_W-1:0] ev2_image_base;
  usk_area_t                                            ev2_remap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev2_valid <= 1'b0;
    end else begin
      ev2_valid <= ev1_valid;
    end
  end

  always_ff @(posedge clk) begin
    ev2_publish    <= ev1_publish;
    ev2_wanted     <= ev1_wanted;
    ev2_slot       <= ev1_slot;
    ev2_job        <= ev1_job;
    ev2_low        <= ev1_rows * ev1_stride[HALF_W-1:0];
    ev2_high       <= ev1_rows * ev1_stride[STRIDE_ROWS_W-1:HALF_W];
    ev2_image_base <= ev1_image_base;
    ev2_remap.lo   <= SPAN_W'(ev1_remap_base);
    ev2_remap.hi   <= SPAN_W'(ev1_remap_base) + ev1_remap_bytes;
  end

  logic                              ev3_valid;
  logic                              ev3_publish;
  logic                              ev3_wanted;
  logic             [    SLOT_W-1:0] ev3_slot;
  usk_relabel_job_t                  ev3_job;
  logic             [ PRODUCT_W-1:0] ev3_product;
  logic             [AXI_ADDR_W-1:0] ev3_image_base;
  usk_area_t                         ev3_remap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev3_valid <= 1'b0;
    end else begin
      ev3_valid <= ev2_valid;
    end
  end

  always_ff @(posedge clk) begin
    ev3_publish    <= ev2_publish;
    ev3_wanted     <= ev2_wanted;
    ev3_slot       <= ev2_slot;
    ev3_job        <= ev2_job;
    ev3_product    <= PRODUCT_W'(ev2_low) + (PRODUCT_W'(ev2_high) << HALF_W);
    ev3_image_base <= ev2_image_base;
    ev3_remap      <= ev2_remap;
  end

  logic                          ev4_valid;
  logic                          ev4_publish;
  logic                          ev4_wanted;
  logic             [SLOT_W-1:0] ev4_slot;
  usk_relabel_job_t              ev4_job;
  usk_area_t                     ev4_image;
  usk_area_t                     ev4_remap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev4_valid <= 1'b0;
    end else begin
      ev4_valid <= ev3_valid;
    end
  end

  always_ff @(posedge clk) begin
    ev4_publish  <= ev3_publish;
    ev4_wanted   <= ev3_wanted;
    ev4_slot     <= ev3_slot;
    ev4_job      <= ev3_job;
    ev4_image.lo <= SPAN_W'(ev3_image_base);
    ev4_image.hi <= SPAN_W'(ev3_image_base) + (SPAN_W'(ev3_product) << REMAP_BLOCK_LSB);
    ev4_remap    <= ev3_remap;
  end

  // ===========================================================================
  // Overwrite checks
  // ===========================================================================
  // Each event is compared here against the state left by every earlier
  // event, so a start and a publication meet in one order or the other and
  // the overlap is found either way.
  usk_area_t        [       SLOTS-1:0] slot_image;
  usk_area_t        [       SLOTS-1:0] slot_remap;

  usk_relabel_job_t [RELABEL_JOBS-1:0] job;
  usk_area_t        [RELABEL_JOBS-1:0] job_image;
  usk_area_t        [RELABEL_JOBS-1:0] job_remap;
  logic             [RELABEL_JOBS-1:0] job_valid;
  logic             [RELABEL_JOBS-1:0] job_aborted;
  logic             [       JOB_W-1:0] job_head;
  logic             [       JOB_W-1:0] job_tail;

  function automatic logic areas_meet(input usk_area_t image_a, input usk_area_t remap_a,
                                      input usk_area_t image_b, input usk_area_t remap_b);
    return overlap(image_a, image_b) || overlap(image_a, remap_b) || overlap(remap_a, image_b) ||
        overlap(remap_a, remap_b);
  endfunction

  logic                    queue_hit;
  logic [RELABEL_JOBS-1:0] start_hit;
  logic                    push;
  logic                    drop;

  always_comb begin
    queue_hit = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (range_valid[s] && SLOT_W'(s) != ev4_slot && areas_meet(
              ev4_image, ev4_remap, slot_image[s], slot_remap[s]
          )) begin
        queue_hit = 1'b1;
      end
    end
    for (int j = 0; j < RELABEL_JOBS; j++) begin
      start_hit[j] = ev4_valid && !ev4_publish && job_valid[j] &&
          areas_meet(ev4_image, ev4_remap, job_image[j], job_remap[j]);
    end
  end

  // A job that leaves in this cycle frees its place first
  assign push = ev4_valid && ev4_publish && ev4_wanted && (!job_valid[job_tail] || pop);
  assign drop = ev4_valid && ev4_publish && ev4_wanted && job_valid[job_tail] && !pop;

  // A frame whose first label-image burst is also its last write can
  // release its slot before its start leaves the pipeline. Its area is kept
  // only while the slot is still started, and its start still aborts the
  // jobs it overlaps.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_valid <= '0;
    end else begin
      if (ev4_valid && !ev4_publish && started[ev4_slot]) range_valid[ev4_slot] <= 1'b1;
      if (release_valid) range_valid[release_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ev4_valid && !ev4_publish) begin
      slot_image[ev4_slot] <= ev4_image;
      slot_remap[ev4_slot] <= ev4_remap;
    end
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid   <= '0;
      job_aborted <= '0;
      job_head    <= '0;
      job_tail    <= '0;
    end else begin
      job_aborted <= job_aborted | start_hit;
      if (pop) begin
        job_valid[job_head] <= 1'b0;
        job_head            <= job_head + 1'b1;
      end
      if (push) begin
        job_valid[job_tail]   <= 1'b1;
        job_aborted[job_tail] <= queue_hit;
        job_tail              <= job_tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      job[job_tail]       <= ev4_job;
      job_image[job_tail] <= ev4_image;
      job_remap[job_tail] <= ev4_remap;
    end
  end

  assign head_valid   = job_valid[job_head];
  assign head_job     = job[job_head];
  assign head_aborted = job_aborted[job_head];

  always_comb begin
    held = '0;
    for (int j = 0; j < RELABEL_JOBS; j++) held = held + RELABEL_JOBS_W'(job_valid[j]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= drop;
    end
  end

  always_ff @(posedge clk) begin
    if (drop) begin
      drop_cam <= ev4_job.cam;
      drop_seq <= ev4_job.seq;
    end
  end

endmodule
