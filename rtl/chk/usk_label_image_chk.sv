// =============================================================================
// usk_label_image_chk.sv : label image and remap buffer assertions
// =============================================================================

module usk_label_image_chk
  import usk_pkg::*;
  import usk_limg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [1:0] run_valid,
    input usk_limg_run_t [1:0] run,
    input logic                run_ready,

    input logic       [1:0] link_valid,
    input usk_remap_t [1:0] link,
    input logic             link_ready,

    input logic            [DONE_LANES-1:0] done_valid,
    // Only the slot and kind of a root are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input usk_remap_done_t [DONE_LANES-1:0] done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             done_ready,

    input usk_slot_t [  SLOTS-1:0] slot_info,
    input logic      [  SLOTS-1:0] slot_owns,
    input logic      [BUFFERS-1:0] held,
    input logic                    take_buffer,
    input logic      [ SLOT_W-1:0] take_slot,
    input logic                    order_in_ready,
    input logic                    release_valid,
    input logic      [ SLOT_W-1:0] release_slot,

    input logic             writer_emit,
    input logic [ROW_W-1:0] writer_row,
    input logic [ROW_W-1:0] writer_end_row,

    input logic                pass_active,
    input logic [BUFFER_W-1:0] pass_buffer,
    input logic [ BUFFERS-1:0] buffer_idle,
    input logic [BUFFER_W-1:0] end_buffer,

    input logic                              pass_we,
    input logic             [     BANKS-1:0] pass_en,
    input usk_remap_entry_t [     BANKS-1:0] pass_wdata,
    input logic             [AXI_DATA_W-1:0] table_data,
    input logic                              table_last,
    input logic                              table_empty,

    input logic [BANKS-1:0][$clog2(WRITE_QUEUE+1)-1:0] bank_level,

    input logic [LIMG_PORTS-1:0]                 aw_valid,
    input logic [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] aw_addr,
    input logic [LIMG_PORTS-1:0][           7:0] aw_len,
    input logic [LIMG_PORTS-1:0]                 beat_valid,
    input logic [LIMG_PORTS-1:0]                 desc_valid,
    input logic [LIMG_PORTS-1:0]                 space
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned TABLE_PORT = 1;
  localparam int unsigned BLOCK_ENTRIES = 32;
  localparam int unsigned BLOCK_BEATS = BLOCK_ENTRIES / BANKS;
  localparam logic [PID_COUNT_W-1:0] MAX_IDS = PID_COUNT_W'(PID_MAX_IDS);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Held low from the first edge that samples reset low, by a register
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=>
      !run_ready && !link_ready && !done_ready && aw_valid == '0);

  // ===========================================================================
  // Inputs
  // ===========================================================================
  function automatic logic [DIM_W-1:0] width_of(input logic [DIM_W-1:0] width);
    if (width == '0) return DIM_W'(1);
    if (width > DIM_W'(MAX_WIDTH)) return DIM_W'(MAX_WIDTH);
    return width;
  endfunction

  // ===========================================================================
  // End entries
  // ===========================================================================
  // A frame that another frame's run ended is written, and its slot can be
  // released and committed again, before its own end entry comes. Such a late
  // end entry is counted against its slot at the release, so it is told apart
  // from the end entry of the slot's next frame.
  logic [SLOTS-1:0]      end_pending;
  logic [SLOTS-1:0][1:0] late_ends;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending <= '0;
      late_ends   <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic [1:0] late;
        logic       pending;
        late    = late_ends[s];
        pending = end_pending[s];
        for (int k = 0; k < 2; k++) begin
          if (run_valid[k] && run_ready && run[k].frame_end && run[k].slot == SLOT_W'(s)) begin
            if (late != '0) late = late - 1'b1;
            else pending = 1'b0;
          end
        end
        if (release_valid && release_slot == SLOT_W'(s) && pending) begin
          late    = late + 1'b1;
          pending = 1'b0;
        end
        if (take_buffer && take_slot == SLOT_W'(s)) pending = 1'b1;
        late_ends[s]   <= late;
        end_pending[s] <= pending;
      end
    end
  end

  // Late end entries taken, read by testbenches
  logic [31:0] late_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_taken <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (run_valid[k] && run_ready && run[k].frame_end && late_ends[run[k].slot] != '0)
          late_taken <= late_taken + 1'b1;
      end
    end
  end

  // Only frames with a buffer send, every run lies inside its frame, and a
  // link always names a lower ID
  for (genvar k = 0; k < 2; k++) begin : g_lane
    a_run_frame :
    assert property (@(posedge clk) run_valid[k] && !run[k].frame_end |->
        slot_info[run[k].slot].busy && slot_info[run[k].slot].ctx.label_image &&
        end_pending[run[k].slot]);

    a_end_owed :
    assert property (@(posedge clk) run_valid[k] && run[k].frame_end |->
        end_pending[run[k].slot] || late_ends[run[k].slot] != '0);

    c_late_end :
    cover property (@(posedge clk) run_valid[k] && run[k].frame_end &&
        late_ends[run[k].slot] != '0);

    // A row-end mark takes the scan column of the row's last input beat,
    // which can lie past the width
    a_run_inside :
    assert property (@(posedge clk) run_valid[k] && !run[k].frame_end && !run[k].row_end |->
        run[k].x_start <= run[k].x_end &&
        DIM_W'(run[k].x_end) < width_of(
        slot_info[run[k].slot].ctx.width
    ));

    a_link_lower :
    assert property (@(posedge clk) link_valid[k] |->
        link[k].kind == REMAP_ID && link[k].value < link[k].pid);

    a_link_owned :
    assert property (@(posedge clk) link_valid[k] |-> slot_owns[link[k].slot]);
  end

  // The next frame's first row can come before this frame's end entry. A
  // mark can sit on the last column of the entry before it.
  a_run_order :
  assert property (@(posedge clk) run_valid == 2'b11 && !run[0].frame_end |->
      run[1].frame_end || run[1].slot != run[0].slot || run[1].row > run[0].row ||
      (run[1].row == run[0].row && !run[0].row_end && (run[1].x_start > run[0].x_end ||
      (run[1].mark && run[1].x_start == run[0].x_end))));

  // A frame's end entry names the last row its slot records, which the
  // writer uses when another frame's run ends the frame instead. A late end
  // entry is not compared, because its slot may hold another frame by then.
  for (genvar k = 0; k < 2; k++) begin : g_end
    a_end_row :
    assert property (@(posedge clk) run_valid[k] && run[k].frame_end &&
        late_ends[run[k].slot] == '0 |->
        run[k].row == slot_last_row(
        slot_info[run[k].slot].ctx.height,
        slot_info[run[k].slot].cut,
        slot_info[run[k].slot].cut_row,
        slot_info[run[k].slot].cut_col
    ));
  end

  for (genvar k = 0; k < DONE_LANES; k++) begin : g_done
    a_done_owned :
    assert property (@(posedge clk) done_valid[k] |-> slot_owns[done[k].entry.slot] &&
        (done[k].frame_end || done[k].entry.kind == REMAP_RECORD));

    if (k > 0) begin : g_later
      a_end_lane :
      assert property (@(posedge clk) done_valid[k] |-> !done[k].frame_end);
    end
  end

  a_end_alone :
  assert property (@(posedge clk) done_valid[0] && done[0].frame_end |->
      done_valid[DONE_LANES-1:1] == '0);

  // A completed root or frame end is never taken while a link waits
  a_link_first :
  assert property (@(posedge clk) done_valid != '0 && done_ready |-> link_ready);

  c_done_pair :
  cover property (@(posedge clk) done_valid == '1 && done_ready);

  c_done_upper_alone :
  cover property (@(posedge clk) !done_valid[0] && done_valid[DONE_LANES-1] && done_ready);

  c_four_entries :
  cover property (@(posedge clk) link_valid == '1 && done_valid == '1 && done_ready && link_ready &&
      !done[0].frame_end);

  // ===========================================================================
  // Buffers
  // ===========================================================================
  a_buffer_free_at_take :
  assert property (@(posedge clk) take_buffer |-> held != '1);

  a_order_room :
  assert property (@(posedge clk) take_buffer |-> order_in_ready);

  // Nothing of a frame is still queued once its pass runs
  a_pass_alone :
  assert property (@(posedge clk) pass_active |-> buffer_idle[pass_buffer]);

  // Every lane can name the same bank, so no write queue overflows
  for (genvar q = 0; q < BANKS; q++) begin : g_bank
    a_queue_bound :
    assert property (@(posedge clk) int'(bank_level[q]) <= WRITE_QUEUE);

    c_queue_full :
    cover property (@(posedge clk) int'(bank_level[q]) > WRITE_QUEUE - ENTRY_LANES);
  end

  // ===========================================================================
  // Remap tables
  // ===========================================================================
  // A frame end fixes its buffer's table length and whether the table is
  // poisoned. A poisoned table is sent and written back blank.
  logic                                        end_take;
  logic [  PID_COUNT_W-1:0]                    end_ids;
  logic [      BUFFERS-1:0]                    table_poisoned;
  logic [      BUFFERS-1:0][GROUP_COUNT_W-1:0] table_beats;
  logic [GROUP_COUNT_W-1:0]                    beats_sent;
  logic                                        table_beat;
  logic                                        writes_blank;
  logic                                        writes_records;

  assign end_take   = done_valid[0] && done_ready && done[0].frame_end;
  assign end_ids    = done[0].pid_count > MAX_IDS ? MAX_IDS : done[0].pid_count;
  assign table_beat = beat_valid[TABLE_PORT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_poisoned <= '0;
      table_beats    <= '0;
    end else if (end_take) begin
      table_poisoned[end_buffer] <= done[0].poisoned;
      table_beats[end_buffer] <= GROUP_COUNT_W'((end_ids + PID_COUNT_W'(BLOCK_ENTRIES - 1)) /
          PID_COUNT_W'(BLOCK_ENTRIES) * PID_COUNT_W'(BLOCK_BEATS));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_sent <= '0;
    end else if (table_beat && desc_valid[TABLE_PORT] && table_last) begin
      beats_sent <= '0;
    end else if (table_beat) begin
      beats_sent <= beats_sent + 1'b1;
    end
  end

  always_comb begin
    writes_blank   = 1'b1;
    writes_records = 1'b1;
    for (int q = 0; q < BANKS; q++) begin
      if (pass_wdata[q].kind != REMAP_RECORD) writes_records = 1'b0;
      if (pass_wdata[q].kind != REMAP_RECORD || pass_wdata[q].value != PID_NONE)
        writes_blank = 1'b0;
    end
  end

  a_table_length :
  assert property (@(posedge clk) desc_valid[TABLE_PORT] && table_last |->
      (table_empty ? table_beats[pass_buffer] == '0 && !table_beat :
      table_beat && beats_sent + 1'b1 == table_beats[pass_buffer]));

  a_pass_writes_records :
  assert property (@(posedge clk) pass_active && pass_we && pass_en != '0 |-> writes_records);

  a_poisoned_table_blank :
  assert property (@(posedge clk) table_beat && table_poisoned[pass_buffer] |-> table_data == '1);

  a_poisoned_buffer_blank :
  assert property (@(posedge clk) pass_active && pass_we && pass_en != '0 &&
      table_poisoned[pass_buffer] |-> writes_blank);

  c_poisoned_table :
  cover property (@(posedge clk) table_beat && desc_valid[TABLE_PORT] && table_last &&
      table_poisoned[pass_buffer]);

  // ===========================================================================
  // Image rows
  // ===========================================================================
  a_row_inside :
  assert property (@(posedge clk) writer_emit |-> writer_row <= writer_end_row);

  // ===========================================================================
  // Bursts
  // ===========================================================================
  for (genvar p = 0; p < LIMG_PORTS; p++) begin : g_port
    a_beat_room :
    assert property (@(posedge clk) beat_valid[p] || desc_valid[p] |-> space[p]);

    a_burst_shape :
    assert property (@(posedge clk) aw_valid[p] |->
        aw_addr[p][3:0] == 4'd0 && aw_len[p] < 8'(BURST_BEATS) &&
        int'(aw_addr[p][11:0]) + 16 * (int'(aw_len[p]) + 1) <= PAGE_BYTES);
  end

endmodule
