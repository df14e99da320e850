// =============================================================================
// usk_relabel.sv : relabel engine, provisional to final label image
// =============================================================================

module usk_relabel
  import usk_pkg::*;
  import usk_relabel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frames in flight, their frame-end records and their publication
          usk_slot_if.user              slots,
          usk_rec_if.mon                rec,
    input logic                         release_valid,
    input logic            [SLOT_W-1:0] release_slot,
    input logic                         publish_valid,
    input logic            [SLOT_W-1:0] publish_slot,

    // Label image and remap bursts taken by the write arbiter
    input logic              limg_start_valid,
    input logic [SLOT_W-1:0] limg_start_slot,

    // Remap table and label image reads
    usk_axi_rd_if.mgr axi_rd,

    // Final-image bursts, each with all its beats buffered, and their responses
    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [           7:0] aw_len,
    output logic                  w_valid,
    input  logic                  w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_last,
    input  logic                  b_valid,
    input  logic [           1:0] b_resp,

    // Job ends per camera, queue level and log entries
    output usk_relabel_stat_t [       CAMERAS-1:0] stat,
    output logic              [RELABEL_JOBS_W-1:0] jobs_held,
           usk_err_if.src                          err
);

  // ===========================================================================
  // Job queue
  // ===========================================================================
  logic                         head_valid;
  usk_relabel_job_t             head_job;
  logic                         head_aborted;
  logic                         job_end;
  logic                         drop_valid;
  logic             [CAM_W-1:0] drop_cam;
  logic             [SEQ_W-1:0] drop_seq;

  usk_relabel_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .slots           (slots),
      .rec             (rec),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .publish_valid   (publish_valid),
      .publish_slot    (publish_slot),
      .limg_start_valid(limg_start_valid),
      .limg_start_slot (limg_start_slot),
      .head_valid      (head_valid),
      .head_job        (head_job),
      .head_aborted    (head_aborted),
      .pop             (job_end),
      .held            (jobs_held),
      .drop_valid      (drop_valid),
      .drop_cam        (drop_cam),
      .drop_seq        (drop_seq)
  );

  // ===========================================================================
  // Job control
  // ===========================================================================
  typedef enum logic [1:0] {
    JOB_IDLE = 2'd0,
    JOB_RUN  = 2'd1,
    JOB_STOP = 2'd2
  } usk_job_state_e;

  usk_job_state_e                   state;
  logic                             start;
  logic                             stop_now;
  logic                             end_now;
  usk_relabel_outcome_e             outcome;
  usk_relabel_outcome_e             end_outcome;
  logic                 [      1:0] resp;
  logic                 [      1:0] end_resp;
  logic                 [GEN_W-1:0] gen;
  logic                             read_error;
  logic                 [      1:0] read_resp;
  logic                             write_error;
  logic                 [      1:0] write_resp;
  logic                             write_finished;
  logic                             write_drained;
  logic                             map_busy;
  logic                             read_offered;
  logic                             quick_end;
  usk_relabel_outcome_e             job_outcome;
  logic                 [      1:0] job_resp;
  usk_relabel_outcome_e             quick_outcome;

  // A job that was aborted before it ran, or whose image is invalid, ends
  // without a bus access.
  assign quick_outcome = head_aborted ? RELABEL_ABORTED : RELABEL_INVALID;
  assign quick_end = state == JOB_IDLE && head_valid &&
      (head_aborted || !head_job.image_valid || head_job.ids > PID_COUNT_W'(PID_MAX_IDS));
  assign start = state == JOB_IDLE && head_valid && !quick_end;

  // A job whose last write has its response ends done, whatever arrives in
  // that cycle. Causes in one cycle rank as write error, read error, abort.
  logic finish;

  assign finish = state == JOB_RUN && write_finished && !map_busy;

  always_comb begin
    stop_now = 1'b0;
    outcome  = RELABEL_DONE;
    resp     = '0;
    if (state == JOB_RUN && !finish) begin
      if (write_error) begin
        stop_now = 1'b1;
        outcome  = RELABEL_WRITE_ERROR;
        resp     = write_resp;
      end else if (read_error) begin
        stop_now = 1'b1;
        outcome  = RELABEL_READ_ERROR;
        resp     = read_resp;
      end else if (head_aborted) begin
        stop_now = 1'b1;
        outcome  = RELABEL_ABORTED;
      end
    end
  end

  // A job end waits a cycle behind a drop, so that the log takes one entry
  // per cycle. A stopped job also keeps a read address that is offered until
  // it is taken, as AXI4 asks, but not the data that follows.
  always_comb begin
    end_now     = 1'b0;
    end_outcome = job_outcome;
    end_resp    = job_resp;
    if (!drop_valid) begin
      if (quick_end) begin
        end_now     = 1'b1;
        end_outcome = quick_outcome;
        end_resp    = '0;
      end else if (finish) begin
        end_now     = 1'b1;
        end_outcome = RELABEL_DONE;
      end else if (state == JOB_STOP && write_drained && !map_busy && !read_offered) begin
        end_now = 1'b1;
      end
    end
  end

  assign job_end = end_now;


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= JOB_IDLE;
      gen   <= '0;
    end else begin
      if (start) state <= JOB_RUN;
      if (stop_now) begin
        state <= JOB_STOP;
        gen   <= gen + 1'b1;
      end
      if (end_now && state != JOB_IDLE) begin
        state <= JOB_IDLE;
        gen   <= gen + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stop_now) begin
      job_outcome <= outcome;
      job_resp    <= resp;
    end
  end

  // ===========================================================================
  // Reads, mapping and writes
  // ===========================================================================
  logic                                         rd_valid;
  logic                                         rd_ready;
  usk_relabel_rd_t                              rd_data;
  logic            [$clog2(WRITE_BUFFER+1)-1:0] write_space;
  logic                                         map_valid;
  logic            [            AXI_DATA_W-1:0] map_data;
  logic                                         map_row_last;

  usk_relabel_read u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .stop       (state != JOB_RUN),
      .job        (head_job),
      .gen        (gen),
      .axi_rd     (axi_rd),
      .out_valid  (rd_valid),
      .out_ready  (rd_ready),
      .out_data   (rd_data),
      .error_valid(read_error),
      .error_resp (read_resp),
      .offered    (read_offered)
  );

  usk_relabel_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .job         (head_job),
      .gen         (gen),
      .in_valid    (rd_valid),
      .in_ready    (rd_ready),
      .in_data     (rd_data),
      .space       (write_space),
      .out_valid   (map_valid),
      .out_data    (map_data),
      .out_row_last(map_row_last),
      .busy        (map_busy)
  );

  usk_relabel_write u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .stop       (state == JOB_STOP),
      .job        (head_job),
      .in_valid   (map_valid),
      .in_data    (map_data),
      .in_row_last(map_row_last),
      .space      (write_space),
      .aw_valid   (aw_valid),
      .aw_ready   (aw_ready),
      .aw_addr    (aw_addr),
      .aw_len     (aw_len),
      .w_valid    (w_valid),
      .w_ready    (w_ready),
      .w_data     (w_data),
      .w_strb     (w_strb),
      .w_last     (w_last),
      .b_valid    (b_valid),
      .b_resp     (b_resp),
      .finished   (write_finished),
      .drained    (write_drained),
      .error_valid(write_error),
      .error_resp (write_resp)
  );

  // ===========================================================================
  // Status and log
  // ===========================================================================
  // A job end waits a cycle behind a drop, so after a drop and an end that
  // met, the status shows the job that ended.
  logic end_logged;

  assign end_logged = end_outcome == RELABEL_ABORTED || end_outcome == RELABEL_READ_ERROR ||
      end_outcome == RELABEL_WRITE_ERROR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat      <= '0;
      err.valid <= 1'b0;
      err.err   <= '0;
    end else begin
      for (int c = 0; c < CAMERAS; c++) begin
        stat[c].ended   <= 1'b0;
        stat[c].dropped <= 1'b0;
        if (end_now && head_job.cam == CAM_W'(c)) begin
          stat[c].ended   <= 1'b1;
          stat[c].seq     <= head_job.seq;
          stat[c].outcome <= end_outcome;
        end
        if (drop_valid && drop_cam == CAM_W'(c)) begin
          stat[c].ended   <= 1'b1;
          stat[c].dropped <= 1'b1;
          stat[c].seq     <= drop_seq;
          stat[c].outcome <= RELABEL_DROPPED;
        end
      end
      err.valid <= drop_valid || (end_now && end_logged);
      if (drop_valid) begin
        err.err.code   <= ERR_RELABEL_DROP;
        err.err.cam    <= drop_cam;
        err.err.seq    <= drop_seq;
        err.err.detail <= '0;
      end else begin
        err.err.code   <= (end_outcome == RELABEL_ABORTED) ? ERR_RELABEL_ABORT :
            (end_outcome == RELABEL_READ_ERROR) ? ERR_RELABEL_READ : ERR_RELABEL_WRITE;
        err.err.cam <= head_job.cam;
        err.err.seq <= head_job.seq;
        err.err.detail <= 16'(end_resp);
      end
    end
  end

endmodule
