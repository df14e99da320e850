// =============================================================================
// usk_eqt_flatten.sv : merge logs, newest-first flatten and label release
// =============================================================================

module usk_eqt_flatten
  import usk_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Merges of the current row, in creation order
    input  logic               append_valid,
    input  logic [LABEL_W-1:0] append_source,
    input  logic [LABEL_W-1:0] append_target,
    input  logic [ RANK_W-1:0] append_rank,
    input  logic               append_stored,
    // Row sequencing
    input  logic               row_done,
    output logic               row_ready,
    output logic               swap,
    output logic               active,
    // Merged bit of a flatten target, in the row being flattened
    output logic [LABEL_W-1:0] merged_label,
    input  logic               merged_bit,
    // Root copy read, answered one cycle later; read_next warns the lookups
    output logic               read_next,
    output logic               table_re,
    output logic [LABEL_W-1:0] table_raddr,
    input  logic [LABEL_W-1:0] table_parent,
    input  logic [ RANK_W-1:0] table_rank,
    input  logic               table_poison,
    output logic               table_forward,
    // Root copy write of a flattened root
    output logic               table_we,
    output logic [LABEL_W-1:0] table_waddr,
    output logic [LABEL_W-1:0] table_wparent,
    output logic [ RANK_W-1:0] table_wrank,
    // Merges handed to the feature store
    output logic               flat_valid,
    input  logic               flat_ready,
    output logic [LABEL_W-1:0] flat_winner,
    output logic [LABEL_W-1:0] flat_loser,
    output logic               flat_poison,
    // Labels merged away, released to the free lists
    output logic               release_valid,
    output logic [LABEL_W-1:0] release_label,
    // Error injection on the next log read, and decoder events
    input  logic               inject_pending,
    // Only the codeword's low bits can be flipped
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       63:0] inject_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               inject_taken,
    output logic               log_corr,
    output logic               log_uncorr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned LOG_DEPTH = MAX_WIDTH;
  localparam int unsigned LOG_ADDR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_CNT_W = LOG_ADDR_W + 1;
  localparam int unsigned LOG_W = 2 * LABEL_W + RANK_W + 1;
  localparam int unsigned LOG_CODE_W = secded_code_w(LOG_W);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = 3;
  localparam int unsigned OUT_CNT_W = 4;

  // Three logs rotate: one is written by the sweep, one is flattened while
  // the next row is swept, and one gives its sources back to the free lists.
  // Sources that their own row's run list never named go back as soon as the
  // flatten ends. The others go back when the next row's sweep has ended,
  // because that sweep still looks them up.
  localparam int unsigned LOGS = 3;

  typedef struct packed {
    logic [LABEL_W-1:0] source;
    logic [LABEL_W-1:0] target;
    logic [RANK_W-1:0]  rank;
    logic               stored;
  } log_entry_t;

  typedef struct packed {
    logic [LABEL_W-1:0] winner;
    logic [LABEL_W-1:0] loser;
    logic               poison;
  } flat_out_t;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            bank;
    logic [LOG_CNT_W-1:0]  count;
    logic                  bad;
    logic                  bad_many;
    logic [LOG_ADDR_W-1:0] bad_index;
  } job_t;

  function automatic logic [1:0] next_bank(input logic [1:0] bank);
    return (bank == 2'd2) ? 2'd0 : bank + 2'd1;
  endfunction

  function automatic logic [1:0] prev_bank(input logic [1:0] bank);
    return (bank == 2'd0) ? 2'd2 : bank - 2'd1;
  endfunction

  // ===========================================================================
  // Row state
  // ===========================================================================
  logic       [           1:0]                 bank_cur;
  logic       [ LOG_CNT_W-1:0]                 count_cur;
  logic       [ LOG_CNT_W-1:0]                 count_prev;
  logic                                        start_pending;
  logic                                        start;
  logic                                        busy;
  logic       [           1:0]                 flat_bank;
  logic       [ LOG_CNT_W-1:0]                 flat_count;
  logic       [ LOG_CNT_W-1:0]                 flat_left;
  logic                                        flat_issue;
  logic                                        finish;

  // Double-bit errors of the flatten, so the release skips those sources
  logic                                        bad_cur;
  logic                                        bad_cur_many;
  logic       [LOG_ADDR_W-1:0]                 bad_cur_index;
  logic                                        bad_prev;
  logic                                        bad_prev_many;
  logic       [LOG_ADDR_W-1:0]                 bad_prev_index;

  // Release jobs and the active release
  job_t                                        early_job;
  job_t                                        late_job;
  logic                                        release_active;
  logic                                        release_stored;
  logic       [           1:0]                 bank_rel;
  logic       [ LOG_CNT_W-1:0]                 free_left;
  logic       [LOG_ADDR_W-1:0]                 free_index;
  logic                                        free_issue;
  logic                                        release_stage;
  logic       [LOG_ADDR_W-1:0]                 release_index;
  logic                                        rel_bad;
  logic                                        rel_bad_many;
  logic       [LOG_ADDR_W-1:0]                 rel_bad_index;
  logic                                        release_skip;
  logic                                        bank_busy;

  logic                                        stage1_valid;
  logic       [LOG_ADDR_W-1:0]                 stage1_index;
  logic                                        lookup_valid;
  logic                                        lookup_drop;
  logic       [LOG_ADDR_W-1:0]                 lookup_index;
  logic                                        stage2_drop;
  logic                                        drop_now;
  logic       [LOG_ADDR_W-1:0]                 stage2_index;
  logic                                        release_start_early;
  logic                                        release_start_late;
  logic                                        stage2_valid;
  logic       [ OUT_CNT_W-1:0]                 out_count;

  // ===========================================================================
  // Merge logs
  // ===========================================================================
  logic       [      LOGS-1:0]                 log_en;
  logic       [      LOGS-1:0]                 log_we;
  logic       [      LOGS-1:0][LOG_ADDR_W-1:0] log_addr;
  logic       [      LOGS-1:0][LOG_CODE_W-1:0] log_rdata;
  log_entry_t                                  append_entry;
  logic       [LOG_CODE_W-1:0]                 append_code;
  log_entry_t                                  flat_entry;
  // Release needs only the source and stored fields of its log
  /* verilator lint_off UNUSEDSIGNAL */
  log_entry_t                                  free_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign append_entry = '{
          source: append_source,
          target: append_target,
          rank: append_rank,
          stored: append_stored
      };

  usk_secded_enc #(
      .DATA_W(LOG_W)
  ) u_log_enc (
      .data(append_entry),
      .code(append_code)
  );

  always_comb begin
    for (int bank = 0; bank < LOGS; bank++) begin
      log_en[bank]   = 1'b0;
      log_we[bank]   = 1'b0;
      log_addr[bank] = '0;
      if (append_valid && (bank == int'(bank_cur))) begin
        log_en[bank]   = 1'b1;
        log_we[bank]   = 1'b1;
        log_addr[bank] = count_cur[LOG_ADDR_W-1:0];
      end else if (flat_issue && (bank == int'(flat_bank))) begin
        log_en[bank]   = 1'b1;
        log_addr[bank] = LOG_ADDR_W'(flat_left - LOG_CNT_W'(1));
      end else if (free_issue && (bank == int'(bank_rel))) begin
        log_en[bank]   = 1'b1;
        log_addr[bank] = free_index;
      end
    end
  end

  for (genvar bank = 0; bank < LOGS; bank++) begin : g_log
    usk_ram_sp #(
        .WIDTH(LOG_CODE_W),
        .DEPTH(LOG_DEPTH)
    ) u_log (
        .clk  (clk),
        .en   (log_en[bank]),
        .we   (log_we[bank]),
        .addr (log_addr[bank]),
        .wdata(append_code),
        .rdata(log_rdata[bank])
    );
  end

  // ===========================================================================
  // Log decoders
  // ===========================================================================
  // An injection goes to the flatten read when both are read in one cycle. An
  // entry with a double-bit error is dropped, because its labels cannot be
  // trusted for a table write or a release.
  logic                  flat_single;
  logic                  flat_double;
  logic                  free_single;
  logic                  free_double;
  logic                  inject_flat;
  logic                  inject_free;
  logic [LOG_CODE_W-1:0] flat_code;
  logic [LOG_CODE_W-1:0] free_code;

  // Bank numbers run 0 to 2 only
  always_comb begin
    case (flat_bank)
      2'd0:    flat_code = log_rdata[0];
      2'd1:    flat_code = log_rdata[1];
      default: flat_code = log_rdata[2];
    endcase
    case (bank_rel)
      2'd0:    free_code = log_rdata[0];
      2'd1:    free_code = log_rdata[1];
      default: free_code = log_rdata[2];
    endcase
  end

  assign inject_flat  = inject_pending && stage1_valid;
  assign inject_free  = inject_pending && release_stage && !stage1_valid;
  assign inject_taken = inject_flat || inject_free;

  usk_secded_dec #(
      .DATA_W(LOG_W)
  ) u_flat_dec (
      .code       (flat_code),
      .inject_mask(inject_flat ? inject_bits[LOG_CODE_W-1:0] : '0),
      .data       (flat_entry),
      .single     (flat_single),
      .double     (flat_double)
  );

  usk_secded_dec #(
      .DATA_W(LOG_W)
  ) u_free_dec (
      .code       (free_code),
      .inject_mask(inject_free ? inject_bits[LOG_CODE_W-1:0] : '0),
      .data       (free_entry),
      .single     (free_single),
      .double     (free_double)
  );

  assign log_corr = (stage1_valid && flat_single) || (release_stage && free_single);
  assign log_uncorr = (stage1_valid && flat_double) || (release_stage && free_double);

  // ===========================================================================
  // Flatten sequencing
  // ===========================================================================
  // A flatten starts when the sweep has ended its row and the flatten before
  // has finished. The next row may be swept at once, into the next log.
  assign start = start_pending && !busy && !late_job.valid;
  assign flat_issue = busy && (flat_left != '0) &&
      ((out_count + OUT_CNT_W'(stage1_valid) + OUT_CNT_W'(lookup_valid) +
        OUT_CNT_W'(stage2_valid)) < OUT_CNT_W'(OUT_DEPTH));
  assign finish = busy && (flat_left == '0) && !stage1_valid && !lookup_valid &&
      !stage2_valid && (out_count == '0) && !early_job.valid;
  assign bank_busy = (release_active && (bank_rel == bank_cur)) ||
      (early_job.valid && (early_job.bank == bank_cur)) ||
      (late_job.valid && (late_job.bank == bank_cur));

  assign row_ready = !start_pending && !row_done && !bank_busy;
  assign swap = start;
  assign active = busy || start_pending;
  assign read_next = stage1_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_cur       <= '0;
      count_cur      <= '0;
      count_prev     <= '0;
      start_pending  <= 1'b0;
      busy           <= 1'b0;
      flat_bank      <= '0;
      flat_count     <= '0;
      flat_left      <= '0;
      bad_cur        <= 1'b0;
      bad_cur_many   <= 1'b0;
      bad_cur_index  <= '0;
      bad_prev       <= 1'b0;
      bad_prev_many  <= 1'b0;
      bad_prev_index <= '0;
      early_job      <= '0;
      late_job       <= '0;
      stage1_valid   <= 1'b0;
      stage1_index   <= '0;
    end else begin
      stage1_valid <= flat_issue;
      if (flat_issue) stage1_index <= LOG_ADDR_W'(flat_left - LOG_CNT_W'(1));
      if (flat_issue) flat_left <= flat_left - LOG_CNT_W'(1);
      if (append_valid) count_cur <= count_cur + LOG_CNT_W'(1);
      if (row_done) start_pending <= 1'b1;

      if (start) begin
        start_pending <= 1'b0;
        busy <= 1'b1;
        flat_bank <= bank_cur;
        flat_count <= count_cur;
        flat_left <= count_cur;
        bank_cur <= next_bank(bank_cur);
        count_prev <= count_cur;
        count_cur <= '0;
        late_job <= '{
            valid: 1'b1,
            bank: prev_bank(bank_cur),
            count: count_prev,
            bad: bad_prev,
            bad_many: bad_prev_many,
            bad_index: bad_prev_index
        };
      end

      // A dropped entry keeps its source out of the free lists
      if (drop_now) begin
        if (bad_cur) bad_cur_many <= 1'b1;
        bad_cur       <= 1'b1;
        bad_cur_index <= stage2_index;
      end

      if (finish) begin
        busy <= 1'b0;
        early_job <= '{
            valid: 1'b1,
            bank: flat_bank,
            count: flat_count,
            bad: bad_cur,
            bad_many: bad_cur_many,
            bad_index: bad_cur_index
        };
        bad_prev <= bad_cur;
        bad_prev_many <= bad_cur_many;
        bad_prev_index <= bad_cur_index;
        bad_cur <= 1'b0;
        bad_cur_many <= 1'b0;
      end

      if (release_start_early) early_job.valid <= 1'b0;
      if (release_start_late) late_job.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Release engine
  // ===========================================================================
  assign release_start_early = !release_active && early_job.valid;
  assign release_start_late  = !release_active && !early_job.valid && late_job.valid;
  assign free_issue          = release_active && (free_left != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_active <= 1'b0;
      release_stored <= 1'b0;
      bank_rel       <= '0;
      free_left      <= '0;
      free_index     <= '0;
      release_stage  <= 1'b0;
      release_index  <= '0;
      rel_bad        <= 1'b0;
      rel_bad_many   <= 1'b0;
      rel_bad_index  <= '0;
    end else begin
      release_stage <= free_issue;
      if (free_issue) begin
        release_index <= free_index;
        free_index    <= free_index + LOG_ADDR_W'(1);
        free_left     <= free_left - LOG_CNT_W'(1);
      end
      if (release_active && (free_left == '0) && !free_issue && !release_stage) begin
        release_active <= 1'b0;
      end else if (release_start_early || release_start_late) begin
        release_active <= 1'b1;
        release_stored <= release_start_late;
        bank_rel       <= release_start_early ? early_job.bank : late_job.bank;
        free_left      <= release_start_early ? early_job.count : late_job.count;
        free_index     <= '0;
        rel_bad        <= release_start_early ? early_job.bad : late_job.bad;
        rel_bad_many   <= release_start_early ? early_job.bad_many : late_job.bad_many;
        rel_bad_index  <= release_start_early ? early_job.bad_index : late_job.bad_index;
      end
    end
  end

  assign release_skip = rel_bad && (rel_bad_many || (release_index == rel_bad_index));
  assign release_valid = release_stage && !free_double && !release_skip &&
      (free_entry.stored == release_stored);
  assign release_label = free_entry.source;

  // ===========================================================================
  // Flatten pipeline
  // ===========================================================================
  // Entries are replayed newest first, so a target merged later in the row
  // already holds its root. The table registers each root write for a cycle
  // before the root array, so the writes of the last two cycles are
  // forwarded, because the read saw the old contents. The decoded entry is
  // registered before its target indexes the bitmaps and the root array.
  // The stored flag of a flattened entry is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  log_entry_t               lookup_entry;
  log_entry_t               stage2_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     stage2_merged;
  logic                     last_valid;
  logic       [LABEL_W-1:0] last_source;
  logic       [LABEL_W-1:0] last_root;
  logic       [ RANK_W-1:0] last_rank;
  logic                     older_valid;
  logic       [LABEL_W-1:0] older_source;
  logic       [LABEL_W-1:0] older_root;
  logic       [ RANK_W-1:0] older_rank;
  logic                     forward_last;
  logic                     forward_older;
  logic       [LABEL_W-1:0] root;
  logic       [ RANK_W-1:0] root_rank;
  logic                     forwarded;

  assign merged_label  = lookup_entry.target;
  assign table_re      = lookup_valid && !lookup_drop;
  assign table_raddr   = lookup_entry.target;

  assign forward_last  = last_valid && (last_source == stage2_entry.target);
  assign forward_older = older_valid && (older_source == stage2_entry.target);
  assign forwarded     = forward_last || forward_older;

  always_comb begin
    root      = stage2_entry.target;
    root_rank = stage2_entry.rank;
    if (stage2_merged) begin
      if (forward_last) begin
        root      = last_root;
        root_rank = last_rank;
      end else if (forward_older) begin
        root      = older_root;
        root_rank = older_rank;
      end else begin
        root      = table_parent;
        root_rank = table_rank;
      end
    end
  end

  // A forwarded entry ignores its root read, which raced a pending write
  assign table_forward = stage2_valid && stage2_merged && forwarded;

  // An uncorrectable root read drops the entry like an uncorrectable log read
  assign drop_now = stage2_valid && (stage2_drop || (stage2_merged && !forwarded && table_poison));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      lookup_drop  <= 1'b0;
      stage2_valid <= 1'b0;
      stage2_drop  <= 1'b0;
      last_valid   <= 1'b0;
      older_valid  <= 1'b0;
    end else begin
      lookup_valid <= stage1_valid;
      lookup_drop  <= flat_double;
      stage2_valid <= lookup_valid;
      stage2_drop  <= lookup_drop;
      last_valid   <= stage2_valid && !drop_now;
      older_valid  <= last_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      lookup_entry <= flat_entry;
      lookup_index <= stage1_index;
    end
    if (lookup_valid) begin
      stage2_entry  <= lookup_entry;
      stage2_merged <= merged_bit;
      stage2_index  <= lookup_index;
    end
    if (stage2_valid) begin
      last_source <= stage2_entry.source;
      last_root   <= root;
      last_rank   <= root_rank;
    end
    older_source <= last_source;
    older_root   <= last_root;
    older_rank   <= last_rank;
  end

  assign table_we      = stage2_valid && !drop_now;
  assign table_waddr   = stage2_entry.source;
  assign table_wparent = root;
  assign table_wrank   = root_rank;

  // ===========================================================================
  // Output queue
  // ===========================================================================
  flat_out_t [OUT_DEPTH-1:0] out_data;
  logic      [OUT_PTR_W-1:0] out_head;
  logic      [OUT_PTR_W-1:0] out_tail;
  logic                      out_pop;

  assign out_pop = flat_valid && flat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      if (table_we) out_tail <= out_tail + OUT_PTR_W'(1);
      if (out_pop) out_head <= out_head + OUT_PTR_W'(1);
      out_count <= out_count + OUT_CNT_W'(table_we) - OUT_CNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (table_we) begin
      out_data[out_tail] <= '{winner: root, loser: stage2_entry.source, poison: 1'b0};
    end
  end

  assign flat_valid  = out_count != '0;
  assign flat_winner = out_data[out_head].winner;
  assign flat_loser  = out_data[out_head].loser;
  assign flat_poison = out_data[out_head].poison;

endmodule
