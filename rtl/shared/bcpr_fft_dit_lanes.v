// Inverse radix-2 stage with its butterflies inside one beat
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_lanes #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer STAGE      = 0,             // 0, 1 or 2, half-span below LANES
    parameter integer TRANSFORMS = 1              // transforms run in lockstep
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [TRANSFORMS*LANES*2*W-1:0] s_data,
    output wire                            m_valid,
    output wire [TRANSFORMS*LANES*2*W-1:0] m_data
);

  localparam integer HALF = 1 << STAGE;
  localparam integer SUM_W = W + 1;
  localparam integer T_W = W + 15;  // exact product by a factor
  localparam integer PAIRS = TRANSFORMS * LANES / 2;
  // Stage 2 takes the W8 factors through the constant product, stages 0 and
  // 1 have none or j.
  localparam integer USE_ROTATE = (STAGE == 2) ? 1 : 0;
  localparam integer LATENCY = (USE_ROTATE != 0) ? 5 : 2;

  reg [LATENCY-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];

  // BUTTERFLIES
  // The second operand at offset i of its half-span takes E(1024 i / HALF):
  // j for odd i at half-span 2, E(256 i) at half-span 4.
  genvar pair;
  genvar part;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      // the lanes of transform t start at point t LANES
      localparam integer OFFSET = pair % HALF;
      localparam integer LO = (pair / HALF) * 2 * HALF + OFFSET;
      localparam integer HI = LO + HALF;

      wire signed [W-1:0] a_re = s_data[2*W*LO+:W];
      wire signed [W-1:0] a_im = s_data[2*W*LO+W+:W];
      wire signed [W-1:0] c_re = s_data[2*W*HI+:W];
      wire signed [W-1:0] c_im = s_data[2*W*HI+W+:W];

      if (USE_ROTATE != 0) begin : g_rotate
        localparam integer FACTOR = 2 * OFFSET;
        localparam [2:0] M = FACTOR[2:0];

        // 2^14 a and the exact product t = c E(256 OFFSET)
        wire signed [T_W-1:0] first_re;
        wire signed [T_W-1:0] first_im;
        wire signed [T_W-1:0] t_re;
        wire signed [T_W-1:0] t_im;

        bcpr_fft_rotate #(
            .V_W    (W),
            .INVERSE(1),
            .P_W    (T_W)
        ) u_first (
            .clk (clk),
            .m   (3'd0),
            .v_re(a_re),
            .v_im(a_im),
            .p_re(first_re),
            .p_im(first_im)
        );

        bcpr_fft_rotate #(
            .V_W    (W),
            .INVERSE(1),
            .P_W    (T_W)
        ) u_second (
            .clk (clk),
            .m   (M),
            .v_re(c_re),
            .v_im(c_im),
            .p_re(t_re),
            .p_im(t_im)
        );

        // Parts 0 and 1 are the low point, 2 and 3 the high one, real first.
        reg signed [T_W:0] sum_reg[0:3];

        always @(posedge clk) begin
          sum_reg[0] <= first_re + t_re;
          sum_reg[1] <= first_im + t_im;
          sum_reg[2] <= first_re - t_re;
          sum_reg[3] <= first_im - t_im;
        end

        for (part = 0; part < 4; part = part + 1) begin : g_part
          localparam integer POINT = (part < 2) ? LO : HI;
          wire [W-1:0] result;
          reg  [W-1:0] out_reg;

          bcpr_fft_round #(
              .IN_W (T_W + 1),
              .SHIFT(15),
              .OUT_W(W)
          ) u_round (
              .value (sum_reg[part]),
              .result(result)
          );

          always @(posedge clk) begin
            out_reg <= result;
          end

          assign m_data[2*W*POINT+W*(part%2)+:W] = out_reg;
        end
      end else begin : g_plain
        localparam integer ROTATE = (HALF == 2 && OFFSET == 1) ? 1 : 0;
        wire signed [SUM_W-1:0] a_re_ext = {a_re[W-1], a_re};
        wire signed [SUM_W-1:0] a_im_ext = {a_im[W-1], a_im};
        wire signed [SUM_W-1:0] c_re_ext = {c_re[W-1], c_re};
        wire signed [SUM_W-1:0] c_im_ext = {c_im[W-1], c_im};
        reg signed  [SUM_W-1:0] sum_reg                      [0:3];

        // a + c and a - c, or a + jc and a - jc with the j folded in
        always @(posedge clk) begin
          if (ROTATE == 0) begin
            sum_reg[0] <= a_re_ext + c_re_ext;
            sum_reg[1] <= a_im_ext + c_im_ext;
            sum_reg[2] <= a_re_ext - c_re_ext;
            sum_reg[3] <= a_im_ext - c_im_ext;
          end else begin
            sum_reg[0] <= a_re_ext - c_im_ext;
            sum_reg[1] <= a_im_ext + c_re_ext;
            sum_reg[2] <= a_re_ext + c_im_ext;
            sum_reg[3] <= a_im_ext - c_re_ext;
          end
        end

        for (part = 0; part < 4; part = part + 1) begin : g_part
          localparam integer POINT = (part < 2) ? LO : HI;
          wire [W-1:0] result;
          reg  [W-1:0] out_reg;

          bcpr_fft_round #(
              .IN_W (SUM_W),
              .SHIFT(1),
              .OUT_W(W)
          ) u_round (
              .value (sum_reg[part]),
              .result(result)
          );

          always @(posedge clk) begin
            out_reg <= result;
          end

          assign m_data[2*W*POINT+W*(part%2)+:W] = out_reg;
        end
      end
    end
  endgenerate

endmodule
