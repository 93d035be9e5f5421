// General twiddle of one forward FFT lane, then rounding
`include "bcpr_shared_defines.vh"

module bcpr_fft_dif_twiddle #(
    parameter integer LANES = 4,
    parameter integer LANE  = 0,
    parameter integer W     = `BCPR_FFT_W,
    parameter integer GROUP = 0             // first stage of the radix-2^4 group
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                advance,    // an operand enters this cycle
    input  wire                restart,    // the next operand starts a new half-span
    input  wire        [  3:0] k,          // k1 + 2 k2 + 4 k3 + 8 k4 of this operand
    input  wire        [  3:0] k_next,     // and of the next one
    input  wire signed [  W:0] v_re,       // exact butterfly output
    input  wire signed [  W:0] v_im,
    output wire signed [W-1:0] result_re,
    output wire signed [W-1:0] result_im
);

  localparam integer V_W = W + 1;
  localparam integer TW_W = `BCPR_TW_W;
  localparam integer ADDR_W = 11;  // the table is always 2,048 points
  localparam integer ADDR_SHIFT = GROUP + ADDR_W - `BCPR_LOG2_NFFT;
  localparam integer PROD_W = V_W + TW_W + 1;
  localparam integer LANES_INT = LANES;
  localparam integer LANE_INT = LANE;
  localparam [ADDR_W-1:0] LANES_ADDR = LANES_INT[ADDR_W-1:0];
  localparam [ADDR_W-1:0] LANE_ADDR = LANE_INT[ADDR_W-1:0];

  // TWIDDLE ADDRESS
  // q = n5 (k1 + 2 k2 + 4 k3 + 8 k4) 2^GROUP grows by LANES k 2^GROUP per
  // beat of a half-span and restarts at LANE k 2^GROUP, so no product of two
  // counters is needed.
  wire [ADDR_W-1:0] k_ext = {{(ADDR_W - 4) {1'b0}}, k};
  wire [ADDR_W-1:0] k_next_ext = {{(ADDR_W - 4) {1'b0}}, k_next};
  reg  [ADDR_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= {ADDR_W{1'b0}};
    end else if (advance) begin
      if (restart) begin
        addr_reg <= (k_next_ext * LANE_ADDR) << ADDR_SHIFT;
      end else begin
        addr_reg <= addr_reg + ((k_ext * LANES_ADDR) << ADDR_SHIFT);
      end
    end
  end

  // The table registers its output, which meets the operand register.
  wire signed [TW_W-1:0] w_re;
  // The three-multiplication product reads the real part and the two sums only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TW_W-1:0] w_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TW_W-1:0] w_sum;
  wire signed [TW_W-1:0] w_dif;

  bcpr_twiddle_rom u_twiddle (
      .clk (clk),
      .addr(addr_reg),
      .wr  (w_re),
      .wi  (w_im),
      .ws  (w_sum),
      .wd  (w_dif)
  );

  // PRODUCT
  wire signed [PROD_W-1:0] prod_re;
  wire signed [PROD_W-1:0] prod_im;

  bcpr_cmul3 #(
      .A_W   (V_W),
      .B_W   (TW_W),
      .IN_REG(0)
  ) u_cmul (
      .clk  (clk),
      .a_re (v_re),
      .a_im (v_im),
      .b_re (w_re),
      .b_sum({w_sum[TW_W-1], w_sum}),
      .b_dif({w_dif[TW_W-1], w_dif}),
      .p_re (prod_re),
      .p_im (prod_im)
  );

  // ROUNDING AND SATURATION
  wire signed [W-1:0] round_re;
  wire signed [W-1:0] round_im;

  bcpr_fft_round #(
      .IN_W (PROD_W),
      .SHIFT(15),
      .OUT_W(W)
  ) u_round_re (
      .value (prod_re),
      .result(round_re)
  );

  bcpr_fft_round #(
      .IN_W (PROD_W),
      .SHIFT(15),
      .OUT_W(W)
  ) u_round_im (
      .value (prod_im),
      .result(round_im)
  );

  reg signed [W-1:0] result_re_reg;
  reg signed [W-1:0] result_im_reg;

  always @(posedge clk) begin
    result_re_reg <= round_re;
    result_im_reg <= round_im;
  end

  assign result_re = result_re_reg;
  assign result_im = result_im_reg;

endmodule
