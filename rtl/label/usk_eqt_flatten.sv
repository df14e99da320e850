// =============================================================================
// usk_eqt_flatten.sv : merge logs, newest-first flatten and label release
// =============================================================================

module usk_eqt_flatten
  import usk_pkg::*;
  import usk_label_pkg::*;
#(
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned GROUP   = 2 ** GROUP_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Merges of the current row, lane 0 older, in creation order
    input  logic [            1:0]              append_valid,
    input  logic [            1:0][LABEL_W-1:0] append_source,
    input  logic [            1:0][LABEL_W-1:0] append_target,
    input  logic [            1:0][ RANK_W-1:0] append_rank,
    input  logic [            1:0]              append_stored,
    // Row sequencing
    input  logic                                row_done,
    output logic                                row_ready,
    output logic                                swap,
    output logic                                active,
    // Merged and written bits around the flatten targets, in the row being
    // flattened, picked by the targets' high bits
    output logic [            1:0][LABEL_W-1:0] group_label,
    input  logic [            1:0][  GROUP-1:0] merged_group,
    input  logic [            1:0][  GROUP-1:0] written_group,
    // Root array reads, answered one cycle later, newer entry in half 1
    input  logic                                table_hold,
    output logic [            1:0]              table_re,
    output logic [            1:0][LABEL_W-1:0] table_raddr,
    input  logic [            1:0][LABEL_W-1:0] table_parent,
    input  logic [            1:0][ RANK_W-1:0] table_rank,
    input  logic [            1:0]              table_lost,
    // Root array writes of flattened roots, registered
    output logic [            1:0]              table_we,
    output logic [            1:0][LABEL_W-1:0] table_waddr,
    output logic [            1:0][LABEL_W-1:0] table_wparent,
    output logic [            1:0][ RANK_W-1:0] table_wrank,
    // Merges handed to the feature store, a pair at a time
    output logic [            1:0]              flat_valid,
    input  logic                                flat_ready,
    output logic [            1:0][LABEL_W-1:0] flat_winner,
    output logic [            1:0][LABEL_W-1:0] flat_loser,
    output logic [            1:0]              flat_poison,
    // Labels merged away, released to the free lists
    output logic [            1:0]              release_valid,
    output logic [            1:0][LABEL_W-1:0] release_label,
    input  logic                                release_room,
    // Error injection on the next log read, and decoder events
    input  logic                                inject_pending,
    // Only the codeword's low bits can be flipped
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           63:0]              inject_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                inject_taken,
    output logic                                log_corr,
    output logic [ECC_EVENT_W-1:0]              log_uncorr
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Each log word holds two entries, the older one in the low half, and each
  // entry is kept in two codewords, the first in the low half
  localparam int unsigned LOG_DEPTH = MAX_WIDTH;
  localparam int unsigned LOG_WORDS = LOG_DEPTH / 2;
  localparam int unsigned WORD_ADDR_W = $clog2(LOG_WORDS);
  localparam int unsigned LOG_ADDR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_CNT_W = LOG_ADDR_W + 1;
  localparam int unsigned WORD_CNT_W = WORD_ADDR_W + 1;
  localparam int unsigned LOG_W = $bits(usk_eqt_log_t);
  localparam int unsigned LOG_CODE_W = secded_code_w(LOG_W);
  localparam int unsigned ENTRY_CODE_W = 2 * LOG_CODE_W;

  // Three logs rotate: one is written by the sweep, one is flattened while
  // the next row is swept, and one gives its sources back to the free lists.
  // Sources that their own row's run list never named go back as soon as the
  // flatten ends. The others go back when the next row's sweep has ended,
  // because that sweep still looks them up.
  localparam int unsigned LOGS = 3;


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

  function automatic logic [WORD_CNT_W-1:0] words_of(input logic [LOG_CNT_W-1:0] count);
    return WORD_CNT_W'((count + LOG_CNT_W'(1)) >> 1);
  endfunction

  // ===========================================================================
  // Row state
  // ===========================================================================
  logic         [            1:0]                   bank_cur;
  logic         [  LOG_CNT_W-1:0]                   count_cur;
  logic         [  LOG_CNT_W-1:0]                   count_prev;
  // A release pass runs only over a log that holds sources of its kind
  logic                                             stored_cur;
  logic                                             unstored_cur;
  logic                                             stored_prev;
  logic                                             unstored_flat;
  logic                                             start_pending;
  logic                                             start;
  logic                                             busy;
  logic         [            1:0]                   flat_bank;
  logic         [  LOG_CNT_W-1:0]                   flat_count;
  logic         [ WORD_CNT_W-1:0]                   flat_left;
  logic                                             flat_issue;
  logic                                             finish;

  // Double-bit errors of the flatten, so the release skips those sources
  logic                                             bad_cur;
  logic                                             bad_cur_many;
  logic         [ LOG_ADDR_W-1:0]                   bad_cur_index;
  logic                                             bad_prev;
  logic                                             bad_prev_many;
  logic         [ LOG_ADDR_W-1:0]                   bad_prev_index;

  // Release jobs and the active release
  job_t                                             early_job;
  job_t                                             late_job;
  logic                                             release_active;
  logic                                             release_stored;
  logic         [            1:0]                   bank_rel;
  logic         [  LOG_CNT_W-1:0]                   rel_count;
  logic         [ WORD_CNT_W-1:0]                   free_left;
  logic         [WORD_ADDR_W-1:0]                   free_index;
  logic                                             free_issue;
  logic                                             release_stage;
  logic         [WORD_ADDR_W-1:0]                   release_word;
  logic                                             rel_bad;
  logic                                             rel_bad_many;
  logic         [ LOG_ADDR_W-1:0]                   rel_bad_index;
  logic                                             bank_busy;

  logic                                             stage1_valid;
  logic         [WORD_ADDR_W-1:0]                   stage1_word;
  logic                                             replay_room;
  logic                                             replay_idle;
  logic         [            1:0]                   drop_now;
  logic                                             release_start_early;
  logic                                             release_start_late;
  logic         [ LOG_ADDR_W-1:0]                   drop_index_high;
  logic         [ LOG_ADDR_W-1:0]                   drop_index_low;

  // ===========================================================================
  // Merge logs
  // ===========================================================================
  // An odd merge waits in the hold register for its partner, so every log
  // write is a whole word. The row end writes a lone held entry.
  logic         [       LOGS-1:0]                   log_en;
  logic         [       LOGS-1:0]                   log_we;
  logic         [       LOGS-1:0][ WORD_ADDR_W-1:0] log_addr;
  logic         [       LOGS-1:0][4*LOG_CODE_W-1:0] log_rdata;
  usk_eqt_log_t [            1:0]                   append_entry;
  logic         [            1:0][  LOG_CODE_W-1:0] entry_code;
  logic         [            1:0][ENTRY_CODE_W-1:0] word_code;
  usk_eqt_log_t [            1:0]                   word_entry;
  logic                                             word_write;
  logic                                             hold_valid;
  usk_eqt_log_t                                     hold_entry;
  logic                                             hold_next_valid;
  usk_eqt_log_t                                     hold_next;
  logic         [            1:0]                   append_count;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      append_entry[lane] = '{
          source: append_source[lane],
          target: append_target[lane],
          rank: append_rank[lane],
          stored: append_stored[lane]
      };
    end
    append_count = 2'(append_valid[0]) + 2'(append_valid[1]);
  end

  always_comb begin
    usk_eqt_log_t first_in;
    usk_eqt_log_t second_in;
    first_in        = append_valid[0] ? append_entry[0] : append_entry[1];
    second_in       = append_entry[1];
    word_write      = 1'b0;
    word_entry      = '0;
    hold_next_valid = hold_valid;
    hold_next       = hold_entry;
    if (hold_valid) begin
      if (append_count != 2'd0) begin
        word_write      = 1'b1;
        word_entry      = '{first_in, hold_entry};
        hold_next_valid = append_count == 2'd2;
        hold_next       = second_in;
      end else if (row_done) begin
        word_write      = 1'b1;
        word_entry      = '{'0, hold_entry};
        hold_next_valid = 1'b0;
      end
    end else if (append_count == 2'd2) begin
      word_write = 1'b1;
      word_entry = '{second_in, first_in};
    end else if (append_count == 2'd1) begin
      hold_next_valid = 1'b1;
      hold_next       = first_in;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_log_enc
    usk_secded_enc #(
        .DATA_W(LOG_W)
    ) u_log_enc (
        .data(word_entry[half]),
        .code(entry_code[half])
    );

    assign word_code[half] = {2{entry_code[half]}};
  end

  always_comb begin
    for (int bank = 0; bank < LOGS; bank++) begin
      log_en[bank]   = 1'b0;
      log_we[bank]   = 1'b0;
      log_addr[bank] = '0;
      if (word_write && (bank == int'(bank_cur))) begin
        log_en[bank]   = 1'b1;
        log_we[bank]   = 1'b1;
        log_addr[bank] = count_cur[LOG_ADDR_W-1:1];
      end else if (flat_issue && (bank == int'(flat_bank))) begin
        log_en[bank]   = 1'b1;
        log_addr[bank] = WORD_ADDR_W'(flat_left - WORD_CNT_W'(1));
      end else if (free_issue && (bank == int'(bank_rel))) begin
        log_en[bank]   = 1'b1;
        log_addr[bank] = free_index;
      end
    end
  end

  for (genvar bank = 0; bank < LOGS; bank++) begin : g_log
    usk_ram_sp #(
        .WIDTH(4 * LOG_CODE_W),
        .DEPTH(LOG_WORDS)
    ) u_log (
        .clk  (clk),
        .en   (log_en[bank]),
        .we   (log_we[bank]),
        .addr (log_addr[bank]),
        .wdata(word_code),
        .rdata(log_rdata[bank])
    );
  end

  // ===========================================================================
  // Log decoders
  // ===========================================================================
  // An injection goes to the flatten read when both are read in one cycle,
  // and it flips bits of the low entry's first codeword. An entry whose two
  // codewords both fail is dropped, because its labels cannot be trusted
  // for a table write or a release.
  logic         [1:0][             1:0] flat_single;
  logic         [1:0][             1:0] flat_double;
  logic         [1:0][             1:0] free_single;
  logic         [1:0][             1:0] free_double;
  logic         [1:0]                   flat_lost;
  logic         [1:0]                   free_lost;
  logic                                 inject_flat;
  logic                                 inject_free;
  logic         [1:0][ENTRY_CODE_W-1:0] flat_code;
  logic         [1:0][ENTRY_CODE_W-1:0] free_code;
  usk_eqt_log_t [1:0]                   flat_entry;
  // Release needs only the source and stored fields of its log
  /* verilator lint_off UNUSEDSIGNAL */
  usk_eqt_log_t [1:0]                   free_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [1:0]                   stage1_live;
  logic         [1:0]                   release_live;

  // Bank numbers run 0 to 2 only
  always_comb begin
    logic [4*LOG_CODE_W-1:0] flat_word;
    logic [4*LOG_CODE_W-1:0] free_word;
    case (flat_bank)
      2'd0:    flat_word = log_rdata[0];
      2'd1:    flat_word = log_rdata[1];
      default: flat_word = log_rdata[2];
    endcase
    case (bank_rel)
      2'd0:    free_word = log_rdata[0];
      2'd1:    free_word = log_rdata[1];
      default: free_word = log_rdata[2];
    endcase
    flat_code = flat_word;
    free_code = free_word;
  end

  assign inject_flat  = inject_pending && stage1_valid;
  assign inject_free  = inject_pending && release_stage && !stage1_valid;
  assign inject_taken = inject_flat || inject_free;

  for (genvar half = 0; half < 2; half++) begin : g_log_dec
    usk_eqt_pick #(
        .DATA_W(LOG_W)
    ) u_flat_pick (
        .code         (flat_code[half]),
        .inject_first ((inject_flat && (half == 0)) ? inject_bits[LOG_CODE_W-1:0] : '0),
        .inject_second('0),
        .data         (flat_entry[half]),
        .single       (flat_single[half]),
        .double       (flat_double[half]),
        .lost         (flat_lost[half])
    );

    usk_eqt_pick #(
        .DATA_W(LOG_W)
    ) u_free_pick (
        .code         (free_code[half]),
        .inject_first ((inject_free && (half == 0)) ? inject_bits[LOG_CODE_W-1:0] : '0),
        .inject_second('0),
        .data         (free_entry[half]),
        .single       (free_single[half]),
        .double       (free_double[half]),
        .lost         (free_lost[half])
    );
  end

  // The high half of a row's last word is empty when its count is odd
  logic stage1_high;
  logic release_high;

  assign stage1_live  = {stage1_valid && stage1_high, stage1_valid};
  assign release_live = {release_stage && release_high, release_stage};

  always_comb begin
    log_corr   = 1'b0;
    log_uncorr = '0;
    for (int half = 0; half < 2; half++) begin
      if (stage1_live[half] && |flat_single[half]) log_corr = 1'b1;
      if (release_live[half] && |free_single[half]) log_corr = 1'b1;
      for (int code = 0; code < 2; code++) begin
        log_uncorr = log_uncorr + ECC_EVENT_W'(stage1_live[half] && flat_double[half][code]) +
            ECC_EVENT_W'(release_live[half] && free_double[half][code]);
      end
    end
  end

  // ===========================================================================
  // Flatten sequencing
  // ===========================================================================
  // A flatten starts when the sweep has ended its row and the flatten before
  // has finished. The next row may be swept at once, into the next log.
  assign start = start_pending && !busy && !late_job.valid && !hold_valid;
  assign flat_issue = busy && (flat_left != '0) && replay_room;
  assign finish = busy && (flat_left == '0) && !stage1_valid && replay_idle && !early_job.valid;
  assign bank_busy = (release_active && (bank_rel == bank_cur)) ||
      (early_job.valid && (early_job.bank == bank_cur)) ||
      (late_job.valid && (late_job.bank == bank_cur));

  // The sweep ignores row_ready in the cycle of its row_done, so that input
  // is left out here
  assign row_ready = !start_pending && !bank_busy;
  assign swap = start;
  assign active = busy || start_pending;

  // A flatten offers its merges only from the cycle after its row's
  // row_ready, where the labeler starts to hold them while the row still
  // retires. A release of the bank that the next row writes can keep
  // row_ready low after the flatten has started.
  logic flat_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flat_open <= 1'b0;
    end else if (start) begin
      flat_open <= 1'b0;
    end else if (row_ready) begin
      flat_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_cur       <= '0;
      count_cur      <= '0;
      count_prev     <= '0;
      stored_cur     <= 1'b0;
      unstored_cur   <= 1'b0;
      stored_prev    <= 1'b0;
      unstored_flat  <= 1'b0;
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
      stage1_word    <= '0;
      stage1_high    <= 1'b0;
      hold_valid     <= 1'b0;
    end else begin
      stage1_valid <= flat_issue;
      if (flat_issue) begin
        stage1_word <= WORD_ADDR_W'(flat_left - WORD_CNT_W'(1));
        stage1_high <= (flat_left != words_of(flat_count)) || !flat_count[0];
        flat_left   <= flat_left - WORD_CNT_W'(1);
      end
      count_cur <= count_cur + LOG_CNT_W'(append_count);
      for (int lane = 0; lane < 2; lane++) begin
        if (append_valid[lane] && append_stored[lane]) stored_cur <= 1'b1;
        if (append_valid[lane] && !append_stored[lane]) unstored_cur <= 1'b1;
      end
      hold_valid <= hold_next_valid;
      if (row_done) start_pending <= 1'b1;

      if (start) begin
        start_pending <= 1'b0;
        busy <= 1'b1;
        flat_bank <= bank_cur;
        flat_count <= count_cur;
        flat_left <= words_of(count_cur);
        bank_cur <= next_bank(bank_cur);
        count_prev <= count_cur;
        count_cur <= '0;
        stored_prev <= stored_cur;
        unstored_flat <= unstored_cur;
        stored_cur <= 1'b0;
        unstored_cur <= 1'b0;
        late_job <= '{
            valid: stored_prev,
            bank: prev_bank(bank_cur),
            count: count_prev,
            bad: bad_prev,
            bad_many: bad_prev_many,
            bad_index: bad_prev_index
        };
      end

      // A dropped entry keeps its source out of the free lists
      if (|drop_now) begin
        if (bad_cur || (drop_now == 2'b11)) bad_cur_many <= 1'b1;
        bad_cur       <= 1'b1;
        bad_cur_index <= drop_now[1] ? drop_index_high : drop_index_low;
      end

      if (finish) begin
        busy <= 1'b0;
        early_job <= '{
            valid: unstored_flat,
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

  always_ff @(posedge clk) begin
    hold_entry <= hold_next;
  end

  // ===========================================================================
  // Release engine
  // ===========================================================================
  assign release_start_early = !release_active && early_job.valid;
  assign release_start_late  = !release_active && !early_job.valid && late_job.valid;
  assign free_issue          = release_active && (free_left != '0) && release_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_active <= 1'b0;
      release_stored <= 1'b0;
      bank_rel       <= '0;
      rel_count      <= '0;
      free_left      <= '0;
      free_index     <= '0;
      release_stage  <= 1'b0;
      release_word   <= '0;
      release_high   <= 1'b0;
      rel_bad        <= 1'b0;
      rel_bad_many   <= 1'b0;
      rel_bad_index  <= '0;
    end else begin
      release_stage <= free_issue;
      if (free_issue) begin
        release_word <= free_index;
        release_high <= (LOG_CNT_W'({free_index, 1'b1}) < rel_count);
        free_index   <= free_index + WORD_ADDR_W'(1);
        free_left    <= free_left - WORD_CNT_W'(1);
      end
      if (release_active && (free_left == '0) && !free_issue && !release_stage) begin
        release_active <= 1'b0;
      end else if (release_start_early || release_start_late) begin
        release_active <= 1'b1;
        release_stored <= release_start_late;
        bank_rel       <= release_start_early ? early_job.bank : late_job.bank;
        rel_count      <= release_start_early ? early_job.count : late_job.count;
        free_left      <= words_of(release_start_early ? early_job.count : late_job.count);
        free_index     <= '0;
        rel_bad        <= release_start_early ? early_job.bad : late_job.bad;
        rel_bad_many   <= release_start_early ? early_job.bad_many : late_job.bad_many;
        rel_bad_index  <= release_start_early ? early_job.bad_index : late_job.bad_index;
      end
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic skip;
      skip = rel_bad && (rel_bad_many || (rel_bad_index == {release_word, 1'(half)}));
      release_valid[half] = release_live[half] && !free_lost[half] && !skip &&
          (free_entry[half].stored == release_stored);
      release_label[half] = free_entry[half].source;
    end
  end

  // ===========================================================================
  // Flatten pipeline
  // ===========================================================================
  logic [1:0] replay_valid;

  assign flat_valid = flat_open ? replay_valid : 2'b00;

  usk_eqt_replay #(
      .GROUP_W(GROUP_W)
  ) u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (stage1_valid),
      .word_live      (stage1_live),
      .word_lost      (flat_lost),
      .word_index     (stage1_word),
      .word_entry     (flat_entry),
      .word_room      (replay_room),
      .group_label    (group_label),
      .merged_group   (merged_group),
      .written_group  (written_group),
      .hold           (table_hold),
      .table_re       (table_re),
      .table_raddr    (table_raddr),
      .table_parent   (table_parent),
      .table_rank     (table_rank),
      .table_lost     (table_lost),
      .table_we       (table_we),
      .table_waddr    (table_waddr),
      .table_wparent  (table_wparent),
      .table_wrank    (table_wrank),
      .flat_valid     (replay_valid),
      .flat_ready     (flat_ready && flat_open),
      .flat_winner    (flat_winner),
      .flat_loser     (flat_loser),
      .flat_poison    (flat_poison),
      .idle           (replay_idle),
      .drop_now       (drop_now),
      .drop_index_high(drop_index_high),
      .drop_index_low (drop_index_low)
  );

endmodule
