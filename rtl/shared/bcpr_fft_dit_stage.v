// Elastic inverse radix-2 delay-feedback stage, factor 1 or j
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_stage #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer STAGE      = 4,
    parameter integer ROTATE     = 0,             // 1: j on second operands with bit STAGE - 1 set
    parameter integer TRANSFORMS = 1              // transforms run in lockstep
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [TRANSFORMS*LANES*2*W-1:0] s_data,
    output wire                            m_valid,
    output wire [TRANSFORMS*LANES*2*W-1:0] m_data
);

  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer HALF_BEATS = (1 << STAGE) / LANES;
  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer SUM_W = W + 1;
  localparam integer ENTRY_W = 2 * SUM_W;
  localparam integer PATHS = TRANSFORMS * LANES;

  // SEQUENCING
  wire second_half;
  wire upper;  // top bit of the beat within the half-span
  wire take;

  bcpr_fft_dit_ctrl #(
      .HALF_BEATS(HALF_BEATS),
      .OFFSET_W  (1)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (s_valid),
      .second_half(second_half),
      .offset     (upper),
      .take       (take)
  );

  reg op_valid_reg;
  reg m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
      m_valid_reg  <= 1'b0;
    end else begin
      op_valid_reg <= take;
      m_valid_reg  <= op_valid_reg;
    end
  end

  assign m_valid = m_valid_reg;

  // DELAY MEMORY
  // First operands wait here for their pair, then the differences for their
  // turn. Every lane of every transform shares one memory word.
  wire [PATHS*ENTRY_W-1:0] delay_push;
  wire [PATHS*ENTRY_W-1:0] delay_head;

  bcpr_fft_delay #(
      .WIDTH(PATHS * ENTRY_W),
      .DEPTH(HALF_BEATS)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s_valid),
      .push_data(delay_push),
      .pop      (take),
      .head     (delay_head)
  );

  // LANE DATAPATHS
  // Path t LANES + l is lane l of transform t.
  genvar path;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      // Bit STAGE - 1 of the second operand's position is the top bit of its
      // beat within the half-span, or the top lane bit when the half-span is
      // one beat.
      localparam integer LANE = path % LANES;
      localparam integer LANE_HIGH = (2 * LANE) >> LANE_BITS;
      wire upper_bit = (HALF_BIT > 0) ? upper : (LANE_HIGH != 0);
      wire rotate = (ROTATE != 0) && upper_bit;

      wire signed [W-1:0] in_re = s_data[2*W*path+:W];
      wire signed [W-1:0] in_im = s_data[2*W*path+W+:W];
      wire [ENTRY_W-1:0] head = delay_head[ENTRY_W*path+:ENTRY_W];
      wire signed [SUM_W-1:0] first_re = head[0+:SUM_W];
      wire signed [SUM_W-1:0] first_im = head[SUM_W+:SUM_W];
      wire signed [SUM_W-1:0] in_re_ext = {in_re[W-1], in_re};
      wire signed [SUM_W-1:0] in_im_ext = {in_im[W-1], in_im};

      // butterfly, a + c and a - c or a + jc and a - jc
      // The product by j is folded into the add and subtract, so the most
      // negative code of c is never negated on its own.
      wire signed [SUM_W-1:0] cross_re = rotate ? in_im_ext : in_re_ext;
      wire signed [SUM_W-1:0] cross_im = rotate ? in_re_ext : in_im_ext;
      wire signed [SUM_W-1:0] plus_re = rotate ? first_re - cross_re : first_re + cross_re;
      wire signed [SUM_W-1:0] plus_im = first_im + cross_im;
      wire signed [SUM_W-1:0] minus_re = rotate ? first_re + cross_re : first_re - cross_re;
      wire signed [SUM_W-1:0] minus_im = first_im - cross_im;

      assign delay_push[ENTRY_W*path+:ENTRY_W] = second_half ? {minus_im, minus_re} :
          {in_im_ext, in_re_ext};
      wire [ENTRY_W-1:0] op_next = second_half ? {plus_im, plus_re} : head;

      // rounding and saturation
      reg  [ENTRY_W-1:0] op_reg;
      wire [      W-1:0] out_re;
      wire [      W-1:0] out_im;
      reg  [      W-1:0] out_re_reg;
      reg  [      W-1:0] out_im_reg;

      always @(posedge clk) begin
        op_reg <= op_next;
      end

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_re (
          .value (op_reg[0+:SUM_W]),
          .result(out_re)
      );

      bcpr_fft_round #(
          .IN_W (SUM_W),
          .SHIFT(1),
          .OUT_W(W)
      ) u_round_im (
          .value (op_reg[SUM_W+:SUM_W]),
          .result(out_im)
      );

      always @(posedge clk) begin
        out_re_reg <= out_re;
        out_im_reg <= out_im;
      end

      assign m_data[2*W*path+:2*W] = {out_im_reg, out_re_reg};
    end
  endgenerate

endmodule
