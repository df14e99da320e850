// =============================================================================
// usk_tb_label_probe.sv : labeler row timing for the rate figures
// =============================================================================

module usk_tb_label_probe
  import usk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic       row_begin,
    input logic       event_valid,
    input logic [1:0] event_take
);
  import usk_tb_pkg::*;

  // Sweep states that wait for the input, as the sweep encodes them
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SWEEP = 3'd1;

  usk_tb_label_row_t row;
  bit                open = 0;

  initial label_probed = 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      open = 0;
    end else begin
      if (row_begin) begin
        if (open) label_rows.push_back(row);
        row  = '{period: 0, takes: 0, waits: 0};
        open = 1;
      end
      if (open) begin
        row.period++;
        if (event_take != 2'd0) row.takes++;
        else if (!event_valid && (state == STATE_IDLE || state == STATE_SWEEP)) row.waits++;
      end
    end
  end

endmodule

bind usk_labeler usk_tb_label_probe u_tb_label_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (u_sweep.state),
    .row_begin  (u_sweep.row_begin),
    .event_valid(event_valid[0]),
    .event_take (event_take)
);
