// =============================================================================
// usk_feat_delta.sv : run products and operation list per transfer
// =============================================================================

module usk_feat_delta
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  usk_featop_t                 in_data,
    input  logic         [   SLOTS-1:0] slot_limg,
    output logic                        out_valid,
    input  logic                        out_ready,
    output usk_fop_t     [OP_SLOTS-1:0] out_ops,
    output logic         [OP_SLOTS-1:0] out_mask,
    output usk_fop_end_t                out_end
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
  logic [4:1] stage_valid;
  logic [4:1] stage_move;

  assign stage_move[4] = stage_valid[4] && out_ready;
  assign stage_move[3] = stage_valid[3] && (!stage_valid[4] || stage_move[4]);
  assign stage_move[2] = stage_valid[2] && (!stage_valid[3] || stage_move[3]);
  assign stage_move[1] = stage_valid[1] && (!stage_valid[2] || stage_move[2]);
  assign in_ready      = !stage_valid[1] || stage_move[1];
  assign out_valid     = stage_valid[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      if (in_ready) stage_valid[1] <= in_valid;
      if (!stage_valid[2] || stage_move[2]) stage_valid[2] <= stage_move[1];
      if (!stage_valid[3] || stage_move[3]) stage_valid[3] <= stage_move[2];
      if (!stage_valid[4] || stage_move[4]) stage_valid[4] <= stage_move[3];
    end
  end

  // ===========================================================================
  // Row products, row times sum of x in halves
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
  ysx_lo_t     ysx_lo1;
  ysx_lo_t     ysx_lo2;
  ysx_hi_t     ysx_hi1;
  ysx_hi_t     ysx_hi2;
  ysx_t        ysx2;
  ysx_t        ysx3;
  ysx_t        ysx4;
  yyn_lo_t     yyn_lo3;
  yyn_lo_t     yyn_lo4;
  yyn_hi_t     yyn_hi3;
  yyn_hi_t     yyn_hi4;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) op1 <= in_data;
  end

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      yn1[i] = YN_W'(op1.add[i].row) * YN_W'(op1.add[i].area);
      yy1[i] = YY_W'(op1.add[i].row) * YY_W'(op1.add[i].row);
      ysx_lo1[i] = (ROW_W + SX_LO_W)'(op1.add[i].row) *
          (ROW_W + SX_LO_W)'(op1.add[i].sum_x[SX_LO_W-1:0]);
      ysx_hi1[i] = (ROW_W + SX_HI_W)'(op1.add[i].row) *
          (ROW_W + SX_HI_W)'(op1.add[i].sum_x[RUN_SUMX_W-1:SX_LO_W]);
    end
  end

  // ===========================================================================
  // Row times sum of x joined
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (stage_move[1]) begin
      op2     <= op1;
      yn2     <= yn1;
      yy2     <= yy1;
      ysx_lo2 <= ysx_lo1;
      ysx_hi2 <= ysx_hi1;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      ysx2[i] = YSX_W'(ysx_lo2[i]) + (YSX_W'(ysx_hi2[i]) << SX_LO_W);
    end
  end

  // ===========================================================================
  // Row squared times area in halves
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (stage_move[2]) begin
      op3  <= op2;
      yn3  <= yn2;
      yy3  <= yy2;
      ysx3 <= ysx2;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES_ADD; i++) begin
      yyn_lo3[i] = (YY_LO_W + RUN_AREA_W)'(yy3[i][YY_LO_W-1:0]) *
          (YY_LO_W + RUN_AREA_W)'(op3.add[i].area);
      yyn_hi3[i] = (YY_HI_W + RUN_AREA_W)'(yy3[i][YY_W-1:YY_LO_W]) *
          (YY_HI_W + RUN_AREA_W)'(op3.add[i].area);
    end
  end

  // ===========================================================================
  // Deltas and the operation list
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
  // counts need one adder. Past 65,534 no ID is given and the count stops at
  // 65,536.
  localparam logic [PID_COUNT_W-1:0] PID_LIMIT = PID_COUNT_W'(PID_NONE);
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
  // Operation list
  // ===========================================================================
  logic chain_case;

  always_comb begin
    usk_run_feat_t add;
    logic          tally;

    for (int i = 0; i < OP_SLOTS; i++) out_ops[i] = '0;
    out_mask = '0;

    // Adds, with empty tallies dropped
    for (int i = 0; i < LANES_ADD; i++) begin
      add = op4.add[i];
      tally = add.area == '0;
      out_ops[SLOT_ADD0+i].ctl.kind = OP_ADD;
      out_ops[SLOT_ADD0+i].ctl.label = add.label;
      out_ops[SLOT_ADD0+i].ctl.fresh = add.fresh;
      out_ops[SLOT_ADD0+i].ctl.poison = add.poison;
      out_ops[SLOT_ADD0+i].ctl.slot = add.slot;
      out_ops[SLOT_ADD0+i].ctl.limg = !tally && slot_limg[add.slot];
      out_ops[SLOT_ADD0+i].run.area = add.area;
      out_ops[SLOT_ADD0+i].run.row = add.row;
      out_ops[SLOT_ADD0+i].run.x_start = add.x_start;
      out_ops[SLOT_ADD0+i].run.x_end = add.x_end;
      out_ops[SLOT_ADD0+i].run.gray_sum = add.gray_sum;
      out_ops[SLOT_ADD0+i].run.gray_min = add.gray_min;
      out_ops[SLOT_ADD0+i].run.gray_max = add.gray_max;
      out_ops[SLOT_ADD0+i].run.sum_x = add.sum_x;
      out_ops[SLOT_ADD0+i].run.sum_x2 = add.sum_x2;
      out_ops[SLOT_ADD0+i].run.sum_y = yn4[i];
      out_ops[SLOT_ADD0+i].run.sum_y2 = YYN_W'(yyn_lo4[i]) + (YYN_W'(yyn_hi4[i]) << YY_LO_W);
      out_ops[SLOT_ADD0+i].run.sum_xy = ysx4[i];
      out_ops[SLOT_ADD0+i].run.q1 = add.q1;
      out_ops[SLOT_ADD0+i].run.q2 = add.q2;
      out_ops[SLOT_ADD0+i].run.q3 = add.q3;
      out_ops[SLOT_ADD0+i].run.qd = add.qd;
      out_ops[SLOT_ADD0+i].run.pid = lane_pid[i];
      out_mask[SLOT_ADD0+i]            = op4.add_valid[i] &&
          !(tally && add.q1 == '0 && add.q2 == '0 && !add.poison);
    end

    // Merge chains
    // When lane 1 takes lane 0's winner as loser or shares its winner, both
    // loser reads run first and the final winner is written once.
    chain_case = &op4.merge_valid &&
        (op4.merge[1].loser == op4.merge[0].winner || op4.merge[1].winner == op4.merge[0].winner);

    out_ops[SLOT_LOSER0].ctl.kind = OP_LOSER;
    out_ops[SLOT_LOSER0].ctl.label = op4.merge[0].loser;
    out_mask[SLOT_LOSER0] = op4.merge_valid[0];

    out_ops[SLOT_WIN0].ctl.kind = OP_WIN;
    out_ops[SLOT_WIN0].ctl.label = op4.merge[0].winner;
    out_ops[SLOT_WIN0].ctl.chain = 1'b1;
    out_ops[SLOT_WIN0].ctl.poison = op4.merge[0].poison;
    out_ops[SLOT_WIN0].ctl.link = 1'b1;
    out_mask[SLOT_WIN0] = op4.merge_valid[0] && !chain_case;

    out_ops[SLOT_LOSER1].ctl.kind = OP_LOSER;
    out_ops[SLOT_LOSER1].ctl.label = op4.merge[1].loser;
    out_ops[SLOT_LOSER1].ctl.chain = chain_case;
    out_ops[SLOT_LOSER1].ctl.link = chain_case && op4.merge[1].loser == op4.merge[0].winner;
    out_mask[SLOT_LOSER1] = op4.merge_valid[1];

    out_ops[SLOT_WIN1].ctl.kind = OP_WIN;
    out_ops[SLOT_WIN1].ctl.label = op4.merge[1].winner;
    out_ops[SLOT_WIN1].ctl.chain = 1'b1;
    out_ops[SLOT_WIN1].ctl.poison = op4.merge[1].poison || (chain_case && op4.merge[0].poison);
    out_ops[SLOT_WIN1].ctl.link = 1'b1;
    out_ops[SLOT_WIN1].ctl.extra_link = chain_case && op4.merge[1].loser != op4.merge[0].winner;
    out_mask[SLOT_WIN1] = op4.merge_valid[1];

    // Closes and frame end
    for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
      out_ops[SLOT_CLOSE0+i].ctl.kind  = OP_CLOSE;
      out_ops[SLOT_CLOSE0+i].ctl.label = op4.close[i].label;
      out_ops[SLOT_CLOSE0+i].ctl.slot  = op4.close[i].slot;
      out_mask[SLOT_CLOSE0+i]          = op4.close_valid[i];
    end

    out_ops[SLOT_END].ctl.kind = OP_END;
    out_ops[SLOT_END].ctl.slot = op4.frame_end.slot;
    out_ops[SLOT_END].ctl.limg = slot_limg[op4.frame_end.slot];
    out_ops[SLOT_END].run.row  = op4.frame_end.last_row;
    out_mask[SLOT_END]         = op4.frame_end_valid;
    out_end.info               = op4.frame_end;
    out_end.pid_count          = end_count;
  end

endmodule
