// =============================================================================
// usk_feat_banks.sv : eight SECDED-protected feature banks
// =============================================================================

module usk_feat_banks
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  usk_inject_t                                  inject,
    input  logic        [    BANKS-1:0]                  bank_rd_en,
    input  logic        [    BANKS-1:0][BANK_ADDR_W-1:0] bank_rd_addr,
    input  logic        [LANES_UPD-1:0]                  lane_read,
    input  logic        [LANES_UPD-1:0][     BANK_W-1:0] lane_bank,
    output usk_frec_t   [LANES_UPD-1:0]                  rd_rec,
    output logic        [LANES_UPD-1:0]                  rd_double,
    input  logic        [LANES_UPD-1:0]                  wr_en,
    input  logic        [LANES_UPD-1:0][    LABEL_W-1:0] wr_label,
    input  usk_frec_t   [LANES_UPD-1:0]                  wr_rec,
    output logic        [    BANKS-1:0]                  bank_write,
    output logic        [    BANKS-1:0]                  bank_write_next,
    output logic                                         ecc_corr,
    output logic                                         ecc_uncorr
);

  typedef logic [ROW_CODE_W-1:0] row_code_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // ===========================================================================
  // Write encode
  // ===========================================================================
  // The scheduler never reads a bank in the cycle it is written, and the two
  // lanes never write one bank in the same cycle.
  row_code_t  [LANES_UPD-1:0] wr_code_q;
  bank_addr_t [LANES_UPD-1:0] wr_addr_q;
  logic       [    BANKS-1:0] wr_bank_next;
  logic       [    BANKS-1:0] wr_lane_next;
  logic       [    BANKS-1:0] bank_wr;
  logic       [    BANKS-1:0] bank_lane;

  for (genvar l = 0; l < LANES_UPD; l++) begin : g_write
    logic      [ROW_W_BITS-1:0] wr_bits;
    row_code_t                  wr_code;

    assign wr_bits = ROW_W_BITS'(frec_store(wr_rec[l]));

    for (genvar w = 0; w < WORDS; w++) begin : g_enc
      usk_secded_enc #(
          .DATA_W(WORD_W)
      ) u_enc (
          .data(wr_bits[w*WORD_W+:WORD_W]),
          .code(wr_code[w*CODE_W+:CODE_W])
      );
    end

    always_ff @(posedge clk) begin
      if (wr_en[l]) begin
        wr_code_q[l] <= wr_code;
        wr_addr_q[l] <= wr_label[l][LABEL_W-1:BANK_W];
      end
    end
  end

  // The bank and lane of each write are decoded a cycle early, and the
  // scheduler takes the decoded flags for the heads it prepares.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_bank_next[b] = 1'b0;
      wr_lane_next[b] = 1'b0;
      for (int l = 0; l < LANES_UPD; l++) begin
        if (wr_en[l] && wr_label[l][BANK_W-1:0] == BANK_W'(b)) begin
          wr_bank_next[b] = 1'b1;
          wr_lane_next[b] = 1'(l);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_wr <= '0;
    end else begin
      bank_wr <= wr_bank_next;
    end
  end

  assign bank_write      = bank_wr;
  assign bank_write_next = wr_bank_next;

  always_ff @(posedge clk) begin
    bank_lane <= wr_lane_next;
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  row_code_t [BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_addr_t bank_addr;

    assign bank_addr = bank_wr[b] ? wr_addr_q[bank_lane[b]] : bank_rd_addr[b];

    usk_ram_sp #(
        .WIDTH(ROW_CODE_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_rd_en[b] || bank_wr[b]),
        .we   (bank_wr[b]),
        .addr (bank_addr),
        .wdata(wr_code_q[bank_lane[b]]),
        .rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Error injection on the next read
  // ===========================================================================
  // A lane read arrives with its bank one cycle after the bank was enabled,
  // as the data leaves the RAM. When both lanes read in one cycle, lane 0
  // takes the injection.
  logic                      inject_hit;
  logic                      inject_hit_q;
  logic                      inject_pending;
  logic                      inject_double;
  logic      [          9:0] inject_bit_a;
  logic      [          9:0] inject_bit_b;
  logic      [LANES_UPD-1:0] read_q2;
  row_code_t [LANES_UPD-1:0] raw_q2;
  row_code_t [LANES_UPD-1:0] mask_q2;
  row_code_t                 mask1;
  logic      [LANES_UPD-1:0] inject_lane;

  assign inject_hit     = inject.arm && inject.mem == MEM_FEAT;
  assign inject_lane[0] = lane_read[0] && inject_pending;
  assign inject_lane[1] = lane_read[1] && inject_pending && !lane_read[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_hit_q   <= 1'b0;
      inject_pending <= 1'b0;
      read_q2        <= '0;
    end else begin
      inject_hit_q <= inject_hit;
      read_q2      <= lane_read;

      // A rewrite of INJECT drops ARM for a cycle, so the old choice is
      // cancelled and a new one for this memory arms again.
      if (inject_hit && !inject_hit_q) inject_pending <= 1'b1;
      else if (|lane_read || !inject_hit) inject_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inject_hit && !inject_hit_q) begin
      inject_double <= inject.double_bit;
      inject_bit_a  <= inject.bit_a;
      inject_bit_b  <= inject.bit_b;
    end
  end

  // Bit numbers past the row width flip nothing
  always_comb begin
    mask1 = '0;
    if (32'(inject_bit_a) < ROW_CODE_W) mask1[inject_bit_a] = 1'b1;
    if (inject_double && 32'(inject_bit_b) < ROW_CODE_W) mask1[inject_bit_b] = 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES_UPD; l++) begin
      if (lane_read[l]) begin
        raw_q2[l]  <= bank_rdata[lane_bank[l]];
        mask_q2[l] <= inject_lane[l] ? mask1 : '0;
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic [LANES_UPD-1:0] lane_single;
  logic [LANES_UPD-1:0] lane_double;

  for (genvar l = 0; l < LANES_UPD; l++) begin : g_read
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
          .code       (raw_q2[l][w*CODE_W+:CODE_W]),
          .inject_mask(mask_q2[l][w*CODE_W+:CODE_W]),
          .data       (rd_bits[w*WORD_W+:WORD_W]),
          .single     (word_single[w]),
          .double     (word_double[w])
      );
    end

    assign lane_single[l] = read_q2[l] && |word_single;
    assign lane_double[l] = read_q2[l] && |word_double;

    always_ff @(posedge clk) begin
      if (read_q2[l]) rd_rec[l] <= frec_load(rd_bits[STORE_W-1:0]);
    end
  end

  // Two errors in one cycle count once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
      rd_double  <= '0;
    end else begin
      ecc_corr   <= |lane_single;
      ecc_uncorr <= |lane_double;
      rd_double  <= lane_double;
    end
  end

endmodule
