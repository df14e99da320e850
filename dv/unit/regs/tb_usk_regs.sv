// =============================================================================
// tb_usk_regs.sv : register block and error log testbench
// =============================================================================

module tb_usk_regs;
  import usk_pkg::*;

  // ===========================================================================
  // Clock, reset and bench signals
  // ===========================================================================
  localparam int unsigned ACCESS_LIMIT = 4;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LEVEL_W = $clog2(LOG_DEPTH + 1);

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic          [APB_ADDR_W-1:0] paddr;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic          [          31:0] pwdata;
  logic          [           3:0] pstrb;
  logic          [           2:0] pprot;
  logic          [          31:0] prdata;
  logic                           pready;
  logic                           pslverr;

  logic                           log_pop;
  logic          [ECC_LOST_W-1:0] labeler_lost;
  logic          [           1:0] log_irq_clear;
  logic          [           1:0] log_irq_enable;
  logic          [   LEVEL_W-1:0] log_count;
  logic          [          15:0] log_lost;
  usk_err_t                       log_head;
  logic                           log_head_valid;
  logic          [           1:0] log_irq_status;
  logic                           irq_err;

  logic          [     SLOTS-1:0] slot_busy;
  usk_cam_cfg_t  [   CAMERAS-1:0] cam_cfg;
  usk_cam_stat_t [   CAMERAS-1:0] cam_stat;
  logic          [   CAMERAS-1:0] frame_start;
  logic          [   CAMERAS-1:0] frame_trunc;
  logic          [   CAMERAS-1:0] publish_trunc;
  logic          [           1:0] ecc_corr;
  logic          [           1:0] ecc_uncorr;
  usk_inject_t                    inject;
  logic                           inject_done;
  logic          [   CAMERAS-1:0] irq_cam;

  int unsigned                    ctx_latency;
  int unsigned                    lut_latency;

  usk_csr_if ctx_csr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_csr_if lut_csr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if source_err[5] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ===========================================================================
  // Design under test
  // ===========================================================================
  usk_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .ctx_csr       (ctx_csr),
      .lut_csr       (lut_csr),
      .log_pop       (log_pop),
      .log_irq_clear (log_irq_clear),
      .log_irq_enable(log_irq_enable),
      .log_count     (log_count),
      .log_lost      (log_lost),
      .log_head      (log_head),
      .log_head_valid(log_head_valid),
      .log_irq_status(log_irq_status),
      .slot_busy     (slot_busy),
      .relabel_jobs  ('0),
      .relabel_stat  ('0),
      .cam_cfg       (cam_cfg),
      .cam_stat      (cam_stat),
      .frame_start   (frame_start),
      .frame_trunc   (frame_trunc),
      .publish_trunc (publish_trunc),
      .ecc_corr      (ecc_corr),
      .ecc_uncorr    (ecc_uncorr),
      .inject        (inject),
      .inject_done   (inject_done),
      .irq_cam       (irq_cam)
  );

  usk_error_log log (
      .clk           (clk),
      .rst_n         (rst_n),
      .ingress_err   (source_err[0]),
      .labeler_err   (source_err[1]),
      .completion_err(source_err[2]),
      .dma_err       (source_err[3]),
      .ecc_err       (source_err[4]),
      .labeler_lost  (labeler_lost),
      .relabel_valid (1'b0),
      .relabel_entry ('0),
      .pop           (log_pop),
      .irq_clear     (log_irq_clear),
      .irq_enable    (log_irq_enable),
      .count         (log_count),
      .lost          (log_lost),
      .head          (log_head),
      .head_valid    (log_head_valid),
      .irq_status    (log_irq_status),
      .irq_err       (irq_err)
  );

  tb_csr_device #(
      .BASE(SET_BASE),
      .SIZE(16'h1000)
  ) ctx_device (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (ctx_csr),
      .latency(ctx_latency)
  );

  tb_csr_device #(
      .BASE(REG_LUT_ADDR),
      .SIZE(16'h0008)
  ) lut_device (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (lut_csr),
      .latency(lut_latency)
  );

  // ===========================================================================
  // Error sources
  // ===========================================================================
  logic     [4:0] source_valid;
  usk_err_t [4:0] source_entry;

  for (genvar s = 0; s < 5; s++) begin : g_source
    assign source_err[s].valid = source_valid[s];
    assign source_err[s].err   = source_entry[s];
  end

  // ===========================================================================
  // Checking
  // ===========================================================================
  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  function automatic void check_value(input logic [31:0] got, input logic [31:0] want,
                                      input string what);
    check(got === want, $sformatf("%s: got 0x%08h, expected 0x%08h", what, got, want));
  endfunction

  // Interrupts and PREADY must stay low through every reset cycle
  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      check(pready === 1'b0, "PREADY low in reset");
      check(irq_cam === '0, "irq_cam low in reset");
      check(irq_err === 1'b0, "irq_err low in reset");
    end
  end

  // ===========================================================================
  // APB host
  // ===========================================================================
  // The host drives on the falling edge, so every signal is stable at the
  // rising edge where the block samples it.
  int last_access_cycles;

  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
  endtask

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic error);
    int cycles;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    cycles  = 1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      cycles++;
      if (cycles > 20) begin
        check(0, $sformatf("access to 0x%04h never completed", addr));
        break;
      end
    end
    rdata              = prdata;
    error              = pslverr;
    last_access_cycles = cycles;
    check(cycles <= ACCESS_LIMIT, $sformatf("access to 0x%04h took %0d cycles", addr, cycles));
    @(negedge clk);
    apb_idle();
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit want_error = 1'b0);
    logic [31:0] rdata;
    logic        error;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, error);
    check(error === want_error, $sformatf("PSLVERR of write to 0x%04h", addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit want_error = 1'b0);
    logic error;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error);
    check(error === want_error, $sformatf("PSLVERR of read of 0x%04h", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    check_value(data, want, what);
  endtask

  // ===========================================================================
  // Hardware event drivers
  // ===========================================================================
  task automatic clear_events();
    frame_start   = '0;
    frame_trunc   = '0;
    publish_trunc = '0;
    ecc_corr      = '0;
    ecc_uncorr    = '0;
    inject_done   = 1'b0;
    source_valid  = '0;
    labeler_lost  = '0;
    for (int c = 0; c < CAMERAS; c++) begin
      cam_stat[c].frame_done = 1'b0;
      cam_stat[c].drop       = 1'b0;
      cam_stat[c].halt       = 1'b0;
    end
  endtask

  typedef enum int {
    EV_FRAME_DONE,
    EV_DROP,
    EV_HALT,
    EV_PUBLISH_TRUNC,
    EV_FRAME_START,
    EV_FRAME_TRUNC,
    EV_ECC_CORR,
    EV_ECC_UNCORR,
    EV_INJECT_DONE,
    EV_LOG_ENTRY
  } event_e;

  usk_err_t event_entry;

  task automatic raise_event(input event_e kind, input int cam);
    case (kind)
      EV_FRAME_DONE:    cam_stat[cam].frame_done = 1'b1;
      EV_DROP:          cam_stat[cam].drop = 1'b1;
      EV_HALT:          cam_stat[cam].halt = 1'b1;
      EV_PUBLISH_TRUNC: publish_trunc[cam] = 1'b1;
      EV_FRAME_START:   frame_start[cam] = 1'b1;
      EV_FRAME_TRUNC:   frame_trunc[cam] = 1'b1;
      EV_ECC_CORR:      ecc_corr[cam] = 1'b1;
      EV_ECC_UNCORR:    ecc_uncorr[cam] = 1'b1;
      EV_INJECT_DONE:   inject_done = 1'b1;
      EV_LOG_ENTRY: begin
        source_valid[cam] = 1'b1;
        source_entry[cam] = event_entry;
      end
      default:          ;
    endcase
  endtask

  // One-cycle pulse, raised at the falling edge `delay` cycles from now
  task automatic pulse(input event_e kind, input int cam, input int delay);
    repeat (delay) @(negedge clk);
    raise_event(kind, cam);
    @(negedge clk);
    clear_events();
  endtask

  task automatic write_with_event(input logic [15:0] addr, input logic [31:0] data,
                                  input event_e kind, input int cam, input int delay);
    fork
      apb_write(addr, data);
      pulse(kind, cam, delay);
    join
  endtask

  // ===========================================================================
  // Address helpers
  // ===========================================================================
  function automatic logic [15:0] cam_reg(input int cam, input logic [15:0] offset);
    return CAM_BASE + 16'(cam) * CAM_STRIDE + offset;
  endfunction

  localparam logic [31:0] BUILD_WANT = {
    8'($clog2(MAX_HEIGHT)),
    8'($clog2(MAX_WIDTH)),
    8'($clog2(LABELS)),
    4'h0,
    LABEL_IMAGE,
    GRAY_STATS,
    MORPH,
    GRAY_STAGE
  };

  // Read-write registers with their writable masks
  typedef struct {
    logic [15:0] offset;
    logic [31:0] mask;
    string       name;
  } rw_reg_t;

  rw_reg_t global_rw[$];
  rw_reg_t camera_rw[$];

  initial begin
    global_rw = '{
        '{REG_CTRL, 32'h0000_0001, "CTRL"},
        '{REG_ERR_IRQ_EN, 32'h0000_0003, "ERR_IRQ_EN"},
        '{REG_INJECT_BITS, 32'h03FF_03FF, "INJECT_BITS"}
    };
    camera_rw = '{
        '{CAM_SELECT, 32'h0000_0007, "CAM_SELECT"},
        '{CAM_RING_BASE_LO, 32'hFFFF_FFC0, "RING_BASE_LO"},
        '{CAM_RING_BASE_HI, 32'h0000_00FF, "RING_BASE_HI"},
        '{CAM_RING_SIZE, 32'h00FF_FFFF, "RING_SIZE"},
        '{CAM_RING_TAIL, 32'h00FF_FFFF, "RING_TAIL"},
        '{CAM_IRQ_EN, 32'h0000_000F, "CAM_IRQ_EN"}
    };
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic reset_block(input int cycles);
    rst_n = 1'b0;
    apb_idle();
    clear_events();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    expect_read(REG_ID, 32'h5553_0101, "ID, block code and version 1.1");
    expect_read(REG_BUILD, BUILD_WANT, "BUILD");
    expect_read(REG_CTRL, 0, "CTRL");
    expect_read(REG_STATUS, 0, "STATUS");
    expect_read(REG_ERR_IRQ, 0, "ERR_IRQ");
    expect_read(REG_ERR_IRQ_EN, 0, "ERR_IRQ_EN");
    expect_read(REG_ERRLOG_COUNT, 0, "ERRLOG_COUNT");
    expect_read(REG_ERRLOG_HEAD0, 0, "ERRLOG_HEAD0");
    expect_read(REG_ERRLOG_HEAD1, 0, "ERRLOG_HEAD1");
    expect_read(REG_ECC_CORR, 0, "ECC_CORR");
    expect_read(REG_ECC_UNCORR, 0, "ECC_UNCORR");
    expect_read(REG_INJECT, 0, "INJECT");
    expect_read(REG_INJECT_BITS, 0, "INJECT_BITS");
    expect_read(REG_LUT_ADDR, 0, "LUT_ADDR");
    expect_read(REG_LUT_DATA, 0, "LUT_DATA");
    for (int c = 0; c < CAMERAS; c++) begin
      for (logic [15:0] offset = 0; offset <= CAM_TRUNCS; offset += 4) begin
        expect_read(cam_reg(c, offset), 0, $sformatf("camera %0d offset 0x%02h", c, offset));
      end
      expect_read(cam_reg(c, CAM_SEQ), 0, $sformatf("camera %0d CAM_SEQ", c));
    end
    check(cam_cfg === '0, "cam_cfg after reset");
    check(inject === '0, "inject after reset");
    check(irq_cam === '0 && irq_err === 1'b0, "interrupts after reset");
    apb_read(REG_ERRLOG_POP, data);
    check_value(data, 0, "ERRLOG_POP reads zero");
  endtask

  task automatic test_read_back();
    logic [31:0] pattern[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_5A5A, 32'h5A5A_A5A5};
    foreach (pattern[p]) begin
      foreach (global_rw[i]) begin
        apb_write(global_rw[i].offset, pattern[p]);
        expect_read(global_rw[i].offset, pattern[p] & global_rw[i].mask, global_rw[i].name);
      end
      for (int c = 0; c < CAMERAS; c++) begin
        foreach (camera_rw[i]) begin
          logic [31:0] value;
          value = pattern[p] ^ (32'h1111_1111 * c);
          apb_write(cam_reg(c, camera_rw[i].offset), value);
          expect_read(cam_reg(c, camera_rw[i].offset), value & camera_rw[i].mask, $sformatf(
                      "camera %0d %s", c, camera_rw[i].name));
        end
      end
    end

    // Configuration outputs follow the registers
    apb_write(REG_CTRL, 0);
    for (int c = 0; c < CAMERAS; c++) begin
      apb_write(cam_reg(c, CAM_CTRL), 1);
      apb_write(cam_reg(c, CAM_SELECT), c + 3);
      apb_write(cam_reg(c, CAM_RING_BASE_LO), 32'h1234_5678 + c * 32'h100);
      apb_write(cam_reg(c, CAM_RING_BASE_HI), 32'hAB - c);
      apb_write(cam_reg(c, CAM_RING_SIZE), 32'h100 + c);
      apb_write(cam_reg(c, CAM_RING_TAIL), 32'h10 + c);
      expect_read(cam_reg(c, CAM_CTRL), 1, "CAM_CTRL.ENABLE");
    end
    for (int c = 0; c < CAMERAS; c++) begin
      check(cam_cfg[c].enable === 1'b0, "enable needs CTRL.ENABLE");
      check(cam_cfg[c].select === SET_W'(c + 3), "select output");
      check(cam_cfg[c].ring_base === {8'hAB - 8'(c), 32'h1234_5640 + c * 32'h100},
            "ring base output");
      check(cam_cfg[c].ring_size === 24'h100 + 24'(c), "ring size output");
      check(cam_cfg[c].ring_tail === 24'h10 + 24'(c), "ring tail output");
    end
    apb_write(REG_CTRL, 1);
    for (int c = 0; c < CAMERAS; c++) begin
      check(cam_cfg[c].enable === 1'b1, "enable with both bits");
    end
    apb_write(cam_reg(2, CAM_CTRL), 0);
    check(cam_cfg[2].enable === 1'b0 && cam_cfg[1].enable === 1'b1, "camera enable alone");
  endtask

  task automatic test_restart();
    int pulses = 0;
    fork
      apb_write(cam_reg(1, CAM_CTRL), 32'h3);
      repeat (8) begin
        @(negedge clk);
        if (cam_cfg[1].restart === 1'b1) pulses++;
        check(cam_cfg[0].restart !== 1'b1 && cam_cfg[2].restart !== 1'b1,
              "restart on camera 1 only");
      end
    join
    check(pulses == 1, $sformatf("restart pulse lasted %0d cycles", pulses));
    expect_read(cam_reg(1, CAM_CTRL), 32'h1, "RESTART reads zero");
    fork
      apb_write(cam_reg(1, CAM_CTRL), 32'h1);
      repeat (8) begin
        @(negedge clk);
        check(cam_cfg[1].restart !== 1'b1, "no restart without the bit");
      end
    join
  endtask

  task automatic test_read_only();
    logic [15:0] ro_global[5] = '{
        REG_ID,
        REG_BUILD,
        REG_STATUS,
        REG_ERRLOG_COUNT,
        REG_ERRLOG_HEAD0
    };
    foreach (ro_global[i]) begin
      apb_write(ro_global[i], 32'hFFFF_FFFF);
    end
    apb_write(REG_ERRLOG_HEAD1, 32'hFFFF_FFFF);
    expect_read(REG_ID, ID_VALUE, "ID after write");
    expect_read(REG_BUILD, BUILD_WANT, "BUILD after write");
    expect_read(REG_STATUS, 0, "STATUS after write");
    expect_read(REG_ERRLOG_COUNT, 0, "ERRLOG_COUNT after write");
    expect_read(REG_ERRLOG_HEAD1, 0, "ERRLOG_HEAD1 after write");
    for (int c = 0; c < CAMERAS; c++) begin
      apb_write(cam_reg(c, CAM_RING_HEAD), 32'hFFFF_FFFF);
      apb_write(cam_reg(c, CAM_STATUS), 32'hFFFF_FFFF);
      apb_write(cam_reg(c, CAM_SEQ), 32'hFFFF_FFFF);
      expect_read(cam_reg(c, CAM_RING_HEAD), 0, "RING_HEAD after write");
      expect_read(cam_reg(c, CAM_STATUS), 0, "CAM_STATUS after write");
      expect_read(cam_reg(c, CAM_SEQ), 0, "CAM_SEQ after write");
    end
  endtask

  task automatic test_status_inputs();
    slot_busy = 4'b1010;
    for (int c = 0; c < CAMERAS; c++) begin
      cam_stat[c].head   = 24'hABC000 + 24'(c);
      cam_stat[c].halted = c[0];
    end
    @(negedge clk);
    expect_read(REG_STATUS, 32'hA, "STATUS slots");
    for (int c = 0; c < CAMERAS; c++) begin
      expect_read(cam_reg(c, CAM_RING_HEAD), 32'hABC000 + c, "RING_HEAD");
      expect_read(cam_reg(c, CAM_STATUS), c % 2, "CAM_STATUS.HALTED");
    end
    slot_busy = '0;
    for (int c = 0; c < CAMERAS; c++) begin
      cam_stat[c].head   = '0;
      cam_stat[c].halted = 1'b0;
    end
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic error;
    logic [15:0] unmapped[$] = '{
        16'h0018,
        16'h001C,
        16'h0048,
        16'h004C,
        16'h00FC,
        16'h0300,
        16'h0FFC,
        16'h2000,
        16'hFFFC,
        16'h8000
    };
    for (int c = 0; c < CAMERAS; c++) begin
      unmapped.push_back(cam_reg(c, 16'h004C));
      unmapped.push_back(cam_reg(c, 16'h007C));
      if (!LABEL_IMAGE) begin
        for (logic [15:0] offset = CAM_LIMG_BASE_LO; offset <= CAM_REMAP_BASE_HI; offset += 4) begin
          unmapped.push_back(cam_reg(c, offset));
        end
      end
    end
    apb_write(REG_CTRL, 0);
    for (int c = 0; c < CAMERAS; c++) begin
      apb_write(cam_reg(c, CAM_RING_SIZE), 0);
    end
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1'b1);
      apb_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // Unaligned addresses are not registers
    apb_read(REG_CTRL + 1, data, 1'b1);
    apb_write(REG_CTRL + 2, 32'h1, 1'b1);
    expect_read(REG_CTRL, 0, "CTRL after unaligned write");

    // Writes with partial strobes are ignored
    for (int s = 0; s < 15; s++) begin
      apb_transfer(1'b1, REG_CTRL, 32'h1, 4'(s), data, error);
      check(error === 1'b1, $sformatf("PSLVERR with strobes %b", 4'(s)));
      apb_transfer(1'b1, cam_reg(s % CAMERAS, CAM_RING_SIZE), 32'hFF, 4'(s), data, error);
      check(error === 1'b1, "PSLVERR on camera write with strobes");
      apb_transfer(1'b1, SET_BASE + 16'h10, 32'h55, 4'(s), data, error);
      check(error === 1'b1, "PSLVERR on set write with strobes");
    end
    expect_read(REG_CTRL, 0, "CTRL after bad strobes");
    for (int c = 0; c < CAMERAS; c++) begin
      expect_read(cam_reg(c, CAM_RING_SIZE), 0, "RING_SIZE after bad strobes");
    end
    check(ctx_device.accesses == 0, "bad-strobe write reached the context window");

    // Reads ignore the strobes
    apb_transfer(1'b0, REG_ID, 32'h0, 4'hF, data, error);
    check(error === 1'b0 && data === ID_VALUE, "read ignores strobes");

    // A pop with bad strobes does not pop
    event_entry = '{code: ERR_TIMEOUT, cam: 2'd1, seq: 16'h1, detail: 16'h2};
    pulse(EV_LOG_ENTRY, 0, 0);
    apb_transfer(1'b1, REG_ERRLOG_POP, 32'h1, 4'h3, data, error);
    check(error === 1'b1, "PSLVERR on pop with strobes");
    expect_read(REG_ERRLOG_COUNT, 1, "pop with bad strobes had no effect");
    apb_write(REG_ERRLOG_POP, 0);
    apb_write(REG_ERR_IRQ, 3);
  endtask

  task automatic test_forwarding();
    logic [31:0] data;
    for (int latency = 0; latency < 2; latency++) begin
      ctx_latency = latency;
      lut_latency = latency;
      for (int c = 0; c < CAMERAS; c++) begin
        for (int s = 0; s < SETS; s += 3) begin
          logic [15:0] base;
          base = SET_BASE + 16'(c) * 16'h400 + 16'(s) * SET_STRIDE;
          apb_write(base + SET_THRESH, 32'h0ABC_0123 + c * 16 + s);
          apb_write(base + SET_ROI_BASE + 8, 32'h1FFF_0000 - s);
          expect_read(base + SET_THRESH, 32'h0ABC_0123 + c * 16 + s, "set read-back");
          expect_read(base + SET_ROI_BASE + 8, 32'h1FFF_0000 - s, "ROI read-back");
          apb_read(base + 16'h24, data, 1'b1);
          apb_write(base + 16'h24, 32'h1, 1'b1);
        end
      end
      apb_write(REG_LUT_ADDR, 32'h1234);
      expect_read(REG_LUT_ADDR, 32'h1234, "LUT_ADDR forwarded");
      apb_write(REG_LUT_DATA, 32'h1);
      expect_read(REG_LUT_DATA, 32'h1, "LUT_DATA forwarded");
    end
    ctx_latency = 0;
    lut_latency = 0;
  endtask

  // Cycle, counted from the setup phase, in which a write to a register takes
  // effect. Found from the port: the interrupt output rises in the cycle after
  // an enable write lands.
  int effect_cycle;

  task automatic find_effect_cycle();
    int cycle = 0;
    int rise = -1;
    pulse(EV_FRAME_DONE, 0, 0);
    fork
      apb_write(cam_reg(0, CAM_IRQ_EN), 32'h1);
      begin
        repeat (8) begin
          @(negedge clk);
          cycle++;
          if (rise < 0 && irq_cam[0] === 1'b1) rise = cycle;
        end
      end
    join
    effect_cycle = rise - 1;
    check(effect_cycle >= 0 && effect_cycle <= ACCESS_LIMIT, $sformatf(
          "write effect cycle %0d", effect_cycle));
    apb_write(cam_reg(0, CAM_IRQ_EN), 32'h0);
    apb_write(cam_reg(0, CAM_IRQ), 32'hF);
    $display("write effect cycle after setup: %0d", effect_cycle);
  endtask

  task automatic test_cam_irq();
    logic   [31:0] data;
    event_e        set_kind[4] = '{EV_FRAME_DONE, EV_DROP, EV_HALT, EV_PUBLISH_TRUNC};
    for (int c = 0; c < CAMERAS; c++) begin
      apb_write(cam_reg(c, CAM_IRQ_EN), 32'hF);
      for (int b = 0; b < 4; b++) begin
        check(irq_cam[c] === 1'b0, "irq low before the event");
        pulse(set_kind[b], c, 0);
        expect_read(cam_reg(c, CAM_IRQ), 1 << b, $sformatf("CAM_IRQ bit %0d", b));
        check(irq_cam === 4'(1 << c), "irq_cam follows CAM_IRQ");
        apb_write(cam_reg(c, CAM_IRQ_EN), 32'hF & ~(1 << b));
        check(irq_cam[c] === 1'b0, "irq masked by its enable");
        apb_write(cam_reg(c, CAM_IRQ_EN), 32'hF);
        apb_write(cam_reg(c, CAM_IRQ), 32'hF & ~(1 << b));
        expect_read(cam_reg(c, CAM_IRQ), 1 << b, "W1C of other bits");
        apb_write(cam_reg(c, CAM_IRQ), 1 << b);
        expect_read(cam_reg(c, CAM_IRQ), 0, "W1C clears");
      end
      apb_write(cam_reg(c, CAM_IRQ_EN), 32'h0);
    end

    // Set and clear meet: the bit stays set when the event is at or after the
    // write, and is cleared when the event came first.
    for (int delay = 0; delay <= effect_cycle + 2; delay++) begin
      pulse(EV_DROP, 3, 0);
      write_with_event(cam_reg(3, CAM_IRQ), 32'h2, EV_DROP, 3, delay);
      apb_read(cam_reg(3, CAM_IRQ), data);
      check_value(data, (delay >= effect_cycle) ? 32'h2 : 32'h0, $sformatf(
                  "CAM_IRQ clear with event %0d cycles after setup", delay));
      apb_write(cam_reg(3, CAM_IRQ), 32'hF);
    end
  endtask

  typedef struct {
    logic [15:0] offset;
    event_e      kind;
  } counter_t;

  task automatic test_counters();
    logic [31:0] data;
    counter_t counter[3] = '{
        '{CAM_FRAMES, EV_FRAME_START},
        '{CAM_DROPS, EV_DROP},
        '{CAM_TRUNCS, EV_FRAME_TRUNC}
    };
    for (int c = 0; c < CAMERAS; c++) begin
      foreach (counter[k]) apb_write(cam_reg(c, counter[k].offset), 0);
    end
    for (int c = 0; c < CAMERAS; c++) begin
      foreach (counter[k]) begin
        for (int n = 0; n < 5 + c; n++) begin
          pulse(counter[k].kind, c, 1);
        end
        expect_read(cam_reg(c, counter[k].offset), 5 + c, "counter counts events");
        apb_write(cam_reg(c, counter[k].offset), 32'hDEAD);
        expect_read(cam_reg(c, counter[k].offset), 0, "counter write clears");

        // Clear and event meet
        for (int delay = 0; delay <= effect_cycle + 2; delay++) begin
          pulse(counter[k].kind, c, 0);
          pulse(counter[k].kind, c, 0);
          write_with_event(cam_reg(c, counter[k].offset), 0, counter[k].kind, c, delay);
          expect_read(cam_reg(c, counter[k].offset), (delay >= effect_cycle) ? 1 : 0, $sformatf(
                      "counter clear with event %0d cycles after setup", delay));
          apb_write(cam_reg(c, counter[k].offset), 0);
        end
      end
      apb_write(cam_reg(c, CAM_IRQ), 32'hF);
    end

    // Sequence numbers follow the commits and are never cleared
    for (int c = 0; c < CAMERAS; c++) begin
      apb_read(cam_reg(c, CAM_SEQ), data);
      check_value(data, (5 + c) + 3 * (effect_cycle + 3), $sformatf("CAM_SEQ of camera %0d", c));
    end

    // ECC counts: both sources in one cycle count twice
    for (int n = 0; n < 3; n++) pulse(EV_ECC_CORR, 0, 0);
    fork
      pulse(EV_ECC_CORR, 0, 0);
      pulse(EV_ECC_CORR, 1, 0);
    join
    pulse(EV_ECC_UNCORR, 1, 0);
    expect_read(REG_ECC_CORR, 5, "ECC_CORR");
    expect_read(REG_ECC_UNCORR, 1, "ECC_UNCORR");
    for (int delay = 0; delay <= effect_cycle + 2; delay++) begin
      write_with_event(REG_ECC_CORR, 0, EV_ECC_CORR, 1, delay);
      expect_read(REG_ECC_CORR, (delay >= effect_cycle) ? 1 : 0, "ECC_CORR clear with event");
      write_with_event(REG_ECC_UNCORR, 0, EV_ECC_UNCORR, 0, delay);
      expect_read(REG_ECC_UNCORR, (delay >= effect_cycle) ? 1 : 0, "ECC_UNCORR clear with event");
    end
    apb_write(REG_ECC_CORR, 0);
    apb_write(REG_ECC_UNCORR, 0);
  endtask

  // The ECC counts are loaded close to the top, because 2^32 events would take
  // too long. Both sources in one cycle then step past the top, which must
  // saturate rather than wrap.
  task automatic test_ecc_saturation();
    @(negedge clk);
    force dut.u_ecc_corr.value = 32'hFFFF_FFFE;
    force dut.u_ecc_uncorr.value = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.u_ecc_corr.value;
    release dut.u_ecc_uncorr.value;

    fork
      pulse(EV_ECC_CORR, 0, 0);
      pulse(EV_ECC_CORR, 1, 0);
      pulse(EV_ECC_UNCORR, 0, 0);
      pulse(EV_ECC_UNCORR, 1, 0);
    join
    expect_read(REG_ECC_CORR, 32'hFFFF_FFFF, "ECC_CORR saturates on a step of two");
    expect_read(REG_ECC_UNCORR, 32'hFFFF_FFFF, "ECC_UNCORR reaches the top exactly");
    fork
      pulse(EV_ECC_CORR, 1, 0);
      pulse(EV_ECC_UNCORR, 0, 0);
    join
    expect_read(REG_ECC_CORR, 32'hFFFF_FFFF, "ECC_CORR stays saturated");
    expect_read(REG_ECC_UNCORR, 32'hFFFF_FFFF, "ECC_UNCORR saturates");
    apb_write(REG_ECC_CORR, 0);
    apb_write(REG_ECC_UNCORR, 0);
    expect_read(REG_ECC_CORR, 0, "ECC_CORR write clears the saturated count");
    expect_read(REG_ECC_UNCORR, 0, "ECC_UNCORR write clears the saturated count");
  endtask

  task automatic test_inject();
    apb_write(REG_INJECT_BITS, 32'h0045_0013);
    apb_write(REG_INJECT, 32'h17);
    expect_read(REG_INJECT, 32'h17, "INJECT armed");
    apb_write(REG_ERR_IRQ_EN, 32'h0);
    apb_write(cam_reg(0, CAM_SELECT), 32'h0);
    expect_read(REG_INJECT, 32'h17, "INJECT stays armed across other writes");
    check(inject.arm === 1'b1 && inject.mem === MEM_FEAT && inject.double_bit === 1'b1,
          "inject output");
    check(inject.bit_a === 10'h013 && inject.bit_b === 10'h045, "inject bits output");
    pulse(EV_INJECT_DONE, 0, 0);
    expect_read(REG_INJECT, 32'h16, "ARM clears when applied");
    check(inject.arm === 1'b0, "inject output disarmed");

    // A write meeting the completion of the armed injection replaces it
    for (int delay = 0; delay <= effect_cycle + 2; delay++) begin
      apb_write(REG_INJECT, 32'h1);
      write_with_event(REG_INJECT, 32'h5, EV_INJECT_DONE, 0, delay);
      expect_read(REG_INJECT, (delay > effect_cycle) ? 32'h4 : 32'h5, $sformatf(
                  "INJECT write with completion %0d cycles after setup", delay));
    end

    // A rewrite while armed shows the memories a new rising edge of ARM
    begin
      int low_cycles = 0;
      apb_write(REG_INJECT, 32'h1);
      fork
        apb_write(REG_INJECT, 32'h3);
        repeat (8) begin
          @(negedge clk);
          if (inject.arm !== 1'b1) low_cycles++;
        end
      join
      check(low_cycles == 1, $sformatf("rearm dropped ARM for %0d cycles", low_cycles));
      check(inject.arm === 1'b1 && inject.mem === MEM_PARENT, "rearmed with the new value");
    end
    apb_write(REG_INJECT, 0);
    apb_write(REG_INJECT_BITS, 0);
  endtask

  // Codeword widths of memories 0 to 7 at the full frame size, 0 where no
  // memory has the number
  localparam int CODE_WIDTH[8] = '{46, 46, 60, 72, 15, 18, 0, 0};

  task automatic expect_inject(input logic [31:0] want, input bit armed, input string what);
    expect_read(REG_INJECT, want, what);
    check(inject.arm === armed, $sformatf("%s: inject output ARM %b", what, inject.arm));
  endtask

  task automatic test_inject_range();
    logic  [31:0] single;
    logic  [31:0] double;
    logic  [31:0] refused;
    int           width;
    string        name;
    for (int memory = 0; memory < 8; memory++) begin
      width  = CODE_WIDTH[memory];
      single = {27'b0, 1'b0, 3'(memory), 1'b1};
      double = {27'b0, 1'b1, 3'(memory), 1'b1};
      name   = $sformatf("memory %0d", memory);
      check(mem_code_w(memory) == width, $sformatf(
            "%s: codeword width %0d, expected %0d", name, mem_code_w(memory), width));

      // The top bit of the codeword is taken, and a single-bit injection
      // ignores the second bit
      if (width > 0) begin
        apb_write(REG_INJECT_BITS, {6'b0, 10'(width - 1), 6'b0, 10'(width - 1)});
        apb_write(REG_INJECT, single);
        expect_inject(single, 1, {name, " single at the top bit"});
        check(inject.bit_a === 10'(width - 1), {name, ": first bit output"});
        apb_write(REG_INJECT_BITS, {6'b0, 10'(width - 1), 6'b0, 10'd0});
        apb_write(REG_INJECT, double);
        expect_inject(double, 1, {name, " double with the top bit second"});
        apb_write(REG_INJECT_BITS, {6'b0, 10'h3FF, 6'b0, 10'd0});
        apb_write(REG_INJECT, single);
        expect_inject(single, 1, {name, " single with the second bit out of range"});
      end

      // Refused writes cancel the armed injection and set REFUSED
      refused = {26'b0, 1'b1, 1'b0, 3'(memory), 1'b0};
      apb_write(REG_INJECT_BITS, {6'b0, 10'd0, 6'b0, 10'(width)});
      apb_write(REG_INJECT, single);
      expect_inject(refused, 0, {name, " first bit at the width"});
      apb_write(REG_INJECT, 32'h0);
      expect_inject(32'h0, 0, {name, " REFUSED cleared by a write"});
      refused[4] = 1'b1;
      apb_write(REG_INJECT_BITS, {6'b0, 10'(width), 6'b0, 10'd0});
      apb_write(REG_INJECT, double);
      expect_inject(refused, 0, {name, " double with the second bit at the width"});
      apb_write(REG_INJECT_BITS, {6'b0, 10'd0, 6'b0, 10'h3FF});
      apb_write(REG_INJECT, double);
      expect_inject(refused, 0, {name, " double with the first bit at 1023"});
      repeat (20) begin
        @(negedge clk);
        check(inject.arm === 1'b0, {name, ": nothing armed after a refused write"});
      end

      // A write with ARM clear is never refused
      apb_write(REG_INJECT, {27'b0, 1'b1, 3'(memory), 1'b0});
      expect_inject({27'b0, 1'b1, 3'(memory), 1'b0}, 0, {name, " written unarmed"});
    end

    // The bit numbers are copied when INJECT is written
    apb_write(REG_INJECT_BITS, {6'b0, 10'd5, 6'b0, 10'd3});
    apb_write(REG_INJECT, {27'b0, 1'b1, 3'(MEM_MARK), 1'b1});
    apb_write(REG_INJECT_BITS, 32'h03FF_03FF);
    expect_read(REG_INJECT_BITS, 32'h03FF_03FF, "INJECT_BITS rewritten while armed");
    check(inject.arm === 1'b1 && inject.bit_a === 10'd3 && inject.bit_b === 10'd5,
          "the armed injection keeps its bits");
    expect_read(REG_INJECT, {27'b0, 1'b1, 3'(MEM_MARK), 1'b1}, "INJECT still armed");
    pulse(EV_INJECT_DONE, 0, 0);
    expect_inject({27'b0, 1'b1, 3'(MEM_MARK), 1'b0}, 0, "armed injection applied");
    apb_write(REG_INJECT, 0);
    apb_write(REG_INJECT_BITS, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Error log model: entries grouped by the cycle they arrived in
  // ---------------------------------------------------------------------------
  typedef struct {
    usk_err_t entry;
    int       group;
  } logged_t;

  logged_t     model      [$];
  int unsigned model_lost;

  function automatic usk_err_t random_entry(input int n);
    usk_err_t entry;
    entry.code   = usk_err_code_e'(5'(1 + n % 15));
    entry.cam    = 2'(n);
    entry.seq    = 16'(n * 7 + 3);
    entry.detail = 16'(n * 13 + 1);
    return entry;
  endfunction

  // Raise entries on the sources in `mask` in one cycle
  task automatic log_cycle(input logic [4:0] mask, input int group, inout int serial);
    int arrived = 0;
    for (int s = 0; s < 5; s++) begin
      if (mask[s]) begin
        usk_err_t entry;
        entry           = random_entry(serial++);
        source_valid[s] = 1'b1;
        source_entry[s] = entry;
        arrived++;
        model.push_back('{entry, group});
      end
    end
    @(negedge clk);
    source_valid = '0;
    // Entries past the depth are lost, whichever of the cycle's entries they are
    while (model.size() > LOG_DEPTH) begin
      void'(model.pop_back());
      model_lost++;
    end
  endtask

  task automatic pop_and_check(input string what);
    logic     [31:0] head0;
    logic     [31:0] head1;
    usk_err_t        got;
    int              found = -1;
    apb_read(REG_ERRLOG_HEAD0, head0);
    apb_read(REG_ERRLOG_HEAD1, head1);
    got.code   = usk_err_code_e'(head0[4:0]);
    got.cam    = head0[9:8];
    got.seq    = head0[31:16];
    got.detail = head1[15:0];
    check(head1[31] === 1'b1, {what, ": head valid"});
    check(head0[7:5] === 0 && head0[15:10] === 0 && head1[30:16] === 0, {
          what, ": reserved bits zero"});
    foreach (model[i]) begin
      if (model[i].group != model[0].group) break;
      if (model[i].entry == got) begin
        found = i;
        break;
      end
    end
    check(found >= 0, $sformatf("%s: head %p is not among the oldest entries", what, got));
    if (found >= 0) model.delete(found);
    apb_write(REG_ERRLOG_POP, 32'h0);
  endtask

  task automatic expect_log_count(input string what);
    expect_read(REG_ERRLOG_COUNT, {16'(model_lost), 16'(model.size())}, what);
  endtask

  task automatic test_error_log();
    int          serial = 0;
    logic [31:0] data;
    model.delete();
    model_lost = 0;

    // Order across cycles and within one cycle
    log_cycle(5'b00001, 0, serial);
    log_cycle(5'b10000, 1, serial);
    log_cycle(5'b01010, 2, serial);
    log_cycle(5'b11111, 3, serial);
    expect_log_count("log count after four cycles");
    expect_read(REG_ERR_IRQ, 32'h1, "ERR_IRQ.ENTRY");
    while (model.size() > 0) pop_and_check("ordered pop");
    expect_log_count("log empty");
    expect_read(REG_ERRLOG_HEAD1, 0, "empty head invalid");
    expect_read(REG_ERRLOG_HEAD0, 0, "empty head reads zero");
    apb_write(REG_ERRLOG_POP, 32'h0);
    expect_log_count("pop of an empty log");

    // Overflow, including a partly lost cycle
    for (int g = 0; g < 3; g++) log_cycle(5'b11111, 10 + g, serial);
    log_cycle(5'b00110, 13, serial);
    log_cycle(5'b11011, 14, serial);
    expect_log_count("log full with losses");
    expect_read(REG_ERR_IRQ, 32'h3, "ERR_IRQ.OVERFLOW");

    // irq_err follows the enables
    check(irq_err === 1'b0, "irq_err masked");
    apb_write(REG_ERR_IRQ_EN, 32'h2);
    check(irq_err === 1'b1, "irq_err on overflow");
    apb_write(REG_ERR_IRQ, 32'h2);
    check(irq_err === 1'b0, "irq_err after clearing overflow");
    apb_write(REG_ERR_IRQ_EN, 32'h1);
    check(irq_err === 1'b1, "irq_err on entry");

    // Pop and arrival in one cycle on a full log: both take effect
    for (int delay = 0; delay <= effect_cycle + 2; delay++) begin
      event_entry = random_entry(serial++);
      fork
        apb_write(REG_ERRLOG_POP, 32'h0);
        pulse(EV_LOG_ENTRY, 3, delay);
      join
      apb_read(REG_ERRLOG_COUNT, data);
      // The oldest entry is gone either way. The arrival is kept when it is
      // at or after the pop.
      model.delete(0);
      if (delay >= effect_cycle) begin
        model.push_back('{event_entry, 100 + delay});
        check(data[7:0] == LOG_DEPTH && data[31:16] == model_lost, $sformatf(
              "pop with arrival %0d cycles after setup", delay));
      end else begin
        model_lost++;
        check(data[7:0] == LOG_DEPTH - 1 && data[31:16] == model_lost, $sformatf(
              "pop with arrival %0d cycles after setup lost it", delay));
      end
      if (model.size() < LOG_DEPTH) log_cycle(5'b00001, 200 + delay, serial);
    end
    while (model.size() > 0) pop_and_check("pop after overflow");
    expect_log_count("log drained");

    // W1C of ERR_IRQ meeting a new entry
    apb_write(REG_ERR_IRQ, 32'h3);
    for (int delay = 0; delay <= effect_cycle + 2; delay++) begin
      event_entry = random_entry(serial++);
      pulse(EV_LOG_ENTRY, 0, 0);
      fork
        apb_write(REG_ERR_IRQ, 32'h1);
        pulse(EV_LOG_ENTRY, 1, delay);
      join
      expect_read(REG_ERR_IRQ, (delay >= effect_cycle) ? 1 : 0, $sformatf(
                  "ERR_IRQ clear with entry %0d cycles after setup", delay));
      apb_write(REG_ERR_IRQ, 32'h3);
    end
    repeat (LOG_DEPTH) apb_write(REG_ERRLOG_POP, 0);
    apb_write(REG_ERR_IRQ_EN, 32'h0);
    model.delete();
    model_lost = log_lost;
  endtask

  // Errors lost in the labeler's queue count in ERRLOG_COUNT and set
  // ERR_IRQ.OVERFLOW whether or not the log has room
  task automatic test_queue_loss();
    int serial = 1000;
    int base;
    apb_write(REG_ERR_IRQ, 32'h3);
    model.delete();
    model_lost   = log_lost;
    base         = model_lost;
    labeler_lost = 5;
    @(negedge clk);
    labeler_lost = 0;
    model_lost += 5;
    expect_log_count("queue losses with an empty log");
    expect_read(REG_ERR_IRQ, 32'h2, "ERR_IRQ.OVERFLOW without an entry");

    // With a full log, a lost entry and queue losses in one cycle
    apb_write(REG_ERR_IRQ, 32'h3);
    for (int g = 0; g < 3; g++) log_cycle(5'b11111, 300 + g, serial);
    log_cycle(5'b00001, 303, serial);
    expect_log_count("log full");
    labeler_lost = ECC_LOST_W'(2 ** ECC_LOST_W - 1);
    log_cycle(5'b00010, 304, serial);
    labeler_lost = 0;
    model_lost += 2 ** ECC_LOST_W - 1;
    expect_log_count("entry and queue losses in one cycle");
    check(model_lost == base + 5 + 1 + 2 ** ECC_LOST_W - 1, "queue loss total");
    expect_read(REG_ERR_IRQ, 32'h3, "ERR_IRQ after losses on a full log");
    while (model.size() > 0) pop_and_check("pop after queue losses");
    apb_write(REG_ERR_IRQ, 32'h3);
  endtask

  // The lost count saturates at 16 bits
  task automatic test_lost_saturation();
    logic [31:0] data;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      event_entry = random_entry(i);
      pulse(EV_LOG_ENTRY, 0, 0);
    end
    source_valid = '1;
    repeat (13200) @(negedge clk);
    source_valid = '0;
    apb_read(REG_ERRLOG_COUNT, data);
    check_value(data, {16'hFFFF, 16'(LOG_DEPTH)}, "lost count saturates");
  endtask

  task automatic test_reset_mid_access();
    fork
      apb_write(cam_reg(0, CAM_RING_SIZE), 32'h55);
      begin
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    apb_idle();
    clear_events();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Setup phase in the first cycle after reset
    expect_read(REG_ID, ID_VALUE, "ID in the first cycle after a mid-access reset");
    expect_read(cam_reg(0, CAM_RING_SIZE), 0, "reset during a write");

    // Reset in the cycle that completes a transfer
    psel   = 1'b1;
    paddr  = REG_ID;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0, "PREADY falls with reset");
    @(negedge clk);
    apb_idle();
    @(negedge clk);
    rst_n = 1'b1;
    expect_read(REG_ID, ID_VALUE, "ID in the first cycle after reset");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    pprot        = 3'b000;
    slot_busy    = '0;
    cam_stat     = '0;
    ctx_latency  = 0;
    lut_latency  = 0;
    source_entry = '0;
    event_entry  = '0;
    rst_n        = 1'b0;
    apb_idle();
    clear_events();

    // PREADY low in reset while the host already drives a transfer
    repeat (2) @(negedge clk);
    psel  = 1'b1;
    paddr = REG_ID;
    repeat (2) @(negedge clk);
    penable = 1'b1;
    repeat (3) @(negedge clk);
    apb_idle();
    @(negedge clk);
    rst_n = 1'b1;

    // The first transfer starts in the first cycle after reset
    test_reset_values();
    test_read_back();
    test_restart();
    test_read_only();
    test_status_inputs();
    test_errors();
    test_forwarding();
    reset_block(2);
    find_effect_cycle();
    test_cam_irq();
    test_counters();
    test_ecc_saturation();
    test_inject();
    test_inject_range();
    test_error_log();
    test_queue_loss();
    test_lost_saturation();
    test_reset_mid_access();
    test_reset_values();

    if (errors == 0) begin
      $display("PASS tb_usk_regs: %0d checks", checks);
    end else begin
      $display("FAIL tb_usk_regs: %0d of %0d checks failed", errors, checks);
      $error("tb_usk_regs failed");
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL tb_usk_regs: timeout");
    $error("tb_usk_regs timeout");
    $finish;
  end

endmodule
