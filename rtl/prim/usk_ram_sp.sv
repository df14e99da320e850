// =============================================================================
// usk_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module usk_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // ===========================================================================
  // ASAP7 fakeram7 macros
  // ===========================================================================
  // Footprints are the LEF sizes plus the 2 um placement halo on every side,
  // in units of 0.1 um2.
  localparam int unsigned MACROS = 9;

  function automatic int unsigned macro_depth(input int unsigned index);
    case (index)
      0, 1, 2, 3: return 64;
      4:          return 128;
      5, 6, 7:    return 256;
      default:    return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned index);
    case (index)
      0:       return 21;
      1:       return 25;
      2:       return 28;
      3:       return 256;
      4:       return 64;
      5:       return 32;
      6:       return 34;
      7:       return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned macro_area(input int unsigned index);
    case (index)
      0:       return 1446;
      1:       return 1711;
      2:       return 1863;
      3:       return 18923;
      4:       return 5304;
      5:       return 5686;
      6:       return 5948;
      7:       return 32780;
      default: return 41507;
    endcase
  endfunction

  // Smallest total footprint over every macro size
  function automatic int unsigned pick_macro(input int unsigned width, input int unsigned depth);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     cols;
    int unsigned     rows;
    best      = 0;
    best_area = '1;
    for (int unsigned index = 0; index < MACROS; index++) begin
      cols = (width + macro_width(index) - 1) / macro_width(index);
      rows = (depth + macro_depth(index) - 1) / macro_depth(index);
      area = longint'(cols) * longint'(rows) * longint'(macro_area(index));
      if (area < best_area) begin
        best      = index;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef USK_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro

    // =========================================================================
    // Macro grid
    // =========================================================================
    localparam int unsigned MACRO = pick_macro(WIDTH, DEPTH);
    localparam int unsigned MACRO_W = macro_width(MACRO);
    localparam int unsigned MACRO_D = macro_depth(MACRO);
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_SEL_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * MACRO_W;

    logic [   WIDE_W-1:0]             wdata_wide;
    logic [     ROWS-1:0][WIDE_W-1:0] rdata_rows;
    logic [ MACRO_AW-1:0]             macro_addr;
    logic [ROW_SEL_W-1:0]             row;
    logic [ROW_SEL_W-1:0]             row_q;

    // Unused top bits of the last column are written as zero
    assign wdata_wide = WIDE_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_AW-1:0];
      assign row        = ROW_SEL_W'(addr[ADDR_W-1:MACRO_AW]);
    end else begin : g_one_row
      assign macro_addr = MACRO_AW'(addr);
      assign row        = '0;
    end

    always_ff @(posedge clk) begin
      if (en) row_q <= row;
    end

    // Only the low WIDTH bits of the selected row carry data
    assign rdata = rdata_rows[row_q][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        usk_ram_sp_macro #(
            .MACRO  (MACRO),
            .MACRO_W(MACRO_W),
            .MACRO_D(MACRO_D)
        ) u_tile (
            .clk  (clk),
            .ce   (en && row == ROW_SEL_W'(r)),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_wide[c*MACRO_W+:MACRO_W]),
            .rdata(rdata_rows[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

  end else begin : g_array

    // =========================================================================
    // Behavioral array
    // =========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    // A write leaves the read data unknown, as the macros do.
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
          rdata     <= 'x;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end

endmodule
