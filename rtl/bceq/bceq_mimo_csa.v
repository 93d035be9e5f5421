// Pipelined carry-save tree reducing equal-width operands to a sum and a carry
`include "bceq_defines.vh"

module bceq_mimo_csa #(
    parameter integer COUNT = 22,
    parameter integer WIDTH = 34,
    parameter integer LEVELS_PER_STAGE = 4
) (
    input  wire                   clk,
    input  wire [COUNT*WIDTH-1:0] operands,
    output wire [      WIDTH-1:0] sum,       // registered
    output wire [      WIDTH-1:0] carry      // registered, already shifted
);

  // Operands left after a number of 3:2 levels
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
    input integer target;
    begin
      level_total = 0;
      while (level_count(
          level_total
      ) > target) begin
        level_total = level_total + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_total(2);

  genvar level;
  genvar group;
  generate
    if (COUNT == 1) begin : g_single
      reg [WIDTH-1:0] sum_reg;

      always @(posedge clk) begin
        sum_reg <= operands;
      end

      assign sum   = sum_reg;
      assign carry = {WIDTH{1'b0}};
    end else if (LEVELS == 0) begin : g_pair
      reg [WIDTH-1:0] sum_reg;
      reg [WIDTH-1:0] carry_reg;

      always @(posedge clk) begin
        sum_reg   <= operands[0+:WIDTH];
        carry_reg <= operands[WIDTH+:WIDTH];
      end

      assign sum   = sum_reg;
      assign carry = carry_reg;
    end else begin : g_tree
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer IN_COUNT = level_count(level);
        localparam integer GROUPS = IN_COUNT / 3;
        localparam integer PASS = IN_COUNT - 3 * GROUPS;
        localparam integer OUT_COUNT = 2 * GROUPS + PASS;
        wire [ IN_COUNT*WIDTH-1:0] level_in;
        wire [OUT_COUNT*WIDTH-1:0] reduced;
        wire [OUT_COUNT*WIDTH-1:0] level_out;

        // 3:2 COMPRESSORS
        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [WIDTH-1:0] in_a = level_in[WIDTH*(3*group)+:WIDTH];
          wire [WIDTH-1:0] in_b = level_in[WIDTH*(3*group+1)+:WIDTH];
          wire [WIDTH-1:0] in_c = level_in[WIDTH*(3*group+2)+:WIDTH];
          wire [WIDTH-2:0] majority = (in_a[WIDTH-2:0] & in_b[WIDTH-2:0]) |
              (in_a[WIDTH-2:0] & in_c[WIDTH-2:0]) | (in_b[WIDTH-2:0] & in_c[WIDTH-2:0]);

          assign reduced[WIDTH*(2*group)+:WIDTH]   = in_a ^ in_b ^ in_c;
          assign reduced[WIDTH*(2*group+1)+:WIDTH] = {majority, 1'b0};
        end

        if (PASS > 0) begin : g_pass
          assign reduced[WIDTH*2*GROUPS+:WIDTH*PASS] = level_in[WIDTH*3*GROUPS+:WIDTH*PASS];
        end

        // STAGE REGISTER
        if ((level + 1) % LEVELS_PER_STAGE == 0 || level == LEVELS - 1) begin : g_register
          reg [OUT_COUNT*WIDTH-1:0] level_reg;

          always @(posedge clk) begin
            level_reg <= reduced;
          end

          assign level_out = level_reg;
        end else begin : g_wire
          assign level_out = reduced;
        end

        if (level == 0) begin : g_first
          assign level_in = operands;
        end else begin : g_next
          assign level_in = g_level[level-1].level_out;
        end
      end

      assign sum   = g_level[LEVELS-1].level_out[0+:WIDTH];
      assign carry = g_level[LEVELS-1].level_out[WIDTH+:WIDTH];
    end
  endgenerate

endmodule
