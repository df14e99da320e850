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
    input  logic                                               done_pop,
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
  usk_fop_t     [LANES_UPD-1:0] op;
  logic         [LANES_UPD-1:0] present;

  assign first_onehot  = head_pending & (~head_pending + OP_SLOTS'(1));
  assign rest          = head_pending & ~first_onehot;
  assign second_onehot = rest & (~rest + OP_SLOTS'(1));

  always_comb begin
    op = '0;
    for (int i = 0; i < OP_SLOTS; i++) begin
      if (first_onehot[i]) op[0] = head_ops[i];
      if (second_onehot[i]) op[1] = head_ops[i];
    end
    present = {|rest, |head_pending} & {LANES_UPD{head_valid}};
  end

  // ===========================================================================
  // Resources each operation needs
  // ===========================================================================
  logic [LANES_UPD-1:0]             is_end;
  logic [LANES_UPD-1:0]             is_close;
  logic [LANES_UPD-1:0]             needs_value;
  logic [LANES_UPD-1:0]             needs_link;
  logic [LANES_UPD-1:0][BANK_W-1:0] bank;
  logic [   DONE_W-1:0]             done_used;
  logic [   LINK_W-1:0]             link_used;
  logic [   VALUES-1:0]             value_busy;
  logic [  VALUE_W-1:0]             value_next;
  logic [  VALUE_W-1:0]             value_last;
  logic [  VALUE_W-1:0]             value_second;
  logic [   DONE_W-1:0]             done_room;
  logic [   LINK_W-1:0]             link_room;

  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      is_end[l]      = op[l].ctl.kind == OP_END;
      is_close[l]    = op[l].ctl.kind == OP_CLOSE;
      needs_value[l] = op[l].ctl.kind == OP_LOSER || op[l].ctl.flush;
      needs_link[l]  = LABEL_IMAGE && op_links(op[l].ctl);
      bank[l]        = op[l].ctl.label[BANK_W-1:0];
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
  logic [LANES_UPD-1:0] fits;
  logic [LANES_UPD-1:0] go;

  always_comb begin
    if (is_end[0]) begin
      fits[0] = idle && done_room != '0;
    end else begin
      fits[0] = queue_count[bank[0]] < QUEUE_COUNT_W'(QUEUE_DEPTH) &&
          (!is_close[0] || done_room != '0) && (!needs_value[0] || !value_busy[value_next]) &&
          (!needs_link[0] || link_room != '0);
    end

    fits[1] = !is_end[0] && !is_end[1] &&
        (bank[1] == bank[0] ? queue_count[bank[0]] + QUEUE_COUNT_W'(2) <=
         QUEUE_COUNT_W'(QUEUE_DEPTH) : queue_count[bank[1]] < QUEUE_COUNT_W'(QUEUE_DEPTH)) &&
        (!is_close[1] || done_room > DONE_W'(is_close[0])) &&
        (!needs_value[1] || !value_busy[needs_value[0] ? value_second : value_next]) &&
        (!needs_link[1] || link_room > LINK_W'(needs_link[0]));

    go[0] = present[0] && fits[0];
    go[1] = go[0] && present[1] && fits[1];
  end

  // A transfer takes its label image places as it enters, so its runs keep
  // their order whichever operation carries them
  assign taken      = (go[0] ? first_onehot : '0) | (go[1] ? second_onehot : '0);
  assign head_done  = head_valid && (head_pending & ~taken) == '0;
  assign list_ready = (!head_valid || head_done) && rob_free >= (ROB_W + 1)'(list_rob.count);
  assign rob_alloc  = (list_valid && list_ready) ? list_rob.count : '0;
  assign rob_list   = list_rob;
  assign open_load  = list_valid && list_ready && list_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_pending <= '0;
    end else if (list_ready) begin
      head_valid   <= list_valid && |list_mask;
      head_pending <= list_mask;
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
  assign end_info   = head_end;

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
