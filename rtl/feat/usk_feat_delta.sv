// =============================================================================
// usk_feat_delta.sv : run products and operation list per transfer
// =============================================================================

module usk_feat_delta
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    output logic                         in_ready,
    input  usk_featop_t                  in_data,
    input  logic          [   SLOTS-1:0] slot_limg,
    output logic                         out_valid,
    input  logic                         out_ready,
    output usk_fop_t      [OP_SLOTS-1:0] out_ops,
    output logic          [OP_SLOTS-1:0] out_mask,
    output logic          [OP_SLOTS-1:0] out_first,
    output logic          [OP_SLOTS-1:0] out_second,
    output usk_fop_t      [         1:0] out_front,
    output usk_fop_end_t                 out_end,
    output usk_rob_list_t                out_rob,
    output logic                         out_open,
    input  logic                         acc_done
);

  // ===========================================================================
  // Product widths
  // ===========================================================================
  localparam int unsigned YY_W = 2 * ROW_W;
  localparam int unsigned SX_LO_W = RUN_SUMX_W / 2;
  localparam int unsigned SX_HI_W = RUN_SUMX_W - SX_LO_W;
  localparam int unsigned YY_LO_W = ROW_W;
  localparam int unsigned YY_HI_W = YY_W - YY_LO_W;
  localparam int unsigned LANES_ADD = FEAT_ADD_LANES;

  typedef logic [LANES_ADD-1:0][YN_W-1:0] yn_t;
  typedef logic [LANES_ADD-1:0][YY_W-1:0] yy_t;
  typedef logic [LANES_ADD-1:0][ROW_W+SX_LO_W-1:0] ysx_lo_t;
  typedef logic [LANES_ADD-1:0][ROW_W+SX_HI_W-1:0] ysx_hi_t;
  typedef logic [LANES_ADD-1:0][YSX_W-1:0] ysx_t;
  typedef logic [LANES_ADD-1:0][YY_LO_W+RUN_AREA_W-1:0] yyn_lo_t;
  typedef logic [LANES_ADD-1:0][YY_HI_W+RUN_AREA_W-1:0] yyn_hi_t;

  // ===========================================================================
  // Stage control
  // ===========================================================================
  localparam int unsigned STAGES = 7;

  logic [STAGES:1] stage_valid;
  logic [STAGES:1] stage_move;

  // A stage moves when the output is taken or any later stage is empty.
  // Written this way, out_ready passes one gate to every stage rather than
  // a chain through all of them.
  always_comb begin
    logic full_after;
    full_after         = 1'b1;
    stage_move[STAGES] = stage_valid[STAGES] && out_ready;
    for (int s = STAGES - 1; s >= 1; s--) begin
      full_after    = full_after && stage_valid[s+1];
      stage_move[s] = stage_valid[s] && (!full_after || out_ready);
    end
  end

  assign in_ready  = !stage_valid[1] || stage_move[1];
  assign out_valid = stage_valid[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      if (in_ready) stage_valid[1] <= in_valid;
      for (int s = 2; s <= STAGES; s++) begin
        if (!stage_valid[s] || stage_move[s]) stage_valid[s] <= stage_move[s-1];
      end
    end
  end

  // ===========================================================================
  // Row times area and row squared
  // ===========================================================================
  usk_featop_t op1;
  usk_featop_t op2;
  usk_featop_t op3;
  usk_featop_t op4;
  yn_t         yn1;
  yn_t         yn2;
  yn_t         yn3;
  yn_t         yn4;
  yy_t         yy1;
  yy_t         yy2;
  yy_t         yy3;
  ysx_lo_t     ysx_lo2;
  ysx_lo_t     ysx_lo3;
  ysx_hi_t     ysx_hi2;
  ysx_hi_t     ysx_hi3;
  ysx_t        ysx3;
  ysx_t        ysx4;
  yyn_lo_t     yyn_lo3;
  yyn_lo_t     yyn_lo4;
  yyn_hi_t     yyn_hi3;
  yyn_hi_t     yyn_hi4;

  // The row feeds two products in each stage, so that its fanout stays small
  always_ff @(posedge clk) begin
    if (in_valid && in_ready) op1 <= in_data;
  end

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      yn1[i] = YN_W'(op1.add[i].row) * YN_W'(op1.add[i].area);
      yy1[i] = YY_W'(op1.add[i].row) * YY_W'(op1.add[i].row);
    end
  end

  // ===========================================================================
  // Row times sum of x in halves
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (stage_move[1]) begin
      op2 <= op1;
      yn2 <= yn1;
      yy2 <= yy1;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      ysx_lo2[i] = (ROW_W + SX_LO_W)'(op2.add[i].row) *
          (ROW_W + SX_LO_W)'(op2.add[i].sum_x[SX_LO_W-1:0]);
      ysx_hi2[i] = (ROW_W + SX_HI_W)'(op2.add[i].row) *
          (ROW_W + SX_HI_W)'(op2.add[i].sum_x[RUN_SUMX_W-1:SX_LO_W]);
    end
  end

  // ===========================================================================
  // Row squared times area in halves, row times sum of x joined
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (stage_move[2]) begin
      op3     <= op2;
      yn3     <= yn2;
      yy3     <= yy2;
      ysx_lo3 <= ysx_lo2;
      ysx_hi3 <= ysx_hi2;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      ysx3[i] = YSX_W'(ysx_lo3[i]) + (YSX_W'(ysx_hi3[i]) << SX_LO_W);
      yyn_lo3[i] = (YY_LO_W + RUN_AREA_W)'(yy3[i][YY_LO_W-1:0]) *
          (YY_LO_W + RUN_AREA_W)'(op3.add[i].area);
      yyn_hi3[i] = (YY_HI_W + RUN_AREA_W)'(yy3[i][YY_W-1:YY_LO_W]) *
          (YY_HI_W + RUN_AREA_W)'(op3.add[i].area);
    end
  end

  // ===========================================================================
  // Products done
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (stage_move[3]) begin
      op4     <= op3;
      yn4     <= yn3;
      ysx4    <= ysx3;
      yyn_lo4 <= yyn_lo3;
      yyn_hi4 <= yyn_hi3;
    end
  end

  // ===========================================================================
  // Provisional IDs
  // ===========================================================================
  // Fresh labels of label-image frames take IDs in lane order. Each lane adds
  // the fresh lanes before it of the same slot to the slot's count, so the
  // counts need one adder. Past 65,533 no ID is given and the count stops at
  // 65,536.
  localparam logic [PID_COUNT_W-1:0] PID_LIMIT = PID_COUNT_W'(PID_MAX_IDS);
  localparam logic [PID_COUNT_W-1:0] PID_FULL = PID_COUNT_W'(REMAP_ENTRIES);

  logic [      SLOTS-1:0][PID_COUNT_W-1:0] pid_count;
  logic [      SLOTS-1:0][PID_COUNT_W-1:0] pid_next;
  logic [  LANES_ADD-1:0]                  takes_pid;
  logic [  LANES_ADD-1:0][      PID_W-1:0] lane_pid;
  logic [PID_COUNT_W-1:0]                  end_count;

  always_comb begin
    logic [PID_COUNT_W-1:0] position;
    logic [PID_COUNT_W-1:0] added;
    for (int i = 0; i < LANES_ADD; i++) begin
      takes_pid[i] = op4.add_valid[i] && op4.add[i].fresh && slot_limg[op4.add[i].slot];
    end
    for (int i = 0; i < LANES_ADD; i++) begin
      position = pid_count[op4.add[i].slot];
      for (int j = 0; j < i; j++) begin
        if (takes_pid[j] && op4.add[j].slot == op4.add[i].slot) position = position + 1'b1;
      end
      lane_pid[i] = (takes_pid[i] && position < PID_LIMIT) ? position[PID_W-1:0] : PID_NONE;
    end
    for (int s = 0; s < SLOTS; s++) begin
      added = pid_count[s];
      for (int i = 0; i < LANES_ADD; i++) begin
        if (takes_pid[i] && op4.add[i].slot == SLOT_W'(s)) added = added + 1'b1;
      end
      pid_next[s] = (added > PID_FULL) ? PID_FULL : added;
    end
    end_count = pid_next[op4.frame_end.slot];
    if (op4.frame_end_valid) pid_next[op4.frame_end.slot] = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pid_count <= '0;
    end else if (stage_move[4]) begin
      pid_count <= pid_next;
    end
  end


  // ===========================================================================
  // Runs, live adds and the burst plan
  // ===========================================================================
  // An empty tally changes nothing and is dropped here
  typedef struct packed {
    logic [LABEL_W-1:0] label;
    logic               fresh;
    logic               poison;
    logic [SLOT_W-1:0]  slot;
  } usk_add_ctl_t;

  // What stages 5 and 6 keep of a transfer
  typedef struct packed {
    logic [LANES_ADD-1:0]              add_live;
    usk_add_ctl_t [LANES_ADD-1:0]      add;
    usk_fop_run_t [LANES_ADD-1:0]      run;
    logic [FEAT_MERGE_LANES-1:0]       merge_valid;
    usk_merge_t [FEAT_MERGE_LANES-1:0] merge;
    logic [FEAT_CLOSE_LANES-1:0]       close_valid;
    usk_close_t [FEAT_CLOSE_LANES-1:0] close;
    logic                              progress_valid;
    usk_progress_t                     progress;
    logic                              end_valid;
    usk_fop_end_t                      end_info;
    usk_burst_plan_t                   plan;
  } usk_stage_t;

  usk_stage_t      next4;
  usk_burst_plan_t plan4;

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      next4.add_live[i] = op4.add_valid[i] && !(op4.add[i].area == '0 && op4.add[i].q1 == '0 &&
                                                op4.add[i].q2 == '0 && !op4.add[i].poison);
      next4.add[i].label = op4.add[i].label;
      next4.add[i].fresh = op4.add[i].fresh;
      next4.add[i].poison = op4.add[i].poison;
      next4.add[i].slot = op4.add[i].slot;
      next4.run[i].area = op4.add[i].area;
      next4.run[i].row = op4.add[i].row;
      next4.run[i].x_start = op4.add[i].x_start;
      next4.run[i].x_end = op4.add[i].x_end;
      next4.run[i].gray_sum = GRAY_STATS ? op4.add[i].gray_sum : '0;
      next4.run[i].gray_min = GRAY_STATS ? op4.add[i].gray_min : '0;
      next4.run[i].gray_max = GRAY_STATS ? op4.add[i].gray_max : '0;
      next4.run[i].sum_x = op4.add[i].sum_x;
      next4.run[i].sum_x2 = op4.add[i].sum_x2;
      next4.run[i].sum_y = yn4[i];
      next4.run[i].sum_y2 = YYN_W'(yyn_lo4[i]) + (YYN_W'(yyn_hi4[i]) << YY_LO_W);
      next4.run[i].sum_xy = ysx4[i];
      next4.run[i].q1 = op4.add[i].q1;
      next4.run[i].q2 = op4.add[i].q2;
      next4.run[i].q3 = op4.add[i].q3;
      next4.run[i].qd = op4.add[i].qd;
      next4.run[i].pid = lane_pid[i];
      next4.run[i] = run_clean(next4.run[i]);
    end
    next4.merge_valid        = op4.merge_valid;
    next4.merge              = op4.merge;
    next4.close_valid        = op4.close_valid;
    next4.close              = op4.close;
    next4.progress_valid     = op4.progress_valid;
    next4.progress           = op4.progress;
    next4.end_valid          = op4.frame_end_valid;
    next4.end_info.info      = op4.frame_end;
    next4.end_info.pid_count = end_count;
    next4.plan               = plan4;
  end

  usk_feat_burst u_burst (
      .clk     (clk),
      .rst_n   (rst_n),
      .op      (op4),
      .add_live(next4.add_live),
      .move    (stage_move[4]),
      .acc_done(acc_done),
      .plan    (plan4)
  );

  // ===========================================================================
  // Folded runs joined in pairs, and plain adds of one label
  // ===========================================================================
  usk_stage_t         t5;
  usk_fop_run_t [1:0] pair5;
  usk_fop_run_t [1:0] joined5;
  logic               fold_poison5;

  always_ff @(posedge clk) begin
    if (stage_move[4]) t5 <= next4;
  end

  // Both runs are always joined and the plan picks the result after the
  // adders, which keeps its fanout off the carry chains. A joined add keeps
  // the first run's ID, which a fresh label brings.
  always_comb begin
    usk_fop_run_t both;
    for (int p = 0; p < 2; p++) begin
      both = run_join(t5.run[2*p], t5.run[2*p+1]);
      case (t5.plan.fold_add[2*p+:2])
        2'b11:   pair5[p] = both;
        2'b01:   pair5[p] = run_alone(t5.run[2*p]);
        2'b10:   pair5[p] = run_alone(t5.run[2*p+1]);
        default: pair5[p] = run_empty();
      endcase
      joined5[p]     = t5.plan.join_add[p] ? both : t5.run[2*p];
      joined5[p].pid = t5.run[2*p].pid;
    end
    fold_poison5 = 1'b0;
    for (int i = 0; i < LANES_ADD; i++) begin
      if (t5.plan.fold_add[i] && t5.add[i].poison) fold_poison5 = 1'b1;
    end
  end

  // ===========================================================================
  // Folded runs joined
  // ===========================================================================
  usk_stage_t         t6;
  usk_fop_run_t [1:0] pair6;
  usk_fop_run_t [1:0] joined6;
  logic               fold_poison6;

  always_ff @(posedge clk) begin
    if (stage_move[5]) begin
      t6           <= t5;
      pair6        <= pair5;
      joined6      <= joined5;
      fold_poison6 <= fold_poison5;
    end
  end

  // ===========================================================================
  // Operation list
  // ===========================================================================
  // The list is built from stage 6 and leaves from registers, because
  // dispatch and the scheduler's arrival checks take most of the next cycle.
  usk_fop_run_t                 carried;
  logic          [  BANK_W-1:0] carry_bank;
  usk_fop_t      [OP_SLOTS-1:0] ops6;
  logic          [OP_SLOTS-1:0] mask6;
  usk_rob_list_t                rob6;

  assign carried = run_join(pair6[0], pair6[1]);

  // Label image runs of the transfer in run order, its progress mark, then
  // its frame end
  logic [LANES_ADD-1:0][ROB_W-1:0] rob_offset;
  logic [LANES_ADD-1:0]            rob_needed;

  always_comb begin
    logic [ROB_ALLOC_W-1:0] count;
    rob6       = '0;
    rob_offset = '0;
    count      = '0;
    for (int i = 0; i < LANES_ADD; i++) begin
      rob_offset[i] = ROB_W'(count);
      rob_needed[i] = t6.add_live[i] && t6.run[i].area != '0 && slot_limg[t6.add[i].slot];
      if (rob_needed[i]) begin
        rob6.entry[count].slot    = t6.add[i].slot;
        rob6.entry[count].row     = t6.run[i].row;
        rob6.entry[count].x_start = t6.run[i].x_start;
        rob6.entry[count].x_end   = t6.run[i].x_end;
        rob6.hot[count]           = t6.plan.fold_add[i];
        count                     = count + 1'b1;
      end
    end
    if (t6.progress_valid && slot_limg[t6.progress.slot]) begin
      rob6.entry[count].mark    = 1'b1;
      rob6.entry[count].row_end = t6.progress.row_end;
      rob6.entry[count].slot    = t6.progress.slot;
      rob6.entry[count].row     = t6.progress.row;
      rob6.entry[count].x_start = t6.progress.col;
      rob6.entry[count].x_end   = t6.progress.col;
      count                     = count + 1'b1;
    end
    if (t6.end_valid && slot_limg[t6.end_info.info.slot]) begin
      rob6.entry[count].frame_end = 1'b1;
      rob6.entry[count].slot      = t6.end_info.info.slot;
      rob6.entry[count].row       = t6.end_info.info.last_row;
      count                       = count + 1'b1;
    end
    rob6.count = count;
  end

  always_comb begin
    logic              both_plain;
    logic              chain_case;
    logic              fold_any;
    logic [       1:0] carry_on;
    logic [SLOT_W-1:0] fold_slot;

    for (int i = 0; i < OP_SLOTS; i++) ops6[i] = '0;
    mask6                      = '0;

    // Flush of the hot winner, ahead of the operations that read it
    ops6[SLOT_FLUSH].ctl.kind  = OP_WIN;
    ops6[SLOT_FLUSH].ctl.label = t6.plan.label;
    ops6[SLOT_FLUSH].ctl.chain = 1'b1;
    ops6[SLOT_FLUSH].ctl.flush = 1'b1;
    mask6[SLOT_FLUSH]          = t6.plan.flush;

    // Adds that stay plain
    fold_slot                  = '0;
    for (int i = LANES_ADD - 1; i >= 0; i--) begin
      if (t6.plan.fold_add[i]) fold_slot = t6.add[i].slot;
    end
    for (int i = 0; i < LANES_ADD; i++) begin
      ops6[SLOT_ADD0+i].ctl.kind    = OP_ADD;
      ops6[SLOT_ADD0+i].ctl.label   = t6.add[i].label;
      ops6[SLOT_ADD0+i].ctl.fresh   = t6.add[i].fresh;
      ops6[SLOT_ADD0+i].ctl.poison  = t6.add[i].poison;
      ops6[SLOT_ADD0+i].ctl.slot    = t6.add[i].slot;
      ops6[SLOT_ADD0+i].ctl.capture = t6.plan.capture_add[i];
      ops6[SLOT_ADD0+i].ctl.limg    = rob_needed[i];
      ops6[SLOT_ADD0+i].ctl.rob     = rob_offset[i];
      ops6[SLOT_ADD0+i].run         = t6.run[i];
      mask6[SLOT_ADD0+i]            = t6.add_live[i] && !t6.plan.fold_add[i];
    end

    // The second add of a joined pair rides on the first, and the pair's
    // label image runs sit next to each other
    for (int p = 0; p < 2; p++) begin
      if (t6.plan.join_add[p]) begin
        ops6[SLOT_ADD0+2*p].ctl.poison    = t6.add[2*p].poison || t6.add[2*p+1].poison;
        ops6[SLOT_ADD0+2*p].ctl.limg      = rob_needed[2*p] || rob_needed[2*p+1];
        ops6[SLOT_ADD0+2*p].ctl.limg_pair = rob_needed[2*p] && rob_needed[2*p+1];
        ops6[SLOT_ADD0+2*p].ctl.rob       = rob_needed[2*p] ? rob_offset[2*p] : rob_offset[2*p+1];
        ops6[SLOT_ADD0+2*p].run           = joined6[p];
        mask6[SLOT_ADD0+2*p+1]            = 1'b0;
      end
    end

    // Folded runs ride on the first folded merge, or else on a carrier of
    // their own. A carrier reads and writes nothing, so it takes the banks in
    // turn.
    fold_any = t6.plan.fold_add != '0;
    carry_on[0] = fold_any && t6.plan.fold_win[0];
    carry_on[1] = fold_any && t6.plan.fold_win[1] && !t6.plan.fold_win[0];

    ops6[SLOT_CARRY].ctl.kind = OP_ADD;
    ops6[SLOT_CARRY].ctl.label = {t6.plan.label[LABEL_W-1:BANK_W], carry_bank};
    ops6[SLOT_CARRY].ctl.fresh = 1'b1;
    ops6[SLOT_CARRY].ctl.acc = 1'b1;
    ops6[SLOT_CARRY].ctl.poison = fold_poison6;
    ops6[SLOT_CARRY].ctl.slot = fold_slot;
    ops6[SLOT_CARRY].run = carried;
    mask6[SLOT_CARRY] = fold_any && t6.plan.fold_win == '0;

    // Merge chains
    // When lane 1 takes lane 0's winner as loser or shares its winner, and
    // neither is folded, both loser reads run first and the final winner is
    // written once.
    both_plain = &t6.merge_valid && t6.plan.fold_win == '0;
    chain_case = both_plain && (t6.merge[1].loser == t6.merge[0].winner ||
                                t6.merge[1].winner == t6.merge[0].winner);

    for (int k = 0; k < FEAT_MERGE_LANES; k++) begin
      ops6[SLOT_LOSER0+2*k].ctl.kind  = t6.plan.fold_win[k] ? OP_FOLD : OP_LOSER;
      ops6[SLOT_LOSER0+2*k].ctl.label = t6.merge[k].loser;
      ops6[SLOT_LOSER0+2*k].ctl.acc   = t6.plan.fold_win[k];
      ops6[SLOT_LOSER0+2*k].ctl.link  = t6.plan.fold_win[k];
      if (t6.plan.fold_win[k]) begin
        ops6[SLOT_LOSER0+2*k].ctl.poison = t6.merge[k].poison || (carry_on[k] && fold_poison6);
        ops6[SLOT_LOSER0+2*k].ctl.slot   = fold_slot;
      end
      if (carry_on[k]) ops6[SLOT_LOSER0+2*k].run = carried;
      mask6[SLOT_LOSER0+2*k]          = t6.merge_valid[k];

      ops6[SLOT_WIN0+2*k].ctl.kind    = OP_WIN;
      ops6[SLOT_WIN0+2*k].ctl.label   = t6.merge[k].winner;
      ops6[SLOT_WIN0+2*k].ctl.chain   = 1'b1;
      ops6[SLOT_WIN0+2*k].ctl.poison  = t6.merge[k].poison;
      ops6[SLOT_WIN0+2*k].ctl.link    = 1'b1;
      ops6[SLOT_WIN0+2*k].ctl.capture = t6.plan.capture_win[k];
      mask6[SLOT_WIN0+2*k]            = t6.merge_valid[k] && !t6.plan.fold_win[k];
    end

    ops6[SLOT_LOSER1].ctl.chain = chain_case;
    if (chain_case) begin
      ops6[SLOT_LOSER1].ctl.link     = t6.merge[1].loser == t6.merge[0].winner;
      ops6[SLOT_WIN1].ctl.poison     = t6.merge[1].poison || t6.merge[0].poison;
      ops6[SLOT_WIN1].ctl.extra_link = t6.merge[1].loser != t6.merge[0].winner;
      mask6[SLOT_WIN0]               = 1'b0;
    end

    // Closes and frame end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      ops6[SLOT_CLOSE0+i].ctl.kind  = OP_CLOSE;
      ops6[SLOT_CLOSE0+i].ctl.label = t6.close[i].label;
      ops6[SLOT_CLOSE0+i].ctl.slot  = t6.close[i].slot;
      ops6[SLOT_CLOSE0+i].run       = run_empty();
      ops6[SLOT_CLOSE0+i].run.q1    = t6.close[i].q1;
      ops6[SLOT_CLOSE0+i].run.q2    = t6.close[i].q2;
      mask6[SLOT_CLOSE0+i]          = t6.close_valid[i];
    end

    ops6[SLOT_END].ctl.kind = OP_END;
    ops6[SLOT_END].ctl.slot = t6.end_info.info.slot;
    ops6[SLOT_END].run.row  = t6.end_info.info.last_row;
    mask6[SLOT_END]         = t6.end_valid;
  end

  // First two operations of the list, picked here so that dispatch only
  // chooses between them and its head
  logic     [OP_SLOTS-1:0] rest6;
  logic     [OP_SLOTS-1:0] first6;
  logic     [OP_SLOTS-1:0] second6;
  usk_fop_t [         1:0] front6;

  assign first6  = mask6 & (~mask6 + OP_SLOTS'(1));
  assign rest6   = mask6 & ~first6;
  assign second6 = rest6 & (~rest6 + OP_SLOTS'(1));

  always_comb begin
    front6 = '0;
    for (int i = 0; i < OP_SLOTS; i++) begin
      if (first6[i]) front6[0] = ops6[i];
      if (second6[i]) front6[1] = ops6[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_bank <= '0;
    end else if (stage_move[6] && mask6[SLOT_CARRY]) begin
      carry_bank <= carry_bank + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_move[6]) begin
      out_ops    <= ops6;
      out_mask   <= mask6;
      out_first  <= first6;
      out_second <= second6;
      out_front  <= front6;
      out_rob    <= rob6;
      out_end    <= t6.end_info;
      out_open   <= t6.plan.open;
    end
  end

endmodule
