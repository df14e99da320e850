// =============================================================================
// usk_feat_dispatch.sv : operations in order into the bank queues
// =============================================================================

module usk_feat_dispatch
  import usk_pkg::*;
  import usk_feat_pkg::*;
#(
    parameter int unsigned DONE_DEPTH = 8,
    parameter int unsigned LINK_DEPTH = 8
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               list_valid,
    output logic                                               list_ready,
    input  usk_fop_t      [   OP_SLOTS-1:0]                    list_ops,
    input  logic          [   OP_SLOTS-1:0]                    list_mask,
    input  logic          [   OP_SLOTS-1:0]                    list_first,
    input  logic          [   OP_SLOTS-1:0]                    list_second,
    input  usk_fop_t      [            1:0]                    list_front,
    input  usk_fop_end_t                                       list_end,
    input  usk_rob_list_t                                      list_rob,
    input  logic                                               list_open,
    input  logic          [      BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count,
    input  logic                                               idle,
    output logic          [  LANES_UPD-1:0]                    push_valid,
    output usk_fop_t      [  LANES_UPD-1:0]                    push_op,
    output logic                                               end_valid,
    output usk_fop_end_t                                       end_info,
    output logic          [ROB_ALLOC_W-1:0]                    rob_alloc,
    output usk_rob_list_t                                      rob_list,
    output logic                                               open_load,
    output logic          [            1:0]                    acc_sent,
    output logic                                               flush_sent,
    output logic          [    VALUE_W-1:0]                    flush_value,
    input  logic          [      ROB_W-1:0]                    rob_tail,
    input  logic          [        ROB_W:0]                    rob_free,
    input  logic          [ DONE_POP_W-1:0]                    done_pop,
    input  logic          [            1:0]                    link_release,
    input  logic          [     VALUES-1:0]                    value_release,
    output logic          [     VALUES-1:0]                    value_alloc
);

  localparam int unsigned DONE_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned LINK_W = $clog2(LINK_DEPTH + 1);

  // ===========================================================================
  // Head transfer
  // ===========================================================================
  logic                         head_valid;
  usk_fop_t     [ OP_SLOTS-1:0] head_ops;
  usk_fop_end_t                 head_end;
  logic         [ OP_SLOTS-1:0] head_pending;
  logic         [ OP_SLOTS-1:0] first_onehot;
  logic         [ OP_SLOTS-1:0] rest;
  logic         [ OP_SLOTS-1:0] second_onehot;
  logic         [ OP_SLOTS-1:0] taken;
  logic                         head_done;
  usk_fop_t     [LANES_UPD-1:0] head_op;
  logic         [LANES_UPD-1:0] head_present;
  usk_fop_t     [LANES_UPD-1:0] op;
  logic         [LANES_UPD-1:0] present;
  logic                         list_room;
  logic                         list_direct;
  logic                         list_offer;
  logic         [ OP_SLOTS-1:0] list_take;

  assign first_onehot  = head_pending & (~head_pending + OP_SLOTS'(1));
  assign rest          = head_pending & ~first_onehot;
  assign second_onehot = rest & (~rest + OP_SLOTS'(1));

  // The next transfer feeds both lanes when the head is empty, and lane 1
  // when the head holds only one operation, so that odd transfers leave no
  // lane idle. It enters the head in that cycle, as it would without these
  // takes, with what was dispatched cleared.
  assign list_room     = rob_free >= (ROB_W + 1)'(list_rob.count);
  assign list_direct   = !head_valid && list_valid && list_room;
  assign list_offer    = head_valid && !(|rest) && list_valid && (|list_mask) && list_room;

  // The delta stage hands over the first two operations of the transfer
  // already picked
  function automatic usk_fop_t from_list(input usk_fop_t picked);
    usk_fop_t placed;
    placed         = picked;
    placed.ctl.rob = picked.ctl.rob + rob_tail;
    return placed;
  endfunction

  always_comb begin
    head_op = '0;
    for (int i = 0; i < OP_SLOTS; i++) begin
      if (first_onehot[i]) head_op[0] = head_ops[i];
      if (second_onehot[i]) head_op[1] = head_ops[i];
    end
    head_present = {|rest, |head_pending} & {LANES_UPD{head_valid}};
  end

  always_comb begin
    op      = head_op;
    present = head_present;
    if (list_direct) begin
      op[0]   = from_list(list_front[0]);
      op[1]   = from_list(list_front[1]);
      present = {|list_second, |list_mask};
    end else if (list_offer) begin
      op[1]      = from_list(list_front[0]);
      present[1] = 1'b1;
    end
  end

  // ===========================================================================
  // Resources each operation needs
  // ===========================================================================
  logic [LANES_UPD-1:0] is_end;
  logic [LANES_UPD-1:0] is_close;
  logic [LANES_UPD-1:0] needs_value;
  logic [LANES_UPD-1:0] needs_link;
  logic [   DONE_W-1:0] done_used;
  logic [   LINK_W-1:0] link_used;
  logic [   VALUES-1:0] value_busy;
  logic [  VALUE_W-1:0] value_next;
  logic [  VALUE_W-1:0] value_last;
  logic [  VALUE_W-1:0] value_second;
  logic [   DONE_W-1:0] done_room;
  logic [   LINK_W-1:0] link_room;

  // Only the control word matters
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_needs_value(input usk_fop_ctl_t ctl);
    return ctl.kind == OP_LOSER || ctl.flush;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      is_end[l]      = op[l].ctl.kind == OP_END;
      is_close[l]    = op[l].ctl.kind == OP_CLOSE;
      needs_value[l] = op_needs_value(op[l].ctl);
      needs_link[l]  = LABEL_IMAGE && op_links(op[l].ctl);
    end
  end

  assign done_room    = DONE_W'(DONE_DEPTH) - done_used;
  assign link_room    = LINK_W'(LINK_DEPTH) - link_used;
  assign value_second = value_next + VALUE_W'(1);

  // ===========================================================================
  // Dispatch of the first two pending operations
  // ===========================================================================
  // A frame end waits until every earlier operation has left the lanes, so
  // its done follows every close of the frame and its image end every run.
  // The head's own pair is checked apart from the pair that takes operations
  // of the next transfer, which keeps that transfer's operations off the
  // path to its own ready.
  logic [LANES_UPD-1:0] head_fits;
  logic [LANES_UPD-1:0] head_go;
  logic [LANES_UPD-1:0] fits;
  logic [LANES_UPD-1:0] go;

  // Room for a pair in lane order
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LANES_UPD-1:0] pair_fits(
      input usk_fop_ctl_t first, input usk_fop_ctl_t second,
      input logic [BANKS-1:0][QUEUE_COUNT_W-1:0] counts, input logic lanes_idle,
      input logic [DONE_W-1:0] done_free, input logic [LINK_W-1:0] link_free,
      input logic [VALUES-1:0] busy, input logic [VALUE_W-1:0] next_value);
    logic [LANES_UPD-1:0] result;
    logic [   BANK_W-1:0] bank0;
    logic [   BANK_W-1:0] bank1;
    logic                 end0;
    logic                 end1;
    logic                 close0;
    logic                 close1;
    logic                 value0;
    logic                 value1;
    logic                 link0;
    logic                 link1;
    bank0  = first.label[BANK_W-1:0];
    bank1  = second.label[BANK_W-1:0];
    end0   = first.kind == OP_END;
    end1   = second.kind == OP_END;
    close0 = first.kind == OP_CLOSE;
    close1 = second.kind == OP_CLOSE;
    value0 = op_needs_value(first);
    value1 = op_needs_value(second);
    link0  = LABEL_IMAGE && op_links(first);
    link1  = LABEL_IMAGE && op_links(second);
    if (end0) begin
      result[0] = lanes_idle && done_free != '0;
    end else begin
      result[0] = counts[bank0] < QUEUE_COUNT_W'(QUEUE_DEPTH) &&
          (!close0 || done_free != '0) && (!value0 || !busy[next_value]) &&
          (!link0 || link_free != '0);
    end
    result[1] = !end0 && !end1 &&
        (bank1 == bank0 ? counts[bank0] + QUEUE_COUNT_W'(2) <= QUEUE_COUNT_W'(QUEUE_DEPTH) :
         counts[bank1] < QUEUE_COUNT_W'(QUEUE_DEPTH)) &&
        (!close1 || done_free > DONE_W'(close0)) &&
        (!value1 || !busy[value0 ? next_value + VALUE_W'(1) : next_value]) &&
        (!link1 || link_free > LINK_W'(link0));
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    head_fits = pair_fits(
      head_op[0].ctl,
      head_op[1].ctl,
      queue_count,
      idle,
      done_room,
      link_room,
      value_busy,
      value_next
    );
    fits = pair_fits(op[0].ctl, op[1].ctl, queue_count, idle, done_room, link_room, value_busy,
                     value_next);
    head_go[0] = head_present[0] && head_fits[0];
    head_go[1] = head_go[0] && head_present[1] && head_fits[1];
    go[0] = present[0] && fits[0];
    go[1] = go[0] && present[1] && fits[1];
  end

  // A transfer takes its label image places as it enters, so its runs keep
  // their order whichever operation carries them
  assign taken = (head_go[0] ? first_onehot : '0) | (head_go[1] ? second_onehot : '0);

  always_comb begin
    list_take = '0;
    if (list_direct) list_take = (go[0] ? list_first : '0) | (go[1] ? list_second : '0);
    else if (list_offer && go[1]) list_take = list_first;
  end

  assign head_done  = head_valid && (head_pending & ~taken) == '0;
  assign list_ready = (!head_valid || head_done) && list_room;
  assign rob_alloc  = (list_valid && list_ready) ? list_rob.count : '0;
  assign rob_list   = list_rob;
  assign open_load  = list_valid && list_ready && list_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_pending <= '0;
    end else if (list_ready) begin
      head_valid   <= list_valid && |(list_mask & ~list_take);
      head_pending <= list_mask & ~list_take;
    end else begin
      head_pending <= head_pending & ~taken;
    end
  end

  always_ff @(posedge clk) begin
    if (list_ready && list_valid) begin
      for (int i = 0; i < OP_SLOTS; i++) begin
        head_ops[i]         <= list_ops[i];
        head_ops[i].ctl.rob <= list_ops[i].ctl.rob + rob_tail;
      end
      head_end <= list_end;
    end
  end

  // ===========================================================================
  // Value registers and queue entries
  // ===========================================================================
  // A loser fills the next value register and the chained operation after
  // it, in the same transfer, reads the one filled last. A flush takes a
  // register of its own, which the accumulator fills with the burst's sum.
  always_comb begin
    logic [VALUE_W-1:0] filled;
    filled      = value_last;
    push_op     = op;
    acc_sent    = '0;
    flush_sent  = 1'b0;
    flush_value = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      push_op[l].ctl.value_out = (l == 1 && needs_value[0]) ? value_second : value_next;
      push_op[l].ctl.value_in  = op[l].ctl.flush ? push_op[l].ctl.value_out : filled;
      if (needs_value[l] && !op[l].ctl.flush) filled = push_op[l].ctl.value_out;
      acc_sent = acc_sent + 2'(go[l] && op[l].ctl.acc);
      if (go[l] && op[l].ctl.flush) begin
        flush_sent  = 1'b1;
        flush_value = push_op[l].ctl.value_out;
      end
    end
  end

  assign push_valid = go & ~is_end;
  assign end_valid  = go[0] && is_end[0];
  assign end_info   = list_direct ? list_end : head_end;

  always_comb begin
    value_alloc = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      if (go[l] && needs_value[l]) value_alloc[push_op[l].ctl.value_out] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_busy <= '0;
      value_next <= '0;
      value_last <= '0;
    end else begin
      value_busy <= (value_busy & ~value_release) | value_alloc;
      value_next <= value_next + VALUE_W'(go[0] && needs_value[0]) +
          VALUE_W'(go[1] && needs_value[1]);
      if (go[1] && needs_value[1] && !op[1].ctl.flush) value_last <= push_op[1].ctl.value_out;
      else if (go[0] && needs_value[0] && !op[0].ctl.flush) value_last <= push_op[0].ctl.value_out;
    end
  end

  // ===========================================================================
  // Credits of the done and link queues
  // ===========================================================================
  // The done queue gives back up to two credits a cycle, the link queue up to
  // three: one for the entry it pops and one for each linking lane that sent
  // nothing
  logic [DONE_W-1:0] done_taken;
  logic [LINK_W-1:0] link_taken;

  always_comb begin
    done_taken = '0;
    link_taken = '0;
    for (int l = 0; l < LANES_UPD; l++) begin
      done_taken = done_taken + DONE_W'(go[l] && (is_close[l] || is_end[l]));
      link_taken = link_taken + LINK_W'(go[l] && needs_link[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_used <= '0;
      link_used <= '0;
    end else begin
      done_used <= done_used + done_taken - DONE_W'(done_pop);
      link_used <= link_used + link_taken - LINK_W'(link_release);
    end
  end

endmodule
