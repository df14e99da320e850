// =============================================================================
// usk_label_step.sv : sweep step plan of both lanes over the window
// =============================================================================

module usk_label_step
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    // Head events and the window
    input  logic           [ LAB_LANES-1:0]                 event_valid,
    input  usk_lab_event_t [ LAB_LANES-1:0]                 event_data,
    input  logic           [LAB_WINDOW-1:0]                 slot_valid,
    input  logic           [LAB_WINDOW-1:0]                 live,
    // Compares registered in the cycle before
    input  logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] left,
    input  logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] right,
    input  logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] covers,
    input  logic           [ LAB_LANES-1:0][LAB_WINDOW-1:0] beyond,
    input  logic           [LAB_WINDOW-1:0]                 exists,
    input  logic           [           3:0]                 left_equal,
    input  logic           [LAB_WINDOW-1:0]                 scan_ok,
    // Row and running-label state
    input  logic                                            cur_first,
    input  logic                                            running_live,
    input  logic                                            piece_taken,
    // Free labels and holds
    input  logic           [           4:0]                 alloc_count,
    input  logic           [           1:0]                 take_q,
    input  logic                                            alloc_dry,
    input  logic                                            sweeping,
    input  logic                                            go,
    input  logic                                            merge_hold,
    // Steps of this cycle
    output logic           [           1:0]                 takes,
    output logic           [           1:0]                 passes_total,
    output logic           [LAB_WINDOW-1:0]                 touch0,
    output logic           [LAB_WINDOW-1:0]                 touch1,
    output logic           [ LAB_LANES-1:0]                 lane_done,
    output logic           [ LAB_LANES-1:0]                 lane_work,
    output logic                                            lane1_cont,
    output logic                                            got0,
    output logic                                            got1,
    output logic                                            taken_next
);

  localparam int unsigned WINDOW = LAB_WINDOW;

  // ===========================================================================
  // Window walk
  // ===========================================================================
  // One lane's walk along the upper window. The lane touches, passes or
  // stops at each slot in order, and stops before a touch that could make a
  // third merge in the clock.
  typedef struct packed {
    logic              done;
    logic [WINDOW-1:0] touch;
    logic [1:0]        next;
    logic [1:0]        passes;
    logic [1:0]        merges;
    logic              group;
  } walk_t;

  function automatic walk_t walk(
      input logic [WINDOW-1:0] valid, input logic [WINDOW-1:0] present,
      input logic [WINDOW-1:0] rooted, input logic [WINDOW-1:0] prior,
      input logic [WINDOW-1:0] is_left, input logic [WINDOW-1:0] is_right,
      input logic [WINDOW-1:0] is_covered, input logic [WINDOW-1:0] is_beyond, input logic group,
      input logic [1:0] start, input logic [1:0] passes, input logic [1:0] merges);
    walk_t result;
    logic  stop;
    logic  grows;
    result = '{done: 1'b0, touch: '0, next: start, passes: passes, merges: merges, group: group};
    stop   = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (!result.done && !stop && (2'(slot) == result.next)) begin
        grows = result.group && rooted[slot] && !prior[slot];
        if (!present[slot]) begin
          result.done = 1'b1;
        end else if (!valid[slot]) begin
          stop = 1'b1;
        end else if (is_left[slot]) begin
          if (result.passes == 2'd2) begin
            stop = 1'b1;
          end else begin
            result.passes = result.passes + 2'd1;
            result.next   = 2'(slot + 1);
          end
        end else if (is_right[slot]) begin
          result.done = 1'b1;
        end else if ((is_covered[slot] && (result.passes == 2'd2)) ||
                     ((result.merges == 2'd2) && grows)) begin
          stop = 1'b1;
        end else begin
          result.touch[slot] = 1'b1;
          result.merges      = result.merges + 2'(grows);
          result.group       = result.group || rooted[slot];
          if (is_covered[slot]) begin
            result.passes = result.passes + 2'd1;
            result.next   = 2'(slot + 1);
          end
          if (is_beyond[slot]) result.done = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Step plan
  // ===========================================================================
  // Upper runs that the scan has passed leave first. Lane 0 then takes the
  // head event, and lane 1 the next one once the head is gone. A row-end
  // marker retires every upper run left, two per clock.
  logic  [4:0] avail;
  logic        lane0_piece;
  logic        lane0_end;
  logic        pop0;
  logic        lane1_go;
  logic        lane1_piece;
  logic        lane1_end;
  logic        pop1;
  logic        hold;
  logic        group_a;
  logic        group_b;
  logic        need0;
  logic        need1;
  walk_t       walk0;
  // The merge count after lane 1 is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t       walk1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [1:0] pre_passes;

  always_comb begin
    logic  [1:0] pass0;
    logic  [1:0] next0;
    logic  [1:0] pass1;
    logic  [1:0] next1;
    logic        done0;
    logic        done1;
    walk_t       first_walk;

    avail      = alloc_count - 5'(take_q);

    // Scan and first-row passes
    pre_passes = 2'd0;
    for (int slot = 0; slot < 2; slot++) begin
      if ((2'(slot) == pre_passes) && slot_valid[slot] && (cur_first || scan_ok[slot])) begin
        pre_passes = pre_passes + 2'd1;
      end
    end

    // Lane 0
    lane0_piece = event_valid[0] && event_data[0].has_piece && !piece_taken;
    lane0_end = event_data[0].has_marker && event_data[0].row_end;
    first_walk = '{
        done: 1'b1,
        touch: '0,
        next: pre_passes,
        passes: pre_passes,
        merges: 2'd0,
        group: lane0_piece && running_live
    };
    walk0 = first_walk;
    if (lane0_piece && !cur_first) begin
      walk0 = walk(
        slot_valid,
        exists,
        live,
        '0,
        left[0],
        right[0],
        covers[0],
        beyond[0],
        first_walk.group,
        pre_passes,
        pre_passes,
        2'd0
      );
    end
    done0  = !lane0_piece || walk0.done;
    touch0 = lane0_piece ? walk0.touch : '0;
    pass0  = walk0.passes;
    next0  = walk0.next;

    // A row-end marker waits for every upper run
    if (event_valid[0] && done0 && lane0_end) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if ((2'(slot) == next0) && slot_valid[slot] && (pass0 != 2'd2)) begin
          pass0 = pass0 + 2'd1;
          next0 = next0 + 2'd1;
        end
      end
    end
    pop0 = event_valid[0] && done0 && (!lane0_end || left_equal[pass0]);
    group_a = walk0.group;
    need0 = lane0_piece && done0 && !group_a;
    got0 = need0 && (avail != 5'd0);
    hold = need0 && !got0 && !alloc_dry;

    // Lane 1, for an event after the head. A continuation of a run that has
    // no label yet waits a clock, so its label is allocated only once.
    lane1_piece = event_data[1].has_piece;
    lane1_cont = lane1_piece && !event_data[1].piece.head;
    lane1_end = event_data[1].has_marker && event_data[1].row_end;
    lane1_go = pop0 && !lane0_end && event_valid[1] &&
        (!lane1_cont || cur_first || group_a || (!lane0_piece && running_live));
    walk1 = '{
        done: 1'b1,
        touch: '0,
        next: next0,
        passes: pass0,
        merges: walk0.merges,
        group: lane1_cont && (lane0_piece ? group_a : running_live)
    };
    if (lane1_go && lane1_piece && !cur_first) begin
      walk1 = walk(
        slot_valid,
        exists,
        live,
        touch0,
        left[1],
        right[1],
        covers[1],
        beyond[1],
        walk1.group,
        next0,
        pass0,
        walk0.merges
      );
    end
    done1  = !lane1_piece || walk1.done;
    touch1 = (lane1_go && lane1_piece) ? walk1.touch : '0;
    pass1  = walk1.passes;
    next1  = walk1.next;
    if (lane1_go && done1 && lane1_end) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if ((2'(slot) == next1) && slot_valid[slot] && (pass1 != 2'd2)) begin
          pass1 = pass1 + 2'd1;
          next1 = next1 + 2'd1;
        end
      end
    end
    group_b = walk1.group;
    need1   = lane1_go && lane1_piece && done1 && !lane1_cont && !group_b;
    got1    = need1 && (avail > 5'(got0));

    // A lane-1 label that cannot be allocated now waits for the next clock
    if (need1 && !got1) begin
      lane1_go = 1'b0;
      touch1   = '0;
      done1    = 1'b0;
      pass1    = pass0;
    end
    pop1       = lane1_go && done1 && (!lane1_end || left_equal[pass1]);
    taken_next = 1'b0;
    if (lane1_go && lane1_piece && done1 && !pop1) taken_next = 1'b1;
    else if (!pop0 && lane0_piece && done0) taken_next = 1'b1;
    else if (!pop0) taken_next = piece_taken;

    passes_total = lane1_go ? pass1 : pass0;
    takes        = 2'(pop0) + 2'(pop1);
    lane_done[0] = lane0_piece && done0;
    lane_done[1] = lane1_go && lane1_piece && done1;
    lane_work[0] = lane0_piece;
    lane_work[1] = lane1_go && lane1_piece;

    if (!sweeping || !go || hold || merge_hold) begin
      takes        = 2'd0;
      passes_total = 2'd0;
      touch0       = '0;
      touch1       = '0;
      lane_done    = '0;
      lane_work    = '0;
      got0         = 1'b0;
      got1         = 1'b0;
      lane1_go     = 1'b0;
      taken_next   = piece_taken;
    end
  end

endmodule
