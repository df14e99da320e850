// =============================================================================
// usk_classifier.sv : threshold, LUT and ROI foreground classifier
// =============================================================================

module usk_classifier
  import usk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          usk_gray_if.dst  in,
          usk_beat_if.src  out,
          usk_slot_if.user slots,
          usk_csr_if.dev   lut_csr
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Each lane copy is kept as 64-bit words, so one register-file macro holds
  // both pages of a lane.
  localparam int unsigned LUT_INDEX_W = 12;
  localparam int unsigned LUT_ADDR_W = LUT_INDEX_W + 1;
  localparam int unsigned PAIR_W = LUT_INDEX_W / 2;
  localparam int unsigned LUT_WORD_W = 64;
  localparam int unsigned LUT_BIT_W = $clog2(LUT_WORD_W);
  localparam int unsigned LUT_WORDS = 2 ** LUT_ADDR_W / LUT_WORD_W;
  localparam int unsigned LUT_WADDR_W = LUT_ADDR_W - LUT_BIT_W;

  // ===========================================================================
  // Pipeline control
  // ===========================================================================
  // All four stages move together. A beat that the output refuses moves to
  // a side register, so the stages advance on registered state alone and
  // out.ready never reaches in.ready, which the unit's own layout needs.
  logic alive;
  logic side_valid;
  logic advance;
  logic steal;
  logic load_wait;
  logic valid_in;
  logic valid_src;
  logic valid_lut;
  logic valid_out;
  logic src_new;

  // A register write that needs a LUT word holds the input. The source stage
  // then stops taking new beats, and the read ports are free for a clock
  // within two cycles whether or not the output moves.
  assign advance  = !valid_out || !side_valid;
  assign in.ready = alive && advance && !load_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive     <= 1'b0;
      valid_in  <= 1'b0;
      valid_src <= 1'b0;
      valid_lut <= 1'b0;
      valid_out <= 1'b0;
      src_new   <= 1'b0;
    end else begin
      alive   <= 1'b1;
      src_new <= advance && valid_in;
      if (advance) begin
        valid_in  <= in.valid && in.ready;
        valid_src <= valid_in;
        valid_lut <= valid_src;
        valid_out <= valid_lut;
      end
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  usk_gray_beat_t beat_in;

  always_ff @(posedge clk) begin
    if (advance) beat_in <= in.data;
  end

  // ===========================================================================
  // Source selection, threshold and ROI
  // ===========================================================================
  // Only the classifier's fields of the context are read here
  // verilator lint_off UNUSEDSIGNAL
  usk_ctx_t                                          ctx_in;
  // verilator lint_on UNUSEDSIGNAL
  logic     [  LANES-1:0]                            thr_hit;
  logic     [  LANES-1:0]                            roi_keep;
  logic     [  LANES-1:0][LUT_ADDR_W-1:0]            lut_index;
  logic     [SOURCES-1:0][     LANES-1:0][PIX_W-1:0] sources;

  assign ctx_in = slots.info[beat_in.base.slot].ctx;

  always_comb begin
    sources[SRC_RAW] = beat_in.base.gray;
    for (int s = 1; s < SOURCES; s++) sources[s] = beat_in.derived[s-1];
  end

  function automatic logic [PIX_W-1:0] pick(input usk_src_e sel, input int unsigned lane);
    logic [PIX_W-1:0] value;
    case (sel)
      SRC_SMOOTH: value = sources[SRC_SMOOTH][lane];
      SRC_SOBEL:  value = sources[SRC_SOBEL][lane];
      SRC_MAX:    value = sources[SRC_MAX][lane];
      SRC_MIN:    value = sources[SRC_MIN][lane];
      default:    value = sources[SRC_RAW][lane];
    endcase
    return value;
  endfunction

  always_comb begin
    logic [      PIX_W-1:0] level;
    logic [      PIX_W-1:0] source_a;
    logic [     PAIR_W-1:0] source_b;
    logic [LUT_INDEX_W-1:0] index;
    logic [      COL_W-1:0] column;
    logic [       ROIS-1:0] roi_hit;
    for (int lane = 0; lane < LANES; lane++) begin
      level         = pick(ctx_in.thr_src, lane);
      thr_hit[lane] = (level >= ctx_in.thr_lo) && (level <= ctx_in.thr_hi);

      source_a      = pick(ctx_in.lut_src_a, lane);
      source_b      = PAIR_W'(pick(ctx_in.lut_src_b, lane) >> (PIX_W - PAIR_W));
      if (ctx_in.lut_pair) index = {source_a[PIX_W-1-:PAIR_W], source_b};
      else index = source_a[PIX_W-1-:LUT_INDEX_W];
      lut_index[lane] = {ctx_in.lut_page, index};

      column          = {beat_in.base.beat, LANE_W'(lane)};
      for (int r = 0; r < ROIS; r++) begin
        roi_hit[r] = ctx_in.roi_enable[r]
                  && (column >= ctx_in.roi[r].x0) && (column <= ctx_in.roi[r].x1)
                  && (beat_in.base.row >= ctx_in.roi[r].y0)
                  && (beat_in.base.row <= ctx_in.roi[r].y1);
      end
      roi_keep[lane] = (ctx_in.roi_enable == '0) || (roi_hit != '0);
    end
  end

  // ===========================================================================
  // Source stage registers
  // ===========================================================================
  usk_beat_t                             beat_src;
  logic      [LANES-1:0]                 thr_src;
  logic      [LANES-1:0]                 roi_src;
  logic      [LANES-1:0][LUT_ADDR_W-1:0] index_src;
  usk_comb_e                             combine_src;
  logic                                  invert_src;

  always_ff @(posedge clk) begin
    if (advance) begin
      beat_src    <= beat_in.base;
      thr_src     <= thr_hit;
      roi_src     <= roi_keep;
      index_src   <= lut_index;
      combine_src <= ctx_in.combine;
      invert_src  <= ctx_in.invert;
    end
  end

  // ===========================================================================
  // LUT stage registers
  // ===========================================================================
  usk_beat_t             beat_lut;
  logic      [LANES-1:0] thr_lut;
  logic      [LANES-1:0] roi_lut;
  usk_comb_e             combine_lut;
  logic                  invert_lut;

  always_ff @(posedge clk) begin
    if (advance) begin
      beat_lut    <= beat_src;
      thr_lut     <= thr_src;
      roi_lut     <= roi_src;
      combine_lut <= combine_src;
      invert_lut  <= invert_src;
    end
  end

  // ===========================================================================
  // LUT register access
  // ===========================================================================
  // The macros have no write mask, so data writes go through a copy of the
  // addressed word. The copy is read from lane 0 when the address leaves it.
  // Firmware writes a page that no frame in flight selects. A write to the
  // page in use lands between two reads, and the pixel it first affects is
  // not defined.
  typedef enum logic [1:0] {
    CSR_IDLE = 2'd0,
    CSR_LOAD = 2'd1,
    CSR_FILL = 2'd2
  } usk_csr_state_e;

  usk_csr_state_e                                  csr_state;
  logic                                            csr_take;
  logic                                            csr_ack;
  logic                                            csr_err;
  logic           [CSR_DATA_W-1:0]                 csr_rdata;
  logic           [LUT_ADDR_W-1:0]                 lut_waddr;
  logic           [LUT_WORD_W-1:0]                 lut_word;
  logic           [LUT_WORD_W-1:0]                 lut_word_next;
  logic                                            word_loaded;
  logic                                            lut_we;
  logic                                            is_addr;
  logic                                            is_data;
  logic                                            data_write;
  logic           [     LANES-1:0][LUT_WORD_W-1:0] lut_rdata;

  assign is_addr = (lut_csr.addr == REG_LUT_ADDR);
  assign is_data = (lut_csr.addr == REG_LUT_DATA);
  assign data_write = lut_csr.write && is_data;
  assign csr_take   = lut_csr.req && !csr_ack && (csr_state == CSR_IDLE)
                    && !(data_write && !word_loaded);
  assign lut_we = csr_take && data_write;
  assign load_wait = (csr_state == CSR_LOAD);
  assign steal = load_wait && !src_new;

  always_comb begin
    lut_word_next                           = lut_word;
    lut_word_next[lut_waddr[LUT_BIT_W-1:0]] = lut_csr.wdata[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_state   <= CSR_IDLE;
      csr_ack     <= 1'b0;
      csr_err     <= 1'b0;
      csr_rdata   <= '0;
      lut_waddr   <= '0;
      word_loaded <= 1'b0;
    end else begin
      csr_ack <= csr_take;
      case (csr_state)
        CSR_LOAD: if (steal) csr_state <= CSR_FILL;
        CSR_FILL: begin
          csr_state   <= CSR_IDLE;
          word_loaded <= 1'b1;
        end
        default: begin
          if (lut_csr.req && !csr_ack && data_write && !word_loaded) csr_state <= CSR_LOAD;
        end
      endcase

      if (csr_take) begin
        csr_err   <= !(is_addr || is_data);
        csr_rdata <= (is_addr && !lut_csr.write) ? CSR_DATA_W'(lut_waddr) : '0;
        if (lut_csr.write && is_addr) begin
          lut_waddr   <= lut_csr.wdata[LUT_ADDR_W-1:0];
          word_loaded <= 1'b0;
        end
        if (lut_we) begin
          lut_waddr <= lut_waddr + 1'b1;
          if (lut_waddr[LUT_BIT_W-1:0] == '1) word_loaded <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (csr_state == CSR_FILL) lut_word <= lut_rdata[0];
    else if (lut_we) lut_word <= lut_word_next;
  end

  assign lut_csr.ack   = csr_ack;
  assign lut_csr.err   = csr_err;
  assign lut_csr.rdata = csr_rdata;

  // ===========================================================================
  // LUT lane copies
  // ===========================================================================
  logic                              lut_re;
  logic                              arrive_src;
  logic                              arrive_lut;
  logic [LANES-1:0][LUT_WADDR_W-1:0] lut_raddr;
  logic [LANES-1:0][  LUT_BIT_W-1:0] read_bit;
  logic [LANES-1:0]                  read_bits;
  logic [LANES-1:0]                  held_src;
  logic [LANES-1:0]                  held_lut;
  logic [LANES-1:0]                  lut_bit;

  // Each beat is read once, in its first cycle in the source stage, and the
  // bits are kept in whichever stage holds the beat when they arrive. Only
  // registered flags reach the macro enables and the steal, so the write's
  // read slot does not depend on the output advancing.
  assign lut_re = src_new || steal;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lut_raddr[lane] = index_src[lane][LUT_ADDR_W-1:LUT_BIT_W];
    end
    if (steal) lut_raddr[0] = lut_waddr[LUT_ADDR_W-1:LUT_BIT_W];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lut
    usk_ram_1r1w #(
        .WIDTH(LUT_WORD_W),
        .DEPTH(LUT_WORDS)
    ) u_lut (
        .clk  (clk),
        .re   (lut_re),
        .raddr(lut_raddr[lane]),
        .rdata(lut_rdata[lane]),
        .we   (lut_we),
        .waddr(lut_waddr[LUT_ADDR_W-1:LUT_BIT_W]),
        .wdata(lut_word_next)
    );
  end

  // Read data is only valid the cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_src <= 1'b0;
      arrive_lut <= 1'b0;
    end else begin
      arrive_src <= src_new && !advance;
      arrive_lut <= src_new && advance;
    end
  end

  always_ff @(posedge clk) begin
    if (src_new) begin
      for (int lane = 0; lane < LANES; lane++) read_bit[lane] <= index_src[lane][LUT_BIT_W-1:0];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) read_bits[lane] = lut_rdata[lane][read_bit[lane]];
  end

  // Held bits
  always_ff @(posedge clk) begin
    if (arrive_src) held_src <= read_bits;
    if (advance) held_lut <= arrive_src ? read_bits : held_src;
    else if (arrive_lut) held_lut <= read_bits;
  end

  assign lut_bit = arrive_lut ? read_bits : held_lut;

  // ===========================================================================
  // Combination and output
  // ===========================================================================
  logic [LANES-1:0] decision;
  logic [LANES-1:0] fg_next;

  always_comb begin
    case (combine_lut)
      COMB_LUT: decision = lut_bit;
      COMB_AND: decision = thr_lut & lut_bit;
      COMB_OR:  decision = thr_lut | lut_bit;
      COMB_XOR: decision = thr_lut ^ lut_bit;
      default:  decision = thr_lut;
    endcase
    fg_next = (decision ^ {LANES{invert_lut}}) & roi_lut & beat_lut.in_frame
            & {LANES{!beat_lut.flush}};
  end

  usk_beat_t beat_out;

  always_ff @(posedge clk) begin
    if (advance) begin
      beat_out    <= beat_lut;
      beat_out.fg <= fg_next;
    end
  end

  // ===========================================================================
  // Side register
  // ===========================================================================
  // The side beat is older than beat_out and leaves first. beat_side follows
  // beat_out while the side register is empty and is read only once
  // side_valid is set, so out.ready, a port with half the period, moves
  // side_valid alone.
  usk_beat_t beat_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid <= 1'b0;
    end else if (side_valid) begin
      if (out.ready) side_valid <= 1'b0;
    end else if (valid_out && !out.ready) begin
      side_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!side_valid) beat_side <= beat_out;
  end

  assign out.valid = side_valid || valid_out;
  assign out.data  = side_valid ? beat_side : beat_out;

endmodule
