// =============================================================================
// usk_tb_encoder_probe.sv : run encoder input watch for latency figures
// =============================================================================

module usk_tb_encoder_probe
  import usk_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      valid,
    input logic      ready,
    input usk_beat_t data
);
  import usk_tb_pkg::*;

  longint unsigned     cycle = 0;
  usk_tb_encoder_frame frame;

  initial encoder_probed = 1;

  // Padded rows after a frame carry no pixel of it, so they are skipped
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && valid) begin
      if (!ready) begin
        encoder_held++;
        if (!data.flush && !(data.first_row && data.first_beat) && encoder_frames.size() > 0) begin
          frame = encoder_frames[$];
          if (frame.held.exists(data.row)) frame.held[data.row]++;
          else frame.held[data.row] = 1;
        end
      end else if (!data.flush) begin
        if (data.first_row && data.first_beat) begin
          frame = new(data.slot);
          encoder_frames.push_back(frame);
        end
        if (encoder_frames.size() > 0) begin
          frame = encoder_frames[$];
          if (encoder_beat_times) frame.beat_time[encoder_key(data.row, data.beat)] = cycle;
          if (data.last_beat) frame.row_end[data.row] = cycle;
        end
      end
    end
  end

endmodule

bind usk_run_encoder usk_tb_encoder_probe u_tb_encoder_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in.valid),
    .ready(in.ready),
    .data (in.data)
);
