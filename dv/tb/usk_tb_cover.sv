// =============================================================================
// usk_tb_cover.sv : cover points of the top-level test plan
// =============================================================================

module usk_tb_cover (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] s_axis_tvalid,
    input logic [  3:0] s_axis_tready,
    input logic [ 15:0] paddr,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] irq_cam,
    input logic         irq_err
);
  import usk_ref_pkg::*;
  import usk_tb_pkg::*;

  // Monitors keep their bookkeeping in blocking variables
  // verilator lint_off BLKSEQ

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int DEEP_MERGE_ROWS = 8;
  localparam int DIAGONAL_ROWS = 4;
  localparam int WIDE_MERGE_LABELS = 16;
  localparam int MANY_RECORDS = 1024;
  localparam int ORDER_WINDOW = 16;
  localparam int WRITE_HISTORY = 4096;
  localparam int END_HISTORY = 4096;

  localparam logic [15:0] REG_ERR_IRQ = 16'h010;
  localparam logic [15:0] REG_ERR_IRQ_EN = 16'h014;
  localparam logic [15:0] REG_ERRLOG_COUNT = 16'h020;
  localparam logic [15:0] REG_ERRLOG_HEAD0 = 16'h024;
  localparam logic [15:0] REG_ERRLOG_HEAD1 = 16'h028;
  localparam logic [15:0] CAM_BASE = 16'h100;
  localparam logic [15:0] CAM_STRIDE = 16'h080;
  localparam logic [15:0] CAM_CTRL = 16'h00;
  localparam logic [15:0] CAM_SELECT = 16'h04;
  localparam logic [15:0] RING_BASE_LO = 16'h08;
  localparam logic [15:0] RING_BASE_HI = 16'h0C;
  localparam logic [15:0] RING_SIZE = 16'h10;
  localparam logic [15:0] RING_HEAD = 16'h14;
  localparam logic [15:0] CAM_IRQ = 16'h20;
  localparam logic [15:0] CAM_IRQ_EN = 16'h24;
  localparam logic [15:0] SET_BASE = 16'h1000;
  localparam logic [15:0] SET_END = 16'h2000;

  typedef enum int {
    SWITCH_CAMERA_NARROWER,
    SWITCH_CAMERA_WIDER,
    SWITCH_CAMERA_SAME_WIDTH,
    SWITCH_SET
  } switch_e;

  typedef enum int {
    IN_FLIGHT_SET_REWRITE,
    IN_FLIGHT_SELECT
  } in_flight_e;

  typedef enum int {
    SHAPE_DEEP_MERGE,
    SHAPE_BOTH_SIDES,
    SHAPE_DIAGONAL_CHAIN,
    SHAPE_WIDE_MERGE
  } shape_e;

  typedef enum int {
    FRAME_ONE_HOLE,
    FRAME_TWO_HOLES,
    FRAME_THEN_IDLE,
    FRAME_ONE_ROW_BEHIND_WAITING,
    FRAME_HIST_BACK_TO_BACK,
    FRAME_MANY_RECORDS,
    FRAME_MAX_WIDTH,
    FRAME_AFTER_DROP,
    FRAME_CUT_FAR_SHORT,
    FRAME_CUT_FAR_TIMEOUT,
    FRAME_LIMG_ON,
    FRAME_LIMG_OFF
  } frame_e;

  typedef enum int {
    RING_FULL_MID_FRAME,
    RING_BUS_ERROR_MID_FRAME,
    RING_SLVERR_RESTART,
    RING_DECERR_RESTART
  } ring_e;

  // ===========================================================================
  // Covergroups
  // ===========================================================================
  covergroup cg_error_log with function sample (int entry_code);
    cp_code: coverpoint entry_code {
      bins short_line = {ERR_SHORT_LINE};
      bins long_line = {ERR_LONG_LINE};
      bins no_sof = {ERR_NO_SOF};
      bins early_sof = {ERR_EARLY_SOF};
      bins extra_line = {ERR_EXTRA_LINE};
      bins timeout = {ERR_TIMEOUT};
      bins ring_full = {ERR_RING_FULL};
      bins slverr = {ERR_SLVERR};
      bins decerr = {ERR_DECERR};
      bins stray_resp = {ERR_STRAY_RESP};
      bins restart_drop = {ERR_RESTART_DROP};
      bins lost_entries = {-1};
    }
  endgroup

  covergroup cg_shape with function sample (shape_e found);
    cp_shape: coverpoint found {
      bins deep_merge = {SHAPE_DEEP_MERGE};
      bins both_sides = {SHAPE_BOTH_SIDES};
      bins diagonal_chain = {SHAPE_DIAGONAL_CHAIN};
      bins wide_merge = {SHAPE_WIDE_MERGE};
    }
  endgroup

  covergroup cg_frame with function sample (frame_e frame_kind);
    cp_kind: coverpoint frame_kind {
      bins one_hole = {FRAME_ONE_HOLE};
      bins two_holes = {FRAME_TWO_HOLES};
      bins then_idle = {FRAME_THEN_IDLE};
      bins one_row_behind_waiting = {FRAME_ONE_ROW_BEHIND_WAITING};
      bins hist_back_to_back = {FRAME_HIST_BACK_TO_BACK};
      bins many_records = {FRAME_MANY_RECORDS};
      bins max_width = {FRAME_MAX_WIDTH};
      bins after_drop = {FRAME_AFTER_DROP};
      bins cut_far_short = {FRAME_CUT_FAR_SHORT};
      bins cut_far_timeout = {FRAME_CUT_FAR_TIMEOUT};
      bins limg_on = {FRAME_LIMG_ON};
      bins limg_off = {FRAME_LIMG_OFF};
    }
  endgroup

  covergroup cg_switch with function sample (switch_e switch_kind);
    cp_kind: coverpoint switch_kind {
      bins camera_narrower = {SWITCH_CAMERA_NARROWER};
      bins camera_wider = {SWITCH_CAMERA_WIDER};
      bins camera_same_width = {SWITCH_CAMERA_SAME_WIDTH};
      bins set = {SWITCH_SET};
    }
  endgroup

  covergroup cg_in_flight with function sample (in_flight_e flight_kind);
    cp_kind: coverpoint flight_kind {
      bins set_rewrite = {IN_FLIGHT_SET_REWRITE}; bins select = {IN_FLIGHT_SELECT};
    }
  endgroup

  covergroup cg_ring with function sample (ring_e ring_kind);
    cp_kind: coverpoint ring_kind {
      bins full_mid_frame = {RING_FULL_MID_FRAME};
      bins bus_error_mid_frame = {RING_BUS_ERROR_MID_FRAME};
      bins slverr_restart = {RING_SLVERR_RESTART};
      bins decerr_restart = {RING_DECERR_RESTART};
    }
  endgroup

  // Outcome of a job as RELABEL_STATUS gives it, and 9 for a job done at
  // full width
  covergroup cg_relabel_outcome with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins done = {1};
      bins dropped = {2};
      bins aborted = {3};
      bins invalid = {4};
      bins read_error = {5};
      bins write_error = {6};
      bins done_full_width = {9};
    }
  endgroup

  covergroup cg_relabel with function sample (relabel_e relabel_kind);
    cp_kind: coverpoint relabel_kind {
      bins abort_queued = {RELABEL_ABORT_QUEUED};
      bins abort_running = {RELABEL_ABORT_RUNNING};
      bins adjacent_kept = {RELABEL_ADJACENT_KEPT};
      bins shared_remap = {RELABEL_SHARED_REMAP};
      bins image_on_remap = {RELABEL_IMAGE_ON_REMAP};
      bins other_camera = {RELABEL_OTHER_CAMERA};
      bins read_slverr = {RELABEL_READ_SLVERR};
      bins read_decerr = {RELABEL_READ_DECERR};
      bins write_slverr = {RELABEL_WRITE_SLVERR};
      bins write_decerr = {RELABEL_WRITE_DECERR};
      bins ids_at_limit = {RELABEL_IDS_AT_LIMIT};
      bins ids_over_limit = {RELABEL_IDS_OVER_LIMIT};
      bins same_bank = {RELABEL_SAME_BANK};
      bins full_rate = {RELABEL_FULL_RATE};
      bins reset_mid_job = {RELABEL_RESET_MID_JOB};
    }
  endgroup

  cg_error_log       error_cover = new();
  cg_shape           shape_cover = new();
  cg_frame           frame_cover = new();
  cg_switch          switch_cover = new();
  cg_in_flight       flight_cover = new();
  cg_ring            ring_cover = new();
  cg_relabel_outcome relabel_outcome_cover = new();
  cg_relabel         relabel_cover = new();

  function void relabel_outcome(int outcome, int unsigned width);
    relabel_outcome_cover.sample(outcome);
    if (outcome == 1 && width == usk_pkg::MAX_WIDTH) relabel_outcome_cover.sample(9);
  endfunction

  function void relabel_case(relabel_e relabel_kind);
    relabel_cover.sample(relabel_kind);
  endfunction

  // ===========================================================================
  // Bus events
  // ===========================================================================
  longint unsigned        cycle = 0;
  logic                   apb_done;
  logic                   apb_write;
  logic                   apb_read;
  logic                   apb_setup_last;
  logic                   apb_write_first;
  logic            [ 1:0] cam_index;
  logic            [15:0] cam_offset;
  logic                   cam_region;

  // A write with partial strobes is ignored by the design
  assign apb_done        = psel && penable && pready;
  assign apb_write       = apb_done && pwrite && pstrb == 4'hf;
  assign apb_read        = apb_done && !pwrite;
  assign apb_write_first = psel && penable && pwrite && pstrb == 4'hf && apb_setup_last;
  assign cam_region      = paddr >= CAM_BASE && paddr < CAM_BASE + 4 * CAM_STRIDE;
  assign cam_index       = 2'((paddr - CAM_BASE) / CAM_STRIDE);
  assign cam_offset      = (paddr - CAM_BASE) % CAM_STRIDE;

  always @(posedge clk) begin
    cycle          <= cycle + 1;
    apb_setup_last <= rst_n && psel && !penable;
  end

  // ===========================================================================
  // Reset and the first cycle after it
  // ===========================================================================
  logic            w_in_burst;
  int              writes_open;
  longint unsigned last_accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_in_burst  <= 1'b0;
      writes_open <= 0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) w_in_burst <= !m_axi_wlast;
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
    end
    if (|(s_axis_tvalid & s_axis_tready)) last_accept <= cycle;
  end

  c_reset_mid_stream :
  cover property (@(posedge clk) rst_n ##1 !rst_n && $past(|s_axis_tvalid));

  // The burst and write counts already hold the last cycle before reset
  c_reset_mid_burst :
  cover property (@(posedge clk) rst_n ##1 !rst_n && w_in_burst);

  c_reset_writes_open :
  cover property (@(posedge clk) rst_n ##1 !rst_n && writes_open > 0);

  // Read bursts open at the last cycle before reset, and read backpressure
  int   reads_open;
  logic r_in_burst;
  always @(posedge clk) begin
    if (!rst_n) reads_open <= 0;
    else
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
  end

  c_reset_reads_open :
  cover property (@(posedge clk) rst_n ##1 !rst_n && reads_open > 0);

  c_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  c_r_gap :
  cover property (@(posedge clk) disable iff (!rst_n) r_in_burst && !m_axi_rvalid);

  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready &&
                  m_axi_rresp == 2'b10);

  c_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready &&
                  m_axi_rresp == 2'b11);

  c_apb_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 rst_n && psel && !penable);

  c_stream_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 rst_n && |s_axis_tvalid);

  // ===========================================================================
  // W1C write in the cycle an interrupt bit is set
  // ===========================================================================
  // A write takes effect at the end of its first access cycle. One that
  // clears every enabled bit leaves the interrupt high in the next cycle only
  // when hardware set a bit at the same edge.
  logic [1:0] err_enable;
  logic [3:0] cam_enable     [4];
  logic       err_clear_all;
  logic [3:0] cam_clear_all;
  logic [3:0] cam_clear_high;

  always_comb begin
    err_clear_all = apb_write_first && paddr == REG_ERR_IRQ && err_enable != 0 &&
        (pwdata[1:0] & err_enable) == err_enable;
    for (int c = 0; c < 4; c++) begin
      cam_clear_all[c] = apb_write_first && cam_region && cam_index == 2'(c) &&
          cam_offset == CAM_IRQ && cam_enable[c] != 0 &&
          (pwdata[3:0] & cam_enable[c]) == cam_enable[c];
      cam_clear_high[c] = cam_clear_all[c] && irq_cam[c];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_enable <= '0;
      for (int c = 0; c < 4; c++) cam_enable[c] <= '0;
    end else if (apb_write) begin
      if (paddr == REG_ERR_IRQ_EN) err_enable <= pwdata[1:0];
      if (cam_region && cam_offset == CAM_IRQ_EN) cam_enable[cam_index] <= pwdata[3:0];
    end
  end

  c_w1c_err_collision :
  cover property (@(posedge clk) disable iff (!rst_n) err_clear_all && irq_err ##1 irq_err);

  c_w1c_cam_collision :
  cover property (@(posedge clk) disable iff (!rst_n) |cam_clear_high ##1 |($past(
      cam_clear_high
  ) & irq_cam));

  // ===========================================================================
  // Error log entries as software reads them
  // ===========================================================================
  bit head_valid;

  always @(posedge clk) begin
    if (!rst_n) head_valid <= 1'b0;
    else if (apb_read && paddr == REG_ERRLOG_HEAD1) head_valid <= prdata[31];
    else if (apb_read && paddr == REG_ERRLOG_HEAD0 && head_valid) begin
      error_cover.sample(int'(prdata[4:0]));
      head_valid <= 1'b0;
    end
    if (rst_n && apb_read && paddr == REG_ERRLOG_COUNT && prdata[31:16] != 0)
      error_cover.sample(-1);
  end

  // ===========================================================================
  // Rings: records written past the head and replaced before publication
  // ===========================================================================
  // A slot written twice before the head passes it held a record of a frame
  // that was dropped or halted after some of its records were written.
  longint unsigned       ring_base    [4];
  int unsigned           ring_size    [4];
  int unsigned           head_seen    [4];
  int unsigned           slot_writes  [4] [int unsigned];
  bit                    bus_error    [4];
  int                    restart_state[4];
  logic            [1:0] restart_resp [4];

  task automatic ring_published(int c, int unsigned head);
    bit replaced;
    replaced = 0;
    if (head_seen[c] >= ring_size[c]) head_seen[c] = head;
    if (ring_size[c] != 0 && head < ring_size[c]) begin
      for (int unsigned slot = head_seen[c]; slot != head; slot = (slot + 1) % ring_size[c]) begin
        if (slot_writes[c].exists(slot)) begin
          if (slot_writes[c][slot] > 1) replaced = 1;
          slot_writes[c].delete(slot);
        end
      end
    end
    if (replaced) ring_cover.sample(bus_error[c] ? RING_BUS_ERROR_MID_FRAME : RING_FULL_MID_FRAME);
    if (restart_state[c] == 2)
      ring_cover.sample(restart_resp[c] == 2'b10 ? RING_SLVERR_RESTART : RING_DECERR_RESTART);
    restart_state[c] = 0;
    bus_error[c]     = 0;
    head_seen[c]     = head;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 4; c++) begin
        ring_base[c]     = 0;
        ring_size[c]     = 0;
        head_seen[c]     = 0;
        bus_error[c]     = 0;
        restart_state[c] = 0;
        slot_writes[c].delete();
      end
    end else begin
      if (m_axi_awvalid && m_axi_awready && m_axi_awid < 4) begin
        int c;
        c = int'(m_axi_awid);
        if (ring_size[c] != 0 && m_axi_awaddr >= ring_base[c] &&
            m_axi_awaddr < ring_base[c] + 64 * longint'(ring_size[c])) begin
          int unsigned slot;
          slot = int'((m_axi_awaddr - ring_base[c]) / 64);
          if (slot_writes[c].exists(slot)) slot_writes[c][slot]++;
          else slot_writes[c][slot] = 1;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1] && m_axi_bid < 4) begin
        int c;
        c            = int'(m_axi_bid);
        bus_error[c] = 1;
        if (restart_state[c] == 0) begin
          restart_state[c] = 1;
          restart_resp[c]  = m_axi_bresp;
        end
      end
      if (apb_write && cam_region) begin
        case (cam_offset)
          RING_BASE_LO: begin
            ring_base[cam_index][31:0] = {pwdata[31:6], 6'b0};
            slot_writes[cam_index].delete();
          end
          RING_BASE_HI: begin
            ring_base[cam_index][39:32] = pwdata[7:0];
            slot_writes[cam_index].delete();
          end
          RING_SIZE: begin
            ring_size[cam_index] = pwdata[23:0];
            slot_writes[cam_index].delete();
          end
          CAM_CTRL: if (pwdata[1] && restart_state[cam_index] == 1) restart_state[cam_index] = 2;
          default:  ;
        endcase
      end
      if (apb_read && cam_region && cam_offset == RING_HEAD && prdata[23:0] != head_seen[cam_index])
        ring_published(cam_index, prdata[23:0]);
    end
  end

  // ===========================================================================
  // Set writes, for frames that stream while another set is written
  // ===========================================================================
  typedef struct {
    longint unsigned when;
    int              camera;
    int              set;
    bit              select;
  } set_write_t;
  set_write_t set_writes[$];

  always @(posedge clk) begin
    if (rst_n && apb_write) begin
      set_write_t w;
      w.when = cycle;
      if (paddr >= SET_BASE && paddr < SET_END) begin
        w.camera = int'((paddr - SET_BASE) / 16'h400);
        w.set    = int'(((paddr - SET_BASE) % 16'h400) / 16'h080);
        w.select = 0;
        set_writes.push_back(w);
      end else if (cam_region && cam_offset == CAM_SELECT) begin
        w.camera = cam_index;
        w.set    = int'(pwdata[2:0]);
        w.select = 1;
        set_writes.push_back(w);
      end
      if (set_writes.size() > WRITE_HISTORY) void'(set_writes.pop_front());
    end
  end

  // ===========================================================================
  // Frame order, from the frame-end records as they are written
  // ===========================================================================
  // Frames are processed one at a time, so their frame-end records reach the
  // bus in processing order. Each one found in the record writes gets the next
  // ordinal, which the scoreboard's frames are matched to by camera and
  // sequence number. Input times alone do not give the order, because a short
  // frame waits whole in its camera's input buffer.
  typedef struct {
    int              camera;
    int              seq;
    longint unsigned when;
  } frame_end_t;

  typedef struct {
    int              camera;
    int              set;
    int unsigned     width;
    int unsigned     height;
    longint unsigned first;
    longint unsigned last;
    longint unsigned ended;
    bit              histogram;
  } frame_t;

  logic       [  3:0] aw_ids       [$];
  logic       [ 39:0] aw_addrs     [$];
  bit         [511:0] w_bursts     [$];
  bit         [511:0] w_record;
  int                 w_beat;
  frame_end_t         frame_ends   [int];
  int                 ends_written;
  frame_t             checked      [int];

  function automatic bit in_ring(int c, longint unsigned addr);
    return ring_size[c] != 0 && addr >= ring_base[c] && addr < ring_base[c] + 64 * ring_size[c];
  endfunction

  // Histogram records have no flags byte, so a frame-end record is also told
  // by its zero reserved fields and unused status bits
  function automatic bit frame_end_record(logic [3:0] id, logic [39:0] addr, bit [511:0] data);
    return id < 4 && in_ring(int'(id), addr) && data[15:0] == 16'h0001 && data[47:40] == 8'(id) &&
        data[87:81] == '0 && data[511:286] == '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ids.delete();
      aw_addrs.delete();
      w_bursts.delete();
      frame_ends.delete();
      checked.delete();
      w_beat       = 0;
      ends_written = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_ids.push_back(m_axi_awid);
        aw_addrs.push_back(m_axi_awaddr);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_beat < 4) w_record[128*w_beat+:128] = m_axi_wdata;
        w_beat++;
        if (m_axi_wlast) begin
          w_bursts.push_back(w_record);
          w_beat = 0;
        end
      end

      // Data may come before, with or after its address
      while (aw_ids.size() > 0 && w_bursts.size() > 0) begin
        bit         [511:0] data;
        logic       [  3:0] id;
        logic       [ 39:0] addr;
        frame_end_t         e;
        id   = aw_ids.pop_front();
        addr = aw_addrs.pop_front();
        data = w_bursts.pop_front();
        if (frame_end_record(id, addr, data)) begin
          e.camera                 = int'(id);
          e.seq                    = int'(data[71:56]);
          e.when                   = cycle;
          frame_ends[ends_written] = e;
          if (frame_ends.exists(ends_written - END_HISTORY))
            frame_ends.delete(ends_written - END_HISTORY);
          ends_written++;
        end
      end
    end
  end

  // Image shapes met by the labeler, found on the labeler input of the model.
  // Labels are numbered in raster order of their first run, which is their
  // rank. Every variable is cleared where it is used, because locals of loop
  // bodies are not fresh on each pass in every simulator.
  function automatic void scan_shapes(usk_tb_frame job);
    int w;
    int rows;
    int labels;
    int x;
    int u;
    int start;
    int chain;
    int low;
    int deep;
    int root;
    int parent      [];
    int first_row   [];
    int upper_start [$      ];
    int upper_end   [$      ];
    int upper_label [$      ];
    int upper_chain [$      ];
    int row_start   [$      ];
    int row_end     [$      ];
    int row_label   [$      ];
    int row_chain   [$      ];
    int roots       [$      ];
    int distinct    [int];
    bit lower_left;
    bit lower_right;
    bit seen        [shape_e];

    if (job.model == null || job.model.fg_map.size() == 0 || job.width == 0) return;
    w         = job.width;
    rows      = job.model.fg_map.size() / w;
    parent    = new[job.model.fg_map.size()];
    first_row = new[job.model.fg_map.size()];
    labels    = 0;
    for (int y = 0; y < rows; y++) begin
      row_start.delete();
      row_end.delete();
      row_label.delete();
      row_chain.delete();
      x = 0;
      u = 0;
      while (x < w) begin
        if (!job.model.fg_map[y*w+x]) begin
          x++;
          continue;
        end
        start = x;
        while (x < w && job.model.fg_map[y*w+x]) x++;

        // Upper runs that touch [start, x - 1], as roots in column order
        while (u < upper_end.size() && upper_end[u] < start - 1) u++;
        roots.delete();
        chain = 1;
        for (int k = u; k < upper_start.size() && upper_start[k] <= x; k++) begin
          root = upper_label[k];
          while (parent[root] != root) root = parent[root];
          if (roots.size() == 0 || roots[$] != root) roots.push_back(root);
        end

        // A one-pixel run under exactly one one-pixel run, corner to corner
        if (x - start == 1 && u < upper_start.size() && upper_start[u] <= x &&
            (u + 1 >= upper_start.size() || upper_start[u+1] > x) &&
            upper_end[u] == upper_start[u] && upper_start[u] != start)
          chain = upper_chain[u] + 1;
        if (chain >= DIAGONAL_ROWS) seen[SHAPE_DIAGONAL_CHAIN] = 1;

        if (roots.size() == 0) begin
          parent[labels]    = labels;
          first_row[labels] = y;
          row_label.push_back(labels);
          labels++;
        end else begin
          distinct.delete();
          low  = roots[0];
          deep = 0;
          foreach (roots[i]) begin
            if (roots[i] < low) low = roots[i];
            distinct[roots[i]] = 1;
          end
          foreach (distinct[r]) if (y - first_row[r] >= DEEP_MERGE_ROWS) deep++;
          if (deep >= 2) seen[SHAPE_DEEP_MERGE] = 1;
          if (distinct.size() >= WIDE_MERGE_LABELS) seen[SHAPE_WIDE_MERGE] = 1;

          // A label with lower-ranked labels both left and right of it
          for (int i = 1; i + 1 < roots.size(); i++) begin
            lower_left  = 0;
            lower_right = 0;
            for (int k = 0; k < i; k++) if (roots[k] < roots[i]) lower_left = 1;
            for (int k = i + 1; k < roots.size(); k++) if (roots[k] < roots[i]) lower_right = 1;
            if (lower_left && lower_right) seen[SHAPE_BOTH_SIDES] = 1;
          end
          foreach (distinct[r]) parent[r] = low;
          row_label.push_back(low);
        end
        row_start.push_back(start);
        row_end.push_back(x - 1);
        row_chain.push_back(chain);
      end
      upper_start = row_start;
      upper_end   = row_end;
      upper_label = row_label;
      upper_chain = row_chain;
    end
    foreach (seen[shape]) shape_cover.sample(shape);
  endfunction

  // Frame-level cases of a frame whose records and frame-end record matched
  function automatic void frame_checked(usk_tb_frame job, usk_ref_end_t seen, int dropped_before);
    frame_t          f;
    longint unsigned first;
    longint unsigned last;
    int              ordinal;

    scan_shapes(job);

    foreach (job.model.kept[i]) begin
      if (job.model.kept[i].euler == 0) frame_cover.sample(FRAME_ONE_HOLE);
      if (job.model.kept[i].euler < 0) frame_cover.sample(FRAME_TWO_HOLES);
    end
    if (job.model.kept.size() >= MANY_RECORDS) frame_cover.sample(FRAME_MANY_RECORDS);
    if (job.width == usk_pkg::MAX_WIDTH) frame_cover.sample(FRAME_MAX_WIDTH);
    if (dropped_before > 0 && seen.status[ST_DROPPED]) frame_cover.sample(FRAME_AFTER_DROP);
    frame_cover.sample(job.limg_on ? FRAME_LIMG_ON : FRAME_LIMG_OFF);

    // A cut below a blob that ends on the row above it, right of the cut column
    if (job.model.cut && (job.fault == FAULT_SHORT || job.fault == FAULT_STALL)) begin
      foreach (job.model.kept[i]) begin
        if (job.model.kept[i].flags[3] && job.model.kept[i].y_max + 1 == job.model.cut_row &&
            job.model.kept[i].x_min > job.model.cut_col)
          frame_cover.sample(
              job.fault == FAULT_SHORT ? FRAME_CUT_FAR_SHORT : FRAME_CUT_FAR_TIMEOUT);
      end
    end

    // Input span of the frame and its place in the processing order
    if (job.beat_time.size() == 0) return;
    first = job.beat_time[0];
    last  = 0;
    foreach (job.beat_time[i]) if (job.beat_time[i] > last) last = job.beat_time[i];
    if (first == 0 || last < first) return;

    // No beat on any camera after the frame's last one, so it completed alone
    if (last_accept <= last + 1) frame_cover.sample(FRAME_THEN_IDLE);

    ordinal = -1;
    for (int n = ends_written - 1; n >= 0 && n >= ends_written - END_HISTORY; n--) begin
      if (!frame_ends.exists(n)) continue;
      if (frame_ends[n].camera == int'(job.camera) && frame_ends[n].seq == int'(seen.seq)) begin
        ordinal = n;
        break;
      end
    end
    if (ordinal >= 0) begin
      f.camera         = job.camera;
      f.set            = job.set;
      f.width          = job.width;
      f.height         = job.height;
      f.first          = first;
      f.last           = last;
      f.ended          = frame_ends[ordinal].when;
      f.histogram      = seen.status[ST_HISTOGRAM];
      checked[ordinal] = f;
      if (checked.exists(ordinal - END_HISTORY)) checked.delete(ordinal - END_HISTORY);
      frame_order(ordinal);
    end

    // Writes to other sets of the camera, or a new selection, between the
    // frame's first beat and its frame-end record
    if (ordinal >= 0) last = frame_ends[ordinal].when;
    foreach (set_writes[i]) begin
      if (set_writes[i].camera == int'(job.camera) && set_writes[i].when > first &&
          set_writes[i].when < last) begin
        if (set_writes[i].select) flight_cover.sample(IN_FLIGHT_SELECT);
        else if (set_writes[i].set != int'(job.set)) flight_cover.sample(IN_FLIGHT_SET_REWRITE);
      end
    end
  endfunction

  // Cases between neighbours in the processing order, looked at whenever a
  // frame near them is checked, since frames are checked as their rings are
  // read. A frame counts as back to back with the one before it when its
  // first beat was taken before that one's frame-end record was written.
  bit one_row_seen[int];

  function automatic void frame_order(int ordinal);
    for (int n = ordinal - ORDER_WINDOW; n <= ordinal + ORDER_WINDOW; n++) begin
      if (n == ordinal || n == ordinal + 1) begin
        if (checked.exists(n - 1) && checked.exists(n) && checked[n].first < checked[n-1].ended)
          back_to_back(checked[n-1], checked[n]);
      end
      if (checked.exists(n) && !one_row_seen.exists(n)) one_row_frames_before(n);
    end
  endfunction

  // One-row frames of three other cameras between two frames of one camera,
  // the later one waiting at its input
  function automatic void one_row_frames_before(int later);
    int cameras[int];
    for (int n = later - 1; n >= 0 && n >= later - ORDER_WINDOW; n--) begin
      if (!checked.exists(n)) return;
      if (checked[n].camera == checked[later].camera) begin
        if (cameras.size() >= 3 && checked[later].first < checked[later-1].ended) begin
          frame_cover.sample(FRAME_ONE_ROW_BEHIND_WAITING);
          one_row_seen[later] = 1;
        end
        return;
      end
      if (checked[n].height != 1) return;
      cameras[checked[n].camera] = 1;
    end
  endfunction

  function automatic void back_to_back(frame_t earlier, frame_t later);
    if (earlier.camera != later.camera) begin
      if (later.width < earlier.width) switch_cover.sample(SWITCH_CAMERA_NARROWER);
      else if (later.width > earlier.width) switch_cover.sample(SWITCH_CAMERA_WIDER);
      else switch_cover.sample(SWITCH_CAMERA_SAME_WIDTH);
    end else if (earlier.set != later.set) switch_cover.sample(SWITCH_SET);
    if (later.histogram) frame_cover.sample(FRAME_HIST_BACK_TO_BACK);
  endfunction

  // The scoreboard's reset drops the history with its own state
  always @(negedge rst_n) one_row_seen.delete();

  // verilator lint_on BLKSEQ

  // ===========================================================================
  // Read data paused inside a burst
  // ===========================================================================
  // The block takes every read beat at once (a_r_always_taken), so only the
  // memory can hold read data back, between the beats of a burst.
  always @(posedge clk) begin
    if (!rst_n) r_in_burst <= 1'b0;
    else if (m_axi_rvalid && m_axi_rready) r_in_burst <= !m_axi_rlast;
  end

endmodule

bind tb_usk usk_tb_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .irq_cam      (irq_cam),
    .irq_err      (irq_err)
);
