// =============================================================================
// usk_label_upper.sv : run lists, rightmost-run tables, upper-run prefetch
// =============================================================================

module usk_label_upper
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Whole runs of the current row, written a cycle after they end, lane 1
    // after lane 0
    input  logic           [  LAB_LANES-1:0]                run_we,
    input  logic           [  LAB_LANES-1:0][RUN_IDX_W-1:0] run_index,
    input  usk_lab_run_t   [  LAB_LANES-1:0]                run_entry,
    // Row control, parity names the list being written
    input  logic                                            parity,
    input  logic                                            row_start,
    input  logic           [    RUN_IDX_W:0]                row_count,
    // Root lookups in the equivalence table, answered two cycles later
    output logic           [  LAB_LANES-1:0]                root_req,
    output logic           [  LAB_LANES-1:0][  LABEL_W-1:0] root_label,
    input  logic           [  LAB_LANES-1:0]                root_merged,
    input  logic           [  LAB_LANES-1:0][  LABEL_W-1:0] root_parent,
    input  logic           [  LAB_LANES-1:0][   RANK_W-1:0] root_rank,
    input  logic           [  LAB_LANES-1:0]                root_poison,
    input  logic           [  LAB_LANES-1:0]                root_wait,
    // Upper runs in column order, oldest in lane 0
    output logic           [  LAB_LANES-1:0]                upper_valid,
    input  logic           [            1:0]                upper_take,
    output usk_lab_upper_t [  LAB_LANES-1:0]                upper_data,
    // Rightmost-run table queues, error injection and ECC events
    output logic                                            last_hold,
    input  usk_inject_t                                     inject = '0,
    output logic                                            last_ecc_corr,
    output logic           [ECC_EVENT_W-1:0]                last_ecc_uncorr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned RUN_ENTRY_W = $bits(usk_lab_run_t);
  localparam int unsigned HALF = RUNS / 2;
  localparam int unsigned HALF_W = RUN_IDX_W - 1;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned OUT_PTR_W = 4;
  localparam int unsigned OUT_CNT_W = 5;
  localparam int unsigned STAGES = 5;

  // ===========================================================================
  // Run writes
  // ===========================================================================
  // Runs are registered before the macros, which keeps the sweep's decision
  // off their inputs. The row above is read only after the row ends.
  logic         [LAB_LANES-1:0]                write_valid;
  logic         [LAB_LANES-1:0][RUN_IDX_W-1:0] write_index;
  usk_lab_run_t [LAB_LANES-1:0]                write_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      write_valid <= run_we;
    end
  end

  always_ff @(posedge clk) begin
    write_index <= run_index;
    write_entry <= run_entry;
  end

  // ===========================================================================
  // Run lists
  // ===========================================================================
  // Each row's list sits in two banks by the run index's low bit, so two
  // runs written or read in one clock always use both banks
  logic [        1:0][1:0]                  list_en;
  logic [        1:0][1:0]                  list_wr;
  logic [        1:0][1:0][     HALF_W-1:0] list_addr;
  logic [        1:0][1:0][RUN_ENTRY_W-1:0] list_wdata;
  logic [        1:0][1:0][RUN_ENTRY_W-1:0] list_rdata;
  logic [        1:0]                       issue_lane;
  logic [RUN_IDX_W:0]                       issue_index;
  logic [RUN_IDX_W:0]                       issue_next;
  logic [RUN_IDX_W:0]                       issue_limit;

  assign issue_next = issue_index + (RUN_IDX_W + 1)'(1);

  always_comb begin
    list_en    = '0;
    list_wr    = '0;
    list_addr  = '0;
    list_wdata = '0;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (write_valid[lane]) begin
        list_en[parity][write_index[lane][0]]    = 1'b1;
        list_wr[parity][write_index[lane][0]]    = 1'b1;
        list_addr[parity][write_index[lane][0]]  = write_index[lane][RUN_IDX_W-1:1];
        list_wdata[parity][write_index[lane][0]] = write_entry[lane];
      end
    end
    if (issue_lane[0]) begin
      list_en[!parity][issue_index[0]]   = 1'b1;
      list_addr[!parity][issue_index[0]] = issue_index[RUN_IDX_W-1:1];
    end
    if (issue_lane[1]) begin
      list_en[!parity][issue_next[0]]   = 1'b1;
      list_addr[!parity][issue_next[0]] = issue_next[RUN_IDX_W-1:1];
    end
  end

  for (genvar row = 0; row < 2; row++) begin : g_row
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      usk_ram_sp #(
          .WIDTH(RUN_ENTRY_W),
          .DEPTH(HALF)
      ) u_runs (
          .clk  (clk),
          .en   (list_en[row][bank]),
          .we   (list_wr[row][bank]),
          .addr (list_addr[row][bank]),
          .wdata(list_wdata[row][bank]),
          .rdata(list_rdata[row][bank])
      );
    end
  end

  // ===========================================================================
  // Rightmost run of every root, per row parity
  // ===========================================================================
  // Of two runs with one label written together, only the later one counts
  localparam int unsigned LAST_DEPTH = 2 * LABELS;
  localparam int unsigned LAST_ADDR_W = LABEL_W + 1;
  localparam int unsigned LAST_CODE_W = secded_code_w(RUN_IDX_W);
  localparam int unsigned LAST_BANKS = 8;
  localparam int unsigned LAST_QUEUE = 16;
  localparam int unsigned LAST_SLACK = 4;

  logic [LAB_LANES-1:0]                  last_we;
  logic [LAB_LANES-1:0][LAST_ADDR_W-1:0] last_waddr;
  logic [LAB_LANES-1:0][LAST_CODE_W-1:0] last_wcode;
  logic [LAB_LANES-1:0]                  last_re;
  logic [LAB_LANES-1:0][LAST_ADDR_W-1:0] last_raddr;
  logic [LAB_LANES-1:0][LAST_CODE_W-1:0] last_rcode;
  logic [LAB_LANES-1:0]                  last_copy_hold;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      last_we[lane]    = write_valid[lane] && (write_entry[lane].label != NO_LABEL);
      last_waddr[lane] = {parity, write_entry[lane].label};
    end
    if (write_valid[1] && (write_entry[1].label == write_entry[0].label)) last_we[0] = 1'b0;
  end

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_last_enc
    usk_secded_enc #(
        .DATA_W(RUN_IDX_W)
    ) u_enc (
        .data(write_index[lane]),
        .code(last_wcode[lane])
    );
  end

  // One copy per read lane, both written by every run
  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_last
    /* verilator lint_off UNUSEDSIGNAL */
    logic grant;
    /* verilator lint_on UNUSEDSIGNAL */

    usk_ram_banked #(
        .WIDTH(LAST_CODE_W),
        .DEPTH(LAST_DEPTH),
        .BANKS(LAST_BANKS),
        .READS(1),
        .QUEUE(LAST_QUEUE),
        .SLACK(LAST_SLACK)
    ) u_last (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (last_we),
        .waddr(last_waddr),
        .wdata(last_wcode),
        .hold (last_copy_hold[lane]),
        .re   (last_re[lane]),
        .raddr(last_raddr[lane]),
        .grant(grant),
        .rdata(last_rcode[lane])
    );
  end

  assign last_hold = |last_copy_hold;

  // ===========================================================================
  // Prefetch pipeline
  // ===========================================================================
  // Stage 1 has the run list entries, stage 2 asks for their roots from a
  // register, so no table path starts at a run list macro. Stage 4 has the
  // roots and reads their rightmost runs, stage 5 compares. Both lanes
  // travel together, lane 1 holding the run after lane 0's.
  logic         [     STAGES:1][LAB_LANES-1:0]                stage_valid;
  logic         [     STAGES:1][LAB_LANES-1:0][RUN_IDX_W-1:0] stage_index;
  usk_lab_run_t [     STAGES:2][LAB_LANES-1:0]                stage_run;
  logic                                                       stage1_bank;
  usk_lab_run_t [LAB_LANES-1:0]                               read_run;
  logic         [LAB_LANES-1:0][  LABEL_W-1:0]                stage5_root;
  logic         [LAB_LANES-1:0][   RANK_W-1:0]                stage5_rank;
  logic         [LAB_LANES-1:0]                               stage5_poison;
  logic         [LAB_LANES-1:0][  LABEL_W-1:0]                root;
  logic         [LAB_LANES-1:0][   RANK_W-1:0]                rank;
  logic         [LAB_LANES-1:0]                               asked;
  logic         [LAB_LANES-1:0]                               waits;
  logic         [LAB_LANES-1:0]                               keep4;
  logic         [OUT_CNT_W-1:0]                               out_count;
  logic         [OUT_CNT_W-1:0]                               in_flight;
  logic                                                       issue;
  logic                                                       replay;
  logic         [RUN_IDX_W-1:0]                               replay_index;

  assign read_run[0] = usk_lab_run_t'(list_rdata[!parity][stage1_bank]);
  assign read_run[1] = usk_lab_run_t'(list_rdata[!parity][!stage1_bank]);

  always_comb begin
    in_flight = '0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        in_flight = in_flight + OUT_CNT_W'(stage_valid[stage][lane]);
      end
    end
  end

  // The lookup answers hold their last values, so they count only for a run
  // that asked. A waiting lane and every run after it go back through the
  // pipeline.
  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      asked[lane] = stage_run[4][lane].label != NO_LABEL;
      waits[lane] = stage_valid[4][lane] && asked[lane] && root_wait[lane];
    end
  end

  assign replay = |waits;
  assign replay_index = waits[0] ? stage_index[4][0] : stage_index[4][1];
  assign keep4[0] = stage_valid[4][0] && !waits[0];
  assign keep4[1] = stage_valid[4][1] && !waits[0] && !waits[1];

  assign issue = (issue_index < issue_limit) &&
      ((out_count + in_flight) <= OUT_CNT_W'(OUT_DEPTH - LAB_LANES)) && !replay;
  assign issue_lane[0] = issue;
  assign issue_lane[1] = issue && (issue_next < issue_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_index <= '0;
      issue_limit <= '0;
      stage_valid <= '0;
    end else begin
      if (row_start) begin
        issue_index <= '0;
        issue_limit <= row_count;
      end else if (replay) begin
        issue_index <= {1'b0, replay_index};
      end else if (issue) begin
        issue_index <= issue_index + (RUN_IDX_W + 1)'(issue_lane[0]) +
            (RUN_IDX_W + 1)'(issue_lane[1]);
      end
      if (replay) begin
        stage_valid[1] <= '0;
        stage_valid[2] <= '0;
        stage_valid[3] <= '0;
        stage_valid[4] <= '0;
        stage_valid[5] <= keep4;
      end else begin
        stage_valid[1] <= issue_lane;
        stage_valid[2] <= stage_valid[1];
        stage_valid[3] <= stage_valid[2];
        stage_valid[4] <= stage_valid[3];
        stage_valid[5] <= stage_valid[4];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage1_bank    <= issue_index[0];
    stage_index[1] <= {issue_next[RUN_IDX_W-1:0], issue_index[RUN_IDX_W-1:0]};
    stage_run[2]   <= read_run;
    stage_index[2] <= stage_index[1];
    stage_run[3]   <= stage_run[2];
    stage_index[3] <= stage_index[2];
    stage_run[4]   <= stage_run[3];
    stage_index[4] <= stage_index[3];
    stage_run[5]   <= stage_run[4];
    stage_index[5] <= stage_index[4];
    stage5_root    <= root;
    stage5_rank    <= rank;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      stage5_poison[lane] <= asked[lane] && root_poison[lane] && root_merged[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      root_req[lane]   = stage_valid[2][lane] && (stage_run[2][lane].label != NO_LABEL);
      root_label[lane] = stage_run[2][lane].label;
    end
  end

  // Stage 4: a label not merged in its own row is its own root
  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      root[lane] = stage_run[4][lane].label;
      rank[lane] = stage_run[4][lane].rank;
      if (root_merged[lane] && asked[lane]) begin
        root[lane] = root_parent[lane];
        rank[lane] = root_rank[lane];
      end

      // An uncorrectable root is dropped from the sweep rather than trusted
      if (asked[lane] && root_poison[lane]) root[lane] = NO_LABEL;

      last_re[lane]    = stage_valid[4][lane];
      last_raddr[lane] = {!parity, root[lane]};
    end
  end

  // ===========================================================================
  // Rightmost-run decode and error injection
  // ===========================================================================
  // Only a read for a root that stays in the pipeline is decoded and counted.
  // An armed injection takes the next such read, lane 0 first.
  logic                                  inject_arm_q;
  logic                                  inject_pending;
  logic [LAST_CODE_W-1:0]                inject_mask;
  logic [  LAB_LANES-1:0]                read_live;
  logic [  LAB_LANES-1:0]                stage5_live;
  logic [  LAB_LANES-1:0]                stage5_inject;
  logic [  LAB_LANES-1:0][RUN_IDX_W-1:0] last_index;
  logic [  LAB_LANES-1:0]                last_single;
  logic [  LAB_LANES-1:0]                last_double;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      read_live[lane] = keep4[lane] && (root[lane] != NO_LABEL);
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < LAST_CODE_W; position++) begin
      inject_mask[position] <= (inject.bit_a == 10'(position)) ||
          (inject.double_bit && (inject.bit_b == 10'(position)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_arm_q   <= 1'b0;
      inject_pending <= 1'b0;
      stage5_live    <= '0;
      stage5_inject  <= '0;
    end else begin
      inject_arm_q     <= inject.arm;
      stage5_live      <= read_live;
      stage5_inject[0] <= inject_pending && read_live[0];
      stage5_inject[1] <= inject_pending && read_live[1] && !read_live[0];
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_MARK)) begin
        inject_pending <= 1'b1;
      end else if (|read_live || !inject.arm) begin
        inject_pending <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_last_dec
    usk_secded_dec #(
        .DATA_W(RUN_IDX_W)
    ) u_dec (
        .code       (last_rcode[lane]),
        .inject_mask(stage5_inject[lane] ? inject_mask : '0),
        .data       (last_index[lane]),
        .single     (last_single[lane]),
        .double     (last_double[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_ecc_corr   <= 1'b0;
      last_ecc_uncorr <= '0;
    end else begin
      last_ecc_corr <= |(stage5_live & last_single);
      last_ecc_uncorr <= ECC_EVENT_W'(stage5_live[0] && last_double[0]) +
          ECC_EVENT_W'(stage5_live[1] && last_double[1]);
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  usk_lab_upper_t [OUT_DEPTH-1:0] out_mem;
  logic           [OUT_PTR_W-1:0] out_head;
  logic           [OUT_PTR_W-1:0] out_tail;
  usk_lab_upper_t [LAB_LANES-1:0] push_data;
  logic           [          1:0] push_count;

  // A root whose mark cannot be read keeps its label and goes out unmarked
  // and poisoned, which puts it on the retirement's watch list
  logic           [LAB_LANES-1:0] mark_lost;

  assign mark_lost = stage5_live & last_double;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      push_data[lane].x_start = stage_run[5][lane].x_start;
      push_data[lane].x_end = stage_run[5][lane].x_end;
      push_data[lane].root = stage5_root[lane];
      push_data[lane].rank = stage5_rank[lane];
      push_data[lane].marked  = (stage5_root[lane] != NO_LABEL) &&
          (last_index[lane] == stage_index[5][lane]) && !mark_lost[lane];
      push_data[lane].poison = stage5_poison[lane] || mark_lost[lane];
    end
    push_count = 2'(stage_valid[5][0]) + 2'(stage_valid[5][1]);
  end

  // Lane 1 of a stage is valid only with lane 0, so the lanes go in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      out_tail  <= out_tail + OUT_PTR_W'(push_count);
      out_head  <= out_head + OUT_PTR_W'(upper_take);
      out_count <= out_count + OUT_CNT_W'(push_count) - OUT_CNT_W'(upper_take);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5][0]) out_mem[out_tail] <= push_data[0];
    if (stage_valid[5][1]) out_mem[out_tail+OUT_PTR_W'(1)] <= push_data[1];
  end

  // The roots of the two head entries are also kept in registers, because
  // the link lookups send them straight out to the table. Each copy takes
  // the entry that the head will point at, with this cycle's pushes.
  logic [LAB_LANES-1:0][LABEL_W-1:0] head_root;

  always_ff @(posedge clk) begin
    logic [OUT_PTR_W-1:0] head_next;
    head_next = rst_n ? out_head + OUT_PTR_W'(upper_take) : '0;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      logic [OUT_PTR_W-1:0] index;
      index = head_next + OUT_PTR_W'(lane);
      head_root[lane] <= out_mem[index].root;
      if (stage_valid[5][0] && (index == out_tail)) head_root[lane] <= push_data[0].root;
      if (stage_valid[5][1] && (index == out_tail + OUT_PTR_W'(1))) begin
        head_root[lane] <= push_data[1].root;
      end
    end
  end

  for (genvar lane = 0; lane < LAB_LANES; lane++) begin : g_out
    assign upper_valid[lane] = out_count > OUT_CNT_W'(lane);
    always_comb begin
      upper_data[lane]      = out_mem[out_head+OUT_PTR_W'(lane)];
      upper_data[lane].root = head_root[lane];
    end
  end

endmodule
