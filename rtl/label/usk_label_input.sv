// =============================================================================
// usk_label_input.sv : run stream unpacking into events and tallies
// =============================================================================

module usk_label_input
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           usk_run_if.dst  runs,
    // Events to the sweep, one run or piece each
    output logic           event_valid,
    input  logic           event_ready,
    output usk_lab_event_t event_data,
    // Tallies in upper-run order
    output logic           tally_valid,
    input  logic           tally_ready,
    output usk_lab_tally_t tally_data,
    // Input stays closed after a row end until the sweep starts the next row
    input  logic           row_release,
    output logic           stalled
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_PTR_W = 2;
  localparam int unsigned EVENT_CNT_W = 3;
  localparam int unsigned TALLY_CNT_W = RUN_IDX_W + 1;

  // ===========================================================================
  // Transfer register
  // ===========================================================================
  // Tallies are queued from the bus at acceptance, so the held copy keeps
  // fields that are never read
  /* verilator lint_off UNUSEDSIGNAL */
  usk_runbeat_t                     beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             beat_valid;
  logic                             beat_second;
  logic                             closed;
  logic                             accept;
  logic                             emit;
  logic                             emit_last;
  usk_lab_event_t                   emit_event;
  logic           [EVENT_CNT_W-1:0] event_count;
  logic           [TALLY_CNT_W-1:0] tally_count;

  // Lane of the next event: the first valid run not yet sent
  logic                             use_second;
  logic                             has_first;
  logic                             has_second;

  assign has_first  = beat.run[0].valid && !beat_second;
  assign has_second = beat.run[1].valid;
  assign use_second = !has_first;
  assign emit_last  = use_second || !has_second;

  always_comb begin
    emit_event            = '0;
    emit_event.row        = beat.row;
    emit_event.slot       = beat.slot;
    emit_event.first_row  = beat.first_row;
    emit_event.last_row   = beat.last_row;
    emit_event.flush      = beat.flush;
    emit_event.scan_col   = beat.scan_col;
    emit_event.row_end    = beat.row_end && emit_last;
    emit_event.has_marker = emit_last;
    if (has_first) begin
      emit_event.has_piece = 1'b1;
      emit_event.piece     = beat.run[0];
    end else if (has_second) begin
      emit_event.has_piece = 1'b1;
      emit_event.piece     = beat.run[1];
    end
  end

  assign emit       = beat_valid && (event_count < EVENT_CNT_W'(EVENT_DEPTH));

  assign accept     = runs.valid && runs.ready;
  assign runs.ready = !closed && (!beat_valid || (emit && emit_last));
  assign stalled    = runs.valid && !runs.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid  <= 1'b0;
      beat_second <= 1'b0;
      closed      <= 1'b0;
    end else begin
      if (emit) begin
        beat_second <= !emit_last;
        if (emit_last) beat_valid <= 1'b0;
      end
      if (accept) begin
        beat_valid  <= 1'b1;
        beat_second <= 1'b0;
      end
      if (accept && runs.data.row_end) closed <= 1'b1;
      else if (row_release) closed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) beat <= runs.data;
  end

  // ===========================================================================
  // Event queue
  // ===========================================================================
  usk_lab_event_t [EVENT_DEPTH-1:0] event_mem;
  logic           [EVENT_PTR_W-1:0] event_head;
  logic           [EVENT_PTR_W-1:0] event_tail;
  logic                             event_pop;

  assign event_pop = event_valid && event_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_head  <= '0;
      event_tail  <= '0;
      event_count <= '0;
    end else begin
      if (emit) event_tail <= event_tail + EVENT_PTR_W'(1);
      if (event_pop) event_head <= event_head + EVENT_PTR_W'(1);
      event_count <= event_count + EVENT_CNT_W'(emit) - EVENT_CNT_W'(event_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (emit) event_mem[event_tail] <= emit_event;
  end

  assign event_valid = event_count != '0;
  assign event_data  = event_mem[event_head];

  // ===========================================================================
  // Tally queue
  // ===========================================================================
  // The queue holds a whole row of tallies in two interleaved memories, one
  // per lane, so a tally that arrives ahead of its upper run never holds back
  // the run stream.
  localparam int unsigned TALLY_W = $bits(usk_lab_tally_t);
  localparam int unsigned TALLY_HALF = RUNS / 2;
  localparam int unsigned TALLY_ADDR_W = RUN_IDX_W - 1;

  logic           [          1:0]                   tally_push;
  usk_lab_tally_t [          1:0]                   push_tally;
  logic           [          1:0]                   tally_we;
  logic           [          1:0][TALLY_ADDR_W-1:0] tally_waddr;
  usk_lab_tally_t [          1:0]                   tally_wdata;
  logic           [          1:0][     TALLY_W-1:0] tally_rdata;
  logic           [RUN_IDX_W-1:0]                   tally_head;
  logic           [RUN_IDX_W-1:0]                   tally_tail;
  logic                                             tally_read;
  logic                                             tally_read_q;
  logic                                             tally_bank_q;
  logic                                             tally_pop;
  usk_lab_tally_t                                   tally_hold;
  logic           [RUN_IDX_W-1:0]                   second_slot;

  assign tally_push[0] = accept && runs.data.tally[0].valid;
  assign tally_push[1] = accept && runs.data.tally[1].valid;
  assign push_tally[0] = '{q1: runs.data.tally[0].q1, q2: runs.data.tally[0].q2};
  assign push_tally[1] = '{q1: runs.data.tally[1].q1, q2: runs.data.tally[1].q2};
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

  for (genvar bank = 0; bank < 2; bank++) begin : g_tally
    usk_ram_1r1w #(
        .WIDTH(TALLY_W),
        .DEPTH(TALLY_HALF)
    ) u_tally (
        .clk  (clk),
        .re   (tally_read && (tally_head[0] == 1'(bank))),
        .raddr(tally_head[RUN_IDX_W-1:1]),
        .rdata(tally_rdata[bank]),
        .we   (tally_we[bank]),
        .waddr(tally_waddr[bank]),
        .wdata(tally_wdata[bank])
    );
  end

  assign tally_pop  = tally_valid && tally_ready;
  assign tally_read = (tally_count != '0) && (!tally_valid || tally_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tally_head   <= '0;
      tally_tail   <= '0;
      tally_count  <= '0;
      tally_read_q <= 1'b0;
      tally_bank_q <= 1'b0;
      tally_valid  <= 1'b0;
    end else begin
      tally_tail <= tally_tail + RUN_IDX_W'(tally_push[0]) + RUN_IDX_W'(tally_push[1]);
      if (tally_read) tally_head <= tally_head + RUN_IDX_W'(1);
      tally_count  <= tally_count + TALLY_CNT_W'(tally_push[0]) + TALLY_CNT_W'(tally_push[1]) -
          TALLY_CNT_W'(tally_read);
      tally_read_q <= tally_read;
      tally_bank_q <= tally_head[0];
      if (tally_read) tally_valid <= 1'b1;
      else if (tally_pop) tally_valid <= 1'b0;
    end
  end

  assign tally_data = tally_read_q ? usk_lab_tally_t'(tally_rdata[tally_bank_q]) : tally_hold;

  always_ff @(posedge clk) begin
    tally_hold <= tally_data;
  end

endmodule
