// =============================================================================
// usk_regs.sv : APB4 register block and global registers
// =============================================================================

module usk_regs
  import usk_pkg::*;
#(
    parameter int unsigned ECC_SOURCES = 2,
    parameter int unsigned LOG_LEVEL_W = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection is not checked, every access is treated alike.
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    usk_csr_if.host ctx_csr,
    usk_csr_if.host lut_csr,

    output logic                       log_pop,
    output logic     [            1:0] log_irq_clear,
    output logic     [            1:0] log_irq_enable,
    input  logic     [LOG_LEVEL_W-1:0] log_count,
    input  logic     [           15:0] log_lost,
    input  usk_err_t                   log_head,
    input  logic                       log_head_valid,
    input  logic     [            1:0] log_irq_status,

    input  logic              [         SLOTS-1:0] slot_busy,
    input  logic              [RELABEL_JOBS_W-1:0] relabel_jobs,
    input  usk_relabel_stat_t [       CAMERAS-1:0] relabel_stat,
    output usk_cam_cfg_t      [       CAMERAS-1:0] cam_cfg,
    input  usk_cam_stat_t     [       CAMERAS-1:0] cam_stat,
    input  logic              [       CAMERAS-1:0] frame_start,
    input  logic              [       CAMERAS-1:0] frame_trunc,
    input  logic              [       CAMERAS-1:0] publish_trunc,

    input  logic        [ECC_SOURCES-1:0] ecc_corr,
    input  logic        [ECC_SOURCES-1:0] ecc_uncorr,
    output usk_inject_t                   inject,
    input  logic                          inject_done,

    output logic [CAMERAS-1:0] irq_cam
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [15:0] CAM_END = 16'(CAM_BASE + CAMERAS * CAM_STRIDE);
  localparam logic [15:0] SET_END = 16'(SET_BASE + CAMERAS * 16'h0400);
  localparam int unsigned CAM_OFFSET_W = 7;
  localparam int unsigned ECC_STEP_W = $clog2(ECC_SOURCES + 1);
  localparam int unsigned STATUS_JOBS_LSB = 4;

  localparam logic [31:0] BUILD_VALUE = {
    8'($clog2(MAX_HEIGHT)),
    8'($clog2(MAX_WIDTH)),
    8'($clog2(LABELS)),
    3'd0,
    RELABEL,
    LABEL_IMAGE,
    GRAY_STATS,
    MORPH,
    GRAY_STAGE
  };

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_GLOBAL,
    REGION_CAM,
    REGION_LUT,
    REGION_CTX
  } region_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_FORWARD,
    ST_RESPOND
  } apb_state_e;

  // ===========================================================================
  // Transfer capture
  // ===========================================================================
  // The address phase is taken in the setup cycle, so decode and the register
  // read have a cycle each before PREADY.
  apb_state_e                  state;
  region_e                     region;
  region_e                     setup_region;
  logic       [APB_ADDR_W-1:0] address;
  logic                        write;
  logic       [          31:0] wdata;
  logic                        strobe_ok;
  logic                        setup;
  logic                        setup_strobe_ok;
  logic                        forward;

  assign setup           = (state == ST_IDLE) && psel && !penable;
  assign setup_strobe_ok = !pwrite || (pstrb == 4'hF);

  always_comb begin
    setup_region = REGION_NONE;
    if (paddr[1:0] == 2'b00) begin
      if (paddr < CAM_BASE) begin
        setup_region = REGION_GLOBAL;
      end else if (paddr < CAM_END) begin
        setup_region = REGION_CAM;
      end else if ((paddr >= SET_BASE) && (paddr < SET_END)) begin
        setup_region = REGION_CTX;
      end
      if ((paddr == REG_LUT_ADDR) || (paddr == REG_LUT_DATA)) begin
        setup_region = REGION_LUT;
      end
    end
  end

  assign forward = setup_strobe_ok && ((setup_region == REGION_CTX) ||
                                       (setup_region == REGION_LUT));

  always_ff @(posedge clk) begin
    if (setup) begin
      address   <= paddr;
      write     <= pwrite;
      wdata     <= pwdata;
      strobe_ok <= setup_strobe_ok;
      region    <= setup_region;
    end
  end

  // ===========================================================================
  // Local decode
  // ===========================================================================
  logic                          local_access;
  logic                          global_mapped;
  logic                          write_enable;
  logic [           CAMERAS-1:0] cam_access;
  logic [           CAMERAS-1:0] cam_mapped;
  logic [                  31:0] cam_rdata     [CAMERAS];
  logic [CAM_OFFSET_W+CAM_W-1:0] cam_address;
  logic [             CAM_W-1:0] cam_index;

  assign local_access = (state == ST_ACCESS);
  assign cam_address  = address[CAM_OFFSET_W+CAM_W-1:0] - CAM_BASE[CAM_OFFSET_W+CAM_W-1:0];
  assign cam_index    = cam_address[CAM_OFFSET_W+:CAM_W];

  always_comb begin
    case (address)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_ERR_IRQ, REG_ERR_IRQ_EN,
      REG_ERRLOG_COUNT, REG_ERRLOG_HEAD0, REG_ERRLOG_HEAD1, REG_ERRLOG_POP,
      REG_ECC_CORR, REG_ECC_UNCORR, REG_INJECT, REG_INJECT_BITS:
      global_mapped = 1'b1;
      default: global_mapped = 1'b0;
    endcase
  end

  always_comb begin
    for (int c = 0; c < CAMERAS; c++) begin
      cam_access[c] = local_access && strobe_ok && (region == REGION_CAM) &&
          (cam_index == CAM_W'(c));
    end
  end

  assign write_enable = local_access && write && strobe_ok && (region == REGION_GLOBAL) &&
                        global_mapped;

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic                  global_enable;
  logic [           1:0] err_irq_enable;
  logic [           9:0] inject_bit_a;
  logic [           9:0] inject_bit_b;
  logic                  inject_arm;
  logic [           2:0] inject_mem;
  logic                  inject_double;
  logic                  inject_refused;
  logic [           9:0] armed_bit_a;
  logic [           9:0] armed_bit_b;
  logic [   COUNT_W-1:0] ecc_corr_count;
  logic [   COUNT_W-1:0] ecc_uncorr_count;
  logic [ECC_STEP_W-1:0] ecc_corr_step;
  logic [ECC_STEP_W-1:0] ecc_uncorr_step;

  // Codeword widths by memory number, 0 for the numbers that name no memory
  localparam int unsigned INJECT_MEMS = 8;

  logic [9:0] code_width          [INJECT_MEMS];
  logic [9:0] write_width;
  logic       inject_out_of_range;

  for (genvar memory = 0; memory < INJECT_MEMS; memory++) begin : g_code_width
    assign code_width[memory] = 10'(mem_code_w(memory));
  end

  assign write_width = code_width[wdata[3:1]];
  assign inject_out_of_range = (inject_bit_a >= write_width) ||
                               (wdata[4] && (inject_bit_b >= write_width));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_enable  <= 1'b0;
      err_irq_enable <= '0;
      inject_arm     <= 1'b0;
      inject_mem     <= '0;
      inject_double  <= 1'b0;
      inject_refused <= 1'b0;
      inject_bit_a   <= '0;
      inject_bit_b   <= '0;
      armed_bit_a    <= '0;
      armed_bit_b    <= '0;
    end else begin
      if (write_enable && (address == REG_CTRL)) begin
        global_enable <= wdata[0];
      end
      if (write_enable && (address == REG_ERR_IRQ_EN)) begin
        err_irq_enable <= wdata[1:0];
      end

      // A new write wins over the completion of the armed injection. The
      // bit numbers are copied, so a later INJECT_BITS write cannot move an
      // armed injection out of its memory's codeword.
      if (write_enable && (address == REG_INJECT)) begin
        inject_arm     <= wdata[0] && !inject_out_of_range;
        inject_mem     <= wdata[3:1];
        inject_double  <= wdata[4];
        inject_refused <= wdata[0] && inject_out_of_range;
        armed_bit_a    <= inject_bit_a;
        armed_bit_b    <= inject_bit_b;
      end else if (inject_done) begin
        inject_arm <= 1'b0;
      end
      if (write_enable && (address == REG_INJECT_BITS)) begin
        inject_bit_a <= wdata[9:0];
        inject_bit_b <= wdata[25:16];
      end
    end
  end

  assign log_pop        = write_enable && (address == REG_ERRLOG_POP);
  assign log_irq_clear  = (write_enable && (address == REG_ERR_IRQ)) ? wdata[1:0] : '0;
  assign log_irq_enable = err_irq_enable;

  // A rewrite while armed drops ARM for one cycle, so that the memories, which
  // take an injection on the rising edge of ARM, pick up the new value.
  logic inject_rearm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_rearm <= 1'b0;
    end else begin
      inject_rearm <= write_enable && (address == REG_INJECT) && wdata[0] && inject_arm;
    end
  end

  assign inject.arm        = inject_arm && !inject_rearm;
  assign inject.mem        = usk_mem_e'(inject_mem);
  assign inject.double_bit = inject_double;
  assign inject.bit_a      = armed_bit_a;
  assign inject.bit_b      = armed_bit_b;

  // ===========================================================================
  // ECC counters
  // ===========================================================================
  always_comb begin
    ecc_corr_step   = '0;
    ecc_uncorr_step = '0;
    for (int i = 0; i < ECC_SOURCES; i++) begin
      ecc_corr_step   = ecc_corr_step + ECC_STEP_W'(ecc_corr[i]);
      ecc_uncorr_step = ecc_uncorr_step + ECC_STEP_W'(ecc_uncorr[i]);
    end
  end

  usk_regs_counter #(
      .WIDTH   (COUNT_W),
      .STEP_W  (ECC_STEP_W),
      .SATURATE(1'b1)
  ) u_ecc_corr (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(write_enable && (address == REG_ECC_CORR)),
      .step (ecc_corr_step),
      .value(ecc_corr_count)
  );

  usk_regs_counter #(
      .WIDTH   (COUNT_W),
      .STEP_W  (ECC_STEP_W),
      .SATURATE(1'b1)
  ) u_ecc_uncorr (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(write_enable && (address == REG_ECC_UNCORR)),
      .step (ecc_uncorr_step),
      .value(ecc_uncorr_count)
  );

  // ===========================================================================
  // Camera blocks
  // ===========================================================================
  logic [CAMERAS-1:0] cam_irq;

  for (genvar c = 0; c < CAMERAS; c++) begin : g_cam
    usk_regs_cam u_cam (
        .clk          (clk),
        .rst_n        (rst_n),
        .access       (cam_access[c]),
        .write        (write),
        .offset       (cam_address[CAM_OFFSET_W-1:0]),
        .wdata        (wdata),
        .mapped       (cam_mapped[c]),
        .rdata        (cam_rdata[c]),
        .global_enable(global_enable),
        .stat         (cam_stat[c]),
        .frame_start  (frame_start[c]),
        .frame_trunc  (frame_trunc[c]),
        .publish_trunc(publish_trunc[c]),
        .relabel      (relabel_stat[c]),
        .cfg          (cam_cfg[c]),
        .irq          (cam_irq[c])
    );
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================
  logic [31:0] global_rdata;
  logic [31:0] local_rdata;
  logic        local_error;

  always_comb begin
    global_rdata = '0;
    case (address)
      REG_ID:           global_rdata = ID_VALUE;
      REG_BUILD:        global_rdata = BUILD_VALUE;
      REG_CTRL:         global_rdata[0] = global_enable;
      REG_STATUS: begin
        global_rdata[SLOTS-1:0]                       = slot_busy;
        global_rdata[STATUS_JOBS_LSB+:RELABEL_JOBS_W] = relabel_jobs;
      end
      REG_ERR_IRQ:      global_rdata[1:0] = log_irq_status;
      REG_ERR_IRQ_EN:   global_rdata[1:0] = err_irq_enable;
      REG_ERRLOG_COUNT: global_rdata = {log_lost, 8'd0, 8'(log_count)};
      REG_ERRLOG_HEAD0: begin
        global_rdata[4:0]   = log_head.code;
        global_rdata[9:8]   = log_head.cam;
        global_rdata[31:16] = log_head.seq;
      end
      REG_ERRLOG_HEAD1: global_rdata = {log_head_valid, 15'd0, log_head.detail};
      REG_ECC_CORR:     global_rdata = ecc_corr_count;
      REG_ECC_UNCORR:   global_rdata = ecc_uncorr_count;
      REG_INJECT:       global_rdata[5:0] = {inject_refused, inject_double, inject_mem, inject_arm};
      REG_INJECT_BITS:  global_rdata = {6'd0, inject_bit_b, 6'd0, inject_bit_a};
      default:          global_rdata = '0;
    endcase
  end

  always_comb begin
    local_rdata = '0;
    local_error = 1'b1;
    case (region)
      REGION_GLOBAL: begin
        local_rdata = global_rdata;
        local_error = !global_mapped;
      end
      REGION_CAM: begin
        local_rdata = cam_rdata[cam_index];
        local_error = !cam_mapped[cam_index];
      end
      default: ;
    endcase
    if (!strobe_ok) begin
      local_error = 1'b1;
    end
    if (write || local_error) begin
      local_rdata = '0;
    end
  end

  // ===========================================================================
  // Forwarded windows
  // ===========================================================================
  logic ctx_request;
  logic lut_request;
  logic forward_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_request <= 1'b0;
      lut_request <= 1'b0;
    end else if (setup) begin
      ctx_request <= forward && (setup_region == REGION_CTX);
      lut_request <= forward && (setup_region == REGION_LUT);
    end else if (forward_ack) begin
      ctx_request <= 1'b0;
      lut_request <= 1'b0;
    end
  end

  assign ctx_csr.req   = ctx_request;
  assign ctx_csr.write = write;
  assign ctx_csr.addr  = address;
  assign ctx_csr.wdata = wdata;
  assign lut_csr.req   = lut_request;
  assign lut_csr.write = write;
  assign lut_csr.addr  = address;
  assign lut_csr.wdata = wdata;

  assign forward_ack   = (ctx_request && ctx_csr.ack) || (lut_request && lut_csr.ack);

  // ===========================================================================
  // Transfer state
  // ===========================================================================
  logic        ready;
  logic        error;
  logic [31:0] read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      ready <= 1'b0;
      error <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (setup) begin
            state <= forward ? ST_FORWARD : ST_ACCESS;
          end
        end
        ST_ACCESS: begin
          state <= ST_RESPOND;
          ready <= 1'b1;
          error <= local_error;
        end
        ST_FORWARD: begin
          if (forward_ack) begin
            state <= ST_RESPOND;
            ready <= 1'b1;
            error <= ctx_request ? ctx_csr.err : lut_csr.err;
          end
        end
        ST_RESPOND: begin
          state <= ST_IDLE;
          ready <= 1'b0;
          error <= 1'b0;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (state == ST_ACCESS) begin
      read_data <= local_rdata;
    end else if ((state == ST_FORWARD) && forward_ack) begin
      if (write) begin
        read_data <= '0;
      end else if (ctx_request) begin
        read_data <= ctx_csr.err ? '0 : ctx_csr.rdata;
      end else begin
        read_data <= lut_csr.err ? '0 : lut_csr.rdata;
      end
    end
  end

  // PREADY and the interrupts are forced low during reset, which would
  // otherwise show the state before reset for its first cycle.
  assign pready  = ready && rst_n;
  assign pslverr = error && pready;
  assign prdata  = read_data;
  assign irq_cam = rst_n ? cam_irq : '0;

endmodule
