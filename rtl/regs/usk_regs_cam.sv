// =============================================================================
// usk_regs_cam.sv : one camera's register block
// =============================================================================

module usk_regs_cam
  import usk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        access,
    input  logic        write,
    input  logic [ 6:0] offset,
    input  logic [31:0] wdata,
    output logic        mapped,
    output logic [31:0] rdata,

    input  logic              global_enable,
    input  usk_cam_stat_t     stat,
    input  logic              frame_start,
    input  logic              frame_trunc,
    input  logic              publish_trunc,
    input  usk_relabel_stat_t relabel,
    output usk_cam_cfg_t      cfg,
    output logic              irq
);

  // ===========================================================================
  // Fields
  // ===========================================================================
  localparam int unsigned BASE_LO_LSB = 6;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned STRIDE_LSB = 6;
  localparam int unsigned IRQ_BITS = RELABEL ? 5 : 4;
  localparam int unsigned IRQ_FRAME = 0;
  localparam int unsigned IRQ_DROP = 1;
  localparam int unsigned IRQ_HALT = 2;
  localparam int unsigned IRQ_TRUNC = 3;
  localparam int unsigned IRQ_RELABEL = 4;
  localparam int unsigned OUTCOME_LSB = 16;

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic [15:0] reg_offset;
  logic        limg_range;
  logic        relabel_range;
  logic        hit_ctrl;
  logic        hit_select;
  logic        hit_base_lo;
  logic        hit_base_hi;
  logic        hit_size;
  logic        hit_tail;
  logic        hit_irq;
  logic        hit_irq_en;
  logic        hit_frames;
  logic        hit_drops;
  logic        hit_truncs;

  assign reg_offset    = {9'd0, offset};
  assign hit_ctrl      = (reg_offset == CAM_CTRL);
  assign hit_select    = (reg_offset == CAM_SELECT);
  assign hit_base_lo   = (reg_offset == CAM_RING_BASE_LO);
  assign hit_base_hi   = (reg_offset == CAM_RING_BASE_HI);
  assign hit_size      = (reg_offset == CAM_RING_SIZE);
  assign hit_tail      = (reg_offset == CAM_RING_TAIL);
  assign hit_irq       = (reg_offset == CAM_IRQ);
  assign hit_irq_en    = (reg_offset == CAM_IRQ_EN);
  assign hit_frames    = (reg_offset == CAM_FRAMES);
  assign hit_drops     = (reg_offset == CAM_DROPS);
  assign hit_truncs    = (reg_offset == CAM_TRUNCS);
  assign limg_range    = (reg_offset >= CAM_LIMG_BASE_LO) && (reg_offset <= CAM_REMAP_BASE_HI);
  assign relabel_range = (reg_offset >= CAM_FINAL_BASE_LO) && (reg_offset <= CAM_RELABEL_DROPS);

  always_comb begin
    mapped = 1'b0;
    if (offset[1:0] == 2'b00) begin
      mapped = (reg_offset <= CAM_TRUNCS) || (reg_offset == CAM_SEQ) ||
          (LABEL_IMAGE && limg_range) || (RELABEL && relabel_range);
    end
  end

  logic write_enable;

  assign write_enable = access && write && mapped;

  // ===========================================================================
  // Control and ring registers
  // ===========================================================================
  logic                    ctrl_enable;
  logic                    restart;
  logic [       SET_W-1:0] select;
  logic [31-BASE_LO_LSB:0] base_lo;
  logic [   BASE_HI_W-1:0] base_hi;
  logic [      RING_W-1:0] ring_size;
  logic [      RING_W-1:0] ring_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      restart     <= 1'b0;
      select      <= '0;
      base_lo     <= '0;
      base_hi     <= '0;
      ring_size   <= '0;
      ring_tail   <= '0;
    end else begin
      restart <= write_enable && hit_ctrl && wdata[1];
      if (write_enable && hit_ctrl) begin
        ctrl_enable <= wdata[0];
      end
      if (write_enable && hit_select) begin
        select <= wdata[SET_W-1:0];
      end
      if (write_enable && hit_base_lo) begin
        base_lo <= wdata[31:BASE_LO_LSB];
      end
      if (write_enable && hit_base_hi) begin
        base_hi <= wdata[BASE_HI_W-1:0];
      end
      if (write_enable && hit_size) begin
        ring_size <= wdata[RING_W-1:0];
      end
      if (write_enable && hit_tail) begin
        ring_tail <= wdata[RING_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Interrupt bits
  // ===========================================================================
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  assign irq_set[IRQ_FRAME] = stat.frame_done;
  assign irq_set[IRQ_DROP]  = stat.drop;
  assign irq_set[IRQ_HALT]  = stat.halt;
  assign irq_set[IRQ_TRUNC] = publish_trunc;
  if (RELABEL) begin : g_relabel_irq
    assign irq_set[IRQ_RELABEL] = relabel.ended;
  end
  assign irq_clear = (write_enable && hit_irq) ? wdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_enable && hit_irq_en) begin
        irq_enable <= wdata[IRQ_BITS-1:0];
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [COUNT_W-1:0] frames;
  logic [COUNT_W-1:0] drops;
  logic [COUNT_W-1:0] truncs;
  logic [  SEQ_W-1:0] next_seq;

  usk_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_frames (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(write_enable && hit_frames),
      .step (frame_start),
      .value(frames)
  );

  usk_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_drops (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(write_enable && hit_drops),
      .step (stat.drop),
      .value(drops)
  );

  usk_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_truncs (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(write_enable && hit_truncs),
      .step (frame_trunc),
      .value(truncs)
  );

  // Follows the commits, which step the context unit's own next_seq counter.
  usk_regs_counter #(
      .WIDTH(SEQ_W)
  ) u_next_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (frame_start),
      .value(next_seq)
  );

  // ===========================================================================
  // Label image registers
  // ===========================================================================
  logic [     31-BASE_LO_LSB:0] limg_base_lo;
  logic [        BASE_HI_W-1:0] limg_base_hi;
  logic [STRIDE_W-1:STRIDE_LSB] limg_stride;
  logic [     31-BASE_LO_LSB:0] remap_base_lo;
  logic [        BASE_HI_W-1:0] remap_base_hi;

  if (LABEL_IMAGE) begin : g_limg
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        limg_base_lo  <= '0;
        limg_base_hi  <= '0;
        limg_stride   <= '0;
        remap_base_lo <= '0;
        remap_base_hi <= '0;
      end else if (write_enable) begin
        if (reg_offset == CAM_LIMG_BASE_LO) begin
          limg_base_lo <= wdata[31:BASE_LO_LSB];
        end
        if (reg_offset == CAM_LIMG_BASE_HI) begin
          limg_base_hi <= wdata[BASE_HI_W-1:0];
        end
        if (reg_offset == CAM_LIMG_STRIDE) begin
          limg_stride <= wdata[STRIDE_W-1:STRIDE_LSB];
        end
        if (reg_offset == CAM_REMAP_BASE_LO) begin
          remap_base_lo <= wdata[31:BASE_LO_LSB];
        end
        if (reg_offset == CAM_REMAP_BASE_HI) begin
          remap_base_hi <= wdata[BASE_HI_W-1:0];
        end
      end
    end
  end else begin : g_no_limg
    assign limg_base_lo  = '0;
    assign limg_base_hi  = '0;
    assign limg_stride   = '0;
    assign remap_base_lo = '0;
    assign remap_base_hi = '0;
  end

  // ===========================================================================
  // Relabel registers
  // ===========================================================================
  logic                 [     31-BASE_LO_LSB:0] final_base_lo;
  logic                 [        BASE_HI_W-1:0] final_base_hi;
  logic                 [STRIDE_W-1:STRIDE_LSB] final_stride;
  logic                 [            SEQ_W-1:0] relabel_seq;
  usk_relabel_outcome_e                         relabel_outcome;
  logic                 [          COUNT_W-1:0] relabel_drops;

  if (RELABEL) begin : g_relabel
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        final_base_lo   <= '0;
        final_base_hi   <= '0;
        final_stride    <= '0;
        relabel_seq     <= '0;
        relabel_outcome <= RELABEL_NONE;
      end else begin
        if (write_enable && reg_offset == CAM_FINAL_BASE_LO) begin
          final_base_lo <= wdata[31:BASE_LO_LSB];
        end
        if (write_enable && reg_offset == CAM_FINAL_BASE_HI) begin
          final_base_hi <= wdata[BASE_HI_W-1:0];
        end
        if (write_enable && reg_offset == CAM_FINAL_STRIDE) begin
          final_stride <= wdata[STRIDE_W-1:STRIDE_LSB];
        end
        if (relabel.ended) begin
          relabel_seq     <= relabel.seq;
          relabel_outcome <= relabel.outcome;
        end
      end
    end

    usk_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_relabel_drops (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(write_enable && reg_offset == CAM_RELABEL_DROPS),
        .step (relabel.dropped),
        .value(relabel_drops)
    );
  end else begin : g_no_relabel
    assign final_base_lo   = '0;
    assign final_base_hi   = '0;
    assign final_stride    = '0;
    assign relabel_seq     = '0;
    assign relabel_outcome = RELABEL_NONE;
    assign relabel_drops   = '0;

    // verilator lint_off UNUSEDSIGNAL
    usk_relabel_stat_t unused_relabel;
    assign unused_relabel = relabel;
    // verilator lint_on UNUSEDSIGNAL
  end

  // ===========================================================================
  // Configuration out
  // ===========================================================================
  always_comb begin
    cfg              = '0;
    cfg.enable       = ctrl_enable && global_enable;
    cfg.select       = select;
    cfg.ring_base    = {base_hi, base_lo, BASE_LO_LSB'(0)};
    cfg.ring_size    = ring_size;
    cfg.ring_tail    = ring_tail;
    cfg.restart      = restart;
    cfg.limg_base    = {limg_base_hi, limg_base_lo, BASE_LO_LSB'(0)};
    cfg.limg_stride  = {limg_stride, STRIDE_LSB'(0)};
    cfg.remap_base   = {remap_base_hi, remap_base_lo, BASE_LO_LSB'(0)};
    cfg.final_base   = {final_base_hi, final_base_lo, BASE_LO_LSB'(0)};
    cfg.final_stride = {final_stride, STRIDE_LSB'(0)};
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    rdata = '0;
    case (reg_offset)
      CAM_CTRL:          rdata[0] = ctrl_enable;
      CAM_SELECT:        rdata[SET_W-1:0] = select;
      CAM_RING_BASE_LO:  rdata[31:BASE_LO_LSB] = base_lo;
      CAM_RING_BASE_HI:  rdata[BASE_HI_W-1:0] = base_hi;
      CAM_RING_SIZE:     rdata[RING_W-1:0] = ring_size;
      CAM_RING_HEAD:     rdata[RING_W-1:0] = stat.head;
      CAM_RING_TAIL:     rdata[RING_W-1:0] = ring_tail;
      CAM_STATUS:        rdata[0] = stat.halted;
      CAM_IRQ:           rdata[IRQ_BITS-1:0] = irq_status;
      CAM_IRQ_EN:        rdata[IRQ_BITS-1:0] = irq_enable;
      CAM_FRAMES:        rdata = frames;
      CAM_DROPS:         rdata = drops;
      CAM_TRUNCS:        rdata = truncs;
      CAM_LIMG_BASE_LO:  rdata[31:BASE_LO_LSB] = limg_base_lo;
      CAM_LIMG_BASE_HI:  rdata[BASE_HI_W-1:0] = limg_base_hi;
      CAM_LIMG_STRIDE:   rdata[STRIDE_W-1:STRIDE_LSB] = limg_stride;
      CAM_REMAP_BASE_LO: rdata[31:BASE_LO_LSB] = remap_base_lo;
      CAM_REMAP_BASE_HI: rdata[BASE_HI_W-1:0] = remap_base_hi;
      CAM_SEQ:           rdata[SEQ_W-1:0] = next_seq;
      CAM_FINAL_BASE_LO: rdata[31:BASE_LO_LSB] = final_base_lo;
      CAM_FINAL_BASE_HI: rdata[BASE_HI_W-1:0] = final_base_hi;
      CAM_FINAL_STRIDE:  rdata[STRIDE_W-1:STRIDE_LSB] = final_stride;
      CAM_RELABEL_STATUS: begin
        rdata[SEQ_W-1:0]      = relabel_seq;
        rdata[OUTCOME_LSB+:3] = relabel_outcome;
      end
      CAM_RELABEL_DROPS: rdata = relabel_drops;
      default:           rdata = '0;
    endcase
  end

endmodule
