// =============================================================================
// usk_relabel_write.sv : final-image write buffer and bursts
// =============================================================================

module usk_relabel_write
  import usk_pkg::*;
  import usk_relabel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             start,
    input logic             stop,
    // Each stage reads only its own fields of the job
    // verilator lint_off UNUSEDSIGNAL
    input usk_relabel_job_t job,
    // verilator lint_on UNUSEDSIGNAL

    input  logic                              in_valid,
    input  logic [            AXI_DATA_W-1:0] in_data,
    input  logic                              in_row_last,
    output logic [$clog2(WRITE_BUFFER+1)-1:0] space,

    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [           7:0] aw_len,
    output logic                  w_valid,
    input  logic                  w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_last,
    input  logic                  b_valid,
    input  logic [           1:0] b_resp,

    output logic       finished,
    output logic       drained,
    output logic       error_valid,
    output logic [1:0] error_resp
);

  localparam int unsigned SPACE_W = $clog2(WRITE_BUFFER + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(WRITES + 1);
  localparam int unsigned BYTE_PIXEL_W = 1;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  row_last;
  } usk_write_beat_t;

  // ===========================================================================
  // Write buffer
  // ===========================================================================
  usk_write_beat_t               in_beat;
  usk_write_beat_t               head;
  logic                          head_valid;
  logic                          head_pop;
  logic                          flush;
  logic            [SPACE_W-1:0] count;
  // Room is kept by the mapping stage through space
  // verilator lint_off UNUSEDSIGNAL
  logic                          buffer_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign in_beat.data     = in_data;
  assign in_beat.row_last = in_row_last;
  assign space            = SPACE_W'(WRITE_BUFFER) - count;

  // The mapping stage takes a beat only with a place for it and for every
  // beat ahead of it in its stages, counting no pop of the same cycle, so
  // the buffer is credited and w_ready stays off its RAM write enable.
  usk_fifo #(
      .WIDTH   ($bits(usk_write_beat_t)),
      .DEPTH   (WRITE_BUFFER),
      .CREDITED(1'b1)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (buffer_in_ready),
      .in_data  (in_beat),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (count)
  );

  // ===========================================================================
  // Burst addresses
  // ===========================================================================
  // A burst is claimed from the buffered beats when its address is loaded,
  // so it never waits on the mapping stage once it has the channel.
  logic                     active;
  logic                     burst_valid;
  logic [   AXI_ADDR_W-1:0] addr;
  logic [   AXI_ADDR_W-1:0] row_addr;
  logic [       LEFT_W-1:0] left;
  logic [     HEIGHT_W-1:0] rows_left;
  logic [      BURST_W-1:0] len;
  logic [      SPACE_W-1:0] unclaimed;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     load;
  logic                     aw_take;
  logic [       LEFT_W-1:0] row_beats;
  logic [      BURST_W-1:0] aw_beats;

  assign row_beats = LEFT_W'((job.width + DIM_W'(BEAT_PIXELS - 1)) >> BEAT_PIXEL_W);
  assign len = burst_beats(addr, left);
  assign aw_take = aw_valid && aw_ready;

  // Only one burst at a time waits for the write data channel. Several
  // granted back to back would queue their data ahead of the records and the
  // label image, which have priority.
  assign load = active && !stop && !aw_valid && !burst_valid && SPACE_W'(len) <= unclaimed &&
      outstanding < OUTSTANDING_W'(WRITES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (stop || (load && LEFT_W'(len) == left && rows_left == HEIGHT_W'(1))) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      addr      <= job.final_base;
      row_addr  <= job.final_base;
      left      <= row_beats;
      rows_left <= job.rows;
    end else if (load) begin
      if (LEFT_W'(len) == left) begin
        addr      <= row_addr + AXI_ADDR_W'(job.final_stride);
        row_addr  <= row_addr + AXI_ADDR_W'(job.final_stride);
        left      <= row_beats;
        rows_left <= rows_left - 1'b1;
      end else begin
        addr <= addr + (AXI_ADDR_W'(len) << BEAT_ADDR_LSB);
        left <= left - LEFT_W'(len);
      end
    end
  end

  // An address loaded but not taken when the job stops is withdrawn. Its
  // beats are then flushed with the rest.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (load) begin
      aw_valid <= 1'b1;
    end else if (aw_ready || stop) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      aw_addr  <= addr;
      aw_len   <= 8'(len - 1'b1);
      aw_beats <= len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      unclaimed <= '0;
    end else begin
      unclaimed <= unclaimed + SPACE_W'(in_valid) - (load ? SPACE_W'(len) : '0);
    end
  end

  // ===========================================================================
  // Write data
  // ===========================================================================
  logic [   BURST_W-1:0] beat;
  logic [AXI_STRB_W-1:0] last_strb;
  logic                  burst_end;

  assign burst_end = w_valid && w_ready && w_last;

  // Burst on the data channel
  // The next address is loaded only after the last beat of the burst, so
  // aw_beats still holds its length and a flag is all that aw_ready sets.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid <= 1'b0;
    end else if (aw_take) begin
      burst_valid <= 1'b1;
    end else if (burst_end) begin
      burst_valid <= 1'b0;
    end
  end

  // Bytes at and past 2W of the last beat of a row keep their strobes clear
  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) begin
      last_strb[i] = job.width[BEAT_PIXEL_W-1:0] == '0 ||
          (i >> BYTE_PIXEL_W) < int'(job.width[BEAT_PIXEL_W-1:0]);
    end
  end

  assign w_valid  = burst_valid && head_valid && rst_n;
  assign w_data   = head.data;
  assign w_strb   = head.row_last ? last_strb : '1;
  assign w_last   = beat == aw_beats - 1'b1;
  assign flush    = stop && !burst_valid && !aw_valid;
  assign head_pop = (w_valid && w_ready) || (flush && head_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (w_valid && w_ready) begin
      beat <= w_last ? '0 : beat + 1'b1;
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      error_valid <= 1'b0;
      error_resp  <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(aw_take) - OUTSTANDING_W'(b_valid);
      error_valid <= b_valid && b_resp[1];
      error_resp  <= b_resp;
    end
  end

  assign finished = !active && !aw_valid && !burst_valid && outstanding == '0 && !error_valid;
  assign drained  = !aw_valid && !burst_valid && !head_valid && !in_valid && outstanding == '0 &&
      !error_valid;

endmodule
