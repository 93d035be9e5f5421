// Sequencing assertions and arithmetic cover points of the inverse FFT stages
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_ctrl_checker #(
    parameter integer HALF_BEATS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic ev_valid,
    input logic second_half,
    input logic drain
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // a second operand never meets a difference still waiting to leave
  a_no_second_while_draining :
  assert property (!(ev_valid && second_half && drain))
  else $error("second operand arrived while the tail drains");

endmodule

bind bcpr_fft_dit_ctrl bcpr_fft_dit_ctrl_checker #(
    .HALF_BEATS(HALF_BEATS)
) u_ctrl_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .ev_valid   (ev_valid),
    .second_half(second_half),
    .drain      (drain)
);

// QUADRANT AND ROUNDING COVER POINTS
// Every point is counted and printed at the end as "cover <scope> <point>
// hits <n>", and the unit test fails on a point with no hits. A quadrant is
// that of the operand a factor multiplies, 0 for re >= 0 and im >= 0, then
// counterclockwise. A tie is a rounding input exactly halfway, kept when the
// part above is even and raised when it is odd.

module bcpr_fft_inv_cover_counter #(
    parameter string  NAME  = "point",
    parameter integer WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] events
);

  longint unsigned total = 0;

  always @(posedge clk) begin
    if (rst_n) total <= total + $countones(events);
  end

  final $display("cover %m %s hits %0d", NAME, total);

endmodule

// Counts for the four quadrants of the operands flagged in use.
module bcpr_fft_inv_quadrant_cover #(
    parameter string  NAME          = "j",
    parameter integer W             = 24,
    parameter integer PATHS         = 4,
    parameter integer MOST_NEGATIVE = 1     // 1: also count -2^(W-1) in either part
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    PATHS-1:0] use_path,
    input logic [PATHS*2*W-1:0] operand
);

  localparam logic [W-1:0] BOTTOM = {1'b1, {(W - 1) {1'b0}}};

  logic [PATHS-1:0] in_quadrant[4];
  logic [PATHS-1:0] most_negative;

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      automatic logic [W-1:0] re = operand[2*W*path+:W];
      automatic logic [W-1:0] im = operand[2*W*path+W+:W];
      in_quadrant[0][path] = use_path[path] && !re[W-1] && !im[W-1];
      in_quadrant[1][path] = use_path[path] && re[W-1] && !im[W-1];
      in_quadrant[2][path] = use_path[path] && re[W-1] && im[W-1];
      in_quadrant[3][path] = use_path[path] && !re[W-1] && im[W-1];
      most_negative[path]  = use_path[path] && (re == BOTTOM || im == BOTTOM);
    end
  end

  genvar q;
  generate
    for (q = 0; q < 4; q++) begin : g_quadrant
      bcpr_fft_inv_cover_counter #(
          .NAME ($sformatf("%s_quadrant%0d", NAME, q)),
          .WIDTH(PATHS)
      ) u_count (
          .clk   (clk),
          .rst_n (rst_n),
          .events(in_quadrant[q])
      );
    end
    if (MOST_NEGATIVE != 0) begin : g_most_negative
      bcpr_fft_inv_cover_counter #(
          .NAME ($sformatf("%s_most_negative", NAME)),
          .WIDTH(PATHS)
      ) u_count (
          .clk   (clk),
          .rst_n (rst_n),
          .events(most_negative)
      );
    end
  endgenerate

endmodule

// Counts the ties among rounding inputs whose guard bit is GUARD and whose
// lower bits, if any, are summarized in a sticky bit at STICKY.
module bcpr_fft_inv_tie_cover #(
    parameter integer IN_W   = 25,
    parameter integer COUNT  = 8,
    parameter integer GUARD  = 0,
    parameter integer STICKY = -1   // -1: no bits below the guard
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  valid,
    input logic [COUNT*IN_W-1:0] values
);

  logic [COUNT-1:0] tie_even;
  logic [COUNT-1:0] tie_odd;

  always_comb begin
    for (int index = 0; index < COUNT; index++) begin
      automatic logic [IN_W-1:0] value = values[IN_W*index+:IN_W];
      automatic logic below = (STICKY < 0) ? 1'b0 : |(value & ((1 << (STICKY + 1)) - 1));
      automatic logic tie = valid && value[GUARD] && !below;
      tie_even[index] = tie && !value[GUARD+1];
      tie_odd[index]  = tie && value[GUARD+1];
    end
  end

  bcpr_fft_inv_cover_counter #(
      .NAME ("tie_even"),
      .WIDTH(COUNT)
  ) u_tie_even (
      .clk   (clk),
      .rst_n (rst_n),
      .events(tie_even)
  );

  bcpr_fft_inv_cover_counter #(
      .NAME ("tie_odd"),
      .WIDTH(COUNT)
  ) u_tie_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .events(tie_odd)
  );

endmodule

// j stages, and the ties of the plain ones
module bcpr_fft_dit_stage_cover #(
    parameter integer LANES      = 4,
    parameter integer W          = 24,
    parameter integer ROTATE     = 0,
    parameter integer TRANSFORMS = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_valid,
    input logic [TRANSFORMS*LANES*2*W-1:0] s_data,
    input logic                            second_half,
    input logic                            rotate,
    input logic                            op_valid
);

  localparam integer PATHS = TRANSFORMS * LANES;
  localparam integer SUM_W = W + 1;

  logic [PATHS*2*SUM_W-1:0] rounding;

  genvar path;
  generate
    for (path = 0; path < PATHS; path++) begin : g_path
      assign rounding[2*SUM_W*path+:2*SUM_W] = bcpr_fft_dit_stage.g_path[path].op_reg;
    end
    if (ROTATE != 0) begin : g_rotate
      bcpr_fft_inv_quadrant_cover #(
          .NAME ("j"),
          .W    (W),
          .PATHS(PATHS)
      ) u_j (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path({PATHS{s_valid && second_half && rotate}}),
          .operand (s_data)
      );
    end
  endgenerate

  bcpr_fft_inv_tie_cover #(
      .IN_W (SUM_W),
      .COUNT(2 * PATHS),
      .GUARD(0)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (op_valid),
      .values(rounding)
  );

endmodule

// W8 stages: each factor by quadrant, and the ties
module bcpr_fft_dit_w8_cover #(
    parameter integer LANES      = 4,
    parameter integer W          = 24,
    parameter integer TRANSFORMS = 1,
    parameter integer PART_W     = 27
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_valid,
    input logic [TRANSFORMS*LANES*2*W-1:0] s_data,
    input logic                            second_half,
    input logic [                     1:0] select,
    input logic                            op_valid
);

  localparam integer PATHS = TRANSFORMS * LANES;

  logic [PATHS*2*PART_W-1:0] rounding;

  genvar path;
  genvar factor;
  generate
    for (path = 0; path < PATHS; path++) begin : g_path
      assign rounding[2*PART_W*path+:PART_W] = bcpr_fft_dit_w8.g_path[path].g_part[0].op_reg;
      assign rounding[2*PART_W*path+PART_W+:PART_W] = bcpr_fft_dit_w8.g_path[path].g_part[1].op_reg;
    end
    // m = 1 (K, K), 2 j, 3 (-K, K)
    for (factor = 1; factor < 4; factor++) begin : g_factor
      bcpr_fft_inv_quadrant_cover #(
          .NAME         ($sformatf("w8_m%0d", factor)),
          .W            (W),
          .PATHS        (PATHS),
          .MOST_NEGATIVE(factor == 2)
      ) u_factor (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path({PATHS{s_valid && second_half && select == factor}}),
          .operand (s_data)
      );
    end
  endgenerate

  bcpr_fft_inv_tie_cover #(
      .IN_W  (PART_W),
      .COUNT (2 * PATHS),
      .GUARD (1),
      .STICKY(0)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (op_valid),
      .values(rounding)
  );

endmodule

// the j of stage 1 inside a beat, and the ties of both in-beat stages
module bcpr_fft_dit_lanes_cover #(
    parameter integer LANES      = 4,
    parameter integer W          = 24,
    parameter integer HALF       = 1,
    parameter integer TRANSFORMS = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_valid,
    input logic [TRANSFORMS*LANES*2*W-1:0] s_data,
    input logic                            sum_valid
);

  localparam integer PAIRS = TRANSFORMS * LANES / 2;
  localparam integer SUM_W = W + 1;

  logic [PAIRS*4*SUM_W-1:0] rounding;
  logic [TRANSFORMS*LANES-1:0] rotated;

  genvar pair;
  genvar part;
  generate
    for (pair = 0; pair < PAIRS; pair++) begin : g_pair
      localparam integer OFFSET = pair % HALF;
      localparam integer HI = (pair / HALF) * 2 * HALF + OFFSET + HALF;
      for (part = 0; part < 4; part++) begin : g_part
        assign rounding[SUM_W*(4*pair+part)+:SUM_W] = bcpr_fft_dit_lanes.g_pair[pair].sum_reg[part];
      end
    end
    for (pair = 0; pair < TRANSFORMS * LANES; pair++) begin : g_point
      // the high point of an odd pair of half-span 2
      assign rotated[pair] = s_valid && HALF == 2 && pair % 4 == 3;
    end
    if (HALF == 2) begin : g_rotate
      bcpr_fft_inv_quadrant_cover #(
          .NAME ("j"),
          .W    (W),
          .PATHS(TRANSFORMS * LANES)
      ) u_j (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path(rotated),
          .operand (s_data)
      );
    end
  endgenerate

  bcpr_fft_inv_tie_cover #(
      .IN_W (SUM_W),
      .COUNT(4 * PAIRS),
      .GUARD(0)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (sum_valid),
      .values(rounding)
  );

endmodule

// ties of the general twiddles' rounding by 2^14
module bcpr_fft_inv_twiddle_cover #(
    parameter integer LANES      = 4,
    parameter integer W          = 24,
    parameter integer TRANSFORMS = 1,
    parameter integer PROD_W     = 41
) (
    input logic clk,
    input logic rst_n,
    input logic product_valid
);

  localparam integer PATHS = TRANSFORMS * LANES;

  logic [PATHS*2*PROD_W-1:0] rounding;

  genvar lane;
  genvar transform;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      for (transform = 0; transform < TRANSFORMS; transform++) begin : g_transform
        localparam integer PATH = transform * LANES + lane;
        assign rounding[2*PROD_W*PATH+:PROD_W] =
            bcpr_fft_inv_twiddle.g_lane[lane].g_transform[transform].prod_re;
        assign rounding[2*PROD_W*PATH+PROD_W+:PROD_W] =
            bcpr_fft_inv_twiddle.g_lane[lane].g_transform[transform].prod_im;
      end
    end
  endgenerate

  bcpr_fft_inv_tie_cover #(
      .IN_W  (PROD_W),
      .COUNT (2 * PATHS),
      .GUARD (13),
      .STICKY(12)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (product_valid),
      .values(rounding)
  );

endmodule

bind bcpr_fft_dit_stage bcpr_fft_dit_stage_cover #(
    .LANES     (LANES),
    .W         (W),
    .ROTATE    (ROTATE),
    .TRANSFORMS(TRANSFORMS)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_data     (s_data),
    .second_half(second_half),
    .rotate     (rotate),
    .op_valid   (op_valid_reg)
);

bind bcpr_fft_dit_w8 bcpr_fft_dit_w8_cover #(
    .LANES     (LANES),
    .W         (W),
    .TRANSFORMS(TRANSFORMS),
    .PART_W    (PART_W)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_data     (s_data),
    .second_half(second_half),
    .select     (select),
    .op_valid   (op_valid_reg)
);

bind bcpr_fft_dit_lanes bcpr_fft_dit_lanes_cover #(
    .LANES     (LANES),
    .W         (W),
    .HALF      (HALF),
    .TRANSFORMS(TRANSFORMS)
) u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .s_data   (s_data),
    .sum_valid(valid_reg)
);

bind bcpr_fft_inv_twiddle bcpr_fft_inv_twiddle_cover #(
    .LANES     (LANES),
    .W         (W),
    .TRANSFORMS(TRANSFORMS),
    .PROD_W    (PROD_W)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .product_valid(valid_pipe_reg[3])
);
