// =============================================================================
// usk_label_upper.sv : run lists, rightmost-run tables, upper-run prefetch
// =============================================================================

module usk_label_upper
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Whole runs of the current row, written as they end
    input  logic                           run_we,
    input  logic           [RUN_IDX_W-1:0] run_index,
    input  usk_lab_run_t                   run_entry,
    // Row control, parity names the list being written
    input  logic                           parity,
    input  logic                           row_start,
    input  logic           [  RUN_IDX_W:0] row_count,
    // Root lookup in the equivalence table, answered two cycles later
    output logic                           root_req,
    output logic           [  LABEL_W-1:0] root_label,
    input  logic                           root_merged,
    input  logic           [  LABEL_W-1:0] root_parent,
    input  logic           [   RANK_W-1:0] root_rank,
    input  logic                           root_poison,
    input  logic                           root_wait,
    input  logic                           root_busy,
    // Upper runs in column order
    output logic                           upper_valid,
    input  logic                           upper_ready,
    output usk_lab_upper_t                 upper_data
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned RUN_ENTRY_W = $bits(usk_lab_run_t);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = 3;
  localparam int unsigned OUT_CNT_W = 4;
  localparam int unsigned STAGES = 4;

  // ===========================================================================
  // Run lists
  // ===========================================================================
  logic [        1:0]                  run_en;
  logic [        1:0]                  run_wr;
  logic [        1:0][  RUN_IDX_W-1:0] run_addr;
  logic [        1:0][RUN_ENTRY_W-1:0] run_rdata;
  logic                                issue;
  logic [RUN_IDX_W:0]                  issue_index;
  logic [RUN_IDX_W:0]                  issue_limit;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      run_en[bank]   = 1'b0;
      run_wr[bank]   = 1'b0;
      run_addr[bank] = '0;
      if (bank == int'(parity)) begin
        run_en[bank]   = run_we;
        run_wr[bank]   = 1'b1;
        run_addr[bank] = run_index;
      end else begin
        run_en[bank]   = issue;
        run_addr[bank] = issue_index[RUN_IDX_W-1:0];
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_runs
    usk_ram_sp #(
        .WIDTH(RUN_ENTRY_W),
        .DEPTH(RUNS)
    ) u_runs (
        .clk  (clk),
        .en   (run_en[bank]),
        .we   (run_wr[bank]),
        .addr (run_addr[bank]),
        .wdata(run_entry),
        .rdata(run_rdata[bank])
    );
  end

  // ===========================================================================
  // Rightmost run of every root, per row parity
  // ===========================================================================
  logic [        1:0]                last_re;
  logic [        1:0]                last_we;
  logic [        1:0][RUN_IDX_W-1:0] last_rdata;
  logic [LABEL_W-1:0]                last_raddr;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      last_we[bank] = (bank == int'(parity)) && run_we && (run_entry.label != NO_LABEL);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_last
    usk_ram_1r1w #(
        .WIDTH(RUN_IDX_W),
        .DEPTH(LABELS)
    ) u_last (
        .clk  (clk),
        .re   (last_re[bank]),
        .raddr(last_raddr),
        .rdata(last_rdata[bank]),
        .we   (last_we[bank]),
        .waddr(run_entry.label),
        .wdata(run_index)
    );
  end

  // ===========================================================================
  // Prefetch pipeline
  // ===========================================================================
  // Stage 1 has the run list entry and asks for its root, stage 3 has the
  // root and reads its rightmost run, stage 4 compares.
  logic         [     STAGES:1]                stage_valid;
  logic         [     STAGES:1][RUN_IDX_W-1:0] stage_index;
  usk_lab_run_t [     STAGES:2]                stage_run;
  logic         [  LABEL_W-1:0]                stage4_root;
  logic         [   RANK_W-1:0]                stage4_rank;
  logic                                        stage4_poison;
  usk_lab_run_t                                read_run;
  logic         [  LABEL_W-1:0]                root;
  logic         [   RANK_W-1:0]                rank;
  logic         [OUT_CNT_W-1:0]                out_count;
  logic         [OUT_CNT_W-1:0]                in_flight;
  logic                                        replay;
  logic                                        asked;

  assign read_run = run_rdata[!parity];

  always_comb begin
    in_flight = '0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      in_flight = in_flight + OUT_CNT_W'(stage_valid[stage]);
    end
  end

  // The lookup answers hold their last values, so they count only for a run
  // that asked
  assign asked = stage_run[3].label != NO_LABEL;
  assign replay = stage_valid[3] && asked && root_wait;
  assign issue = (issue_index < issue_limit) && ((out_count + in_flight) < OUT_CNT_W'(OUT_DEPTH)) &&
      !root_busy && !replay;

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
        issue_index <= {1'b0, stage_index[3]};
      end else if (issue) begin
        issue_index <= issue_index + (RUN_IDX_W + 1)'(1);
      end
      // A root that the flatten has not written yet sends its run and every
      // later one back through the pipeline
      if (replay) stage_valid <= '0;
      else stage_valid <= {stage_valid[STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    stage_index[1] <= issue_index[RUN_IDX_W-1:0];
    stage_run[2]   <= read_run;
    stage_index[2] <= stage_index[1];
    stage_run[3]   <= stage_run[2];
    stage_index[3] <= stage_index[2];
    stage_run[4]   <= stage_run[3];
    stage_index[4] <= stage_index[3];
    stage4_root    <= root;
    stage4_rank    <= rank;
    stage4_poison  <= asked && root_poison && root_merged;
  end

  assign root_req   = stage_valid[1] && (read_run.label != NO_LABEL);
  assign root_label = read_run.label;

  // Stage 3: a label not merged in its own row is its own root
  always_comb begin
    root = stage_run[3].label;
    rank = stage_run[3].rank;
    if (root_merged && (stage_run[3].label != NO_LABEL)) begin
      root = root_parent;
      rank = root_rank;
    end

    // An uncorrectable root is dropped from the sweep rather than trusted
    if (asked && root_poison) root = NO_LABEL;
  end

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      last_re[bank] = (bank != int'(parity)) && stage_valid[3];
    end
  end
  assign last_raddr = root;

  // ===========================================================================
  // Output queue
  // ===========================================================================
  usk_lab_upper_t [OUT_DEPTH-1:0] out_mem;
  logic           [OUT_PTR_W-1:0] out_head;
  logic           [OUT_PTR_W-1:0] out_tail;
  logic                           out_pop;
  usk_lab_upper_t                 push_data;

  assign out_pop = upper_valid && upper_ready;

  always_comb begin
    push_data.x_start = stage_run[4].x_start;
    push_data.x_end   = stage_run[4].x_end;
    push_data.root    = stage4_root;
    push_data.rank    = stage4_rank;
    push_data.marked  = (stage4_root != NO_LABEL) && (last_rdata[!parity] == stage_index[4]);
    push_data.poison  = stage4_poison;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      if (stage_valid[STAGES]) out_tail <= out_tail + OUT_PTR_W'(1);
      if (out_pop) out_head <= out_head + OUT_PTR_W'(1);
      out_count <= out_count + OUT_CNT_W'(stage_valid[STAGES]) - OUT_CNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[STAGES]) out_mem[out_tail] <= push_data;
  end

  assign upper_valid = out_count != '0;
  assign upper_data  = out_mem[out_head];

endmodule
