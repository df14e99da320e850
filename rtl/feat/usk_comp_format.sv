// =============================================================================
// usk_comp_format.sv : component record fields, flags and filter
// =============================================================================

// A component done carries no end information beyond its bottom end column,
// and the filter needs only the frame size, limits, cut and status of its slot.
/* verilator lint_off UNUSEDSIGNAL */
module usk_comp_format
  import usk_pkg::*;
(
    input  usk_done_t     done,
    input  usk_slot_t     slot_info,
    output usk_comp_rec_t rec,
    output logic          drop
);

  localparam int unsigned EULER_W = F_QUAD_W + 3;

  // Largest coordinate with the reach and one more added
  localparam int unsigned REACH = NUM_3X3;
  localparam int unsigned SIDE_W = ROW_W > COL_W ? ROW_W : COL_W;
  localparam int unsigned CMP_W = $clog2((1 << SIDE_W) + REACH + 1);

  // Record field widths
  localparam int unsigned REC_AREA_W = $bits(rec.area);
  localparam int unsigned REC_GSUM_W = $bits(rec.gray_sum);
  localparam int unsigned REC_SUM_W = $bits(rec.sum_x);
  localparam int unsigned REC_SQ_W = $bits(rec.sum_x2);
  localparam int unsigned REC_XY_W = $bits(rec.sum_xy);
  localparam int unsigned REC_SPAN_W = $bits(rec.span_xpy);
  localparam int unsigned REC_QUAD_W = $bits(rec.quad_edge);
  localparam int unsigned REC_EULER_W = $bits(rec.euler);

  usk_feat_t                 feat;
  logic                      border;
  logic                      incomplete;
  logic                      too_small;
  logic                      too_large;
  logic        [  CMP_W-1:0] bottom;
  logic        [  CMP_W-1:0] bottom_end;
  logic signed [EULER_W-1:0] euler_sum;

  assign feat = done.feat;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Border and truncation
  // ===========================================================================
  assign border = feat.x_min == '0 || feat.y_min == '0 ||
      DIM_W'(feat.x_max) == slot_info.ctx.width - DIM_W'(1) ||
      HEIGHT_W'(feat.y_max) == slot_info.ctx.height - HEIGHT_W'(1);

  // Compared with the reach added on the left so that a cut near the top or
  // left edge, where the reach would go negative, flags everything near it.
  assign bottom = CMP_W'(feat.y_max) + CMP_W'(REACH);
  assign bottom_end = CMP_W'(done.last_end) + CMP_W'(REACH + 1);
  assign incomplete = slot_info.cut && (bottom >= CMP_W'(slot_info.cut_row) ||
      (bottom + CMP_W'(1) == CMP_W'(slot_info.cut_row) &&
       bottom_end >= CMP_W'(slot_info.cut_col)));

  // ===========================================================================
  // Filter
  // ===========================================================================
  assign too_small = feat.area < F_AREA_W'(slot_info.ctx.area_min);
  assign too_large = slot_info.ctx.area_max != '0 && feat.area > F_AREA_W'(slot_info.ctx.area_max);
  assign drop = too_small || too_large || (slot_info.ctx.border_remove && border);

  // ===========================================================================
  // Record
  // ===========================================================================
  assign euler_sum = EULER_W'(feat.q1) - EULER_W'(feat.q3) - (EULER_W'(feat.qd) << 1);

  // The corner count is left at 0, because the completion adds it across its
  // stage register
  always_comb begin
    rec                  = '0;
    rec.flags.kind       = KIND_COMPONENT;
    rec.flags.border     = border;
    rec.flags.incomplete = incomplete;
    rec.flags.poisoned   = done.poison;
    rec.flags.overflowed = slot_info.status.overflowed;
    rec.area             = REC_AREA_W'(feat.area);
    rec.x_min[COL_W-1:0] = feat.x_min;
    rec.x_max[COL_W-1:0] = feat.x_max;
    rec.y_min[ROW_W-1:0] = feat.y_min;
    rec.y_max[ROW_W-1:0] = feat.y_max;
    rec.gray_sum         = GRAY_STATS ? REC_GSUM_W'(feat.gray_sum) : '0;
    rec.gray_min         = GRAY_STATS ? feat.gray_min : '0;
    rec.gray_max         = GRAY_STATS ? feat.gray_max : '0;
    rec.sum_x            = REC_SUM_W'(feat.sum_x);
    rec.sum_y            = REC_SUM_W'(feat.sum_y);
    rec.sum_x2           = REC_SQ_W'(feat.sum_x2);
    rec.sum_y2           = REC_SQ_W'(feat.sum_y2);
    rec.sum_xy           = REC_XY_W'(feat.sum_xy);
    rec.span_xpy         = REC_SPAN_W'(feat.xpy_max - feat.xpy_min);
    rec.span_xmy         = REC_SPAN_W'(feat.xmy_max - feat.xmy_min);
    rec.quad_edge        = REC_QUAD_W'(feat.q2);
    rec.quad_diag        = REC_QUAD_W'(feat.qd);
    rec.euler            = REC_EULER_W'(euler_sum >>> 2);
  end

endmodule
