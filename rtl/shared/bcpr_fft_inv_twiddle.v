// General twiddle of the inverse FFT between two radix-2^4 groups
`include "bcpr_shared_defines.vh"

module bcpr_fft_inv_twiddle #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer GROUP      = 4,             // first stage of the group that follows
    parameter integer DIGITS     = 4,             // stages in that group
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
  localparam integer BEAT_W = `BCPR_LOG2_NFFT - LANE_BITS;
  localparam integer ADDR_W = `BCPR_LOG2_NFFT;
  localparam integer TW_W = `BCPR_TW_W;
  localparam integer UNIT_SHIFT = TW_W - 2;  // 1.0 = 2^14
  localparam integer PROD_W = W + TW_W + 1;
  // q = n k 2,048 / 2^(GROUP + DIGITS)
  localparam integer STEP_SHIFT = `BCPR_LOG2_NFFT - GROUP - DIGITS;
  localparam integer LOW_W = GROUP - LANE_BITS;  // beat bits of n
  localparam integer K_BIT = GROUP - LANE_BITS;  // beat bit of d0
  localparam integer PIPE = 4;  // operand, pre-add, products and post-add, then rounding

  // POSITION
  // beat_reg is the beat about to arrive. Within a run of 2^GROUP points the
  // reversed digit k (8 d0 + 4 d1 + 2 d2 + d3, or 4 d0 + 2 d1 + d2) is fixed
  // and q grows by k per point.
  reg  [BEAT_W-1:0] beat_reg;
  wire [BEAT_W-1:0] beat_next = beat_reg + 1'b1;
  wire [DIGITS-1:0] k_now;
  wire [DIGITS-1:0] k_next;
  wire              run_next;

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      assign k_now[DIGITS-1-digit]  = beat_reg[K_BIT+digit];
      assign k_next[DIGITS-1-digit] = beat_next[K_BIT+digit];
    end

    if (LOW_W > 0) begin : g_runs
      assign run_next = (beat_next[LOW_W-1:0] == {LOW_W{1'b0}});
    end else begin : g_single_beat_runs
      assign run_next = 1'b1;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else if (s_valid) begin
      beat_reg <= beat_next;
    end
  end

  reg [PIPE-1:0] valid_pipe_reg;
  reg            m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {PIPE{1'b0}};
      m_valid_reg    <= 1'b0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[PIPE-2:0], s_valid};
      m_valid_reg    <= valid_pipe_reg[PIPE-1];
    end
  end

  assign m_valid = m_valid_reg;

  // LANE DATAPATHS
  genvar lane;
  genvar transform;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // ROM ADDRESS
      // The ROM is read at -q, because the rounded table gives E(q) = W(-q)
      // exactly, so that its sums serve the conjugate with no negation.
      localparam integer LANE_INT = lane;
      wire [ADDR_W-1:0] k_wide = {{(ADDR_W - DIGITS) {1'b0}}, k_next};
      wire [ADDR_W-1:0] lane_k = ((LANE_INT % 2) != 0 ? k_wide : {ADDR_W{1'b0}}) +
          (((LANE_INT / 2) % 2) != 0 ? (k_wide << 1) : {ADDR_W{1'b0}}) +
          ((LANE_INT / 4) != 0 ? (k_wide << 2) : {ADDR_W{1'b0}});
      wire [ADDR_W-1:0] step = {{(ADDR_W - DIGITS) {1'b0}}, k_now} << (STEP_SHIFT + LANE_BITS);
      reg [ADDR_W-1:0] addr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          addr_reg <= {ADDR_W{1'b0}};
        end else if (s_valid) begin
          addr_reg <= run_next ? {ADDR_W{1'b0}} - (lane_k << STEP_SHIFT) : addr_reg - step;
        end
      end

      // TWIDDLE
      wire signed [TW_W-1:0] tw_re;
      // The three-multiplication product reads only the real part and the sums.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [TW_W-1:0] tw_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [TW_W-1:0] tw_sum;
      wire signed [TW_W-1:0] tw_dif;

      bcpr_twiddle_rom u_rom (
          .clk (clk),
          .addr(addr_reg),
          .wr  (tw_re),
          .wi  (tw_im),
          .ws  (tw_sum),
          .wd  (tw_dif)
      );

      // One ROM serves this lane of every transform.
      for (transform = 0; transform < TRANSFORMS; transform = transform + 1) begin : g_transform
        localparam integer PATH = transform * LANES + lane;
        reg signed [W-1:0] x_re_reg;
        reg signed [W-1:0] x_im_reg;

        always @(posedge clk) begin
          x_re_reg <= s_data[2*W*PATH+:W];
          x_im_reg <= s_data[2*W*PATH+W+:W];
        end

        // PRODUCT
        wire signed [PROD_W-1:0] prod_re;
        wire signed [PROD_W-1:0] prod_im;

        bcpr_cmul3 #(
            .A_W   (W),
            .B_W   (TW_W),
            .IN_REG(0),
            .P_W   (PROD_W)
        ) u_cmul (
            .clk  (clk),
            .a_re (x_re_reg),
            .a_im (x_im_reg),
            .b_re (tw_re),
            .b_sum({tw_sum[TW_W-1], tw_sum}),
            .b_dif({tw_dif[TW_W-1], tw_dif}),
            .p_re (prod_re),
            .p_im (prod_im)
        );

        // ROUNDING BY 2^14 AND SATURATION
        wire [W-1:0] out_re;
        wire [W-1:0] out_im;
        reg  [W-1:0] out_re_reg;
        reg  [W-1:0] out_im_reg;

        bcpr_fft_round #(
            .IN_W (PROD_W),
            .SHIFT(UNIT_SHIFT),
            .OUT_W(W)
        ) u_round_re (
            .value (prod_re),
            .result(out_re)
        );

        bcpr_fft_round #(
            .IN_W (PROD_W),
            .SHIFT(UNIT_SHIFT),
            .OUT_W(W)
        ) u_round_im (
            .value (prod_im),
            .result(out_im)
        );

        always @(posedge clk) begin
          out_re_reg <= out_re;
          out_im_reg <= out_im;
        end

        assign m_data[2*W*PATH+:2*W] = {out_im_reg, out_re_reg};
      end
    end
  endgenerate

endmodule
