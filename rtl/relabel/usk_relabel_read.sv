// =============================================================================
// usk_relabel_read.sv : remap table and label image reads
// =============================================================================

module usk_relabel_read
  import usk_pkg::*;
  import usk_relabel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         start,
    input logic                         stop,
    // Each stage reads only its own fields of the job
    // verilator lint_off UNUSEDSIGNAL
    input usk_relabel_job_t             job,
    // verilator lint_on UNUSEDSIGNAL
    input logic             [GEN_W-1:0] gen,

    usk_axi_rd_if.mgr axi_rd,

    output logic                  out_valid,
    input  logic                  out_ready,
    output usk_relabel_rd_t       out_data,
    output logic                  error_valid,
    output logic            [1:0] error_resp,
    output logic                  offered
);

  localparam int unsigned RESERVE_W = $clog2(READ_BUFFER + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(READS + 1);
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MOD = 4'b0011;

  typedef enum logic [1:0] {
    READ_IDLE  = 2'd0,
    READ_TABLE = 2'd1,
    READ_IMAGE = 2'd2
  } usk_read_state_e;

  typedef struct packed {
    logic [GEN_W-1:0]  gen;
    usk_relabel_beat_e kind;
  } usk_burst_tag_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    usk_burst_tag_t        tag;
  } usk_ar_slot_t;

  localparam int unsigned AR_SLOTS = 2;

  // ===========================================================================
  // Address walk
  // ===========================================================================
  usk_read_state_e                     state;
  logic            [   AXI_ADDR_W-1:0] addr;
  logic            [   AXI_ADDR_W-1:0] row_addr;
  logic            [       LEFT_W-1:0] left;
  logic            [     HEIGHT_W-1:0] rows_left;
  logic            [      BURST_W-1:0] len;
  logic            [    RESERVE_W-1:0] reserved;
  logic            [OUTSTANDING_W-1:0] outstanding;
  logic                                issue;
  logic                                ar_take;
  logic            [       LEFT_W-1:0] row_beats;
  logic            [       LEFT_W-1:0] table_beats;
  logic            [     AR_SLOTS-1:0] ar_full;
  logic                                ar_write;
  logic                                ar_read;
  logic                                withdraw;
  logic                                give_back;
  logic                                buffer_pop;

  assign row_beats = LEFT_W'((job.width + DIM_W'(BEAT_PIXELS - 1)) >> BEAT_PIXEL_W);
  assign table_beats = LEFT_W'((job.ids + PID_COUNT_W'(BEAT_PIXELS - 1)) >> BEAT_PIXEL_W);
  assign len = burst_beats(addr, left);
  assign ar_take = axi_rd.arvalid && axi_rd.arready;

  // A burst is asked for only when the buffer has room for all of it, so R
  // is never held back. outstanding counts a burst from its issue.
  assign issue = (state != READ_IDLE) && !stop && !ar_full[ar_write] &&
      (outstanding < OUTSTANDING_W'(READS)) && (32'(reserved) + 32'(len) <= READ_BUFFER);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= READ_IDLE;
    end else if (start) begin
      state <= (table_beats != '0) ? READ_TABLE : READ_IMAGE;
    end else if (stop) begin
      state <= READ_IDLE;
    end else if (issue && LEFT_W'(len) == left) begin
      if (state == READ_TABLE) state <= READ_IMAGE;
      else if (rows_left == HEIGHT_W'(1)) state <= READ_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      addr      <= (table_beats != '0) ? job.remap_base : job.limg_base;
      row_addr  <= job.limg_base;
      left      <= (table_beats != '0) ? table_beats : row_beats;
      rows_left <= job.rows;
    end else if (issue) begin
      if (LEFT_W'(len) == left) begin
        if (state == READ_TABLE) begin
          addr <= row_addr;
          left <= row_beats;
        end else begin
          addr      <= row_addr + AXI_ADDR_W'(job.limg_stride);
          row_addr  <= row_addr + AXI_ADDR_W'(job.limg_stride);
          left      <= row_beats;
          rows_left <= rows_left - 1'b1;
        end
      end else begin
        addr <= addr + (AXI_ADDR_W'(len) << BEAT_ADDR_LSB);
        left <= left - LEFT_W'(len);
      end
    end
  end

  // ===========================================================================
  // Read address slots
  // ===========================================================================
  // Issued bursts take two slots in turn, and the channel shows the slot at
  // the read pointer. arready moves only the read pointer and the full flags,
  // because it is a port with half the period and must not reach the address
  // walk. When the job stops, the slot behind the shown one is withdrawn, so
  // only the burst already shown is still asked for.
  usk_ar_slot_t [AR_SLOTS-1:0] ar_slot;
  logic         [AR_SLOTS-1:0] ar_tagged;
  logic         [AR_SLOTS-1:0] ar_full_next;
  logic                        tag_push;

  assign withdraw = stop && ar_full[!ar_read];

  always_comb begin
    ar_full_next = ar_full;
    if (issue) ar_full_next[ar_write] = 1'b1;
    if (ar_take) ar_full_next[ar_read] = 1'b0;
    if (withdraw) ar_full_next[!ar_read] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full   <= '0;
      ar_write  <= 1'b0;
      ar_read   <= 1'b0;
      ar_tagged <= '0;
    end else begin
      ar_full  <= ar_full_next;
      ar_write <= withdraw ? !ar_read : ar_write ^ issue;
      ar_read  <= ar_read ^ ar_take;
      for (int s = 0; s < AR_SLOTS; s++) begin
        if (issue && ar_write == 1'(s)) ar_tagged[s] <= 1'b0;
      end
      if (tag_push) ar_tagged[ar_read] <= 1'b1;
    end
  end

  // The tag keeps the generation of the job that asked, also when the job
  // stops before the address is taken.
  always_ff @(posedge clk) begin
    for (int s = 0; s < AR_SLOTS; s++) begin
      if (issue && ar_write == 1'(s)) begin
        ar_slot[s].addr     <= addr;
        ar_slot[s].len      <= 8'(len - 1'b1);
        ar_slot[s].tag.gen  <= gen;
        ar_slot[s].tag.kind <= (state == READ_TABLE) ? BEAT_TABLE : BEAT_IMAGE;
      end
    end
  end

  assign axi_rd.arvalid = ar_full[ar_read] && rst_n;
  assign axi_rd.araddr  = ar_slot[ar_read].addr;
  assign axi_rd.arlen   = ar_slot[ar_read].len;
  assign offered        = ar_full[ar_read];
  assign axi_rd.arid    = RELABEL_ID;
  assign axi_rd.arsize  = SIZE_16B;
  assign axi_rd.arburst = BURST_INCR;
  assign axi_rd.arcache = CACHE_MOD;
  assign axi_rd.arprot  = 3'b000;

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic                                       r_take;
  logic                                       r_stale;
  logic                                       r_keep;
  logic                                       tag_valid;
  usk_burst_tag_t                             tag_head;
  // Room is kept by the outstanding count, which takes each burst before
  // its tag
  // verilator lint_off UNUSEDSIGNAL
  logic                                       tag_in_ready;
  logic           [        OUTSTANDING_W-1:0] tag_count;
  logic                                       buffer_in_ready;
  logic           [$clog2(READ_BUFFER+1)-1:0] buffer_count;
  logic           [             AXI_ID_W-1:0] unused_rid;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_rid    = axi_rd.rid;
  assign axi_rd.rready = rst_n;
  assign r_take        = axi_rd.rvalid && axi_rd.rready;
  assign r_stale       = tag_head.gen != gen;
  assign r_keep        = r_take && !r_stale && !axi_rd.rresp[1];

  // A slot's tag is queued in the first cycle it is shown, at or before its
  // take and so ahead of its data, which keeps arready off the tag queue.
  assign tag_push      = ar_full[ar_read] && !ar_tagged[ar_read];

  usk_fifo #(
      .WIDTH   ($bits(usk_burst_tag_t)),
      .DEPTH   (READS),
      .CREDITED(1'b1)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_push),
      .in_ready (tag_in_ready),
      .in_data  (ar_slot[ar_read].tag),
      .out_valid(tag_valid),
      .out_ready(r_take && axi_rd.rlast),
      .out_data (tag_head),
      .count    (tag_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(withdraw) -
          OUTSTANDING_W'(r_take && axi_rd.rlast && tag_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
      error_resp  <= '0;
    end else begin
      error_valid <= r_take && !r_stale && axi_rd.rresp[1];
      error_resp  <= axi_rd.rresp;
    end
  end

  usk_relabel_rd_t r_entry;

  assign r_entry.gen  = tag_head.gen;
  assign r_entry.kind = tag_head.kind;
  assign r_entry.data = axi_rd.rdata;

  usk_fifo #(
      .WIDTH($bits(usk_relabel_rd_t)),
      .DEPTH(READ_BUFFER)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_keep),
      .in_ready (buffer_in_ready),
      .in_data  (r_entry),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (buffer_count)
  );

  // Every beat asked for gives its place back once, when it leaves the
  // buffer or when it is dropped on arrival.
  assign buffer_pop = out_valid && out_ready;
  assign give_back  = r_take && !r_keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + (issue ? RESERVE_W'(len) : '0) - RESERVE_W'(buffer_pop) -
          RESERVE_W'(give_back) - (withdraw ? RESERVE_W'(ar_slot[!ar_read].len) + 1'b1 : '0);
    end
  end

endmodule
