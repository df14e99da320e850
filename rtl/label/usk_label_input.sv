// =============================================================================
// usk_label_input.sv : run stream unpacking into events and tallies
// =============================================================================

module usk_label_input
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
           usk_run_if.dst                                      runs,
    // Events to the sweep, one run or piece each, oldest in lane 0
    output logic           [LAB_LANES-1:0]                     event_valid,
    input  logic           [          1:0]                     event_take,
    output usk_lab_event_t [LAB_LANES-1:0]                     event_data,
    // Pieces that can reach the two head lanes next cycle, and which do
    output logic           [          5:0][    COL_W-1:0]      ahead_start,
    output logic           [          5:0][    COL_W-1:0]      ahead_end,
    output logic           [          3:0][LAB_LANES-1:0][5:0] ahead_pick,
    // Tallies in upper-run order, oldest in lane 0
    output logic           [LAB_LANES-1:0]                     tally_valid,
    input  logic           [          1:0]                     tally_take,
    output usk_lab_tally_t [LAB_LANES-1:0]                     tally_data,
    output logic                                               tally_empty,
    // Input stays closed after a row end until the sweep starts the next row
    input  logic                                               row_release,
    output logic                                               stalled
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EVENT_CNT_W = 4;
  localparam int unsigned TALLY_CNT_W = RUN_IDX_W + 1;

  // ===========================================================================
  // Transfer unpacking
  // ===========================================================================
  // Both runs of a transfer become events in the cycle it is accepted, so
  // the transfer goes straight from the bus into the queue
  logic                             accept;
  logic                             closed;
  logic           [EVENT_CNT_W-1:0] event_count;
  logic           [            1:0] push_count;
  usk_lab_event_t [  LAB_LANES-1:0] push_event;
  usk_runbeat_t                     beat;

  assign beat = runs.data;

  always_comb begin
    usk_lab_event_t base;
    base           = '0;
    base.row       = beat.row;
    base.slot      = beat.slot;
    base.first_row = beat.first_row;
    base.last_row  = beat.last_row;
    base.flush     = beat.flush;
    base.scan_col  = beat.scan_col;
    push_event[0]  = base;
    push_event[1]  = base;
    push_count     = 2'd1;
    if (beat.run[0].valid && beat.run[1].valid) begin
      push_count               = 2'd2;
      push_event[0].has_piece  = 1'b1;
      push_event[0].piece      = beat.run[0];
      push_event[1].has_piece  = 1'b1;
      push_event[1].piece      = beat.run[1];
      push_event[1].has_marker = 1'b1;
      push_event[1].row_end    = beat.row_end;
    end else begin
      push_event[0].has_marker = 1'b1;
      push_event[0].row_end    = beat.row_end;
      if (beat.run[0].valid) begin
        push_event[0].has_piece = 1'b1;
        push_event[0].piece     = beat.run[0];
      end else if (beat.run[1].valid) begin
        push_event[0].has_piece = 1'b1;
        push_event[0].piece     = beat.run[1];
      end
    end
  end

  assign runs.ready = !closed && (event_count <= EVENT_CNT_W'(EVENT_DEPTH - 2));
  assign accept     = runs.valid && runs.ready;
  assign stalled    = runs.valid && !runs.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= 1'b0;
    end else begin
      if (accept && beat.row_end) closed <= 1'b1;
      else if (row_release) closed <= 1'b0;
    end
  end

  // ===========================================================================
  // Event queue
  // ===========================================================================
  // The queue shifts towards its head, so the sweep reads its two events
  // straight from registers
  usk_lab_event_t [EVENT_DEPTH-1:0] event_mem;
  usk_lab_event_t [EVENT_DEPTH-1:0] event_next;
  logic           [EVENT_CNT_W-1:0] push_total;
  logic           [EVENT_CNT_W-1:0] event_kept;

  assign push_total = accept ? EVENT_CNT_W'(push_count) : '0;
  assign event_kept = event_count - EVENT_CNT_W'(event_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count <= '0;
    end else begin
      event_count <= event_kept + push_total;
    end
  end

  // The queue is shifted for every count the sweep can take, and its
  // decision only selects the result
  usk_lab_event_t [3:0][EVENT_DEPTH-1:0] shifted;

  always_comb begin
    for (int take = 0; take < 4; take++) begin
      logic [EVENT_CNT_W-1:0] kept;
      kept = event_count - EVENT_CNT_W'(take);
      for (int index = 0; index < EVENT_DEPTH; index++) begin
        shifted[take][index] = event_mem[index];
        if (take == 1) shifted[take][index] = event_mem[(index+1)%EVENT_DEPTH];
        if (take == 2) shifted[take][index] = event_mem[(index+2)%EVENT_DEPTH];
        if (accept && (EVENT_CNT_W'(index) == kept)) shifted[take][index] = push_event[0];
        if (accept && (push_count == 2'd2) && (EVENT_CNT_W'(index) == kept + EVENT_CNT_W'(1))) begin
          shifted[take][index] = push_event[1];
        end
      end
    end
  end

  assign event_next = shifted[event_take];

  always_ff @(posedge clk) begin
    event_mem <= event_next;
  end

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_event
    assign event_valid[lane] = event_count > EVENT_CNT_W'(lane);
    assign event_data[lane]  = event_mem[lane];
  end

  // ===========================================================================
  // Head lanes of the next cycle
  // ===========================================================================
  // The sweep compares the next head pieces with its window a cycle ahead.
  // The picks repeat the shift above for the two head entries, once for
  // each count the sweep can take, so its decision only selects a set.
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      ahead_start[index] = event_mem[index].piece.x_start;
      ahead_end[index]   = event_mem[index].piece.x_end;
    end
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      ahead_start[4+lane] = push_event[lane].piece.x_start;
      ahead_end[4+lane]   = push_event[lane].piece.x_end;
    end
    for (int take = 0; take < 4; take++) begin
      logic [EVENT_CNT_W-1:0] kept;
      kept = event_count - EVENT_CNT_W'(take);
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        ahead_pick[take][lane] = '0;
        if (accept && (EVENT_CNT_W'(lane) == kept)) begin
          ahead_pick[take][lane][4] = 1'b1;
        end else if (accept && (push_count == 2'd2) &&
                     (EVENT_CNT_W'(lane) == kept + EVENT_CNT_W'(1))) begin
          ahead_pick[take][lane][5] = 1'b1;
        end else if (take == 1) begin
          ahead_pick[take][lane][lane+1] = 1'b1;
        end else if (take == 2) begin
          ahead_pick[take][lane][lane+2] = 1'b1;
        end else begin
          ahead_pick[take][lane][lane] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tally queue
  // ===========================================================================
  // The queue holds a whole row of tallies in two interleaved memories, one
  // per lane, so a tally that arrives ahead of its upper run never holds back
  // the run stream. Reads go to a small flop buffer that offers two tallies.
  localparam int unsigned TALLY_W = $bits(usk_lab_tally_t);
  localparam int unsigned TALLY_HALF = RUNS / 2;
  localparam int unsigned TALLY_ADDR_W = RUN_IDX_W - 1;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = 3;
  localparam int unsigned OUT_CNT_W = 4;

  logic           [            1:0]                   tally_push;
  usk_lab_tally_t [            1:0]                   push_tally;
  logic           [            1:0]                   tally_we;
  logic           [            1:0][TALLY_ADDR_W-1:0] tally_waddr;
  usk_lab_tally_t [            1:0]                   tally_wdata;
  logic           [            1:0][     TALLY_W-1:0] tally_rdata;
  logic           [            1:0]                   tally_re;
  logic           [            1:0][TALLY_ADDR_W-1:0] tally_raddr;
  logic           [  RUN_IDX_W-1:0]                   tally_head;
  logic           [  RUN_IDX_W-1:0]                   tally_tail;
  logic           [TALLY_CNT_W-1:0]                   tally_count;
  logic           [  RUN_IDX_W-1:0]                   second_slot;
  logic           [  RUN_IDX_W-1:0]                   head_next;
  logic           [            1:0]                   read_count;
  logic           [            1:0]                   read_count_q;
  logic                                               read_bank_q;
  logic           [  OUT_CNT_W-1:0]                   out_count;

  assign tally_push[0] = accept && beat.tally[0].valid;
  assign tally_push[1] = accept && beat.tally[1].valid;
  assign push_tally[0] = '{q1: beat.tally[0].q1, q2: beat.tally[0].q2};
  assign push_tally[1] = '{q1: beat.tally[1].q1, q2: beat.tally[1].q2};
  assign second_slot   = tally_tail + RUN_IDX_W'(tally_push[0]);

  // The first tally of a transfer goes to the tail slot, the second to the
  // slot after it, so the two never share a memory
  always_comb begin
    tally_we    = '0;
    tally_waddr = '0;
    tally_wdata = '0;
    if (tally_push[0]) begin
      tally_we[tally_tail[0]]    = 1'b1;
      tally_waddr[tally_tail[0]] = tally_tail[RUN_IDX_W-1:1];
      tally_wdata[tally_tail[0]] = push_tally[0];
    end
    if (tally_push[1]) begin
      tally_we[second_slot[0]]    = 1'b1;
      tally_waddr[second_slot[0]] = second_slot[RUN_IDX_W-1:1];
      tally_wdata[second_slot[0]] = push_tally[1];
    end
  end

  // Up to two reads per clock, head and head + 1, while the buffer has room
  // for them and the reads still in flight. Room ignores this cycle's takes,
  // which keeps the sweep's decision off the read enables.
  always_comb begin
    logic [OUT_CNT_W:0] room;
    room = (OUT_CNT_W + 1)'(OUT_DEPTH) - (OUT_CNT_W + 1)'(out_count) -
        (OUT_CNT_W + 1)'(read_count_q);
    read_count = 2'd0;
    if ((tally_count != '0) && (room != '0)) read_count = 2'd1;
    if ((tally_count > TALLY_CNT_W'(1)) && (room > (OUT_CNT_W + 1)'(1))) read_count = 2'd2;
  end

  assign head_next = tally_head + RUN_IDX_W'(1);

  always_comb begin
    tally_re    = '0;
    tally_raddr = '0;
    if (read_count != 2'd0) begin
      tally_re[tally_head[0]]    = 1'b1;
      tally_raddr[tally_head[0]] = tally_head[RUN_IDX_W-1:1];
    end
    if (read_count == 2'd2) begin
      tally_re[head_next[0]]    = 1'b1;
      tally_raddr[head_next[0]] = head_next[RUN_IDX_W-1:1];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_tally
    usk_ram_1r1w #(
        .WIDTH(TALLY_W),
        .DEPTH(TALLY_HALF)
    ) u_tally (
        .clk  (clk),
        .re   (tally_re[bank]),
        .raddr(tally_raddr[bank]),
        .rdata(tally_rdata[bank]),
        .we   (tally_we[bank]),
        .waddr(tally_waddr[bank]),
        .wdata(tally_wdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tally_head   <= '0;
      tally_tail   <= '0;
      tally_count  <= '0;
      read_count_q <= '0;
      read_bank_q  <= 1'b0;
    end else begin
      tally_tail <= tally_tail + RUN_IDX_W'(tally_push[0]) + RUN_IDX_W'(tally_push[1]);
      tally_head <= tally_head + RUN_IDX_W'(read_count);
      tally_count <= tally_count + TALLY_CNT_W'(tally_push[0]) + TALLY_CNT_W'(tally_push[1]) -
          TALLY_CNT_W'(read_count);
      read_count_q <= read_count;
      read_bank_q <= tally_head[0];
    end
  end

  // ===========================================================================
  // Tally buffer
  // ===========================================================================
  usk_lab_tally_t [OUT_DEPTH-1:0] out_mem;
  logic           [OUT_PTR_W-1:0] out_head;
  logic           [OUT_PTR_W-1:0] out_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      out_tail  <= out_tail + OUT_PTR_W'(read_count_q);
      out_head  <= out_head + OUT_PTR_W'(tally_take);
      out_count <= out_count + OUT_CNT_W'(read_count_q) - OUT_CNT_W'(tally_take);
    end
  end

  always_ff @(posedge clk) begin
    if (read_count_q != 2'd0) out_mem[out_tail] <= usk_lab_tally_t'(tally_rdata[read_bank_q]);
    if (read_count_q == 2'd2)
      out_mem[out_tail+OUT_PTR_W'(1)] <= usk_lab_tally_t'(tally_rdata[!read_bank_q]);
  end

  assign tally_empty = (tally_count == '0) && (read_count_q == 2'd0) && (out_count == '0);

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_out
    assign tally_valid[lane] = out_count > OUT_CNT_W'(lane);
    assign tally_data[lane]  = out_mem[out_head+OUT_PTR_W'(lane)];
  end

endmodule
