// =============================================================================
// usk_histogram.sv : per-frame 256-bin gray histogram
// =============================================================================

module usk_histogram
  import usk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pixel_valid,
    input  logic                         pixel_ready,
    // Only the gray values, lane and row flags and the slot are counted
    // verilator lint_off UNUSEDSIGNAL
    input  usk_beat_t                    pixel,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         commit_valid,
    input  logic            [SLOT_W-1:0] commit_slot,
    output logic                         buffer_free,
           usk_slot_if.user              slots,
    input  logic                         release_valid,
    input  logic            [SLOT_W-1:0] release_slot,
    output logic                         rec_valid,
    input  logic                         rec_ready,
    output usk_rec_entry_t               rec_entry
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUF_W = $clog2(BUFFERS);
  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned LANE_PIXELS = (MAX_WIDTH / LANES) * MAX_HEIGHT;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_PIXELS + 1);
  localparam int unsigned SUM_W = LANE_COUNT_W + LANE_W;
  localparam int unsigned REC_BINS = REC_BITS / HIST_BIN_W;
  localparam int unsigned PART_W = $clog2(REC_BINS);
  localparam int unsigned GROUP_W = BIN_W - PART_W;

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [LANE_COUNT_W-1:0] count_t;

  // ===========================================================================
  // Buffer ownership
  // ===========================================================================
  // A buffer is taken at commit and given back when its slot is released.
  // buffer_free is gated by rst_n itself, not by a flag set after reset, so
  // a commit can be taken in the first cycle after reset.
  logic [BUFFERS-1:0]             held;
  logic [BUFFERS-1:0][SLOT_W-1:0] owner;
  buf_t [  SLOTS-1:0]             slot_buffer;
  buf_t                           take_buffer;

  assign take_buffer = held[0] ? buf_t'(1) : buf_t'(0);
  assign buffer_free = rst_n && !(&held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      owner       <= '0;
      slot_buffer <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (release_valid && held[b] && owner[b] == release_slot) held[b] <= 1'b0;
      end

      if (commit_valid) begin
        held[take_buffer]        <= 1'b1;
        owner[take_buffer]       <= commit_slot;
        slot_buffer[commit_slot] <= take_buffer;
      end
    end
  end

  // ===========================================================================
  // Count pipeline
  // ===========================================================================
  // Every lane reads its bin, adds one two cycles later and writes it back.
  // The two writes that a read cannot see are kept in a short history and
  // forwarded, with the match found one cycle ahead.
  logic                            p0_end;
  buf_t                            p0_buffer;
  logic   [  LANES-1:0]            p0_count;
  bin_t   [  LANES-1:0]            p0_bin;

  logic                            d_end;
  buf_t                            d_buffer;
  logic   [  LANES-1:0]            d_count;
  bin_t   [  LANES-1:0]            d_bin;
  logic   [  LANES-1:0]            d_written;

  logic                            e_end;
  buf_t                            e_buffer;
  logic   [  LANES-1:0]            e_count;
  bin_t   [  LANES-1:0]            e_bin;
  logic   [  LANES-1:0]            e_near;
  logic   [  LANES-1:0]            e_far;
  count_t [  LANES-1:0]            e_read;
  count_t [  LANES-1:0]            e_next;

  // Writes of the last two cycles
  logic   [  LANES-1:0]            near_valid;
  buf_t                            near_buffer;
  bin_t   [  LANES-1:0]            near_bin;
  count_t [  LANES-1:0]            near_value;
  count_t [  LANES-1:0]            far_value;

  logic                            end_seen;
  buf_t                            end_buffer;

  count_t [BUFFERS-1:0][LANES-1:0] ram_rdata;
  logic   [BUFFERS-1:0][LANES-1:0] count_written;

  // Checker view of the buffers the count pipeline touches
  // verilator lint_off UNUSEDSIGNAL
  logic   [BUFFERS-1:0]            count_access;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_end     <= 1'b0;
      p0_count   <= '0;
      d_end      <= 1'b0;
      d_count    <= '0;
      e_end      <= 1'b0;
      e_count    <= '0;
      near_valid <= '0;
      end_seen   <= 1'b0;
    end else begin
      p0_end <= pixel_valid && pixel_ready && pixel.last_row && pixel.last_beat && !pixel.flush;
      for (int l = 0; l < LANES; l++) begin
        p0_count[l] <= pixel_valid && pixel_ready && pixel.in_frame[l] && !pixel.flush &&
                       !pixel.trunc;
      end

      d_end      <= p0_end;
      d_count    <= p0_count;
      e_end      <= d_end;
      e_count    <= d_count;
      near_valid <= e_count;
      end_seen   <= e_end;
    end
  end

  always_ff @(posedge clk) begin
    p0_buffer <= slot_buffer[pixel.slot];
    for (int l = 0; l < LANES; l++) p0_bin[l] <= pixel.gray[l][PIX_W-1-:BIN_W];

    d_buffer <= p0_buffer;
    d_bin    <= p0_bin;
    for (int l = 0; l < LANES; l++) d_written[l] <= count_written[p0_buffer][l];

    e_buffer <= d_buffer;
    e_bin    <= d_bin;
    for (int l = 0; l < LANES; l++) begin
      e_read[l] <= d_written[l] ? ram_rdata[d_buffer][l] : '0;
      e_near[l] <= e_count[l] && e_buffer == d_buffer && e_bin[l] == d_bin[l];
      e_far[l]  <= near_valid[l] && near_buffer == d_buffer && near_bin[l] == d_bin[l];
    end

    near_buffer <= e_buffer;
    near_bin    <= e_bin;
    near_value  <= e_next;
    far_value   <= near_value;

    end_buffer  <= e_buffer;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (e_near[l]) e_next[l] = near_value[l] + 1'b1;
      else if (e_far[l]) e_next[l] = far_value[l] + 1'b1;
      else e_next[l] = e_read[l] + 1'b1;
    end
  end

  // ===========================================================================
  // Sum scheduling
  // ===========================================================================
  // A frame's sum starts once its last pixel has been written. Frames end in
  // order and a buffer is summed before it can be taken again, so one waiting
  // buffer is enough.
  logic waiting;
  buf_t waiting_buffer;
  logic summing;
  buf_t sum_buffer;
  logic sum_start;
  logic sum_finish;

  assign sum_start = !summing && waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting        <= 1'b0;
      waiting_buffer <= '0;
      summing        <= 1'b0;
      sum_buffer     <= '0;
    end else begin
      if (sum_start) begin
        summing    <= 1'b1;
        sum_buffer <= waiting_buffer;
        waiting    <= 1'b0;
      end else if (sum_finish) begin
        summing <= 1'b0;
      end

      if (end_seen) begin
        waiting        <= 1'b1;
        waiting_buffer <= end_buffer;
      end
    end
  end

  // ===========================================================================
  // Sum read and clear
  // ===========================================================================
  // Bins are read one per cycle, sixteen to a record, and each bin is written
  // back to zero as it is read. The next record's reads start only when the
  // output register is free.
  typedef enum logic [1:0] {
    G_IDLE,
    G_READ,
    G_DRAIN
  } group_e;

  localparam int unsigned DRAIN = 3;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  group_e               group_state;
  logic   [GROUP_W-1:0] group;
  logic   [ PART_W-1:0] part;
  logic   [DRAIN_W-1:0] drain_left;
  logic                 sum_read;
  bin_t                 sum_addr;

  assign sum_read = (group_state == G_READ);
  assign sum_addr = {group, part};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_state <= G_IDLE;
      group       <= '0;
      part        <= '0;
      drain_left  <= '0;
    end else begin
      case (group_state)
        G_IDLE: begin
          if (summing && !rec_valid) group_state <= G_READ;
        end
        G_READ: begin
          part <= part + 1'b1;
          if (part == '1) begin
            group_state <= G_DRAIN;
            drain_left  <= DRAIN_W'(DRAIN);
          end
        end
        G_DRAIN: begin
          drain_left <= drain_left - 1'b1;
          if (drain_left == DRAIN_W'(1)) begin
            group_state <= G_IDLE;
            group       <= group + 1'b1;
          end
        end
        default: group_state <= G_IDLE;
      endcase
    end
  end

  assign sum_finish = (group_state == G_DRAIN) && drain_left == DRAIN_W'(1) && group == '1;

  // Read data, lane values, pair sums, then the bin total into the record
  logic                                  r_valid;
  logic                                  s1_valid;
  logic                                  s2_valid;
  logic                                  r_last;
  logic                                  s1_last;
  logic                                  s2_last;
  logic   [  PART_W-1:0]                 r_part;
  logic   [  PART_W-1:0]                 s1_part;
  logic   [  PART_W-1:0]                 s2_part;
  logic   [   LANES-1:0]                 r_written;
  count_t [   LANES-1:0]                 s1_lane;
  logic   [ LANES/2-1:0][     SUM_W-2:0] s2_pair;
  logic   [REC_BINS-1:0][HIST_BIN_W-1:0] totals;
  logic   [ BUFFERS-1:0][     LANES-1:0] sum_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid  <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      r_last   <= 1'b0;
      s1_last  <= 1'b0;
      s2_last  <= 1'b0;
    end else begin
      r_valid  <= sum_read;
      r_last   <= sum_read && part == '1;
      s1_valid <= r_valid;
      s1_last  <= r_last;
      s2_valid <= s1_valid;
      s2_last  <= s1_last;
    end
  end

  always_ff @(posedge clk) begin
    r_part  <= part;
    s1_part <= r_part;
    s2_part <= s1_part;
    for (int l = 0; l < LANES; l++) begin
      r_written[l] <= sum_written[sum_buffer][l];
      s1_lane[l]   <= r_written[l] ? ram_rdata[sum_buffer][l] : '0;
    end
    for (int k = 0; k < LANES / 2; k++) begin
      s2_pair[k] <= (SUM_W - 1)'(s1_lane[2*k]) + (SUM_W - 1)'(s1_lane[2*k+1]);
    end
    if (s2_valid) totals[s2_part] <= HIST_BIN_W'(SUM_W'(s2_pair[0]) + SUM_W'(s2_pair[1]));
  end

  // ===========================================================================
  // Record output
  // ===========================================================================
  // The slot is kept with the record, as the next frame's sum may start
  // before the last record is taken.
  // The tag is taken with the slot, so that no path runs from the slot
  // information straight to the record port.
  logic [SLOT_W-1:0] rec_slot;
  logic [ CAM_W-1:0] rec_cam;
  logic [ SEQ_W-1:0] rec_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec_slot  <= '0;
      rec_cam   <= '0;
      rec_seq   <= '0;
    end else if (s2_last) begin
      rec_valid <= 1'b1;
      rec_slot  <= owner[sum_buffer];
      rec_cam   <= slots.info[owner[sum_buffer]].tag.cam;
      rec_seq   <= slots.info[owner[sum_buffer]].tag.seq;
    end else if (rec_ready) begin
      rec_valid <= 1'b0;
    end
  end

  always_comb begin
    rec_entry      = '0;
    rec_entry.kind = ENTRY_HISTOGRAM;
    rec_entry.slot = rec_slot;
    rec_entry.cam  = rec_cam;
    rec_entry.seq  = rec_seq;
    rec_entry.data = totals;
  end

  // ===========================================================================
  // Lane copies
  // ===========================================================================
  // Reset does not clear the RAM words. Each lane copy keeps a flag per bin
  // that reset clears and every write sets, and a bin with its flag clear
  // reads as zero, so the first commit after reset needs no clearing pass.
  // The flag is read in the RAM read cycle, so a write that the read misses
  // is forwarded like its data.
  // verilator lint_off UNUSEDSIGNAL
  logic [BUFFERS-1:0][LANES-1:0] all_written;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    logic counting_read;
    logic counting_write;
    logic summed;

    assign counting_read   = p0_buffer == buf_t'(b);
    assign counting_write  = e_buffer == buf_t'(b);
    assign summed          = sum_read && sum_buffer == buf_t'(b);
    assign count_access[b] = (|p0_count && counting_read) || (|e_count && counting_write);

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic                 count_we;
      logic [HIST_BINS-1:0] written;

      assign count_we            = e_count[l] && counting_write;
      assign count_written[b][l] = written[p0_bin[l]];
      assign sum_written[b][l]   = written[sum_addr];
      assign all_written[b][l]   = &written;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          written <= '0;
        end else begin
          if (count_we) written[e_bin[l]] <= 1'b1;
          if (summed) written[sum_addr] <= 1'b1;
        end
      end

      usk_ram_1r1w #(
          .WIDTH(LANE_COUNT_W),
          .DEPTH(HIST_BINS)
      ) u_ram (
          .clk  (clk),
          .re   ((p0_count[l] && counting_read) || summed),
          .raddr(summed ? sum_addr : p0_bin[l]),
          .rdata(ram_rdata[b][l]),
          .we   (count_we || summed),
          .waddr(summed ? sum_addr : e_bin[l]),
          .wdata(summed ? '0 : e_next[l])
      );
    end
  end

endmodule
