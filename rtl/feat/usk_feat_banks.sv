// =============================================================================
// usk_feat_banks.sv : eight SECDED-protected feature banks
// =============================================================================

module usk_feat_banks
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  usk_inject_t               inject,
    input  logic                      rd_en,
    input  logic        [LABEL_W-1:0] rd_label,
    output usk_frec_t                 rd_rec,
    output logic                      rd_double,
    input  logic                      wr_en,
    input  logic        [LABEL_W-1:0] wr_label,
    input  usk_frec_t                 wr_rec,
    output logic                      wr_busy,
    output logic        [ BANK_W-1:0] wr_busy_bank,
    output logic                      ecc_corr,
    output logic                      ecc_uncorr
);

  typedef logic [ROW_CODE_W-1:0] row_code_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // ===========================================================================
  // Write encode
  // ===========================================================================
  logic       [ROW_W_BITS-1:0] wr_bits;
  row_code_t                   wr_code;
  row_code_t                   wr_code_q;
  logic       [    BANK_W-1:0] wr_bank_q;
  bank_addr_t                  wr_addr_q;

  assign wr_bits = {PAD_W'(0), wr_rec};

  for (genvar w = 0; w < WORDS; w++) begin : g_enc
    usk_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data(wr_bits[w*WORD_W+:WORD_W]),
        .code(wr_code[w*CODE_W+:CODE_W])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy <= 1'b0;
    end else begin
      wr_busy <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      wr_code_q <= wr_code;
      wr_bank_q <= wr_label[BANK_W-1:0];
      wr_addr_q <= wr_label[LABEL_W-1:BANK_W];
    end
  end

  assign wr_busy_bank = wr_bank_q;

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic       [BANK_W-1:0] rd_bank;
  bank_addr_t              rd_addr;
  row_code_t  [ BANKS-1:0] bank_rdata;

  assign rd_bank = rd_label[BANK_W-1:0];
  assign rd_addr = rd_label[LABEL_W-1:BANK_W];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic       bank_rd;
    logic       bank_wr;
    bank_addr_t bank_addr;

    assign bank_rd   = rd_en && rd_bank == BANK_W'(b);
    assign bank_wr   = wr_busy && wr_bank_q == BANK_W'(b);
    assign bank_addr = bank_wr ? wr_addr_q : rd_addr;

    usk_ram_sp #(
        .WIDTH(ROW_CODE_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_rd || bank_wr),
        .we   (bank_wr),
        .addr (bank_addr),
        .wdata(wr_code_q),
        .rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Error injection on the next read
  // ===========================================================================
  logic                   inject_hit;
  logic                   inject_hit_q;
  logic                   inject_pending;
  logic                   read_q1;
  logic                   read_q2;
  logic                   inject_q1;
  logic                   inject_double;
  logic      [       9:0] inject_bit_a;
  logic      [       9:0] inject_bit_b;
  logic      [BANK_W-1:0] bank_q1;
  row_code_t              raw_q2;
  row_code_t              mask_q2;
  row_code_t              mask1;

  assign inject_hit = inject.arm && inject.mem == MEM_FEAT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_hit_q   <= 1'b0;
      inject_pending <= 1'b0;
      inject_q1      <= 1'b0;
      read_q1        <= 1'b0;
      read_q2        <= 1'b0;
    end else begin
      inject_hit_q <= inject_hit;
      read_q1      <= rd_en;
      read_q2      <= read_q1;
      inject_q1    <= rd_en && inject_pending;
      if (rd_en) begin
        inject_pending <= 1'b0;
      end
      if (inject_hit && !inject_hit_q) begin
        inject_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inject_hit && !inject_hit_q) begin
      inject_double <= inject.double_bit;
      inject_bit_a  <= inject.bit_a;
      inject_bit_b  <= inject.bit_b;
    end
    if (rd_en) bank_q1 <= rd_bank;
  end

  // Bit numbers past the row width flip nothing
  always_comb begin
    mask1 = '0;
    if (inject_q1) begin
      if (32'(inject_bit_a) < ROW_CODE_W) mask1[inject_bit_a] = 1'b1;
      if (inject_double && 32'(inject_bit_b) < ROW_CODE_W) mask1[inject_bit_b] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q1) begin
      raw_q2  <= bank_rdata[bank_q1];
      mask_q2 <= mask1;
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================
  // Pad bits above the record are written as zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_W_BITS-1:0] rd_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     WORDS-1:0] word_single;
  logic [     WORDS-1:0] word_double;

  for (genvar w = 0; w < WORDS; w++) begin : g_dec
    usk_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .code       (raw_q2[w*CODE_W+:CODE_W]),
        .inject_mask(mask_q2[w*CODE_W+:CODE_W]),
        .data       (rd_bits[w*WORD_W+:WORD_W]),
        .single     (word_single[w]),
        .double     (word_double[w])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
      rd_double  <= 1'b0;
    end else begin
      ecc_corr   <= read_q2 && |word_single;
      ecc_uncorr <= read_q2 && |word_double;
      rd_double  <= read_q2 && |word_double;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q2) rd_rec <= rd_bits[FREC_W-1:0];
  end

endmodule
