// Elastic radix-2 decimation-in-frequency stage with delay feedback
`include "bcpr_defines.vh"

module bcpr_fft_dif_stage #(
    parameter integer LANES = 4,
    parameter integer W     = `BCPR_FFT_W,
    parameter integer STAGE = 0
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

  localparam integer HALF = (`BCPR_NFFT / 2) >> STAGE;
  localparam integer HALF_BEATS = HALF / LANES;
  localparam integer INDEX_W = (HALF_BEATS > 1) ? $clog2(HALF_BEATS) : 1;
  localparam integer DIFF_W = W + 1;
  localparam integer ENTRY_W = 2 * DIFF_W;
  localparam integer TW_W = `BCPR_TW_W;
  localparam integer PROD_W = DIFF_W + TW_W + 1;
  localparam integer ADDR_W = `BCPR_LOG2_NFFT;
  localparam integer MUL_LAT = 2;
  localparam integer LANES_INT = LANES;
  localparam [ADDR_W-1:0] LANES_ADDR = LANES_INT[ADDR_W-1:0];

  // SEQUENCING
  wire               second_half;
  wire               drain;
  wire [INDEX_W-1:0] drain_index;
  wire               op_valid;
  wire               op_first;
  wire               op_last;

  bcpr_fft_sdf_ctrl #(
      .LANES     (LANES),
      .HALF_BEATS(HALF_BEATS)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (s_valid),
      .second_half(second_half),
      .drain      (drain),
      .drain_index(drain_index),
      .out_valid  (op_valid),
      .out_first  (op_first),
      .out_last   (op_last)
  );

  // MARKER PIPELINE
  // The butterfly operand register, the two multiplier stages and the
  // rounding register each take one cycle.
  reg [MUL_LAT:0] valid_pipe_reg;
  reg [MUL_LAT:0] first_pipe_reg;
  reg [MUL_LAT:0] last_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {(MUL_LAT + 1) {1'b0}};
      first_pipe_reg <= {(MUL_LAT + 1) {1'b0}};
      last_pipe_reg  <= {(MUL_LAT + 1) {1'b0}};
      m_valid        <= 1'b0;
      m_first        <= 1'b0;
      m_last         <= 1'b0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[MUL_LAT-1:0], op_valid};
      first_pipe_reg <= {first_pipe_reg[MUL_LAT-1:0], op_first};
      last_pipe_reg  <= {last_pipe_reg[MUL_LAT-1:0], op_last};
      m_valid        <= valid_pipe_reg[MUL_LAT];
      m_first        <= first_pipe_reg[MUL_LAT];
      m_last         <= last_pipe_reg[MUL_LAT];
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
      .push     (s_valid),
      .push_data(delay_push),
      .pop      (op_valid),
      .head     (delay_head)
  );

  // LANE DATAPATHS
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [W-1:0] in_re = s_data[2*W*lane+:W];
      wire signed [W-1:0] in_im = s_data[2*W*lane+W+:W];
      wire signed [DIFF_W-1:0] x_re = {in_re[W-1], in_re};
      wire signed [DIFF_W-1:0] x_im = {in_im[W-1], in_im};

      // delay memory holds first operands and raw differences
      wire [ENTRY_W-1:0] head = delay_head[ENTRY_W*lane+:ENTRY_W];
      wire signed [DIFF_W-1:0] head_re = head[0+:DIFF_W];
      wire signed [DIFF_W-1:0] head_im = head[DIFF_W+:DIFF_W];
      wire signed [DIFF_W-1:0] sum_re = head_re + x_re;
      wire signed [DIFF_W-1:0] sum_im = head_im + x_im;
      wire signed [DIFF_W-1:0] diff_re = head_re - x_re;
      wire signed [DIFF_W-1:0] diff_im = head_im - x_im;
      assign delay_push[ENTRY_W*lane+:ENTRY_W] = second_half ? {diff_im, diff_re} : {x_im, x_re};

      // butterfly output operand
      // A sum is multiplied by W(0) = 16384, which gives exactly rne((a + c) / 2)
      // after the shared rounding, so sums and differences share one datapath.
      // The selects use registered state only: a drain never falls in the
      // second half of a group, and an operand without a valid beat is dropped.
      reg signed [DIFF_W-1:0] op_re_reg;
      reg signed [DIFF_W-1:0] op_im_reg;

      always @(posedge clk) begin
        op_re_reg <= second_half ? sum_re : head_re;
        op_im_reg <= second_half ? sum_im : head_im;
      end

      // twiddle W(i 2^s) for the difference of point i
      localparam integer LANE_INT = lane;
      localparam [ADDR_W-1:0] LANE_ADDR = LANE_INT[ADDR_W-1:0];
      wire [ADDR_W-1:0] index_ext = {{(ADDR_W - INDEX_W) {1'b0}}, drain_index};
      wire [ADDR_W-1:0] point = index_ext * LANES_ADDR + LANE_ADDR;
      wire [ADDR_W-1:0] tw_addr = drain ? (point << STAGE) : {ADDR_W{1'b0}};
      wire signed [TW_W-1:0] tw_re;
      wire signed [TW_W-1:0] tw_im;

      bcpr_twiddle_rom u_twiddle (
          .clk (clk),
          .addr(tw_addr),
          .wr  (tw_re),
          .wi  (tw_im)
      );

      wire signed [PROD_W-1:0] prod_re;
      wire signed [PROD_W-1:0] prod_im;

      bcpr_cmul #(
          .A_W   (DIFF_W),
          .B_W   (TW_W),
          .CONJ_B(0),
          .IN_REG(0)
      ) u_cmul (
          .clk (clk),
          .a_re(op_re_reg),
          .a_im(op_im_reg),
          .b_re(tw_re),
          .b_im(tw_im),
          .p_re(prod_re),
          .p_im(prod_im)
      );

      // rounding and saturation
      wire signed [W-1:0] out_re;
      wire signed [W-1:0] out_im;
      reg signed  [W-1:0] out_re_reg;
      reg signed  [W-1:0] out_im_reg;

      bcpr_fft_round #(
          .IN_W (PROD_W),
          .SHIFT(15),
          .OUT_W(W)
      ) u_round_re (
          .value (prod_re),
          .result(out_re)
      );

      bcpr_fft_round #(
          .IN_W (PROD_W),
          .SHIFT(15),
          .OUT_W(W)
      ) u_round_im (
          .value (prod_im),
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
