// One-port RAM wrapper, flip-flop array or tiled ASAP7 one-port macros
`include "bcpr_shared_defines.vh"

module bcpr_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  // MACRO SELECTION
  // Kinds: 0 2048x39, 1 256x256, 2 256x32, 3 128x64, 4 64x256
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 2048;
        1: macro_depth = 256;
        2: macro_depth = 256;
        3: macro_depth = 128;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer kind;
    begin
      case (kind)
        0: macro_bits = 39;
        1: macro_bits = 256;
        2: macro_bits = 32;
        3: macro_bits = 64;
        default: macro_bits = 256;
      endcase
    end
  endfunction

  function integer tile_count;
    input integer kind;
    begin
      tile_count = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((WIDTH + macro_bits(kind) - 1) / macro_bits(kind));
    end
  endfunction

  // The kind with the lowest cost wins. Each macro is charged its bits plus
  // MACRO_OVERHEAD, so that a deep array does not break into dozens of small
  // macros that crowd the floorplan.
  localparam integer MACRO_OVERHEAD = 16384;

  function integer macro_cost;
    input integer kind;
    begin
      macro_cost = tile_count(kind) * (macro_depth(kind) * macro_bits(kind) + MACRO_OVERHEAD);
    end
  endfunction

  function integer best_kind;
    // Verilog-2005 functions take at least one input
    input integer unused;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < 5; kind = kind + 1) begin
        if (macro_cost(kind) < macro_cost(best_kind)) begin
          best_kind = kind;
        end
      end
    end
  endfunction

`ifdef BCPR_MACROS
  localparam integer FLOP_LIMIT = 4096;  // bits kept as flip-flops
  localparam integer USE_MACROS = (WIDTH * DEPTH > FLOP_LIMIT) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS != 0) begin : g_macro
      localparam integer KIND = best_kind(0);
      localparam integer MACRO_DEPTH = macro_depth(KIND);
      localparam integer MACRO_BITS = macro_bits(KIND);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COL_TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
      localparam integer ROW_W = COL_TILES * MACRO_BITS;
      localparam integer SELECT_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
      localparam integer PAD_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

      // ADDRESS SPLIT
      wire [     PAD_ADDR_W-1:0] addr_padded = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, addr};
      wire [   MACRO_ADDR_W-1:0] addr_low = addr_padded[MACRO_ADDR_W-1:0];
      wire [       SELECT_W-1:0] select;
      wire [          ROW_W-1:0] wdata_padded = {{(ROW_W - WIDTH) {1'b0}}, wdata};
      // The pad columns of the last tile and the unselected rows are not read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_TILES*ROW_W-1:0] rdata_tiles;
      /* verilator lint_on UNUSEDSIGNAL */

      if (ROW_TILES > 1) begin : g_select
        assign select = addr_padded[MACRO_ADDR_W+:SELECT_W];
      end else begin : g_single
        assign select = 1'b0;
      end

      // TILES
      genvar row;
      genvar col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire row_en = en && (select == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          wire [MACRO_BITS-1:0] tile_wdata = wdata_padded[col*MACRO_BITS+:MACRO_BITS];
          wire [MACRO_BITS-1:0] tile_rdata;
          if (KIND == 0) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 3) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          assign rdata_tiles[row*ROW_W+col*MACRO_BITS+:MACRO_BITS] = tile_rdata;
        end
      end

      // READ BANK SELECT
      // The select is registered with the read, so the mux after the macros
      // keeps the one-cycle latency. Its output is valid only in the cycle
      // after the read, as the macro outputs are.
      if (ROW_TILES > 1) begin : g_read_mux
        reg [SELECT_W-1:0] read_select_reg;
        always @(posedge clk) begin
          if (en && !we) begin
            read_select_reg <= select;
          end
        end
        assign rdata = rdata_tiles[read_select_reg*ROW_W+:WIDTH];
      end else begin : g_read_direct
        assign rdata = rdata_tiles[WIDTH-1:0];
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
