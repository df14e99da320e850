// =============================================================================
// usk_completion_chk.sv : record queue, label free and area checks
// =============================================================================

module usk_completion_chk
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 256,
    parameter int unsigned ECC_SOURCES = 2,
    parameter int unsigned C2_SLOTS    = 2,
    parameter int unsigned C2_W        = 1
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic            [ECC_SOURCES-1:0]              ecc_corr,
    input logic            [ECC_SOURCES-1:0]              ecc_uncorr,
    input logic            [ DONE_LANES-1:0]              done_valid,
    input logic                                           done_ready,
    input usk_done_t       [ DONE_LANES-1:0]              done_data,
    input logic                                           push_valid,
    input logic                                           push_ready,
    input usk_rec_entry_t                                 push_entry,
    input logic            [ DONE_LANES-1:0]              push_lane,
    input logic                                           rec_valid,
    input logic                                           rec_ready,
    input usk_rec_entry_t                                 rec_data,
    input logic            [ DONE_LANES-1:0]              free_valid,
    input logic                                           free_ready,
    input logic            [ DONE_LANES-1:0][LABEL_W-1:0] free_label,
    input logic            [ DONE_LANES-1:0]              limg_valid,
    input logic                                           limg_ready,
    input usk_remap_done_t [ DONE_LANES-1:0]              limg_data,
    input logic            [ DONE_LANES-1:0]              c2_drop,
    input logic            [ DONE_LANES-1:0]              c2_pushed,
    input logic                                           c2_complete,
    input logic            [   C2_SLOTS-1:0]              c2_full,
    input logic            [   C2_SLOTS-1:0]              c2_load,
    input logic                                           c2_read,
    input logic            [   C2_SLOTS-1:0][   C2_W-1:0] c2_entry,
    input logic                                           retire
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1) + 1;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned FG_W = 27;
  localparam int unsigned TALLY_W = 16;
  localparam int unsigned RECORDS_W = 24;
  localparam logic [SUM_W-1:0] TALLY_MAX = SUM_W'({TALLY_W{1'b1}});

  logic         [DONE_LANES-1:0] done_take;
  logic                          push_take;
  logic                          pop_take;
  logic         [DONE_LANES-1:0] free_take;
  logic         [DONE_LANES-1:0] limg_take;
  logic                          end_take;
  /* verilator lint_off UNUSEDSIGNAL */
  usk_end_rec_t                  end_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_take = done_valid & {DONE_LANES{done_ready}};
  assign push_take = push_valid && push_ready;
  assign pop_take  = rec_valid && rec_ready;
  assign free_take = free_valid & {DONE_LANES{free_ready}};
  assign limg_take = limg_valid & {DONE_LANES{limg_ready}};
  assign end_take  = done_take[0] && done_data[0].frame_end;
  assign end_rec   = push_entry.data;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_rec_stable :
  assert property (@(posedge clk) rec_valid && !rec_ready |=> rec_valid && $stable(rec_data))
  else $error("record changed while held");

  a_push_stable :
  assert property (@(posedge clk) push_valid && !push_ready |=> push_valid && $stable(push_entry))
  else $error("queue entry changed while held");

  // Lanes offered and not taken
  logic [DONE_LANES-1:0] done_held;
  logic [DONE_LANES-1:0] free_held;
  logic [DONE_LANES-1:0] limg_held;

  assign done_held = done_valid & ~done_take;
  assign free_held = free_valid & ~free_take;
  assign limg_held = limg_valid & ~limg_take;

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_lane_stable
    a_done_stable :
    assert property (@(posedge clk) done_held[l] |=> done_valid[l] && $stable(done_data[l]))
    else $error("done lane %0d changed while held", l);

    a_free_stable :
    assert property (@(posedge clk) free_held[l] |=> free_valid[l] && $stable(free_label[l]))
    else $error("free lane %0d changed while held", l);

    a_limg_stable :
    assert property (@(posedge clk) limg_held[l] |=> limg_valid[l] && $stable(limg_data[l]))
    else $error("label image entry lane %0d changed while held", l);
  end

  // ===========================================================================
  // Lane rules
  // ===========================================================================
  // Lane 0 leads on the done interface, and a frame end goes alone in lane 0
  // there and on the label-image entries.
  for (genvar l = 1; l < DONE_LANES; l++) begin : g_lane_rules
    a_done_lane_order :
    assert property (@(posedge clk) done_valid[l] |-> done_valid[0])
    else $error("done lane %0d valid without lane 0", l);

    a_done_end_alone :
    assert property (@(posedge clk)
        done_valid[l] |-> !done_data[l].frame_end && !(done_valid[0] && done_data[0].frame_end))
    else $error("frame end shares a done transfer with lane %0d", l);

    a_limg_end_alone :
    assert property (@(posedge clk)
        limg_valid[l] |-> !limg_data[l].frame_end && !(limg_valid[0] && limg_data[0].frame_end))
    else $error("frame end shares a label image transfer with lane %0d", l);

    for (genvar k = 0; k < l; k++) begin : g_pair
      a_done_labels_differ :
      assert property (@(posedge clk)
          done_valid[l] && done_valid[k] |-> done_data[l].label != done_data[k].label)
      else $error("done lanes %0d and %0d carry label %0d", k, l, done_data[l].label);

      a_free_labels_differ :
      assert property (@(posedge clk)
          free_valid[l] && free_valid[k] |-> free_label[l] != free_label[k])
      else $error("free lanes %0d and %0d carry label %0d", k, l, free_label[l]);
    end
  end

  // ===========================================================================
  // Stage slots
  // ===========================================================================
  for (genvar s = 0; s < C2_SLOTS; s++) begin : g_stage
    a_stage_load_empty :
    assert property (@(posedge clk) c2_load[s] |-> !c2_full[s])
    else $error("stage slot %0d loaded while full", s);

    // verilog_format: off
    a_stage_held :
    assert property (@(posedge clk)
        c2_full[s] && !(c2_complete && c2_read == 1'(s)) |=> c2_full[s] && $stable(c2_entry[s]))
    else $error("stage slot %0d changed while held", s);
    // verilog_format: on
  end

  a_stage_read :
  assert property (@(posedge clk) !c2_complete |=> $stable(c2_read))
  else $error("stage read pointer moved without a completion");

  a_retire :
  assert property (@(posedge clk) 1'b1 |=> retire == $past(c2_complete))
  else $error("retire flag does not follow the stage completion");

  // An entry reads the frame counts while the step of the one ahead is
  // still pending
  c_count_pending :
  cover property (@(posedge clk) retire && c2_full[c2_read]);

  // The skid buffer and the stage hold at most three entries, and done_ready
  // is high whenever they hold fewer
  localparam int unsigned HELD_MAX = 3;

  logic [2:0] held;
  logic       settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + 3'(|done_take) - 3'(c2_complete);
    end
    settled <= rst_n;
  end

  a_held_bound :
  assert property (@(posedge clk) held <= 3'(HELD_MAX))
  else $error("skid buffer and stage hold %0d entries", held);

  a_done_room :
  assert property (@(posedge clk) settled && held < 3'(HELD_MAX) |-> done_ready)
  else $error("done not ready with %0d entries held", held);

  // ===========================================================================
  // Record queue
  // ===========================================================================
  logic [FILL_W-1:0] fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else begin
      fill <= fill + FILL_W'(push_take) - FILL_W'(pop_take);
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) fill <= FILL_W'(QUEUE_DEPTH))
  else $error("record queue holds %0d entries", fill);

  // ===========================================================================
  // One free per completed label, after its record is queued
  // ===========================================================================
  logic [    LABELS-1:0] owed;
  logic [DONE_LANES-1:0] done_freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int l = 0; l < DONE_LANES; l++) begin
        if (free_take[l]) owed[free_label[l]] <= 1'b0;
      end
      for (int l = 0; l < DONE_LANES; l++) begin
        if (done_take[l] && !done_data[l].frame_end) owed[done_data[l].label] <= 1'b1;
      end
    end
  end

  // A label may finish again in the clock that frees it
  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      done_freed[l] = 1'b0;
      for (int k = 0; k < DONE_LANES; k++) begin
        if (free_take[k] && free_label[k] == done_data[l].label) done_freed[l] = 1'b1;
      end
    end
  end

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_free
    a_free_owed :
    assert property (@(posedge clk) free_take[l] |-> owed[free_label[l]])
    else $error("label %0d freed without a finished record", free_label[l]);

    a_done_not_owed :
    assert property (@(posedge clk)
        done_take[l] && !done_data[l].frame_end |-> !owed[done_data[l].label] || done_freed[l])
    else $error("label %0d finished twice without a free", done_data[l].label);

    a_free_after_push :
    assert property (@(posedge clk)
        free_take[l] |-> c2_drop[l] || c2_pushed[l] ||
        push_take && push_lane[l] && push_entry.kind == ENTRY_COMPONENT)
    else $error("label freed from lane %0d before its record entered the queue", l);
  end

  // ===========================================================================
  // Records of a frame
  // ===========================================================================
  // The frame end counts the component records queued for its slot, and the
  // kept roots of a label-image frame name their records in queue order.
  logic [SLOTS-1:0][RECORDS_W-1:0] queued_records;
  logic [SLOTS-1:0][    PID_W-1:0] index_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_records <= '0;
    end else if (push_take && push_entry.kind == ENTRY_COMPONENT) begin
      queued_records[push_entry.slot] <= queued_records[push_entry.slot] + RECORDS_W'(1);
    end else if (push_take && push_entry.kind == ENTRY_FRAME_END) begin
      queued_records[push_entry.slot] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_next <= '0;
    end else begin
      for (int l = 0; l < DONE_LANES; l++) begin
        if (limg_take[l] && limg_data[l].frame_end) begin
          index_next[limg_data[l].entry.slot] <= '0;
        end else if (limg_take[l] && limg_data[l].entry.value != PID_NONE) begin
          index_next[limg_data[l].entry.slot] <= limg_data[l].entry.value + PID_W'(1);
        end
      end
    end
  end

  // verilog_format: off
  a_frame_records :
  assert property (@(posedge clk)
      push_take && push_entry.kind == ENTRY_FRAME_END |->
      end_rec.records == queued_records[push_entry.slot])
  else $error("frame end counts %0d records, %0d were queued",
              $sampled(end_rec.records), $sampled(queued_records[push_entry.slot]));
  // verilog_format: on

  // A kept root's remap entry names the place its record took in the queue,
  // counted per slot, and a dropped root's entry names no record. The entry
  // and the push can go in either order, so each lane keeps whichever came
  // first until its transfer completes.
  logic [DONE_LANES-1:0]            lane_pushed;
  logic [DONE_LANES-1:0][PID_W-1:0] lane_index;
  logic [DONE_LANES-1:0]            lane_sent;
  logic [DONE_LANES-1:0][PID_W-1:0] lane_value;
  logic [DONE_LANES-1:0]            push_here;
  logic [DONE_LANES-1:0]            sent_here;
  logic [DONE_LANES-1:0]            index_known;
  logic [DONE_LANES-1:0][PID_W-1:0] index_now;
  logic [DONE_LANES-1:0]            value_known;
  logic [DONE_LANES-1:0][PID_W-1:0] value_now;

  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      push_here[l]   = push_take && push_entry.kind == ENTRY_COMPONENT && push_lane[l];
      sent_here[l]   = limg_take[l] && !limg_data[l].frame_end;
      index_known[l] = lane_pushed[l] || push_here[l];
      index_now[l]   = lane_pushed[l] ? lane_index[l] : PID_W'(queued_records[push_entry.slot]);
      value_known[l] = lane_sent[l] || sent_here[l];
      value_now[l]   = lane_sent[l] ? lane_value[l] : limg_data[l].entry.value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || c2_complete) begin
      lane_pushed <= '0;
      lane_sent   <= '0;
    end else begin
      lane_pushed <= lane_pushed | push_here;
      lane_sent   <= lane_sent | sent_here;
    end
    for (int l = 0; l < DONE_LANES; l++) begin
      if (push_here[l]) lane_index[l] <= PID_W'(queued_records[push_entry.slot]);
      if (sent_here[l]) lane_value[l] <= limg_data[l].entry.value;
    end
  end

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_remap
    // verilog_format: off
    a_remap_index :
    assert property (@(posedge clk)
        index_known[l] && value_known[l] && !(lane_pushed[l] && lane_sent[l]) |->
        value_now[l] == index_now[l])
    else $error("lane %0d root names record %0d, its record is number %0d of its frame",
                l, $sampled(value_now[l]), $sampled(index_now[l]));

    a_remap_dropped :
    assert property (@(posedge clk)
        sent_here[l] && c2_drop[l] |-> limg_data[l].entry.value == PID_NONE)
    else $error("lane %0d dropped root names record %0d", l,
                $sampled(limg_data[l].entry.value));
    // verilog_format: on
  end

  // Lane 1 of a transfer follows lane 0 of the same slot
  for (genvar l = 0; l < DONE_LANES; l++) begin : g_index
    logic [PID_W-1:0] index_floor;
    logic             index_ok;

    always_comb begin
      index_floor = index_next[limg_data[l].entry.slot];
      for (int k = 0; k < l; k++) begin
        if (limg_take[k] && !limg_data[k].frame_end && limg_data[k].entry.value != PID_NONE &&
            limg_data[k].entry.slot == limg_data[l].entry.slot) begin
          index_floor = limg_data[k].entry.value + PID_W'(1);
        end
      end
      index_ok = limg_data[l].entry.value >= index_floor;
    end

    // verilog_format: off
    a_index_order :
    assert property (@(posedge clk)
        limg_take[l] && !limg_data[l].frame_end && limg_data[l].entry.value != PID_NONE |->
        index_ok)
    else $error("slot %0d root names record %0d after record %0d",
                $sampled(limg_data[l].entry.slot), $sampled(limg_data[l].entry.value),
                $sampled(index_floor) - PID_W'(1));
    // verilog_format: on
  end

  // ===========================================================================
  // Poisoned frames
  // ===========================================================================
  // A frame with any poisoned record, kept or dropped, marks its remap frame
  // end and never reports its label image valid
  logic              [SLOTS-1:0] poison_seen;
  logic              [SLOTS-1:0] poison_at_end;
  // Only the label image bit is read
  /* verilator lint_off UNUSEDSIGNAL */
  usk_frame_status_t             end_status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign end_status = end_rec.status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_seen   <= '0;
      poison_at_end <= '0;
    end else if (end_take) begin
      poison_seen[done_data[0].slot]   <= 1'b0;
      poison_at_end[done_data[0].slot] <= poison_seen[done_data[0].slot];
    end else begin
      for (int l = 0; l < DONE_LANES; l++) begin
        if (done_take[l] && done_data[l].poison) poison_seen[done_data[l].slot] <= 1'b1;
      end
    end
  end

  // verilog_format: off
  a_limg_poisoned :
  assert property (@(posedge clk)
      limg_take[0] && limg_data[0].frame_end |->
      limg_data[0].poisoned == poison_at_end[limg_data[0].entry.slot])
  else $error("slot %0d remap frame end poisoned %0b, its frame had poisoned records %0b",
              $sampled(limg_data[0].entry.slot), $sampled(limg_data[0].poisoned),
              $sampled(poison_at_end[limg_data[0].entry.slot]));

  a_poisoned_limg_invalid :
  assert property (@(posedge clk)
      push_take && push_entry.kind == ENTRY_FRAME_END && poison_at_end[push_entry.slot] |->
      !end_status.label_image_valid)
  else $error("slot %0d frame with a poisoned record reports its label image valid",
              $sampled(push_entry.slot));
  // verilog_format: on

  c_poisoned_limg_end :
  cover property (@(posedge clk) limg_take[0] && limg_data[0].frame_end && limg_data[0].poisoned);

  // ===========================================================================
  // Area sum at every frame end
  // ===========================================================================
  // Record areas, filtered areas and unlabeled pixels must add up to fg_pixels
  logic [SLOTS-1:0][SUM_W-1:0] area_sum;
  logic [SLOTS-1:0][SUM_W-1:0] area_next;
  logic [SLOTS-1:0][SUM_W-1:0] fg_expected;

  always_comb begin
    area_next = area_sum;
    for (int l = 0; l < DONE_LANES; l++) begin
      if (done_take[l] && !done_data[l].frame_end) begin
        area_next[done_data[l].slot] = area_next[done_data[l].slot] + done_data[l].feat.area;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      area_sum    <= '0;
      fg_expected <= '0;
    end else if (end_take) begin
      area_sum[done_data[0].slot] <= '0;
      fg_expected[done_data[0].slot] <= area_sum[done_data[0].slot] +
          {{(SUM_W - AREA_W) {1'b0}}, done_data[0].end_info.unlabeled};
    end else begin
      area_sum <= area_next;
    end
  end

  // verilog_format: off
  a_area_sum :
  assert property (@(posedge clk)
      push_take && push_entry.kind == ENTRY_FRAME_END |->
      end_rec.fg_pixels == fg_expected[push_entry.slot][FG_W-1:0])
  else $error("frame end fg_pixels %0d, records and unlabeled add to %0d",
              $sampled(end_rec.fg_pixels), $sampled(fg_expected[push_entry.slot]));
  // verilog_format: on

  // ===========================================================================
  // ECC counts at every frame end
  // ===========================================================================
  // Events up to the cycle before a frame end is taken belong to that frame end
  logic [SUM_W-1:0]              corr_run;
  logic [SUM_W-1:0]              uncorr_run;
  logic [SUM_W-1:0]              corr_next;
  logic [SUM_W-1:0]              uncorr_next;
  logic [SLOTS-1:0][TALLY_W-1:0] corr_expected;
  logic [SLOTS-1:0][TALLY_W-1:0] uncorr_expected;

  assign corr_next   = corr_run + SUM_W'($countones(ecc_corr));
  assign uncorr_next = uncorr_run + SUM_W'($countones(ecc_uncorr));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_run        <= '0;
      uncorr_run      <= '0;
      corr_expected   <= '0;
      uncorr_expected <= '0;
    end else if (end_take) begin
      corr_expected[done_data[0].slot]   <= corr_run[TALLY_W-1:0];
      uncorr_expected[done_data[0].slot] <= uncorr_run[TALLY_W-1:0];
      corr_run                           <= SUM_W'($countones(ecc_corr));
      uncorr_run                         <= SUM_W'($countones(ecc_uncorr));
    end else begin
      corr_run   <= corr_next > TALLY_MAX ? TALLY_MAX : corr_next;
      uncorr_run <= uncorr_next > TALLY_MAX ? TALLY_MAX : uncorr_next;
    end
  end

  // verilog_format: off
  a_ecc_counts :
  assert property (@(posedge clk)
      push_take && push_entry.kind == ENTRY_FRAME_END |->
      end_rec.ecc_corrected == corr_expected[push_entry.slot] &&
      end_rec.ecc_uncorrected == uncorr_expected[push_entry.slot])
  else $error("frame end ECC counts %0d/%0d, expected %0d/%0d",
              $sampled(end_rec.ecc_corrected), $sampled(end_rec.ecc_uncorrected),
              $sampled(corr_expected[push_entry.slot]),
              $sampled(uncorr_expected[push_entry.slot]));
  // verilog_format: on

endmodule
