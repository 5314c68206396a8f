// Single-port RAM over flops or ASAP7 fakeram macros. A read returns its word
// in the next cycle and rdata then holds until the next read, as on the
// macros, while a write stores the whole word. Arrays of up to FLOP_MAX_BITS
// bits are flops. Larger ones are tiled over the one macro type that needs the
// fewest macros and then wastes the least area.
module brd_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int NUM_MACRO_TYPES = 9;

  // Macro catalogue
  // Footprints are the LEF outlines in units of 0.001 um2.
  function automatic int macro_depth(input int index);
    case (index)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_width(input int index);
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic longint macro_footprint(input int index);
    case (index)
      0: return 61712;
      1: return 78660;
      2: return 87780;
      3: return 1556100;
      4: return 361152;
      5: return 351120;
      6: return 375060;
      7: return 2793000;
      default: return 3386978;
    endcase
  endfunction

  function automatic int ceil_div(input int numerator, input int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int macro_count(input int index);
    return ceil_div(DEPTH, macro_depth(index)) * ceil_div(WIDTH, macro_width(index));
  endfunction

  // Area of the macro bits left unused
  function automatic longint unused_area(input int index);
    longint macro_bits;
    longint tiled_bits;
    longint used_bits;
    macro_bits = longint'(macro_depth(index)) * longint'(macro_width(index));
    tiled_bits = longint'(macro_count(index)) * macro_bits;
    used_bits  = longint'(DEPTH) * longint'(WIDTH);
    return macro_footprint(index) * (tiled_bits - used_bits) / macro_bits;
  endfunction

  function automatic int best_macro();
    int best;
    bit fewer;
    bit same_count;
    bit less_waste;
    best = 0;
    for (int index = 1; index < NUM_MACRO_TYPES; index++) begin
      fewer = macro_count(index) < macro_count(best);
      same_count = macro_count(index) == macro_count(best);
      less_waste = unused_area(index) < unused_area(best);
      if (fewer || (same_count && less_waste)) begin
        best = index;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam int MACRO_TYPE = best_macro();
  localparam int MACRO_DEPTH = macro_depth(MACRO_TYPE);
  localparam int MACRO_WIDTH = macro_width(MACRO_TYPE);
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int TILE_ROWS = USE_FLOPS ? 0 : ceil_div(DEPTH, MACRO_DEPTH);
  localparam int TILE_COLS = USE_FLOPS ? 0 : ceil_div(WIDTH, MACRO_WIDTH);

  // Macros in use, for area reports
  // Only hierarchical references read it, which lint does not see.
  /* verilator lint_off UNUSEDPARAM */
  localparam int MACRO_COUNT = TILE_ROWS * TILE_COLS;
  /* verilator lint_on UNUSEDPARAM */

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_size
    $error("brd_ram_sp: DEPTH and WIDTH must be positive");
  end

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
    end

    // Reads past the last word return zero, so the result is defined where
    // DEPTH is no power of two.
    if (DEPTH == 2 ** ADDR_WIDTH) begin : g_full_read
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          rdata <= mem_q[addr];
        end
      end
    end else begin : g_guarded_read
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          rdata <= (addr < ADDR_WIDTH'(DEPTH)) ? mem_q[addr] : '0;
        end
      end
    end

  end else begin : g_macros
    localparam int ROW_SEL_WIDTH = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int PADDED_WIDTH = TILE_COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_SEL_WIDTH-1:0] row_sel;
    logic [ROW_SEL_WIDTH-1:0] row_sel_q;
    logic [TILE_ROWS-1:0] row_ce;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[2**ROW_SEL_WIDTH];

    // Address split
    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_split
      assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
      assign row_sel = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else if (ADDR_WIDTH == MACRO_ADDR_WIDTH) begin : g_full_row
      assign macro_addr = addr;
      assign row_sel = '0;
    end else begin : g_short_row
      assign macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      assign row_sel = '0;
    end

    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign padded_wdata = wdata;
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row_ce
      assign row_ce[row] = ce && (row_sel == ROW_SEL_WIDTH'(row));
    end

    // Read row select
    // The select only moves on a read, so rdata holds across writes like the
    // macro outputs do.
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = TILE_ROWS; row < 2 ** ROW_SEL_WIDTH; row++) begin : g_unused_rows
      assign row_rdata[row] = '0;
    end

    // Macro tiles
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO_TYPE)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_ce[row])
            );
          end
        endcase
      end
    end

    assign rdata = row_rdata[row_sel_q][WIDTH-1:0];

  end

endmodule
