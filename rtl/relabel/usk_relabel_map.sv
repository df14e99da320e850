// =============================================================================
// usk_relabel_map.sv : relabel table load and pixel mapping
// =============================================================================

module usk_relabel_map
  import usk_pkg::*;
  import usk_relabel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         start,
    // Each stage reads only its own fields of the job
    // verilator lint_off UNUSEDSIGNAL
    input usk_relabel_job_t             job,
    // verilator lint_on UNUSEDSIGNAL
    input logic             [GEN_W-1:0] gen,

    input  logic            in_valid,
    output logic            in_ready,
    input  usk_relabel_rd_t in_data,

    // Free places in the write buffer
    input logic [$clog2(WRITE_BUFFER+1)-1:0] space,

    output logic                  out_valid,
    output logic [AXI_DATA_W-1:0] out_data,
    output logic                  out_row_last,
    output logic                  busy
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned SPACE_W = $clog2(WRITE_BUFFER + 1);
  localparam logic [PID_W-1:0] BACKGROUND = PID_NONE;
  localparam logic [PID_W-1:0] DROPPED = PID_NONE - 1'b1;

  // ===========================================================================
  // Job constants
  // ===========================================================================
  logic [ROW_BEATS_W-1:0] row_beats;
  logic [BEAT_PIXELS-1:0] last_valid;

  assign row_beats = ROW_BEATS_W'((job.width + DIM_W'(BEAT_PIXELS - 1)) >> BEAT_PIXEL_W);

  always_comb begin
    for (int i = 0; i < BEAT_PIXELS; i++) begin
      last_valid[i] = job.width[BEAT_PIXEL_W-1:0] == '0 || BEAT_PIXEL_W'(i) < job.width[BEAT_PIXEL_W-1:0];
    end
  end

  // ===========================================================================
  // Input beats
  // ===========================================================================
  logic                   a_valid;
  logic                   a_done;
  logic                   in_stale;
  logic                   take_table;
  logic                   take_image;
  logic [    SPACE_W-1:0] pending;
  logic [BANK_ADDR_W-1:0] load_addr;
  logic [ROW_BEATS_W-1:0] column;
  logic                   b_beat;
  logic                   c_beat;
  logic                   d_valid;

  assign pending = SPACE_W'(a_valid) + SPACE_W'(b_beat) + SPACE_W'(c_beat) + SPACE_W'(d_valid);
  assign in_stale = in_data.gen != gen;
  assign take_table = in_valid && !in_stale && in_data.kind == BEAT_TABLE;
  assign take_image = in_valid && !in_stale && in_data.kind == BEAT_IMAGE &&
      (!a_valid || a_done) && space > pending;

  // Stale beats of a stopped job are dropped here
  assign in_ready = in_valid && (in_stale || take_table || take_image);

  always_ff @(posedge clk) begin
    if (start) begin
      load_addr <= '0;
      column    <= '0;
    end else begin
      if (take_table) load_addr <= load_addr + 1'b1;
      if (take_image) column <= (column == row_beats - 1'b1) ? '0 : column + 1'b1;
    end
  end

  // ===========================================================================
  // Relabel table
  // ===========================================================================
  // Every bank of both copies takes its two entries of a table beat at once.
  // Table beats come before the image beats of their job, so a write never
  // meets a read.
  usk_pix8_t                                     in_pix;
  logic      [COPIES-1:0]                        read_valid;
  logic      [COPIES-1:0][PID_W-1:0]             read_id;
  logic      [COPIES-1:0][BANKS-1:0][WORD_W-1:0] bank_rdata;

  assign in_pix = usk_pix8_t'(in_data.data);

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                   read_here;
      logic [BANK_ADDR_W-1:0] bank_addr;
      logic [     WORD_W-1:0] bank_wdata;

      assign read_here  = read_valid[copy] && read_id[copy][BANK_W-1:0] == BANK_W'(bank);
      assign bank_addr  = take_table ? load_addr : read_id[copy][PID_W-1:BEAT_PIXEL_W];
      assign bank_wdata = {in_pix[bank+BANKS], in_pix[bank]};

      usk_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (take_table || read_here),
          .we   (take_table),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[copy][bank])
      );
    end
  end

  // ===========================================================================
  // Stage A: lookups, two per cycle
  // ===========================================================================
  // A lookup is made where a mapped run starts within the beat. Pixels of
  // the same run take the value of the lookup to their left.
  usk_pix8_t                   a_pix;
  logic      [BEAT_PIXELS-1:0] a_fg;
  logic      [BEAT_PIXELS-1:0] a_mapped;
  logic      [BEAT_PIXELS-1:0] a_need;
  logic      [BEAT_PIXELS-1:0] a_left;
  logic                        a_row_last;
  logic      [BEAT_PIXELS-1:0] in_fg;
  logic      [BEAT_PIXELS-1:0] in_mapped;
  logic      [BEAT_PIXELS-1:0] in_need;
  logic                        in_row_last;

  assign in_row_last = column == row_beats - 1'b1;

  always_comb begin
    for (int i = 0; i < BEAT_PIXELS; i++) begin
      in_fg[i]     = in_pix[i] != BACKGROUND && (!in_row_last || last_valid[i]);
      in_mapped[i] = in_fg[i] && PID_COUNT_W'(in_pix[i]) < job.ids;
    end
    in_need[0] = in_mapped[0];
    for (int i = 1; i < BEAT_PIXELS; i++) begin
      in_need[i] = in_mapped[i] && !(in_mapped[i-1] && in_pix[i] == in_pix[i-1]);
    end
  end

  logic [BEAT_PIXEL_W-1:0] pick_first;
  logic [BEAT_PIXEL_W-1:0] pick_second;
  logic                    has_first;
  logic                    has_second;
  logic [ BEAT_PIXELS-1:0] left_next;

  always_comb begin
    has_first   = 1'b0;
    has_second  = 1'b0;
    pick_first  = '0;
    pick_second = '0;
    for (int i = BEAT_PIXELS - 1; i >= 0; i--) begin
      if (a_left[i]) begin
        has_second  = has_first;
        pick_second = pick_first;
        has_first   = 1'b1;
        pick_first  = BEAT_PIXEL_W'(i);
      end
    end
    left_next = a_left;
    if (has_first) left_next[pick_first] = 1'b0;
    if (has_second) left_next[pick_second] = 1'b0;
  end

  assign a_done        = a_valid && left_next == '0;
  assign read_valid[0] = a_valid && has_first;
  assign read_valid[1] = a_valid && has_second;
  assign read_id[0]    = a_pix[pick_first];
  assign read_id[1]    = a_pix[pick_second];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (take_image) begin
      a_valid <= 1'b1;
    end else if (a_done) begin
      a_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_image) begin
      a_pix      <= in_pix;
      a_fg       <= in_fg;
      a_mapped   <= in_mapped;
      a_need     <= in_need;
      a_left     <= in_need;
      a_row_last <= in_row_last;
    end else if (a_valid) begin
      a_left <= left_next;
    end
  end

  // ===========================================================================
  // Stage B: table data, beat assembly
  // ===========================================================================
  logic                                          b_valid;
  logic      [     COPIES-1:0]                   b_read;
  logic      [     COPIES-1:0][BEAT_PIXEL_W-1:0] b_pos;
  logic      [     COPIES-1:0][      BANK_W-1:0] b_bank;
  logic      [     COPIES-1:0]                   b_half;
  logic      [BEAT_PIXELS-1:0]                   b_fg;
  logic      [BEAT_PIXELS-1:0]                   b_mapped;
  logic      [BEAT_PIXELS-1:0]                   b_need;
  logic                                          b_row_last;
  usk_pix8_t                                     acc;
  usk_pix8_t                                     merged;
  usk_pix8_t                                     final_pix;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_beat  <= 1'b0;
    end else begin
      b_valid <= a_valid;
      b_beat  <= a_done;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_read     <= read_valid;
      b_pos      <= {pick_second, pick_first};
      b_bank     <= {read_id[1][BANK_W-1:0], read_id[0][BANK_W-1:0]};
      b_half     <= {read_id[1][BANK_W], read_id[0][BANK_W]};
      b_fg       <= a_fg;
      b_mapped   <= a_mapped;
      b_need     <= a_need;
      b_row_last <= a_row_last;
    end
  end

  // The table words are picked here and merged a cycle later, because the
  // bank select and the run fill behind it did not fit one clock between
  // the macros of the laid-out block.
  logic [COPIES-1:0][PID_W-1:0] b_value;

  always_comb begin
    logic [WORD_W-1:0] word;
    for (int copy = 0; copy < COPIES; copy++) begin
      word          = bank_rdata[copy][b_bank[copy]];
      b_value[copy] = b_half[copy] ? word[WORD_W-1-:PID_W] : word[PID_W-1:0];
    end
  end

  // ===========================================================================
  // Stage C: merge and run fill
  // ===========================================================================
  logic                                     c_valid;
  logic [     COPIES-1:0]                   c_read;
  logic [     COPIES-1:0][BEAT_PIXEL_W-1:0] c_pos;
  logic [     COPIES-1:0][       PID_W-1:0] c_value;
  logic [BEAT_PIXELS-1:0]                   c_fg;
  logic [BEAT_PIXELS-1:0]                   c_mapped;
  logic [BEAT_PIXELS-1:0]                   c_need;
  logic                                     c_row_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      c_beat  <= 1'b0;
    end else begin
      c_valid <= b_valid;
      c_beat  <= b_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_read     <= b_read;
      c_pos      <= b_pos;
      c_value    <= b_value;
      c_fg       <= b_fg;
      c_mapped   <= b_mapped;
      c_need     <= b_need;
      c_row_last <= b_row_last;
    end
  end

  always_comb begin
    merged = acc;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (c_valid && c_read[copy]) merged[c_pos[copy]] = c_value[copy];
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) acc <= merged;
  end

  // A remap entry of all ones marks a dropped component
  always_comb begin
    logic [PID_W-1:0] run_value;
    run_value = DROPPED;
    for (int i = 0; i < BEAT_PIXELS; i++) begin
      if (c_need[i]) run_value = (merged[i] == BACKGROUND) ? DROPPED : merged[i];
      if (!c_fg[i]) final_pix[i] = BACKGROUND;
      else if (!c_mapped[i]) final_pix[i] = DROPPED;
      else final_pix[i] = run_value;
    end
  end

  // ===========================================================================
  // Stage D: final beat to the write buffer
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (c_beat) begin
      out_data     <= AXI_DATA_W'(final_pix);
      out_row_last <= c_row_last;
    end
  end

  assign out_valid = d_valid;
  assign busy      = a_valid || b_valid || c_valid || d_valid;

endmodule
