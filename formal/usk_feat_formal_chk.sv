// =============================================================================
// usk_feat_formal_chk.sv : one record per component and area-sum checks
// =============================================================================

module usk_feat_formal_chk
  import usk_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         featop_valid,
    input logic                                         featop_ready,
    input usk_featop_t                                  featop_data,
    input logic           [DONE_LANES-1:0]              done_take,
    input usk_done_t      [DONE_LANES-1:0]              done_data,
    input logic                                         rec_take,
    input usk_rec_entry_t                               rec_data,
    input logic           [DONE_LANES-1:0]              free_valid,
    input logic                                         free_ready,
    input logic           [DONE_LANES-1:0][LABEL_W-1:0] free_label
);

  localparam int unsigned SUM_W = F_AREA_W;
  localparam int unsigned TOTAL_W = LABEL_W + 8;

  logic [    LABELS-1:0]              owed;
  logic [    LABELS-1:0]              owed_here;
  logic [    LABELS-1:0]              recorded;
  logic [    LABELS-1:0]              open;
  logic [    SLOT_W-1:0]              frame            [LABELS];
  logic [    SLOT_W-1:0]              owed_slot        [LABELS];
  logic [     SUM_W-1:0]              label_area       [LABELS];
  logic [     SUM_W-1:0]              close_area       [LABELS];
  logic [     SLOTS-1:0]              ended;
  logic [     SLOTS-1:0][  SUM_W-1:0] counted;
  logic [     SLOTS-1:0][  SUM_W-1:0] live_area;
  logic [     SLOTS-1:0][  SUM_W-1:0] owed_area;
  logic [     SLOTS-1:0][  SUM_W-1:0] expect_area;
  logic [     SLOTS-1:0][TOTAL_W-1:0] expect_count;
  logic [     SLOTS-1:0][ AREA_W-1:0] expect_unlabeled;
  logic [     SLOTS-1:0][  SUM_W-1:0] done_area;
  logic [     SLOTS-1:0][  SUM_W-1:0] queue_area;
  logic [     SLOTS-1:0][TOTAL_W-1:0] queue_count;
  logic                               rec_component;
  logic                               rec_end;
  logic [          26:0]              rec_filtered;
  logic                               featop_take;
  logic [DONE_LANES-1:0]              free_take;
  logic [    LABELS-1:0]              rules_open;
  logic [    LABELS-1:0][ SLOT_W-1:0] rules_frame;
  logic [    LABELS-1:0]              rules_closed;

  assign featop_take = featop_valid && featop_ready;
  assign free_take   = free_valid & {DONE_LANES{free_ready}};

  // ===========================================================================
  // Reference closes, records and areas
  // ===========================================================================
  usk_feat_track #(
      .SUM_W  (SUM_W),
      .TOTAL_W(TOTAL_W)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .featop_take     (featop_take),
      .featop_data     (featop_data),
      .done_take       (done_take),
      .done_data       (done_data),
      .rec_take        (rec_take),
      .rec_data        (rec_data),
      .free_take       (free_take),
      .free_label      (free_label),
      .owed            (owed),
      .owed_here       (owed_here),
      .recorded        (recorded),
      .open            (open),
      .frame           (frame),
      .owed_slot       (owed_slot),
      .label_area      (label_area),
      .close_area      (close_area),
      .ended           (ended),
      .counted         (counted),
      .live_area       (live_area),
      .owed_area       (owed_area),
      .expect_area     (expect_area),
      .expect_count    (expect_count),
      .expect_unlabeled(expect_unlabeled),
      .done_area       (done_area),
      .queue_area      (queue_area),
      .queue_count     (queue_count),
      .rec_component   (rec_component),
      .rec_end         (rec_end),
      .rec_filtered    (rec_filtered)
  );

  // Label states of the stream rules, to compare with the reference
  usk_feat_rules #(
      .CHECK("none")
  ) u_rules (
      .clk         (clk),
      .rst_n       (rst_n),
      .featop_valid(featop_valid),
      .featop_ready(featop_ready),
      .featop_data (featop_data),
      .free_valid  (free_valid),
      .free_ready  (free_ready),
      .free_label  (free_label),
      .open        (rules_open),
      .frame       (rules_frame),
      .closed      (rules_closed)
  );

  // ===========================================================================
  // Frame ends in flight
  // ===========================================================================
  // A slot is named again only after the record of its last frame end has
  // left the completion, which the proof takes as given
  logic [SLOTS-1:0] end_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending <= '0;
    end else begin
      if (featop_take && featop_data.frame_end_valid)
        end_pending[featop_data.frame_end.slot] <= 1'b1;
      if (rec_end) end_pending[rec_data.slot] <= 1'b0;
    end
  end

  logic slot_reused;

  always_comb begin
    slot_reused = 1'b0;
    for (int i = 0; i < FEAT_ADD_LANES; i++) begin
      if (featop_data.add_valid[i] && featop_data.add[i].fresh &&
          end_pending[featop_data.add[i].slot]) begin
        slot_reused = 1'b1;
      end
    end
    if (featop_data.frame_end_valid && end_pending[featop_data.frame_end.slot]) slot_reused = 1'b1;
  end

  // ===========================================================================
  // Sums over labels
  // ===========================================================================
  // A loop over every label is too slow for every cycle, so these are
  // checked at frame ends only
  function automatic logic [SUM_W-1:0] live_sum(input logic [SLOT_W-1:0] slot);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < LABELS; l++) begin
      if (open[l] && frame[l] == slot) sum = sum + label_area[l];
    end
    return sum;
  endfunction

  function automatic logic [SUM_W-1:0] owed_sum(input logic [SLOT_W-1:0] slot);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < LABELS; l++) begin
      if (owed[l] && owed_slot[l] == slot) sum = sum + close_area[l];
    end
    return sum;
  endfunction

  function automatic logic open_in(input logic [SLOT_W-1:0] slot);
    logic any;
    any = 1'b0;
    for (int l = 0; l < LABELS; l++) begin
      if (open[l] && frame[l] == slot) any = 1'b1;
    end
    return any;
  endfunction

  function automatic logic frames_differ();
    logic any;
    any = 1'b0;
    for (int l = 0; l < LABELS; l++) begin
      if (open[l] && frame[l] != rules_frame[l]) any = 1'b1;
    end
    return any;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  a_slot_free :
  assert property (featop_valid |-> !slot_reused)
  else $error("usk_feat: slot named again before its frame end record left");

  // Lane 1 carries a done only beside one in lane 0, and a frame end goes
  // alone in lane 0
  p_done_lanes :
  assert property (done_take[1] |->
                   done_take[0] && !done_data[0].frame_end && !done_data[1].frame_end)
  else $error("usk_feat: done lanes out of order, or a frame end beside another done");

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_done
    logic twice;

    assign twice = l == 1 && done_take[0] && !done_data[0].frame_end &&
        done_data[0].label == done_data[l].label;

    p_done_owed :
    assert property (done_take[l] && !done_data[l].frame_end |-> owed[done_data[l].label] && !twice)
    else $error("usk_feat: record without a close, or a second record");

    p_done_slot :
    assert property (done_take[l] && !done_data[l].frame_end |->
                     done_data[l].slot == owed_slot[done_data[l].label])
    else $error("usk_feat: record in another slot than its close");

    p_done_area_label :
    assert property (done_take[l] && !done_data[l].frame_end |->
                     done_data[l].feat.area == close_area[done_data[l].label])
    else $error("usk_feat: record area differs from the areas of its runs");

    p_free_recorded :
    assert property (free_take[l] |-> recorded[free_label[l]])
    else $error("usk_feat: label freed before its record");
  end

  p_done_all :
  assert property (done_take[0] && done_data[0].frame_end |-> owed_here == '0)
  else $error("usk_feat: frame end before the records of its closed components");

  p_done_ended :
  assert property (done_take[0] && done_data[0].frame_end |-> ended[done_data[0].slot])
  else $error("usk_feat: frame end record without a frame end");

  p_done_unlabeled :
  assert property (done_take[0] && done_data[0].frame_end |->
                   done_data[0].end_info.unlabeled == expect_unlabeled[done_data[0].slot])
  else $error("usk_feat: unlabeled count changed on the way");

  p_ended_pending :
  assert property ((ended & ~end_pending) == '0)
  else $error("usk_feat: frame end record left before the frame end reached the completion");

  p_done_area :
  assert property (done_take[0] && done_data[0].frame_end |->
                   done_area[done_data[0].slot] == expect_area[done_data[0].slot])
  else $error("usk_feat: record areas differ from the run areas");

  p_queue_area :
  assert property (rec_end && rec_filtered == '0 |->
                   queue_area[rec_data.slot] == expect_area[rec_data.slot])
  else $error("usk_feat: queued record areas differ from the run areas");

  p_queue_count :
  assert property (rec_end |-> queue_count[rec_data.slot] + TOTAL_W'(rec_filtered) ==
                   expect_count[rec_data.slot])
  else $error("usk_feat: queued and filtered records differ from the closes");

  // Helper invariants of the induction
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    h_area_sum :
    assert property ((ended[s] ? expect_area[s] : counted[s]) ==
                     live_area[s] + owed_area[s] + done_area[s])
    else $error("usk_feat: slot %0d areas do not add up to its pixels", s);

    h_ended_counted :
    assert property (!ended[s] || counted[s] == '0)
    else $error("usk_feat: slot %0d counts pixels after its frame end", s);
  end

  h_live_sum :
  assert property (featop_take && featop_data.frame_end_valid |->
                   live_area[featop_data.frame_end.slot] == live_sum(
      featop_data.frame_end.slot
  ))
  else $error("usk_feat: open label areas differ from their sum");

  h_owed_sum :
  assert property (done_take[0] && done_data[0].frame_end |->
                   owed_area[done_data[0].slot] == owed_sum(
      done_data[0].slot
  ))
  else $error("usk_feat: closed label areas differ from their sum");

  h_ended_open :
  assert property (done_take[0] && done_data[0].frame_end |-> !open_in(done_data[0].slot))
  else $error("usk_feat: label open in a frame that has ended");

  h_rules_frame :
  assert property (done_take[0] && done_data[0].frame_end |-> !frames_differ())
  else $error("usk_feat: label slots differ from those of the stream rules");

  h_rules_open :
  assert property (open == rules_open)
  else $error("usk_feat: open labels differ from those of the stream rules");

  h_rules_closed :
  assert property ((owed | recorded) == rules_closed)
  else $error("usk_feat: closed labels differ from those of the stream rules");

  h_closed_open :
  assert property ((rules_open & rules_closed) == '0)
  else $error("usk_feat: label both open and closed");

  h_owed_recorded :
  assert property ((owed & recorded) == '0)
  else $error("usk_feat: label both waiting for its record and recorded");

endmodule
