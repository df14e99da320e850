// =============================================================================
// usk_feat_acc.sv : burst accumulator of folded updates into one winner
// =============================================================================

module usk_feat_acc
  import usk_pkg::*;
  import usk_feat_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Burst events from dispatch
    input  logic                      open_load,
    input  logic      [          1:0] acc_sent,
    input  logic                      flush_sent,
    input  logic      [  VALUE_W-1:0] flush_value,
    // Lane results
    input  logic      [LANES_UPD-1:0] lane_valid,
    input  usk_frec_t [LANES_UPD-1:0] lane_rec,
    input  logic                      capture_valid,
    input  logic      [    PID_W-1:0] capture_pid,
    // Burst sum for the flush, and the winner's ID
    output logic                      sum_valid,
    output logic      [  VALUE_W-1:0] sum_value,
    output usk_frec_t                 sum_rec,
    output logic                      burst_done,
    output logic                      hot_valid,
    output logic                      hot_valid_next,
    output logic      [    PID_W-1:0] hot_pid,
    output logic                      busy
);

  // ===========================================================================
  // Operations in flight
  // ===========================================================================
  logic [ACC_COUNT_W-1:0] outstanding;
  logic [            1:0] arrived;

  assign arrived = 2'(lane_valid[0]) + 2'(lane_valid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + ACC_COUNT_W'(acc_sent) - ACC_COUNT_W'(arrived);
    end
  end

  // ===========================================================================
  // Lane results, with the identity record for a lane that sent none
  // ===========================================================================
  logic                      in_valid;
  usk_frec_t [LANES_UPD-1:0] in_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= lane_valid != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES_UPD; l++) in_rec[l] <= lane_valid[l] ? lane_rec[l] : frec_identity();
  end

  // ===========================================================================
  // Pair of lane results, low halves
  // ===========================================================================
  logic                   pair_valid;
  usk_frec_t              pair_low;
  logic      [SPLITS-1:0] pair_carry;
  usk_high_t [       1:0] pair_high;
  usk_frec_t              part_low;
  logic      [SPLITS-1:0] part_carry;

  always_comb part_low = frec_combine_low(in_rec[0], in_rec[1], part_carry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES_UPD; l++) pair_high[l] <= frec_high(in_rec[l]);
    pair_low   <= part_low;
    pair_carry <= part_carry;
  end

  // ===========================================================================
  // Pair of lane results, high halves
  // ===========================================================================
  logic      pair_done_valid;
  usk_frec_t pair_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_done_valid <= 1'b0;
    end else begin
      pair_done_valid <= pair_valid;
    end
  end

  usk_high_t pair_sum;

  always_comb begin
    for (int i = 0; i < SPLITS; i++) begin
      pair_sum[i] = add_high(pair_high[0][i], pair_high[1][i], pair_carry[i]);
    end
  end

  always_ff @(posedge clk) begin
    pair_done <= frec_set_high(pair_low, pair_sum);
  end

  // ===========================================================================
  // Running sum
  // ===========================================================================
  // The carries out of the low halves reach the high halves a cycle late,
  // which keeps one 32-bit adder in the loop. With no input for a cycle the
  // last carries are in and the sum is exact.
  usk_frec_t              sum;
  logic      [SPLITS-1:0] sum_carry;
  logic                   sum_fed;
  logic                   take_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_fed <= 1'b0;
    end else begin
      sum_fed <= pair_done_valid;
    end
  end

  usk_frec_t              addend;
  usk_frec_t              next_low;
  logic      [SPLITS-1:0] next_carry;
  usk_high_t              next_high;

  always_comb begin
    usk_high_t sum_high;
    usk_high_t addend_high;
    addend      = pair_done_valid ? pair_done : frec_identity();
    next_low    = frec_combine_low(sum, addend, next_carry);
    sum_high    = frec_high(sum);
    addend_high = frec_high(addend);
    for (int i = 0; i < SPLITS; i++) begin
      next_high[i] = add_high(sum_high[i], addend_high[i], sum_carry[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || take_sum) begin
      sum       <= frec_identity();
      sum_carry <= '0;
    end else begin
      sum       <= frec_set_high(next_low, next_high);
      sum_carry <= next_carry;
    end
  end

  // ===========================================================================
  // Burst control
  // ===========================================================================
  // The sum is taken once the flush has been dispatched, every folded
  // operation before it has left the lanes and the pipeline above is empty.
  // The burst ends when its capture is back as well.
  logic closing;
  logic summed;
  logic capture_pending;

  assign take_sum = closing && outstanding == '0 && lane_valid == '0 && !in_valid &&
      !pair_valid && !pair_done_valid && !sum_fed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy            <= 1'b0;
      closing         <= 1'b0;
      summed          <= 1'b0;
      capture_pending <= 1'b0;
      burst_done      <= 1'b0;
      sum_value       <= '0;
    end else begin
      burst_done <= 1'b0;
      if (open_load) begin
        busy            <= 1'b1;
        capture_pending <= 1'b1;
      end
      if (capture_valid) capture_pending <= 1'b0;
      if (flush_sent) begin
        closing   <= 1'b1;
        sum_value <= flush_value;
      end
      if (take_sum) begin
        closing <= 1'b0;
        summed  <= 1'b1;
      end
      if (summed && !capture_pending) begin
        summed     <= 1'b0;
        busy       <= 1'b0;
        burst_done <= 1'b1;
      end
    end
  end

  assign sum_valid      = take_sum;
  assign sum_rec        = sum;

  // ===========================================================================
  // Winner's ID
  // ===========================================================================
  assign hot_valid_next = capture_valid || (hot_valid && !open_load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_valid <= 1'b0;
      hot_pid   <= PID_NONE;
    end else begin
      hot_valid <= hot_valid_next;
      if (capture_valid) hot_pid <= capture_pid;
    end
  end

endmodule
