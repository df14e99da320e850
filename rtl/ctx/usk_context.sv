// =============================================================================
// usk_context.sv : context sets, frame commit and slot table
// =============================================================================

module usk_context
  import usk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
          usk_csr_if.dev                  csr,
    input usk_cam_cfg_t     [CAMERAS-1:0] cam_cfg,
          usk_commit_if.ctx               commit,
          usk_slot_if.ctx                 slots,
    input logic                           overflow_valid,
    input logic             [  CAM_W-1:0] overflow_cam,
    input logic             [  SEQ_W-1:0] overflow_seq,
    input logic                           hist_free,
    input logic                           remap_free
);

  // ===========================================================================
  // Register layout
  // ===========================================================================
  localparam int unsigned REGS = 32;
  localparam int unsigned REG_W = $clog2(REGS);
  localparam int unsigned ENTRY_W = CAM_W + SET_W;
  localparam int unsigned ENTRIES = CAMERAS * SETS;
  localparam int unsigned CAM_SPAN = 1024;
  localparam int unsigned ROI_FIRST = int'(SET_ROI_BASE) / 4;

  localparam int unsigned IDX_FRAME_SIZE = int'(SET_FRAME_SIZE) / 4;
  localparam int unsigned IDX_TIMEOUT = int'(SET_TIMEOUT) / 4;
  localparam int unsigned IDX_THRESH = int'(SET_THRESH) / 4;
  localparam int unsigned IDX_CLASSIFY = int'(SET_CLASSIFY) / 4;
  localparam int unsigned IDX_ROI_ENABLE = int'(SET_ROI_ENABLE) / 4;
  localparam int unsigned IDX_MORPH = int'(SET_MORPH) / 4;
  localparam int unsigned IDX_AREA_MIN = int'(SET_AREA_MIN) / 4;
  localparam int unsigned IDX_AREA_MAX = int'(SET_AREA_MAX) / 4;
  localparam int unsigned IDX_OPTIONS = int'(SET_OPTIONS) / 4;

  // Bit positions inside the 32-bit registers
  localparam int unsigned HI = 16;
  localparam int unsigned CL_THR = 0;
  localparam int unsigned CL_SRC_A = 4;
  localparam int unsigned CL_SRC_B = 8;
  localparam int unsigned CL_PAIR = 12;
  localparam int unsigned CL_PAGE = 13;
  localparam int unsigned CL_COMB = 16;
  localparam int unsigned CL_INV = 20;
  localparam int unsigned CL_SOBEL = 24;
  localparam int unsigned MORPH_W = $bits(usk_morph_cfg_t);

  function automatic logic [31:0] ones(input int unsigned bits, input int unsigned lsb);
    return ((32'd1 << bits) - 32'd1) << lsb;
  endfunction

  // Writable bits of each register, zero for a reserved offset
  function automatic logic [31:0] reg_mask(input int unsigned index);
    if (index >= ROI_FIRST && index < ROI_FIRST + 2 * ROIS)
      return (index % 2 == 0) ? ones(COL_W, 0) | ones(COL_W, HI) : ones(ROW_W, 0) | ones(ROW_W, HI);
    case (index)
      IDX_FRAME_SIZE: return ones(DIM_W, 0) | ones(HEIGHT_W, HI);
      IDX_TIMEOUT: return ones(TIMEOUT_W, 0);
      IDX_THRESH: return ones(PIX_W, 0) | ones(PIX_W, HI);
      IDX_CLASSIFY:
      return ones(
          SRC_W, CL_THR
      ) | ones(
          SRC_W, CL_SRC_A
      ) | ones(
          SRC_W, CL_SRC_B
      ) | ones(
          1, CL_PAIR
      ) | ones(
          1, CL_PAGE
      ) | ones(
          3, CL_COMB
      ) | ones(
          1, CL_INV
      ) | ones(
          2, CL_SOBEL
      );
      IDX_ROI_ENABLE: return ones(ROIS, 0);
      IDX_MORPH: return ones(MORPH_W, 0) | ones(MORPH_W, HI);
      IDX_AREA_MIN: return ones(AREA_W, 0);
      IDX_AREA_MAX: return ones(AREA_W, 0);
      IDX_OPTIONS: return ones(1, 0);
      default: return '0;
    endcase
  endfunction

  function automatic int unsigned mask_bits(input logic [31:0] mask);
    int unsigned count;
    count = 0;
    for (int b = 0; b < 32; b++) count += int'(mask[b]);
    return count;
  endfunction

  // Stored words keep only the writable bits, packed from bit 0
  function automatic logic [31:0] gather(input logic [31:0] mask, input logic [31:0] value);
    int unsigned k;
    gather = '0;
    k      = 0;
    for (int b = 0; b < 32; b++) begin
      if (mask[b]) begin
        gather[k] = value[b];
        k++;
      end
    end
  endfunction

  function automatic logic [31:0] scatter(input logic [31:0] mask, input logic [31:0] compact);
    int unsigned k;
    scatter = '0;
    k       = 0;
    for (int b = 0; b < 32; b++) begin
      if (mask[b]) begin
        scatter[b] = compact[k];
        k++;
      end
    end
  endfunction

  // ===========================================================================
  // Register bus decode
  // ===========================================================================
  logic               csr_hit;
  logic [  CAM_W-1:0] csr_cam;
  logic [  SET_W-1:0] csr_set;
  logic [  REG_W-1:0] csr_reg;
  logic               csr_busy;
  logic               csr_write;
  logic               csr_read;
  logic               commit_read;
  logic [ENTRY_W-1:0] read_entry;
  logic [  REG_W-1:0] read_reg;
  logic               read_hit;
  logic               read_limg;
  logic               read_relabel;

  localparam logic [CSR_ADDR_W-1:0] WINDOW_END = CSR_ADDR_W'(SET_BASE + CAMERAS * CAM_SPAN);

  assign csr_hit = (csr.addr >= SET_BASE) && (csr.addr < WINDOW_END);
  assign csr_cam = csr.addr[$clog2(CAM_SPAN)+:CAM_W];
  assign csr_set = csr.addr[$clog2(SET_STRIDE)+:SET_W];
  assign csr_reg = csr.addr[2+:REG_W];

  typedef enum logic [1:0] {
    C_IDLE,
    C_ACK
  } commit_e;

  commit_e               commit_state;
  logic    [ SLOT_W-1:0] free_slot;
  logic                  free_any;
  logic    [ENTRIES-1:0] limg_on;
  logic    [ENTRIES-1:0] relabel_on;
  logic                  remap_wait;

  // The commit owns the read port in its read cycle. A register read waits.
  // A commit also waits for a free histogram buffer, and a frame with the
  // label image on for a free remap buffer.
  assign remap_wait  = LABEL_IMAGE && limg_on[{commit.cam, cam_cfg[commit.cam].select}] && !remap_free;
  assign commit_read = (commit_state == C_IDLE) && commit.req && free_any && hist_free && !remap_wait;
  assign csr_write = csr.req && !csr_busy && csr.write && csr_hit;
  assign csr_read = csr.req && !csr_busy && !csr.write && csr_hit && !commit_read;

  assign read_entry = commit_read ? {commit.cam, cam_cfg[commit.cam].select} : {csr_cam, csr_set};

  // ===========================================================================
  // Set storage
  // ===========================================================================
  logic [REGS-1:0][31:0] stored;

  for (genvar r = 0; r < REGS; r++) begin : g_reg
    localparam logic [31:0] MASK = reg_mask(r);
    localparam int unsigned BITS = mask_bits(MASK);

    if (BITS > 0) begin : g_ram
      logic [BITS-1:0] rdata;
      logic [    31:0] wide;

      usk_ram_1r1w #(
          .WIDTH(BITS),
          .DEPTH(ENTRIES)
      ) u_ram (
          .clk  (clk),
          .re   (commit_read || csr_read),
          .raddr(read_entry),
          .rdata(rdata),
          .we   (csr_write && csr_reg == REG_W'(r)),
          .waddr({csr_cam, csr_set}),
          .wdata(BITS'(gather(MASK, csr.wdata)))
      );

      assign wide      = 32'(rdata);
      assign stored[r] = scatter(MASK, wide);
    end else begin : g_none
      assign stored[r] = '0;
    end
  end

  // The label image bit of every set is kept in flops only, because the
  // commit must know it before the set is read. It resets to 0 and reads
  // back from here, so firmware sees the option the next frame will use.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limg_on    <= '0;
      relabel_on <= '0;
    end else if (csr_write && csr_reg == REG_W'(IDX_OPTIONS)) begin
      limg_on[{csr_cam, csr_set}]    <= csr.wdata[1];
      relabel_on[{csr_cam, csr_set}] <= RELABEL && csr.wdata[2];
    end
  end

  // ===========================================================================
  // Register bus response
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_busy     <= 1'b0;
      read_hit     <= 1'b0;
      read_reg     <= '0;
      read_limg    <= 1'b0;
      read_relabel <= 1'b0;
      csr.ack      <= 1'b0;
      csr.err      <= 1'b0;
    end else begin
      csr.ack <= 1'b0;
      csr.err <= 1'b0;
      if (csr_busy) begin
        csr_busy <= 1'b0;
      end else if (csr.req && (csr.write || !commit_read || !csr_hit)) begin
        csr_busy     <= 1'b1;
        csr.ack      <= 1'b1;
        csr.err      <= !csr_hit;
        read_hit     <= csr_read;
        read_reg     <= csr_reg;
        read_limg    <= limg_on[{csr_cam, csr_set}];
        read_relabel <= relabel_on[{csr_cam, csr_set}];
      end
    end
  end

  always_comb begin
    csr.rdata = '0;
    if (read_hit) begin
      csr.rdata = stored[read_reg];
      if (read_reg == REG_W'(IDX_OPTIONS)) begin
        csr.rdata[1] = read_limg;
        csr.rdata[2] = read_relabel;
      end
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================
  logic     [   CAMERAS-1:0][SEQ_W-1:0] seq;
  logic     [     CAM_W-1:0]            commit_cam;
  logic     [     SET_W-1:0]            commit_set;
  logic     [AXI_ADDR_W-1:0]            commit_limg_base;
  logic     [  STRIDE_W-1:0]            commit_limg_stride;
  logic     [AXI_ADDR_W-1:0]            commit_remap_base;
  logic                                 commit_limg;
  logic                                 commit_relabel;
  logic     [AXI_ADDR_W-1:0]            commit_final_base;
  logic     [  STRIDE_W-1:0]            commit_final_stride;
  usk_ctx_t                             ctx;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slots.info[s].busy) begin
        free_any  = 1'b1;
        free_slot = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state <= C_IDLE;
      commit_cam   <= '0;
      commit_set   <= '0;
    end else begin
      case (commit_state)
        C_IDLE:
        if (commit_read) begin
          commit_state <= C_ACK;
          commit_cam   <= commit.cam;
          commit_set   <= cam_cfg[commit.cam].select;
        end
        C_ACK:   commit_state <= C_IDLE;
        default: commit_state <= C_IDLE;
      endcase
    end
  end

  // Label image addresses are sampled with the selector
  always_ff @(posedge clk) begin
    if (commit_read) begin
      commit_limg_base    <= cam_cfg[commit.cam].limg_base;
      commit_limg_stride  <= cam_cfg[commit.cam].limg_stride;
      commit_remap_base   <= cam_cfg[commit.cam].remap_base;
      commit_limg         <= LABEL_IMAGE && limg_on[{commit.cam, cam_cfg[commit.cam].select}];
      commit_relabel      <= RELABEL && relabel_on[{commit.cam, cam_cfg[commit.cam].select}];
      commit_final_base   <= cam_cfg[commit.cam].final_base;
      commit_final_stride <= cam_cfg[commit.cam].final_stride;
    end
  end

  assign commit.ack  = (commit_state == C_ACK);
  assign commit.slot = free_slot;

  // A size of 0 is taken as 1 and one above the build maximum as the maximum.
  // Only the slot copy is clamped, and the set reads back as written.
  function automatic logic [DIM_W-1:0] width_taken(input logic [DIM_W-1:0] written);
    if (written == '0) return DIM_W'(1);
    if (written > DIM_W'(MAX_WIDTH)) return DIM_W'(MAX_WIDTH);
    return written;
  endfunction

  function automatic logic [HEIGHT_W-1:0] height_taken(input logic [HEIGHT_W-1:0] written);
    if (written == '0) return HEIGHT_W'(1);
    if (written > HEIGHT_W'(MAX_HEIGHT)) return HEIGHT_W'(MAX_HEIGHT);
    return written;
  endfunction

  // Register images back into the context fields
  always_comb begin
    ctx               = '0;
    ctx.width         = width_taken(stored[IDX_FRAME_SIZE][DIM_W-1:0]);
    ctx.height        = height_taken(stored[IDX_FRAME_SIZE][HI+:HEIGHT_W]);
    ctx.timeout       = stored[IDX_TIMEOUT][TIMEOUT_W-1:0];
    ctx.thr_lo        = stored[IDX_THRESH][PIX_W-1:0];
    ctx.thr_hi        = stored[IDX_THRESH][HI+:PIX_W];
    ctx.thr_src       = usk_src_e'(stored[IDX_CLASSIFY][CL_THR+:SRC_W]);
    ctx.lut_src_a     = usk_src_e'(stored[IDX_CLASSIFY][CL_SRC_A+:SRC_W]);
    ctx.lut_src_b     = usk_src_e'(stored[IDX_CLASSIFY][CL_SRC_B+:SRC_W]);
    ctx.lut_pair      = stored[IDX_CLASSIFY][CL_PAIR];
    ctx.lut_page      = stored[IDX_CLASSIFY][CL_PAGE];
    ctx.combine       = usk_comb_e'(stored[IDX_CLASSIFY][CL_COMB+:3]);
    ctx.invert        = stored[IDX_CLASSIFY][CL_INV];
    ctx.sobel_shift   = stored[IDX_CLASSIFY][CL_SOBEL+:2];
    ctx.roi_enable    = stored[IDX_ROI_ENABLE][ROIS-1:0];
    ctx.morph[0]      = usk_morph_cfg_t'(stored[IDX_MORPH][MORPH_W-1:0]);
    ctx.morph[1]      = usk_morph_cfg_t'(stored[IDX_MORPH][HI+:MORPH_W]);
    ctx.area_min      = stored[IDX_AREA_MIN][AREA_W-1:0];
    ctx.area_max      = stored[IDX_AREA_MAX][AREA_W-1:0];
    ctx.border_remove = stored[IDX_OPTIONS][0];
    ctx.label_image   = commit_limg;
    ctx.relabel       = commit_relabel;
    for (int i = 0; i < ROIS; i++) begin
      ctx.roi[i].x0 = stored[ROI_FIRST+2*i][COL_W-1:0];
      ctx.roi[i].x1 = stored[ROI_FIRST+2*i][HI+:COL_W];
      ctx.roi[i].y0 = stored[ROI_FIRST+2*i+1][ROW_W-1:0];
      ctx.roi[i].y1 = stored[ROI_FIRST+2*i+1][HI+:ROW_W];
    end
  end

  // ===========================================================================
  // Slot table
  // ===========================================================================
  // Parameters and cut point are data and are not reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slots.info[s].busy   <= 1'b0;
        slots.info[s].tag    <= '0;
        slots.info[s].cut    <= 1'b0;
        slots.info[s].status <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slots.release_valid && slots.release_slot == SLOT_W'(s)) slots.info[s].busy <= 1'b0;

        if (commit.upd_valid && commit.upd_slot == SLOT_W'(s)) begin
          slots.info[s].status <= slots.info[s].status | commit.upd_status;
          if (commit.upd_cut) slots.info[s].cut <= 1'b1;
        end

        // Label exhaustion names its frame by camera and sequence number
        if (overflow_valid && slots.info[s].busy && slots.info[s].tag.cam == overflow_cam &&
            slots.info[s].tag.seq == overflow_seq) begin
          slots.info[s].status.overflowed <= 1'b1;
        end

        if (commit_state == C_ACK && free_slot == SLOT_W'(s)) begin
          slots.info[s].busy     <= 1'b1;
          slots.info[s].tag.cam  <= commit_cam;
          slots.info[s].tag.set  <= commit_set;
          slots.info[s].tag.slot <= SLOT_W'(s);
          slots.info[s].tag.seq  <= seq[commit_cam];
          slots.info[s].cut      <= 1'b0;
          slots.info[s].status   <= '0;
        end
      end
      if (commit_state == C_ACK) seq[commit_cam] <= seq[commit_cam] + 1'b1;
    end

    for (int s = 0; s < SLOTS; s++) begin
      if (commit_state == C_ACK && free_slot == SLOT_W'(s)) begin
        slots.info[s].ctx          <= ctx;
        slots.info[s].cut_row      <= '0;
        slots.info[s].cut_col      <= '0;
        slots.info[s].limg_base    <= commit_limg_base;
        slots.info[s].limg_stride  <= commit_limg_stride;
        slots.info[s].remap_base   <= commit_remap_base;
        slots.info[s].final_base   <= commit_final_base;
        slots.info[s].final_stride <= commit_final_stride;
      end else if (commit.upd_valid && commit.upd_slot == SLOT_W'(s) && commit.upd_cut &&
                   !slots.info[s].cut) begin
        slots.info[s].cut_row <= commit.upd_cut_row;
        slots.info[s].cut_col <= commit.upd_cut_col;
      end
    end
  end

endmodule
