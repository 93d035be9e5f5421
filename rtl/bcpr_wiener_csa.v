// Carry-save adder tree of 3:2 compressors ending in one carry-propagate add
`include "bcpr_defines.vh"

module bcpr_wiener_csa #(
    parameter integer COUNT = 40,
    parameter integer WIDTH = 35,
    parameter integer LEVELS_PER_STAGE = 4,
    parameter integer FINAL_ADD = 1  // 0: stop at the registered pair
) (
    input  wire                   clk,
    input  wire [COUNT*WIDTH-1:0] operands,
    output wire [    2*WIDTH-1:0] pair,      // sum and carry rows, registered
    output wire [      WIDTH-1:0] sum
);

  // Operands left after a number of compressor levels
  function integer level_count;
    input integer level;
    integer step;
    begin
      level_count = COUNT;
      for (step = 0; step < level; step = step + 1) begin
        if (level_count > 2) begin
          level_count = 2 * (level_count / 3) + level_count % 3;
        end
      end
    end
  endfunction

  function integer level_total;
    input integer unused;
    begin
      level_total = 0;
      while (level_count(
          level_total
      ) > 2) begin
        level_total = level_total + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_total(0);
  localparam integer SLICE_W = COUNT * WIDTH;

  // Level l occupies chain[SLICE_W*l +: SLICE_W], operands from the bottom.
  // The unused top of each level is tied to zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLICE_W*(LEVELS+1)-1:0] chain;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chain[SLICE_W-1:0] = operands;

  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer IN_COUNT = level_count(level);
      localparam integer GROUPS = IN_COUNT / 3;
      localparam integer PASS = IN_COUNT - 3 * GROUPS;
      localparam integer OUT_COUNT = 2 * GROUPS + PASS;
      wire [ IN_COUNT*WIDTH-1:0] level_in = chain[SLICE_W*level+:IN_COUNT*WIDTH];
      wire [OUT_COUNT*WIDTH-1:0] reduced;

      // 3:2 COMPRESSORS
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] in_a = level_in[WIDTH*(3*group)+:WIDTH];
        wire [WIDTH-1:0] in_b = level_in[WIDTH*(3*group+1)+:WIDTH];
        wire [WIDTH-1:0] in_c = level_in[WIDTH*(3*group+2)+:WIDTH];
        wire [WIDTH-2:0] carry = (in_a[WIDTH-2:0] & in_b[WIDTH-2:0]) |
            (in_a[WIDTH-2:0] & in_c[WIDTH-2:0]) | (in_b[WIDTH-2:0] & in_c[WIDTH-2:0]);
        assign reduced[WIDTH*(2*group)+:WIDTH]   = in_a ^ in_b ^ in_c;
        assign reduced[WIDTH*(2*group+1)+:WIDTH] = {carry, 1'b0};
      end

      if (PASS > 0) begin : g_pass
        assign reduced[WIDTH*2*GROUPS+:WIDTH*PASS] = level_in[WIDTH*3*GROUPS+:WIDTH*PASS];
      end

      // STAGE REGISTER
      wire [OUT_COUNT*WIDTH-1:0] level_out;
      if ((level + 1) % LEVELS_PER_STAGE == 0 || level == LEVELS - 1) begin : g_register
        reg [OUT_COUNT*WIDTH-1:0] level_reg;
        always @(posedge clk) begin
          level_reg <= reduced;
        end
        assign level_out = level_reg;
      end else begin : g_wire
        assign level_out = reduced;
      end

      assign chain[SLICE_W*(level+1)+:SLICE_W] = {
        {(SLICE_W - OUT_COUNT * WIDTH) {1'b0}}, level_out
      };
    end
  endgenerate

  assign pair = chain[SLICE_W*LEVELS+:2*WIDTH];

  // FINAL ADD
  // The carry-propagate add is split over two stages, the low half first,
  // because the whole width does not fit one cycle.
  generate
    if (FINAL_ADD != 0) begin : g_add
      localparam integer LOW_W = WIDTH / 2;
      localparam integer HIGH_W = WIDTH - LOW_W;

      wire [ WIDTH-1:0] last_sum = chain[SLICE_W*LEVELS+:WIDTH];
      wire [ WIDTH-1:0] last_carry = chain[SLICE_W*LEVELS+WIDTH+:WIDTH];
      reg  [   LOW_W:0] low_reg;  // with its carry out
      reg  [HIGH_W-1:0] high_sum_reg;
      reg  [HIGH_W-1:0] high_carry_reg;
      reg  [ WIDTH-1:0] sum_reg;

      always @(posedge clk) begin
        low_reg <= {1'b0, last_sum[LOW_W-1:0]} + {1'b0, last_carry[LOW_W-1:0]};
        high_sum_reg <= last_sum[WIDTH-1:LOW_W];
        high_carry_reg <= last_carry[WIDTH-1:LOW_W];
        sum_reg <= {
          high_sum_reg + high_carry_reg + {{(HIGH_W - 1) {1'b0}}, low_reg[LOW_W]},
          low_reg[LOW_W-1:0]
        };
      end

      assign sum = sum_reg;
    end else begin : g_pair
      assign sum = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
