// Elastic radix-2 decimation-in-time inverse stage with delay feedback
`include "bcpr_defines.vh"

module bcpr_fft_dit_stage #(
    parameter integer LANES = 4,
    parameter integer W     = `BCPR_IFFT_W,
    parameter integer STAGE = 10
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire [LANES*2*W-1:0] s_data,
    output reg                  m_valid,
    output wire [LANES*2*W-1:0] m_data,
    output reg                  m_first,
    output reg                  m_last
);

  localparam integer HALF = 1 << STAGE;
  localparam integer HALF_BEATS = HALF / LANES;
  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer INDEX_W = (HALF_BEATS > 1) ? $clog2(HALF_BEATS) : 1;
  localparam integer BLOCK_BEATS = `BCPR_NFFT / LANES;
  localparam integer BEAT_W = $clog2(BLOCK_BEATS);
  localparam integer HALF_MASK_INT = HALF_BEATS - 1;
  localparam [BEAT_W-1:0] HALF_MASK = HALF_MASK_INT[BEAT_W-1:0];
  localparam integer TW_W = `BCPR_TW_W;
  localparam integer ADDR_W = `BCPR_LOG2_NFFT;
  localparam integer TW_SHIFT = `BCPR_LOG2_NFFT - 1 - STAGE;  // E(i 1024 / h)
  localparam integer UNIT_SHIFT = TW_W - 2;  // E(0) = 2^14
  localparam integer PROD_W = W + TW_W + 1;
  // |t| < 2^(W+14), so 2^14 a +- t fits in W + 16 bits
  localparam integer SUM_W = W + TW_W;
  // kept bits of a sum: everything above bit 14, the guard bit and a sticky bit
  localparam integer PART_W = SUM_W - UNIT_SHIFT + 1;
  localparam integer ENTRY_W = 2 * PART_W;
  localparam integer MUL_LAT = 3;  // operand register and two multiplier stages
  localparam integer LANES_INT = LANES;
  localparam [ADDR_W-1:0] LANES_ADDR = LANES_INT[ADDR_W-1:0];

  // SECOND-OPERAND TWIDDLES
  reg [BEAT_W-1:0] in_beat_reg;
  // The twiddle select uses the beat position alone, because an operand
  // without a valid beat is dropped.
  wire in_second = in_beat_reg[HALF_BIT];
  wire [BEAT_W-1:0] in_offset = in_beat_reg & HALF_MASK;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_beat_reg <= {BEAT_W{1'b0}};
    end else if (s_valid) begin
      in_beat_reg <= in_beat_reg + 1'b1;
    end
  end

  reg [MUL_LAT-1:0] ev_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_pipe_reg <= {MUL_LAT{1'b0}};
    end else begin
      ev_pipe_reg <= {ev_pipe_reg[MUL_LAT-2:0], s_valid};
    end
  end

  wire ev_valid = ev_pipe_reg[MUL_LAT-1];

  // SEQUENCING
  wire second_half;
  // DIT twiddles are taken on the input side, so the drain state is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire drain;
  wire [INDEX_W-1:0] drain_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire op_valid;
  wire op_first;
  wire op_last;

  bcpr_fft_sdf_ctrl #(
      .LANES     (LANES),
      .HALF_BEATS(HALF_BEATS)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (ev_valid),
      .second_half(second_half),
      .drain      (drain),
      .drain_index(drain_index),
      .out_valid  (op_valid),
      .out_first  (op_first),
      .out_last   (op_last)
  );

  // MARKER PIPELINE
  reg op_valid_reg;
  reg op_first_reg;
  reg op_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
      op_first_reg <= 1'b0;
      op_last_reg  <= 1'b0;
      m_valid      <= 1'b0;
      m_first      <= 1'b0;
      m_last       <= 1'b0;
    end else begin
      op_valid_reg <= op_valid;
      op_first_reg <= op_first;
      op_last_reg  <= op_last;
      m_valid      <= op_valid_reg;
      m_first      <= op_first_reg;
      m_last       <= op_last_reg;
    end
  end

  // DELAY MEMORY
  // The lanes move in lockstep, so their delay lines share one memory word.
  wire [LANES*ENTRY_W-1:0] delay_push;
  wire [LANES*ENTRY_W-1:0] delay_head;

  bcpr_fft_delay #(
      .WIDTH(LANES * ENTRY_W),
      .DEPTH(HALF_BEATS)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ev_valid),
      .push_data(delay_push),
      .pop      (op_valid),
      .head     (delay_head)
  );

  // LANE DATAPATHS
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // every beat goes through the multiplier, a first operand by E(0)
      reg signed [W-1:0] x_re_reg;
      reg signed [W-1:0] x_im_reg;
      localparam integer LANE_INT = lane;
      localparam [ADDR_W-1:0] LANE_ADDR = LANE_INT[ADDR_W-1:0];
      wire [ADDR_W-1:0] offset_ext = {{(ADDR_W - BEAT_W) {1'b0}}, in_offset};
      wire [ADDR_W-1:0] point = offset_ext * LANES_ADDR + LANE_ADDR;
      wire [ADDR_W-1:0] tw_addr = in_second ? (point << TW_SHIFT) : {ADDR_W{1'b0}};
      wire signed [TW_W-1:0] tw_re;
      wire signed [TW_W-1:0] tw_im;
      // the top product bit is a sign copy, see SUM_W
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] prod_re;
      wire signed [PROD_W-1:0] prod_im;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        x_re_reg <= s_data[2*W*lane+:W];
        x_im_reg <= s_data[2*W*lane+W+:W];
      end

      bcpr_twiddle_rom u_twiddle (
          .clk (clk),
          .addr(tw_addr),
          .wr  (tw_re),
          .wi  (tw_im)
      );

      bcpr_cmul #(
          .A_W   (W),
          .B_W   (TW_W),
          .CONJ_B(1),
          .IN_REG(0)
      ) u_cmul (
          .clk (clk),
          .a_re(x_re_reg),
          .a_im(x_im_reg),
          .b_re(tw_re),
          .b_im(tw_im),
          .p_re(prod_re),
          .p_im(prod_im)
      );

      wire signed [SUM_W-1:0] t_re = prod_re[SUM_W-1:0];
      wire signed [SUM_W-1:0] t_im = prod_im[SUM_W-1:0];
      wire signed [W-1:0] a_re = t_re[UNIT_SHIFT+:W];
      wire signed [W-1:0] a_im = t_im[UNIT_SHIFT+:W];

      // delay memory holds first operands and partly rounded differences
      wire [ENTRY_W-1:0] head = delay_head[ENTRY_W*lane+:ENTRY_W];
      wire signed [PART_W-1:0] head_re = head[0+:PART_W];
      wire signed [PART_W-1:0] head_im = head[PART_W+:PART_W];
      wire signed [SUM_W-1:0] first_re = {
        {(SUM_W - W - UNIT_SHIFT) {head_re[W-1]}}, head_re[W-1:0], {UNIT_SHIFT{1'b0}}
      };
      wire signed [SUM_W-1:0] first_im = {
        {(SUM_W - W - UNIT_SHIFT) {head_im[W-1]}}, head_im[W-1:0], {UNIT_SHIFT{1'b0}}
      };
      // the bits below the guard bit only count through the sticky bit
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] plus_re = first_re + t_re;
      wire signed [SUM_W-1:0] plus_im = first_im + t_im;
      wire signed [SUM_W-1:0] minus_re = first_re - t_re;
      wire signed [SUM_W-1:0] minus_im = first_im - t_im;
      /* verilator lint_on UNUSEDSIGNAL */
      // the low bits of 2^14 a +- t are zero exactly when those of t are
      wire sticky_re = |t_re[UNIT_SHIFT-1:0];
      wire sticky_im = |t_im[UNIT_SHIFT-1:0];
      wire [PART_W-1:0] plus_part_re = {plus_re[SUM_W-1:UNIT_SHIFT], sticky_re};
      wire [PART_W-1:0] plus_part_im = {plus_im[SUM_W-1:UNIT_SHIFT], sticky_im};
      wire [PART_W-1:0] minus_part_re = {minus_re[SUM_W-1:UNIT_SHIFT], sticky_re};
      wire [PART_W-1:0] minus_part_im = {minus_im[SUM_W-1:UNIT_SHIFT], sticky_im};
      wire [PART_W-1:0] a_ext_re = {{(PART_W - W) {a_re[W-1]}}, a_re};
      wire [PART_W-1:0] a_ext_im = {{(PART_W - W) {a_im[W-1]}}, a_im};
      assign delay_push[ENTRY_W*lane+:ENTRY_W] = second_half ? {minus_part_im, minus_part_re} : {a_ext_im, a_ext_re};
      wire [ENTRY_W-1:0] op_next = second_half ? {plus_part_im, plus_part_re} : head;

      // rounding and saturation
      reg [ENTRY_W-1:0] op_reg;
      wire signed [W-1:0] out_re;
      wire signed [W-1:0] out_im;
      reg signed [W-1:0] out_re_reg;
      reg signed [W-1:0] out_im_reg;

      always @(posedge clk) begin
        op_reg <= op_next;
      end

      bcpr_fft_round #(
          .IN_W (PART_W),
          .SHIFT(2),
          .OUT_W(W)
      ) u_round_re (
          .value (op_reg[0+:PART_W]),
          .result(out_re)
      );

      bcpr_fft_round #(
          .IN_W (PART_W),
          .SHIFT(2),
          .OUT_W(W)
      ) u_round_im (
          .value (op_reg[PART_W+:PART_W]),
          .result(out_im)
      );

      always @(posedge clk) begin
        out_re_reg <= out_re;
        out_im_reg <= out_im;
      end

      assign m_data[2*W*lane+:2*W] = {out_im_reg, out_re_reg};
    end
  endgenerate

endmodule
