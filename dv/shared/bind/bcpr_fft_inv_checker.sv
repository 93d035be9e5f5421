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

// COVER POINTS
// The counters, quadrant and tie covers are those of the forward checker.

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
    input logic                            op_valid
);

  localparam integer PATHS = TRANSFORMS * LANES;
  localparam integer SUM_W = W + 1;

  logic [PATHS*2*SUM_W-1:0] rounding;
  logic [PATHS-1:0] rotated;

  genvar path;
  generate
    for (path = 0; path < PATHS; path++) begin : g_path
      assign rounding[2*SUM_W*path+:2*SUM_W] = bcpr_fft_dit_stage.g_path[path].op_reg;
      assign rotated[path] = s_valid && second_half && bcpr_fft_dit_stage.g_path[path].rotate;
    end
    if (ROTATE != 0) begin : g_rotate
      bcpr_fft_quadrant_cover #(
          .NAME ("j"),
          .W    (W),
          .PATHS(PATHS)
      ) u_j (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path(rotated),
          .operand (s_data)
      );
    end
  endgenerate

  bcpr_fft_tie_cover #(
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

// W8 and W16 stages: each factor by quadrant, the most negative code under
// any factor, and the ties
module bcpr_fft_dit_rotate_cover #(
    parameter integer LANES      = 4,
    parameter integer W          = 24,
    parameter integer DIGITS     = 2,
    parameter integer TRANSFORMS = 1,
    parameter integer PART_W     = 27
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_valid,
    input logic [TRANSFORMS*LANES*2*W-1:0] s_data,
    input logic                            second_half,
    input logic                            op_valid
);

  localparam integer PATHS = TRANSFORMS * LANES;

  logic [PATHS*2*PART_W-1:0] rounding;
  logic [PATHS-1:0] with_factor[8];
  logic [PATHS-1:0] rotated;

  genvar path;
  genvar factor;
  generate
    for (path = 0; path < PATHS; path++) begin : g_path
      wire [2:0] m = bcpr_fft_dit_rotate.g_path[path].m;
      assign rounding[2*PART_W*path+:PART_W] = bcpr_fft_dit_rotate.g_path[path].g_part[0].op_reg;
      assign rounding[2*PART_W*path+PART_W+:PART_W] =
          bcpr_fft_dit_rotate.g_path[path].g_part[1].op_reg;
      assign rotated[path] = s_valid && second_half && (m != 3'd0);
      for (factor = 0; factor < 8; factor++) begin : g_factor
        assign with_factor[factor][path] = s_valid && second_half && (m == factor);
      end
    end
    // m = 2, 4, 6 for W8 (E(256), j, E(768)), 1 to 7 for W16
    for (factor = 1; factor < 8; factor++) begin : g_factor
      if (DIGITS == 3 || factor % 2 == 0) begin : g_used
        bcpr_fft_quadrant_cover #(
            .NAME         ($sformatf("m%0d", factor)),
            .W            (W),
            .PATHS        (PATHS),
            .MOST_NEGATIVE(0)
        ) u_factor (
            .clk     (clk),
            .rst_n   (rst_n),
            .use_path(with_factor[factor]),
            .operand (s_data)
        );
      end
    end
  endgenerate

  bcpr_fft_quadrant_cover #(
      .NAME ("rotated"),
      .W    (W),
      .PATHS(PATHS)
  ) u_rotated (
      .clk     (clk),
      .rst_n   (rst_n),
      .use_path(rotated),
      .operand (s_data)
  );

  bcpr_fft_tie_cover #(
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

// the j of stage 1 and the W8 factors of stage 2 inside a beat, counted as
// in the delay-feedback stages, and the ties of every stage inside a beat
module bcpr_fft_dit_lanes_cover #(
    parameter integer LANES      = 4,
    parameter integer W          = 24,
    parameter integer STAGE      = 0,
    parameter integer TRANSFORMS = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_valid,
    input logic [TRANSFORMS*LANES*2*W-1:0] s_data,
    input logic [                     4:0] valid_pipe
);

  localparam integer HALF = 1 << STAGE;
  localparam integer PAIRS = TRANSFORMS * LANES / 2;
  localparam integer SUM_W = (STAGE == 2) ? W + 16 : W + 1;

  logic [PAIRS*4*SUM_W-1:0] rounding;
  logic [PAIRS-1:0] with_factor[8];
  logic [PAIRS-1:0] rotated;
  logic [PAIRS*2*W-1:0] second;

  genvar pair;
  genvar part;
  genvar factor;
  generate
    for (pair = 0; pair < PAIRS; pair++) begin : g_pair
      localparam integer OFFSET = pair % HALF;
      localparam integer HI = (pair / HALF) * 2 * HALF + OFFSET + HALF;
      // second operand at offset i takes E(1024 i / HALF)
      localparam integer FACTOR = 8 * OFFSET / HALF;
      assign second[2*W*pair+:2*W] = s_data[2*W*HI+:2*W];
      assign rotated[pair] = s_valid && (FACTOR != 0);
      for (factor = 0; factor < 8; factor++) begin : g_factor
        assign with_factor[factor][pair] = s_valid && (FACTOR == factor);
      end
      for (part = 0; part < 4; part++) begin : g_part
        if (STAGE == 2) begin : g_rotate
          assign rounding[SUM_W*(4*pair+part)+:SUM_W] =
              bcpr_fft_dit_lanes.g_pair[pair].g_rotate.sum_reg[part];
        end else begin : g_plain
          assign rounding[SUM_W*(4*pair+part)+:SUM_W] =
              bcpr_fft_dit_lanes.g_pair[pair].g_plain.sum_reg[part];
        end
      end
    end
    if (STAGE == 1) begin : g_j
      bcpr_fft_quadrant_cover #(
          .NAME ("j"),
          .W    (W),
          .PATHS(PAIRS)
      ) u_j (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path(rotated),
          .operand (second)
      );
    end
    if (STAGE == 2) begin : g_w8
      for (factor = 2; factor < 8; factor += 2) begin : g_factor
        bcpr_fft_quadrant_cover #(
            .NAME         ($sformatf("m%0d", factor)),
            .W            (W),
            .PATHS        (PAIRS),
            .MOST_NEGATIVE(0)
        ) u_factor (
            .clk     (clk),
            .rst_n   (rst_n),
            .use_path(with_factor[factor]),
            .operand (second)
        );
      end

      bcpr_fft_quadrant_cover #(
          .NAME ("rotated"),
          .W    (W),
          .PATHS(PAIRS)
      ) u_rotated (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path(rotated),
          .operand (second)
      );
    end
  endgenerate

  bcpr_fft_tie_cover #(
      .IN_W  (SUM_W),
      .COUNT (4 * PAIRS),
      .GUARD ((STAGE == 2) ? 14 : 0),
      .STICKY((STAGE == 2) ? 13 : -1)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid ((STAGE == 2) ? valid_pipe[3] : valid_pipe[0]),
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

  bcpr_fft_tie_cover #(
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
    .op_valid   (op_valid_reg)
);

bind bcpr_fft_dit_rotate bcpr_fft_dit_rotate_cover #(
    .LANES     (LANES),
    .W         (W),
    .DIGITS    (DIGITS),
    .TRANSFORMS(TRANSFORMS),
    .PART_W    (PART_W)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_data     (s_data),
    .second_half(second_half),
    .op_valid   (op_valid_reg)
);

bind bcpr_fft_dit_lanes bcpr_fft_dit_lanes_cover #(
    .LANES     (LANES),
    .W         (W),
    .STAGE     (STAGE),
    .TRANSFORMS(TRANSFORMS)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_data    (s_data),
    .valid_pipe(5'(valid_pipe_reg))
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
