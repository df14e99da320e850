// =============================================================================
// tb_usk.sv : top-level testbench of the labeling engine
// =============================================================================

`ifndef USK_GRAY_STAGE
`define USK_GRAY_STAGE 1
`endif
`ifndef USK_MORPH
`define USK_MORPH 1
`endif
`ifndef USK_GRAY_STATS
`define USK_GRAY_STATS 1
`endif
`ifndef USK_LABEL_IMAGE
`define USK_LABEL_IMAGE 1
`endif
`ifndef USK_MAX_WIDTH
`define USK_MAX_WIDTH 8192
`endif
`ifndef USK_MAX_HEIGHT
`define USK_MAX_HEIGHT 8192
`endif
`ifndef USK_LABELS
`define USK_LABELS 8192
`endif

module tb_usk;
  import usk_ref_pkg::*;
  import usk_tb_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_ERR_IRQ = 16'h010;
  localparam logic [15:0] REG_ERR_IRQ_EN = 16'h014;
  localparam logic [15:0] REG_ERRLOG_COUNT = 16'h020;
  localparam logic [15:0] REG_ERRLOG_HEAD0 = 16'h024;
  localparam logic [15:0] REG_ERRLOG_HEAD1 = 16'h028;
  localparam logic [15:0] REG_ERRLOG_POP = 16'h02C;

  localparam logic [15:0] REG_ECC_CORR = 16'h030;
  localparam logic [15:0] REG_ECC_UNCORR = 16'h034;
  localparam logic [15:0] REG_INJECT = 16'h038;
  localparam logic [15:0] REG_INJECT_BITS = 16'h03C;
  localparam logic [15:0] REG_LUT_ADDR = 16'h040;
  localparam logic [15:0] REG_LUT_DATA = 16'h044;

  localparam logic [15:0] CAM_CTRL = 16'h00;
  localparam logic [15:0] CAM_SELECT = 16'h04;
  localparam logic [15:0] RING_BASE_LO = 16'h08;
  localparam logic [15:0] RING_BASE_HI = 16'h0C;
  localparam logic [15:0] RING_SIZE = 16'h10;
  localparam logic [15:0] RING_HEAD = 16'h14;
  localparam logic [15:0] RING_TAIL = 16'h18;
  localparam logic [15:0] CAM_STATUS = 16'h1C;
  localparam logic [15:0] CAM_IRQ = 16'h20;
  localparam logic [15:0] CAM_IRQ_EN = 16'h24;
  localparam logic [15:0] CAM_FRAMES = 16'h28;
  localparam logic [15:0] CAM_DROPS = 16'h2C;
  localparam logic [15:0] CAM_TRUNCS = 16'h30;
  localparam logic [15:0] CAM_LIMG = 16'h34;
  localparam logic [15:0] CAM_SEQ = 16'h48;

  localparam logic [15:0] SET_FRAME_SIZE = 16'h00;
  localparam logic [15:0] SET_TIMEOUT = 16'h04;
  localparam logic [15:0] SET_THRESH = 16'h08;
  localparam logic [15:0] SET_CLASSIFY = 16'h0C;
  localparam logic [15:0] SET_ROI_ENABLE = 16'h10;
  localparam logic [15:0] SET_MORPH = 16'h14;
  localparam logic [15:0] SET_AREA_MIN = 16'h18;
  localparam logic [15:0] SET_AREA_MAX = 16'h1C;
  localparam logic [15:0] SET_OPTIONS = 16'h20;
  localparam logic [15:0] SET_ROI_X = 16'h40;
  localparam logic [15:0] SET_ROI_Y = 16'h44;

  localparam int MAX_WIDTH = `USK_MAX_WIDTH;
  localparam int MAX_HEIGHT = `USK_MAX_HEIGHT;

  function automatic logic [15:0] cam_reg(int c, logic [15:0] offset);
    return 16'h100 + 16'(16'h80 * c) + offset;
  endfunction

  function automatic logic [15:0] set_reg(int c, int s, logic [15:0] offset);
    return 16'h1000 + 16'(16'h400 * c) + 16'(16'h80 * s) + offset;
  endfunction

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [  3:0] s_axis_tvalid;
  logic [  3:0] s_axis_tready;
  logic [191:0] s_axis_tdata;
  logic [  3:0] s_axis_tuser;
  logic [  3:0] s_axis_tlast;
  logic [ 15:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic [  3:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] irq_cam;
  logic         irq_err;

  usk_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq_cam      (irq_cam),
      .irq_err      (irq_err)
  );

  // ===========================================================================
  // Models around the design
  // ===========================================================================
  usk_tb_camera #(
      .CAMERA(0)
  ) cam0 (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid[0]),
      .tready(s_axis_tready[0]),
      .tdata (s_axis_tdata[47:0]),
      .tuser (s_axis_tuser[0]),
      .tlast (s_axis_tlast[0])
  );
  usk_tb_camera #(
      .CAMERA(1)
  ) cam1 (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid[1]),
      .tready(s_axis_tready[1]),
      .tdata (s_axis_tdata[95:48]),
      .tuser (s_axis_tuser[1]),
      .tlast (s_axis_tlast[1])
  );
  usk_tb_camera #(
      .CAMERA(2)
  ) cam2 (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid[2]),
      .tready(s_axis_tready[2]),
      .tdata (s_axis_tdata[143:96]),
      .tuser (s_axis_tuser[2]),
      .tlast (s_axis_tlast[2])
  );
  usk_tb_camera #(
      .CAMERA(3)
  ) cam3 (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid[3]),
      .tready(s_axis_tready[3]),
      .tdata (s_axis_tdata[191:144]),
      .tuser (s_axis_tuser[3]),
      .tlast (s_axis_tlast[3])
  );

  usk_tb_apb apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  usk_tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  string                   test_name = "smoke";
  string                   case_dir = "dv/tests/cases";
  bit                      check_gray = 1;
  int                      errors = 0;
  longint unsigned         max_cycles = 3_000_000;

  usk_ref_ctx              sets                        [CAMERAS] [SETS];
  int                      selected                    [CAMERAS];
  int                      next_seq                    [CAMERAS];
  longint unsigned         ring_base                   [CAMERAS];
  int unsigned             ring_size                   [CAMERAS];

  usk_tb_frame             expected                    [CAMERAS] [   $];
  err_entry_t              expected_errors             [      $];
  int                      frames_checked              [CAMERAS];
  int                      records_checked = 0;
  int                      hist_frames = 0;
  longint unsigned         last_progress = 0;

  bit                      reader_pause                [CAMERAS];
  bit                      reader_busy                 [CAMERAS];
  bit                      readers_stop = 0;
  int unsigned             reader_tail                 [CAMERAS];
  bit              [511:0] pending_slots               [CAMERAS] [   $];
  longint unsigned         pending_times               [CAMERAS] [   $];

  // Injection figures
  longint unsigned         ecc_corrected_seen = 0;
  longint unsigned         ecc_uncorrected_seen = 0;
  longint unsigned         poisoned_seen = 0;

  // Latency figures, from the block input and from the run encoder input
  bit                      measure_latency = 0;
  longint unsigned         latency_max = 0;
  longint unsigned         latency_sum = 0;
  longint unsigned         latency_count = 0;
  longint unsigned         encoder_latency_max = 0;
  longint unsigned         frame_latency_max[int];
  longint unsigned         frame_latency_pixel[int];
  int unsigned             frame_latency_count[int];
  longint unsigned         row_latency_max[int];

  // 3x3 stages built, each of which looks one row and one column ahead
  localparam int WINDOW_STAGES = `USK_GRAY_STAGE + 2 * `USK_MORPH;

  function void fail(string msg);
    errors++;
    $error("tb: %s", msg);
  endfunction

  // Measured target missed, such as input stalls or record latency. A test
  // whose errors are all misses says so on its result line, so that the test
  // runner can hold a listed test to the figure it is listed for.
  int                      misses = 0;
  bit                      missed              [string];

  function void miss(string figure, string msg);
    errors++;
    misses++;
    missed[figure] = 1'b1;
    $error("tb: miss %s: %s", figure, msg);
  endfunction

  function automatic string miss_figures();
    string text = "";
    foreach (missed[figure]) text = (text == "") ? figure : {text, " ", figure};
    return text;
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  // ===========================================================================
  // Cameras by number
  // ===========================================================================
  task automatic cam_push(usk_tb_frame job);
    case (job.camera)
      0:       cam0.jobs.put(job);
      1:       cam1.jobs.put(job);
      2:       cam2.jobs.put(job);
      default: cam3.jobs.put(job);
    endcase
  endtask

  function automatic longint unsigned cam_stalls(int c);
    case (c)
      0:       return cam0.stall_cycles;
      1:       return cam1.stall_cycles;
      2:       return cam2.stall_cycles;
      default: return cam3.stall_cycles;
    endcase
  endfunction

  function automatic bit cam_idle(int c);
    case (c)
      0:       return cam0.idle && cam0.jobs.num() == 0;
      1:       return cam1.idle && cam1.jobs.num() == 0;
      2:       return cam2.idle && cam2.jobs.num() == 0;
      default: return cam3.idle && cam3.jobs.num() == 0;
    endcase
  endfunction

  function void cams_flush();
    cam0.flush();
    cam1.flush();
    cam2.flush();
    cam3.flush();
  endfunction

  // ===========================================================================
  // Register programming
  // ===========================================================================
  task automatic program_set(int c, int s, usk_ref_ctx ctx);
    apb.wr(set_reg(c, s, SET_FRAME_SIZE), {2'b0, 14'(ctx.height), 2'b0, 14'(ctx.width)});
    apb.wr(set_reg(c, s, SET_TIMEOUT), 32'(ctx.timeout));
    apb.wr(set_reg(c, s, SET_THRESH), {4'b0, 12'(ctx.thr_hi), 4'b0, 12'(ctx.thr_lo)});
    apb.wr(set_reg(c, s, SET_CLASSIFY), {
           6'b0,
           2'(ctx.sobel_shift),
           3'b0,
           ctx.invert,
           1'b0,
           3'(ctx.combine),
           2'b0,
           ctx.lut_page,
           ctx.lut_pair,
           1'b0,
           3'(ctx.lut_src_b),
           1'b0,
           3'(ctx.lut_src_a),
           1'b0,
           3'(ctx.thr_src)
           });
    // Sets are not reset, so every field is written
    for (int r = 0; r < 8; r++) begin
      apb.wr(set_reg(c, s, SET_ROI_X + 16'(8 * r)), {
             3'b0, 13'(ctx.roi_x1[r]), 3'b0, 13'(ctx.roi_x0[r])});
      apb.wr(set_reg(c, s, SET_ROI_Y + 16'(8 * r)), {
             3'b0, 13'(ctx.roi_y1[r]), 3'b0, 13'(ctx.roi_y0[r])});
    end
    apb.wr(set_reg(c, s, SET_MORPH), {
           5'b0,
           2'(ctx.morph_mode[1]),
           ctx.morph_mask[1],
           5'b0,
           2'(ctx.morph_mode[0]),
           ctx.morph_mask[0]
           });
    apb.wr(set_reg(c, s, SET_ROI_ENABLE), 32'(ctx.roi_enable));
    apb.wr(set_reg(c, s, SET_AREA_MIN), 32'(ctx.area_min));
    apb.wr(set_reg(c, s, SET_AREA_MAX), 32'(ctx.area_max));
    apb.wr(set_reg(c, s, SET_OPTIONS), {29'b0, ctx.relabel, ctx.label_image, ctx.border_remove});
    sets[c][s] = ctx.copy();
  endtask

  task automatic program_ring(int c, longint unsigned base, int unsigned size);
    apb.wr(cam_reg(c, RING_BASE_LO), {base[31:6], 6'b0});
    apb.wr(cam_reg(c, RING_BASE_HI), {24'b0, base[39:32]});
    apb.wr(cam_reg(c, RING_SIZE), 32'(size));
    ring_base[c] = base;
    ring_size[c] = size;
    mem.set_ring(c, base, size);

    // RING_HEAD survives a new base or size, so the unread window restarts
    // at the reader's tail rather than at slot 0
    mem.unread_from[c] = reader_tail[c];
    mem.unread_to[c]   = reader_tail[c];
  endtask

  // Default contexts, rings and enables after a reset
  task automatic program_defaults();
    for (int c = 0; c < CAMERAS; c++) begin
      usk_ref_ctx ctx;
      ctx = new();
      program_ring(c, {8'(8'h10 + c), 32'h8000_0000 + 32'(c * 32'h0004_0000)}, 4096);
      for (int s = 0; s < SETS; s++) sets[c][s] = ctx.copy();
      program_set(c, 0, ctx);
      apb.wr(cam_reg(c, CAM_SELECT), 0);
      selected[c] = 0;
      apb.wr(cam_reg(c, CAM_CTRL), 1);
      reader_tail[c] = 0;
    end
    apb.wr(REG_ERR_IRQ_EN, 3);
    apb.wr(REG_CTRL, 1);
  endtask

  // Wait until every frame handed to a camera has been committed
  task automatic wait_committed(int c);
    logic            [31:0] seq;
    longint unsigned        start;
    start = cycle;
    forever begin
      apb.rd(cam_reg(c, CAM_SEQ), seq);
      if (seq[15:0] == 16'(next_seq[c])) break;
      if (cycle - start > 200_000) begin
        fail($sformatf(
             "camera %0d: CAM_SEQ stays %0d, %0d frames handed over", c, seq[15:0], next_seq[c]));
        break;
      end
      repeat (20) @(posedge clk);
    end
  endtask

  // Select a set for the camera's next frame once its earlier frames are in
  task automatic select_set(int c, int s);
    if (selected[c] == s) return;
    wait_committed(c);
    apb.wr(cam_reg(c, CAM_SELECT), 32'(s));
    selected[c] = s;
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================
  function automatic usk_tb_frame new_frame(int c, int s);
    usk_tb_frame job;
    job = new(c, s, sets[c][s]);
    return job;
  endfunction

  function automatic void expect_error(int code, int c, int seq, int detail, bit any_seq = 0,
                                       bit any_detail = 0, bit any_camera = 0);
    err_entry_t e;
    e.code       = code;
    e.camera     = c;
    e.seq        = seq & 16'hffff;
    e.detail     = detail;
    e.any_seq    = any_seq;
    e.any_detail = any_detail;
    e.any_camera = any_camera;
    expected_errors.push_back(e);
  endfunction

  // Model the frame, queue its expectation, then hand it to the camera
  task automatic send(usk_tb_frame job);
    int c;
    c = job.camera;
    if (job.fault == FAULT_NO_SOF) begin
      job.commits = 0;
      expect_error(ERR_NO_SOF, c, next_seq[c] == 0 ? 0 : next_seq[c] - 1, 0);
    end
    if (job.commits) begin
      job.seq = next_seq[c];
      next_seq[c]++;
      job.build_model();
      expected[c].push_back(job);
      limg_prepare(job);
      case (job.fault)
        FAULT_SHORT:     expect_error(ERR_SHORT_LINE, c, job.seq, job.fault_row);
        FAULT_LONG:      expect_error(ERR_LONG_LINE, c, job.seq, job.fault_row);
        FAULT_EARLY_SOF: expect_error(ERR_EARLY_SOF, c, job.seq, job.fault_row);
        FAULT_STALL:     expect_error(ERR_TIMEOUT, c, job.seq, job.fault_row);
        FAULT_EXTRA:     expect_error(ERR_EXTRA_LINE, c, job.seq, 0);
        default:         ;
      endcase
    end
    cam_push(job);
  endtask

  // Frame from a case file, with the script's records when present
  task automatic send_case(int c, int s, string name, usk_ref_ctx base_ctx);
    string       rows[$];
    int unsigned w;
    int unsigned h;
    usk_ref_ctx  ctx;
    usk_tb_frame job;
    if (!read_case({case_dir, "/", name, ".img"}, w, h, rows)) begin
      fail($sformatf("cannot read case %s", name));
      return;
    end
    ctx        = base_ctx.copy();
    ctx.width  = w;
    ctx.height = h;
    if (selected[c] == s) wait_committed(c);
    program_set(c, s, ctx);
    select_set(c, s);
    job = new_frame(c, s);
    job.load_case(rows);
    job.name = name;
    if (read_expected({case_dir, "/", name, ".exp"}, job.scipy, job.scipy_fg)) job.have_scipy = 1;
    else fail($sformatf("cannot read expected records of %s", name));
    send(job);
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  function automatic bit [511:0] comp_key(usk_ref_comp_t r);
    bit [511:0] k;
    k = pack_comp(r);
    if (!check_gray) k[148:87] = '0;
    return k;
  endfunction

  // The frame as the run encoder took it. Frames are measured one at a time,
  // so it is the oldest one the probe holds. Without the probe only the run
  // encoder figure is lost.
  function automatic usk_tb_encoder_frame latency_frame(usk_tb_frame job);
    usk_tb_encoder_frame encoder;
    if (!encoder_probed) return null;
    if (encoder_frames.size() == 0) begin
      fail($sformatf("latency: %s never reached the run encoder", job.name));
      return null;
    end
    encoder = encoder_frames.pop_front();
    if (encoder.row_end.num() != job.height)
      fail($sformatf(
           "latency: the run encoder took %0d rows of %s, which has %0d",
           encoder.row_end.num(),
           job.name,
           job.height
           ));
    return encoder;
  endfunction

  // Input cycle that completes the 3x3 windows of a pixel, WINDOW_STAGES rows
  // and columns further on. Below the frame the count goes on from the
  // frame's last beat at one padded beat per cycle.
  function automatic longint unsigned window_time(usk_tb_frame job, longint unsigned pixel);
    int bpl;
    int row;
    int column;
    int beat;
    bpl    = job.beats_per_line();
    row    = pixel / job.width + WINDOW_STAGES;
    column = pixel % job.width + WINDOW_STAGES;
    if (column >= int'(job.width)) column = job.width - 1;
    beat = column / 4;
    if (row < int'(job.height)) return job.beat_time[row*bpl+beat];
    return job.beat_time[job.height*bpl-1] + longint'(row - int'(job.height)) * bpl + beat + 1;
  endfunction

  function automatic int latency_key(usk_tb_frame job);
    return job.camera * 65536 + job.seq;
  endfunction

  // Latency of one record from the input beat that completes its last
  // pixel's windows, and for diagnosis from the run encoder input
  function automatic void record_latency(usk_tb_frame job, usk_tb_encoder_frame encoder,
                                         longint unsigned pixel, longint unsigned written);
    int              key;
    longint unsigned latency;
    if (job.beat_time.size() != job.beats_per_line() * job.height) begin
      fail($sformatf("latency: no input times for %s", job.name));
      return;
    end
    if (written < window_time(job, pixel)) begin
      fail($sformatf("latency: a record of %s is written before its windows are complete",
                     job.name));
      return;
    end
    latency = written - window_time(job, pixel);
    latency_sum += latency;
    latency_count++;
    if (latency > latency_max) latency_max = latency;

    // Worst record of each frame, by camera and sequence number
    key = latency_key(job);
    if (!frame_latency_max.exists(key) || latency > frame_latency_max[key]) begin
      frame_latency_max[key]   = latency;
      frame_latency_pixel[key] = pixel;
    end
    if (frame_latency_count.exists(key)) frame_latency_count[key]++;
    else frame_latency_count[key] = 1;

    // Worst record by the row of its last pixel
    key = pixel / job.width;
    if (!row_latency_max.exists(key) || latency > row_latency_max[key]) row_latency_max[key] = latency;

    if (encoder == null || !encoder_beat_times) return;
    key = encoder_key(pixel / job.width, (pixel % job.width) / 4);
    if (!encoder.beat_time.exists(key)) begin
      fail($sformatf("latency: no run encoder time for pixel %0d of %s", pixel, job.name));
      return;
    end
    latency = written - encoder.beat_time[key];
    if (latency > encoder_latency_max) encoder_latency_max = latency;
  endfunction

  function automatic void check_frame(int c, input usk_ref_comp_t recs[$],
                                      input longint unsigned times[$], input bit [511:0] hist[$],
                                      input usk_ref_end_t seen);
    usk_tb_frame         job;
    usk_ref_end_t        want;
    string               diff;
    int                  skipped;
    int                  wanted       [bit [511:0]];
    longint unsigned     last_pixel   [bit [511:0]] [$];
    int                  shown;
    usk_ref_comp_t       extra        [$];
    usk_ref_comp_t       missing      [$];
    usk_tb_encoder_frame encoder;
    int                  missing_index[$];

    // Frames before the one seen were dropped, which only some may be
    skipped = -1;
    for (int i = 0; i < expected[c].size(); i++) begin
      if (expected[c][i].seq == seen.seq) begin
        skipped = i;
        break;
      end
    end
    if (skipped < 0) begin
      fail($sformatf("camera %0d: frame not expected: %s", c, end_str(seen)));
      return;
    end
    repeat (skipped) begin
      job = expected[c].pop_front();
      if (!job.may_drop)
        fail($sformatf(
             "camera %0d seq %0d %s: frame never published, a later one was", c, job.seq, job.name
             ));
    end
    job = expected[c].pop_front();
    if (job.must_drop)
      fail($sformatf(
           "camera %0d seq %0d %s: published although it had to be dropped", c, job.seq, job.name));
    job.limg_poisoned       = limg_poisoned(job, recs, seen);
    want                    = job.limg_poisoned ? job.model.poisoned_end() : job.model.frame_end;
    want.status[ST_DROPPED] = (skipped > 0);
    // Under injection the ECC counts are summed by the test
    if (job.ecc_tolerant) begin
      ecc_corrected_seen += seen.ecc_corrected;
      ecc_uncorrected_seen += seen.ecc_uncorrected;
      want.ecc_corrected   = seen.ecc_corrected;
      want.ecc_uncorrected = seen.ecc_uncorrected;
    end
    diff = end_diff(seen, want);
    if (diff != "")
      fail($sformatf(
           "camera %0d seq %0d %s: frame-end record differs (seen/expected):%s",
           c,
           job.seq,
           job.name,
           diff
           ));

    // Histogram bins, a few shown when they differ
    if (hist.size() != HIST_RECORDS)
      fail($sformatf(
           "camera %0d seq %0d %s: %0d histogram records, expected %0d",
           c,
           job.seq,
           job.name,
           hist.size(),
           HIST_RECORDS
           ));
    else begin
      int wrong;
      wrong = 0;
      for (int b = 0; b < HIST_RECORDS * 16; b++) begin
        int unsigned count;
        count = hist_bin(hist[b/16], b % 16);
        if (count != job.model.hist[b]) begin
          if (wrong < 4)
            fail($sformatf(
                 "camera %0d seq %0d %s: histogram bin %0d counts %0d, expected %0d",
                 c,
                 job.seq,
                 job.name,
                 b,
                 count,
                 job.model.hist[b]
                 ));
          else errors++;
          wrong++;
        end
      end
      if (HIST_RECORDS > 0) hist_frames++;
    end

    // Component records as a multiset
    if (measure_latency) encoder = latency_frame(job);
    foreach (job.model.kept[i]) begin
      bit [511:0] k;
      k = comp_key(job.model.kept[i]);
      if (wanted.exists(k)) wanted[k]++;
      else wanted[k] = 1;
      last_pixel[k].push_back(job.model.kept_last_pixel[i]);
    end
    foreach (recs[i]) begin
      bit [511:0] k;
      k = comp_key(recs[i]);
      if (wanted.exists(k) && wanted[k] > 0) begin
        wanted[k]--;
        records_checked++;
        if (measure_latency) record_latency(job, encoder, last_pixel[k].pop_front(), times[i]);
      end else extra.push_back(recs[i]);
    end
    foreach (job.model.kept[i]) begin
      bit [511:0] k;
      k = comp_key(job.model.kept[i]);
      if (wanted[k] > 0) begin
        wanted[k]--;
        missing.push_back(job.model.kept[i]);
        missing_index.push_back(i);
      end
    end

    // A poisoned record may carry any value, so it stands for one expected
    // record that the model allows to be poisoned
    for (int i = extra.size() - 1; i >= 0; i--) begin
      int pair;
      if (!extra[i].flags[4] || job.poisoned >= int'(job.model.poison_limit)) continue;
      pair = -1;
      foreach (missing[m]) begin
        if (job.model.poison_may[missing_index[m]]) begin
          pair = m;
          if (missing[m].x_min == extra[i].x_min && missing[m].y_min == extra[i].y_min) break;
        end
      end
      if (pair < 0) continue;
      $display("[%0d] camera %0d seq %0d %s: poisoned record (seen/expected):%s", cycle, c,
               job.seq, job.name, comp_diff(extra[i], missing[pair], check_gray));
      job.poisoned++;
      poisoned_seen++;
      extra.delete(i);
      missing.delete(pair);
      missing_index.delete(pair);
    end

    // Pair a wrong record with the expected one of the same box to show the fields
    shown = 0;
    foreach (extra[i]) begin
      int pair;
      pair = -1;
      foreach (missing[m]) begin
        if (missing[m].x_min == extra[i].x_min && missing[m].y_min == extra[i].y_min &&
            missing[m].x_max == extra[i].x_max && missing[m].y_max == extra[i].y_max) begin
          pair = m;
          break;
        end
      end
      if (shown++ >= 6) errors++;
      else if (pair >= 0)
        fail($sformatf(
             "camera %0d seq %0d %s: record at x=%0d..%0d y=%0d..%0d differs (seen/expected):%s",
             c,
             job.seq,
             job.name,
             extra[i].x_min,
             extra[i].x_max,
             extra[i].y_min,
             extra[i].y_max,
             comp_diff(
                 extra[i], missing[pair], check_gray
             )
             ));
      else
        fail($sformatf(
             "camera %0d seq %0d %s: unexpected record %s", c, job.seq, job.name, comp_str(extra[i])
             ));
      if (pair >= 0) missing.delete(pair);
    end
    foreach (missing[m]) begin
      if (shown++ >= 6) errors++;
      else
        fail($sformatf(
             "camera %0d seq %0d %s: missing record %s", c, job.seq, job.name, comp_str(missing[m])
             ));
    end

    // Records of the script, matched by box, area and sums
    if (job.have_scipy) begin
      if (job.scipy.size() != recs.size() || job.scipy_fg != seen.fg_pixels)
        fail($sformatf(
             "%s: %0d records and %0d pixels, the script expects %0d and %0d",
             job.name,
             recs.size(),
             seen.fg_pixels,
             job.scipy.size(),
             job.scipy_fg
             ));
      foreach (recs[i]) begin
        bit found;
        found = 0;
        foreach (job.scipy[k]) begin
          if (recs[i].area == job.scipy[k][0] && recs[i].x_min == job.scipy[k][1] &&
              recs[i].y_min == job.scipy[k][3] && recs[i].sum_x == job.scipy[k][5] &&
              recs[i].sum_y == job.scipy[k][6]) begin
            diff = scipy_diff(recs[i], job.scipy[k], check_gray);
            if (diff != "")
              fail($sformatf("%s: record differs from the script (seen/expected):%s", job.name, diff
                   ));
            found = 1;
            break;
          end
        end
        if (!found)
          fail($sformatf("%s: record not in the script: %s", job.name, comp_str(recs[i])));
      end
    end
    job.end_seen    = seen;
    job.end_checked = 1;
    limg_check(c, job, recs, seen);
    u_cover.frame_checked(job, seen, skipped);
    frames_checked[c]++;
    progress();
  endfunction

  // ===========================================================================
  // Ring readers
  // ===========================================================================
  task automatic read_ring(int c);
    logic            [ 31:0] head_reg;
    int unsigned             head;
    bit                      fresh;
    bit              [511:0] data;
    bit              [511:0] slots     [$];
    int unsigned             slot_index[$];
    longint unsigned         slot_times[$];
    int                      frame_ends[$];
    bit              [511:0] hist      [$];
    usk_ref_comp_t           recs      [$];
    longint unsigned         addr;

    apb.rd(cam_reg(c, RING_HEAD), head_reg);
    head = head_reg[23:0];
    if (head >= ring_size[c] && ring_size[c] != 0) begin
      fail($sformatf("camera %0d: RING_HEAD %0d past the ring size %0d", c, head, ring_size[c]));
      return;
    end
    mem.unread_to[c] = head;
    while (reader_tail[c] != head) begin
      addr = ring_base[c] + 64 * longint'(reader_tail[c]);
      data = mem.read_slot(addr, fresh);
      if (!fresh)
        fail($sformatf("camera %0d: published slot %0d was not written", c, reader_tail[c]));
      slots.push_back(data);
      slot_index.push_back(reader_tail[c]);
      slot_times.push_back(mem.slot_time(addr));
      reader_tail[c] = (reader_tail[c] + 1) % ring_size[c];
      progress();
    end
    if (slots.size() == 0) return;

    // Histogram records carry no kind, so the frames are found from the last
    // slot back, each frame-end record giving its own count of records
    frame_ends.delete();
    if (HIST_RECORDS > 0) begin
      int position;
      position = slots.size() - 1;
      while (position >= 0) begin
        usk_ref_end_t e;
        e = unpack_end(slots[position]);
        if (slots[position][1:0] != 2'd1 ||
            longint'(position) < longint'(HIST_RECORDS) + longint'(e.records)) begin
          fail($sformatf(
               "camera %0d: slot %0d has kind %0d and a count of %0d records, which does not frame the %0d slots before it",
               c,
               slot_index[position],
               slots[position][1:0],
               e.records,
               position
               ));
          frame_ends.delete();
          break;
        end
        frame_ends.push_front(position);
        position -= HIST_RECORDS + e.records + 1;
      end
    end

    foreach (slots[i]) begin
      bit is_end;
      if (HIST_RECORDS > 0 && frame_ends.size() > 0) is_end = (frame_ends[0] == i);
      else is_end = (slots[i][1:0] == 2'd1);
      if (!is_end) begin
        pending_slots[c].push_back(slots[i]);
        pending_times[c].push_back(slot_times[i]);
        continue;
      end
      if (frame_ends.size() > 0) void'(frame_ends.pop_front());
      if (pending_slots[c].size() < HIST_RECORDS) begin
        fail($sformatf(
             "camera %0d: frame-end record in slot %0d follows only %0d records",
             c,
             slot_index[i],
             pending_slots[c].size()
             ));
        pending_slots[c].delete();
        pending_times[c].delete();
        continue;
      end
      hist.delete();
      for (int k = 0; k < HIST_RECORDS; k++) begin
        hist.push_front(pending_slots[c].pop_back());
        void'(pending_times[c].pop_back());
      end
      for (int k = 0; k < pending_slots[c].size(); k++) begin
        if (pending_slots[c][k][1:0] != 2'd0)
          fail($sformatf(
               "camera %0d: slot %0d before the frame end in slot %0d has kind %0d",
               c,
               (slot_index[i] + ring_size[c] - pending_slots[c].size() - HIST_RECORDS + k) %
                   ring_size[c],
               slot_index[i],
               pending_slots[c][k][1:0]
               ));
        recs.push_back(unpack_comp(pending_slots[c][k]));
      end
      check_frame(c, recs, pending_times[c], hist, unpack_end(slots[i]));
      recs.delete();
      pending_slots[c].delete();
      pending_times[c].delete();
    end
    if (pending_slots[c].size() != 0)
      fail($sformatf("camera %0d: RING_HEAD %0d stops inside a frame", c, head));
    apb.wr(cam_reg(c, RING_TAIL), 32'(reader_tail[c]));
    mem.unread_from[c] = reader_tail[c];
  endtask

  task automatic ring_reader(int c);
    forever begin
      if (rst_n && !reader_pause[c]) begin
        reader_busy[c] = 1;
        read_ring(c);
        reader_busy[c] = 0;
      end
      repeat ($urandom_range(120, 40)) @(posedge clk);
    end
  endtask

  task automatic pause_readers(bit on);
    foreach (reader_pause[c]) reader_pause[c] = on;
    if (on)
      while (!(reader_busy[0] == 0 && reader_busy[1] == 0 && reader_busy[2] == 0 &&
                  reader_busy[3] == 0))
        @(posedge clk);
  endtask

  // ===========================================================================
  // Waiting and the error log
  // ===========================================================================
  function automatic bit all_done();
    for (int c = 0; c < CAMERAS; c++) begin
      for (int i = 0; i < expected[c].size(); i++) if (!expected[c][i].may_drop) return 0;
      if (!cam_idle(c)) return 0;
    end
    return 1;
  endfunction

  task automatic wait_done(longint unsigned limit, string what);
    longint unsigned start;
    start = cycle;
    progress();
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - last_progress > limit) begin
        for (int c = 0; c < CAMERAS; c++)
        if (expected[c].size() > 0)
          fail($sformatf(
               "%s: camera %0d still waits for %0d frames from seq %0d (%s, %0dx%0d, %0d records)",
               what,
               c,
               expected[c].size(),
               expected[c][0].seq,
               expected[c][0].name,
               expected[c][0].width,
               expected[c][0].height,
               expected[c][0].model.kept.size()
               ));
        fail($sformatf("%s: no progress for %0d cycles", what, limit));
        return;
      end
    end
    // Let the readers see the last heads, then drop frames that were allowed to go
    repeat (400) @(posedge clk);
    for (int c = 0; c < CAMERAS; c++) expected[c].delete();
  endtask

  function automatic string err_str(err_entry_t e);
    return $sformatf("code %0d camera %0d seq %0d detail %0d", e.code, e.camera, e.seq, e.detail);
  endfunction

  // Empty the log and match it against the expected entries
  task automatic check_error_log(string what, int lost = 0);
    logic       [31:0] count;
    logic       [31:0] head0;
    logic       [31:0] head1;
    logic       [31:0] irq;
    err_entry_t        seen  [$];
    int                guard;

    apb.rd(REG_ERRLOG_COUNT, count);
    if (count[31:16] != lost)
      fail($sformatf("%s: %0d error entries lost, expected %0d", what, count[31:16], lost));
    if (lost != 0) begin
      apb.rd(REG_ERR_IRQ, irq);
      if (!irq[1]) fail($sformatf("%s: ERR_IRQ.OVERFLOW clear after lost entries", what));
    end
    apb.rd(REG_ERR_IRQ, irq);
    if ((count[7:0] != 0 || expected_errors.size() != 0) && !irq[0])
      fail($sformatf("%s: ERR_IRQ.ENTRY clear with %0d entries held", what, count[7:0]));
    if (count[7:0] != 0 && irq_err !== 1'b1)
      fail($sformatf("%s: irq_err low with ERR_IRQ set", what));
    guard = 0;
    forever begin
      err_entry_t e;
      apb.rd(REG_ERRLOG_HEAD1, head1);
      if (!head1[31]) break;
      apb.rd(REG_ERRLOG_HEAD0, head0);
      e.code   = head0[4:0];
      e.camera = head0[9:8];
      e.seq    = head0[31:16];
      e.detail = head1[15:0];
      seen.push_back(e);
      apb.wr(REG_ERRLOG_POP, 0);
      if (++guard > 40) break;
    end
    if (seen.size() != count[7:0])
      fail($sformatf("%s: ERRLOG_COUNT said %0d, %0d entries read", what, count[7:0], seen.size()));
    apb.wr(REG_ERR_IRQ, 3);
    repeat (4) @(posedge clk);
    if (irq_err !== 1'b0) fail($sformatf("%s: irq_err high after ERR_IRQ was cleared", what));

    foreach (seen[i]) begin
      bit found;
      found = 0;
      foreach (expected_errors[k]) begin
        if (expected_errors[k].code == seen[i].code &&
            (expected_errors[k].any_camera || expected_errors[k].camera == seen[i].camera) &&
            (expected_errors[k].any_seq || expected_errors[k].seq == seen[i].seq) &&
            (expected_errors[k].any_detail || expected_errors[k].detail == seen[i].detail)) begin
          expected_errors.delete(k);
          found = 1;
          break;
        end
      end
      if (!found) fail($sformatf("%s: unexpected error entry %s", what, err_str(seen[i])));
      else $display("[%0d] %s: error entry %s", cycle, what, err_str(seen[i]));
    end
    foreach (expected_errors[k])
      fail($sformatf("%s: missing error entry %s", what, err_str(expected_errors[k])));
    expected_errors.delete();
  endtask

  task automatic expect_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    apb.rd(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic clear_state();
    for (int c = 0; c < CAMERAS; c++) begin
      expected[c].delete();
      pending_slots[c].delete();
      pending_times[c].delete();
      next_seq[c]        = 0;
      selected[c]        = 0;
      reader_tail[c]     = 0;
      mem.unread_from[c] = 0;
      mem.unread_to[c]   = 0;
    end
    expected_errors.delete();
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
  endtask

  // Outputs that must stay low while reset is held
  logic rst_prev = 1'b0;
  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (!rst_n && !rst_prev) begin
      if (s_axis_tready !== 4'b0) fail($sformatf("s_axis_tready %b in reset", s_axis_tready));
      if (irq_cam !== 4'b0 || irq_err !== 1'b0) fail("interrupt high in reset");
    end
  end

  // Nothing left over: no late records, every slot free, the log empty
  task automatic final_checks();
    logic [31:0] data;
    repeat (2000) @(posedge clk);
    pause_readers(1);
    for (int c = 0; c < CAMERAS; c++) begin
      read_ring(c);
      if (pending_slots[c].size() != 0)
        fail($sformatf(
             "camera %0d: %0d records published without a frame end", c, pending_slots[c].size()));
    end
    if (RELABEL_BUILT) relabel_final();
    expect_reg(REG_STATUS, 32'hf, 0, "STATUS slots at the end");
    apb.rd(REG_ERRLOG_COUNT, data);
    if (data[7:0] != 0) begin
      fail($sformatf("%0d error entries left at the end", data[7:0]));
      check_error_log("end");
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "usk_tb_tests.svh"
  `include "usk_tb_tests_cover.svh"
  `include "usk_tb_tests_cams.svh"
  `include "usk_tb_tests_rate.svh"
  `include "usk_tb_tests_errs.svh"
  `include "usk_tb_tests_release.svh"
  `include "usk_tb_tests_relabel.svh"
  `include "usk_tb_tests_fixes.svh"
  `include "usk_tb_tests_sizes.svh"
  `include "usk_tb_tests_latency.svh"
  `include "usk_tb_tests_dust_rate.svh"
  `include "usk_tb_tests_pair.svh"
  `include "usk_tb_tests_spec.svh"
  `include "usk_tb_tests_meet.svh"

  // ===========================================================================
  // Test entries
  // ===========================================================================
  // Every test is entered through a task of its own that Verilator keeps out of
  // line. Inlined, all tests became one generated function too large to compile
  // with coverage. The metacomment is a plain comment to other simulators.
  task automatic run_smoke();           /*verilator no_inline_task*/ test_smoke();          endtask
  task automatic run_corners();         /*verilator no_inline_task*/ test_corners();        endtask
  task automatic run_random();          /*verilator no_inline_task*/ test_random();         endtask
  task automatic run_contexts();        /*verilator no_inline_task*/ test_contexts();       endtask
  task automatic run_faults();          /*verilator no_inline_task*/ test_faults();         endtask
  task automatic run_ring();            /*verilator no_inline_task*/ test_ring();           endtask
  task automatic run_reset();           /*verilator no_inline_task*/ test_reset();          endtask
  task automatic run_idle();            /*verilator no_inline_task*/ test_idle();           endtask
  task automatic run_throughput();      /*verilator no_inline_task*/ test_throughput();     endtask
  task automatic run_single();          /*verilator no_inline_task*/ test_single();         endtask
  task automatic run_inject();          /*verilator no_inline_task*/ test_inject();         endtask
  task automatic run_inj_range();       /*verilator no_inline_task*/ test_inject_range();   endtask
  task automatic run_inj_twice();       /*verilator no_inline_task*/ test_inject_twice();   endtask
  task automatic run_tail_cut();        /*verilator no_inline_task*/ test_tail_cut();       endtask
  task automatic run_stair_chain();     /*verilator no_inline_task*/ test_stair_chain();    endtask
  task automatic run_gray();            /*verilator no_inline_task*/ test_gray();           endtask
  task automatic run_morph();           /*verilator no_inline_task*/ test_morph();          endtask
  task automatic run_switch();          /*verilator no_inline_task*/ test_switch();         endtask
  task automatic run_lone();            /*verilator no_inline_task*/ test_lone();           endtask
  task automatic run_cuts();            /*verilator no_inline_task*/ test_cuts();           endtask
  task automatic run_hist();            /*verilator no_inline_task*/ test_hist();           endtask
  task automatic run_probe();           /*verilator no_inline_task*/ test_probe();          endtask
  task automatic run_cams();            /*verilator no_inline_task*/ test_cams();           endtask
  task automatic run_rate();            /*verilator no_inline_task*/ test_rate();           endtask
  task automatic run_reset_burst();     /*verilator no_inline_task*/ test_reset_burst();    endtask
  task automatic run_w1c();             /*verilator no_inline_task*/ test_w1c();            endtask
  task automatic run_rel_ring_multi();  /*verilator no_inline_task*/ test_rel_ring_multi(); endtask
  task automatic run_rel_halt();        /*verilator no_inline_task*/ test_rel_halt();       endtask
  task automatic run_rel_sizes();       /*verilator no_inline_task*/ test_rel_sizes();      endtask
  task automatic run_rel_faults();      /*verilator no_inline_task*/ test_rel_faults();     endtask
  task automatic run_rel_reset();       /*verilator no_inline_task*/ test_rel_reset();      endtask
  task automatic run_rel_slow_bus();    /*verilator no_inline_task*/ test_rel_slow_bus();   endtask
  task automatic run_rel_ring_edge();   /*verilator no_inline_task*/ test_rel_ring_edge();  endtask
  task automatic run_rel_first_beat();  /*verilator no_inline_task*/ test_rel_first_beat(); endtask
  task automatic run_rel_lone_beat();   /*verilator no_inline_task*/ test_rel_lone_beat();  endtask
  task automatic run_rel_enable();      /*verilator no_inline_task*/ test_rel_enable();     endtask
  task automatic run_rel_set_reset();   /*verilator no_inline_task*/ test_rel_set_reset();  endtask
  task automatic run_limg_f2();         /*verilator no_inline_task*/ test_limg_f2();        endtask
  task automatic run_limg_s6();         /*verilator no_inline_task*/ test_limg_s6();        endtask
  task automatic run_limg_full();       /*verilator no_inline_task*/ test_limg_full();      endtask
  task automatic run_limg_slverr();     /*verilator no_inline_task*/ test_limg_slverr();    endtask
  task automatic run_limg_late_end();   /*verilator no_inline_task*/ test_limg_late_end();  endtask
  task automatic run_limg_regs();       /*verilator no_inline_task*/ test_limg_regs();      endtask
  task automatic run_limg_drop();       /*verilator no_inline_task*/ test_limg_drop();      endtask
  task automatic run_limg_poison();     /*verilator no_inline_task*/ test_limg_poison();    endtask
  task automatic run_relabel_alternate(); /*verilator no_inline_task*/ test_relabel_alternate(); endtask
  task automatic run_relabel_cams();    /*verilator no_inline_task*/ test_relabel_cams();   endtask
  task automatic run_relabel_queue();   /*verilator no_inline_task*/ test_relabel_queue();  endtask
  task automatic run_relabel_reuse();   /*verilator no_inline_task*/ test_relabel_reuse();  endtask
  task automatic run_relabel_overlap(); /*verilator no_inline_task*/ test_relabel_overlap(); endtask
  task automatic run_relabel_bank();    /*verilator no_inline_task*/ test_relabel_bank();   endtask
  task automatic run_relabel_rate();    /*verilator no_inline_task*/ test_relabel_rate();   endtask
  task automatic run_relabel_errors();  /*verilator no_inline_task*/ test_relabel_errors(); endtask
  task automatic run_relabel_ids();     /*verilator no_inline_task*/ test_relabel_ids();    endtask
  task automatic run_relabel_reset();   /*verilator no_inline_task*/ test_relabel_reset();  endtask
  task automatic run_relabel_range();   /*verilator no_inline_task*/ test_relabel_range();  endtask
  task automatic run_dust_filtered();   /*verilator no_inline_task*/ test_dust_filtered();  endtask
  task automatic run_lut_load();        /*verilator no_inline_task*/ test_lut_load();       endtask
  task automatic run_inj_refused();     /*verilator no_inline_task*/ test_inject_refused(); endtask
  task automatic run_inj_replaced();    /*verilator no_inline_task*/ test_inject_replaced(); endtask
  task automatic run_size_clamp();      /*verilator no_inline_task*/ test_size_clamp();     endtask
  task automatic run_size_border();     /*verilator no_inline_task*/ test_size_border();    endtask
  task automatic run_size_edge();       /*verilator no_inline_task*/ test_size_edge();      endtask
  task automatic run_size_relabel();    /*verilator no_inline_task*/ test_size_relabel();   endtask
  task automatic run_sof_enable();      /*verilator no_inline_task*/ test_sof_enable();     endtask
  task automatic run_latency();         /*verilator no_inline_task*/ test_latency();        endtask
  task automatic run_dust_rate();       /*verilator no_inline_task*/ test_dust_rate();      endtask
  task automatic run_dust_cams();       /*verilator no_inline_task*/ test_dust_cams();      endtask
  task automatic run_pair();            /*verilator no_inline_task*/ test_pair();           endtask
  task automatic run_spec_lut();        /*verilator no_inline_task*/ test_spec_lut();       endtask
  task automatic run_spec_publish();    /*verilator no_inline_task*/ test_spec_publish();   endtask
  task automatic run_spec_restart();    /*verilator no_inline_task*/ test_spec_restart();   endtask
  task automatic run_spec_regs();       /*verilator no_inline_task*/ test_spec_regs();      endtask
  task automatic run_spec_order();      /*verilator no_inline_task*/ test_spec_order();     endtask
  task automatic run_spec_exhaust();    /*verilator no_inline_task*/ test_spec_exhaust();   endtask
  task automatic run_spec_drop();       /*verilator no_inline_task*/ test_spec_drop();      endtask
  task automatic run_spec_areas();      /*verilator no_inline_task*/ test_spec_areas();     endtask
  task automatic run_spec_final();      /*verilator no_inline_task*/ test_spec_final();     endtask
  task automatic run_spec_wait();       /*verilator no_inline_task*/ test_spec_wait();      endtask
  task automatic run_meet_reset();      /*verilator no_inline_task*/ test_meet_reset();     endtask
  task automatic run_meet_irq();        /*verilator no_inline_task*/ test_meet_irq();       endtask
  task automatic run_meet_commit();     /*verilator no_inline_task*/ test_meet_commit();    endtask
  task automatic run_meet_restart();    /*verilator no_inline_task*/ test_meet_restart();   endtask
  task automatic run_meet_tail();       /*verilator no_inline_task*/ test_meet_tail();      endtask
  task automatic run_meet_log();        /*verilator no_inline_task*/ test_meet_log();       endtask
  task automatic run_meet_inject_bits(); /*verilator no_inline_task*/ test_meet_inject_bits(); endtask
  task automatic run_meet_drops();      /*verilator no_inline_task*/ test_meet_drops();     endtask
  task automatic run_meet_publish();    /*verilator no_inline_task*/ test_meet_publish();   endtask
  task automatic run_meet_exhaust();    /*verilator no_inline_task*/ test_meet_exhaust();   endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int gray_arg;
    int seed;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cases=%s", case_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("check_gray=%d", gray_arg)) check_gray = gray_arg != 0;
    for (int c = 0; c < CAMERAS; c++) begin
      reader_pause[c]   = 0;
      reader_busy[c]    = 0;
      frames_checked[c] = 0;
      for (int s = 0; s < SETS; s++) sets[c][s] = new();
    end
    clear_state();
    apply_reset(10);
    repeat (2) @(posedge clk);
    program_defaults();
    for (int c = 0; c < CAMERAS; c++) begin
      automatic int cc = c;
      fork
        ring_reader(cc);
      join_none
    end
    if ($test$plusargs("relabel=")) relabel_start();

    case (test_name)
      "smoke":          run_smoke();
      "corners":        run_corners();
      "random":         run_random();
      "contexts":       run_contexts();
      "faults":         run_faults();
      "ring":           run_ring();
      "reset":          run_reset();
      "idle":           run_idle();
      "throughput":     run_throughput();
      "single":         run_single();
      "inject":         run_inject();
      "inj_range":      run_inj_range();
      "inj_twice":      run_inj_twice();
      "tail_cut":       run_tail_cut();
      "stair_chain":    run_stair_chain();
      "gray":           run_gray();
      "morph":          run_morph();
      "switch":         run_switch();
      "lone":           run_lone();
      "cuts":           run_cuts();
      "hist":           run_hist();
      "probe":          run_probe();
      "cams":           run_cams();
      "rate":           run_rate();
      "reset_burst":    run_reset_burst();
      "w1c":            run_w1c();
      "rel_ring_multi": run_rel_ring_multi();
      "rel_halt":       run_rel_halt();
      "rel_sizes":      run_rel_sizes();
      "rel_faults":     run_rel_faults();
      "rel_reset":      run_rel_reset();
      "rel_slow_bus":   run_rel_slow_bus();
      "rel_ring_edge":  run_rel_ring_edge();
      "rel_first_beat": run_rel_first_beat();
      "rel_lone_beat":  run_rel_lone_beat();
      "rel_enable":     run_rel_enable();
      "rel_set_reset":  run_rel_set_reset();
      "limg_f2":        run_limg_f2();
      "limg_s6":        run_limg_s6();
      "limg_full":      run_limg_full();
      "limg_slverr":    run_limg_slverr();
      "limg_late_end":  run_limg_late_end();
      "limg_regs":      run_limg_regs();
      "limg_drop":      run_limg_drop();
      "limg_poison":    run_limg_poison();
      "relabel_alternate": run_relabel_alternate();
      "relabel_cams":   run_relabel_cams();
      "relabel_queue":  run_relabel_queue();
      "relabel_reuse":  run_relabel_reuse();
      "relabel_overlap": run_relabel_overlap();
      "relabel_bank":   run_relabel_bank();
      "relabel_rate":   run_relabel_rate();
      "relabel_errors": run_relabel_errors();
      "relabel_ids":    run_relabel_ids();
      "relabel_reset":  run_relabel_reset();
      "relabel_range":  run_relabel_range();
      "dust_filtered":  run_dust_filtered();
      "lut_load":       run_lut_load();
      "inj_refused":    run_inj_refused();
      "inj_replaced":   run_inj_replaced();
      "size_clamp":     run_size_clamp();
      "size_border":    run_size_border();
      "size_edge":      run_size_edge();
      "size_relabel":   run_size_relabel();
      "sof_enable":     run_sof_enable();
      "latency":        run_latency();
      "dust_rate":      run_dust_rate();
      "dust_cams":      run_dust_cams();
      "pair":           run_pair();
      "spec_lut":       run_spec_lut();
      "spec_publish":   run_spec_publish();
      "spec_restart":   run_spec_restart();
      "spec_regs":      run_spec_regs();
      "spec_order":     run_spec_order();
      "spec_exhaust":   run_spec_exhaust();
      "spec_drop":      run_spec_drop();
      "spec_areas":     run_spec_areas();
      "spec_final":     run_spec_final();
      "spec_wait":      run_spec_wait();
      "meet_reset":     run_meet_reset();
      "meet_irq":       run_meet_irq();
      "meet_commit":    run_meet_commit();
      "meet_restart":   run_meet_restart();
      "meet_tail":      run_meet_tail();
      "meet_log":       run_meet_log();
      "meet_inject_bits": run_meet_inject_bits();
      "meet_drops":     run_meet_drops();
      "meet_publish":   run_meet_publish();
      "meet_exhaust":   run_meet_exhaust();
      default: begin
`ifdef VERILATOR
        // The dispatch of the included files inlines every test it names once
        // more, so Verilator builds enter only the tests listed above.
        fail($sformatf("no test named %s", test_name));
`else
        bit found;
        test_cover(test_name, found);
        if (!found) test_release(test_name, found);
        if (!found) test_limg(test_name);
`endif
      end
    endcase
    final_checks();

    errors += apb.errors + mem.errors;
    $display(
        "[%0d] %s: %0d frames, %0d records checked, %0d histograms, %0d APB accesses, %0d bursts",
        cycle, test_name,
        frames_checked[0] + frames_checked[1] + frames_checked[2] + frames_checked[3],
        records_checked, hist_frames, apb.accesses, mem.bursts);
    if (errors == 0) $display("PASS %s", test_name);
    else if (errors == misses) $display("FAIL %s: %0d errors, misses only: %s", test_name, errors, miss_figures());
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle > 0);
    while (cycle < max_cycles) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
    $fatal(1, "watchdog");
  end

endmodule
