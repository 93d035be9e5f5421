// Carry-save reduction of equal-width terms to a sum and carry pair
module bcpr_fd_csa #(
    parameter integer TERMS = 17,
    parameter integer WIDTH = 38
) (
    input  wire [TERMS*WIDTH-1:0] terms,
    output wire [      WIDTH-1:0] sum,
    output wire [      WIDTH-1:0] carry
);

  // Rows after one level of 3:2 compressors
  function integer next_count;
    input integer count;
    begin
      next_count = 2 * (count / 3) + (count % 3);
    end
  endfunction

  function integer level_count;
    input integer count;
    integer rows;
    begin
      level_count = 0;
      rows = count;
      while (rows > 2) begin
        rows = next_count(rows);
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_count(TERMS);

  // 3:2 TREE
  // Each level compresses the rows in groups of three and passes one or two
  // left over. The sums wrap at WIDTH bits, which is exact because the caller
  // sizes WIDTH for the final value.
  function [2*WIDTH-1:0] reduce;
    input [TERMS*WIDTH-1:0] values;
    reg [WIDTH-1:0] row[0:TERMS-1];
    reg [WIDTH-1:0] first;
    reg [WIDTH-1:0] second;
    reg [WIDTH-1:0] third;
    integer count;
    integer next;
    integer index;
    integer level;
    begin
      for (index = 0; index < TERMS; index = index + 1) begin
        row[index] = values[index*WIDTH+:WIDTH];
      end
      count = TERMS;
      for (level = 0; level < LEVELS; level = level + 1) begin
        next = 0;
        for (index = 0; index < TERMS; index = index + 3) begin
          if (index + 2 < count) begin
            first = row[index];
            second = row[index+1];
            third = row[index+2];
            row[next] = first ^ second ^ third;
            row[next+1] = {
              (first[WIDTH-2:0] & second[WIDTH-2:0]) | (first[WIDTH-2:0] & third[WIDTH-2:0]) |
                  (second[WIDTH-2:0] & third[WIDTH-2:0]),
              1'b0
            };
            next = next + 2;
          end else if (index + 1 < count) begin
            row[next] = row[index];
            row[next+1] = row[index+1];
            next = next + 2;
          end else if (index < count) begin
            row[next] = row[index];
            next = next + 1;
          end
        end
        count = next;
      end
      reduce = {row[1], row[0]};
    end
  endfunction

  wire [2*WIDTH-1:0] pair = reduce(terms);

  assign sum   = pair[WIDTH-1:0];
  assign carry = pair[2*WIDTH-1:WIDTH];

endmodule
