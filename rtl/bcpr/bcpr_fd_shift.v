// Linear phase applied to the MIMO outputs of a bin
`include "bcpr_defines.vh"

module bcpr_fd_shift #(
    parameter integer OUTS = 4  // output subcarriers per cycle
) (
    input wire clk,

    input wire [10:0] index,  // k m modulo 2,048, two cycles ahead of t

    input  wire [OUTS*2*`BCPR_IFFT_W-1:0] t,
    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t_shift  // five cycles after t
);

  localparam integer TW = `BCPR_IFFT_W;
  localparam integer TSUM_W = TW + 1;
  localparam integer EW = `BCPR_TW_W;
  localparam integer LOW_W = 12;  // unsigned low part of a t operand
  localparam integer SUM_W = TW + EW + 1;
  localparam integer REAL_TERMS = 5;  // four partial products and a constant
  localparam integer IMAG_TERMS = 4;
  localparam [SUM_W-1:0] NEGATE_CARRY = 2;  // the +1 of two inverted terms
  localparam integer PHASE_W = 9;

  // Partial product widths, t part times e part
  localparam integer LOW_PRODUCT_W = LOW_W + 1 + EW;
  localparam integer K1_HIGH_W = TSUM_W - LOW_W + EW;
  localparam integer K23_HIGH_W = TW - LOW_W + EW;

  // TWIDDLE INDEX
  reg [PHASE_W-1:0] phase_reg;
  reg [1:0] quadrant_index_reg;

  always @(posedge clk) begin
    phase_reg          <= index[PHASE_W-1:0];
    quadrant_index_reg <= index[10:PHASE_W];
  end

  // QUARTER-WAVE READ
  // The twiddle ROM is read in quadrant 3, where it gives sin, cos, cos + sin
  // and cos - sin of the phase without negation, and the quadrant is folded
  // in after its register. This keeps the negation off the table path.
  wire signed [EW-1:0] sine;
  wire signed [EW-1:0] cosine;
  wire signed [EW-1:0] sine_cosine_sum;
  wire signed [EW-1:0] cosine_sine_dif;
  reg         [   1:0] quadrant_rom_reg;

  bcpr_twiddle_rom u_twiddle (
      .clk (clk),
      .addr({2'd3, phase_reg}),
      .wr  (sine),
      .wi  (cosine),
      .ws  (sine_cosine_sum),
      .wd  (cosine_sine_dif)
  );

  always @(posedge clk) begin
    quadrant_rom_reg <= quadrant_index_reg;
  end

  // QUADRANT FOLDING
  // E = (cos, sin) of the angle, with its sum e_re + e_im and difference
  // e_im - e_re, all from the quantized quarter-wave values.
  reg signed [EW-1:0] e_real;
  reg signed [EW-1:0] e_sum;
  reg signed [EW-1:0] e_dif;

  always @(*) begin
    case (quadrant_rom_reg)
      2'd0: begin
        e_real = cosine;
        e_sum  = sine_cosine_sum;
        e_dif  = -cosine_sine_dif;
      end
      2'd1: begin
        e_real = -sine;
        e_sum  = cosine_sine_dif;
        e_dif  = sine_cosine_sum;
      end
      2'd2: begin
        e_real = -cosine;
        e_sum  = -sine_cosine_sum;
        e_dif  = cosine_sine_dif;
      end
      default: begin
        e_real = sine;
        e_sum  = -cosine_sine_dif;
        e_dif  = -sine_cosine_sum;
      end
    endcase
  end

  genvar out_index;
  generate
    for (out_index = 0; out_index < OUTS; out_index = out_index + 1) begin : g_out
      // PRE-ADD
      // p_re = e_re (t_re + t_im) - t_im (e_re + e_im)
      // p_im = e_re (t_re + t_im) + t_re (e_im - e_re)
      // Each partial product reads its own copy of e, which takes the fanout
      // of an e register from about 30 loads to about 15. The keep attribute
      // stops synthesis from merging the copies.
      wire signed [TW-1:0] t_real = t[2*TW*out_index+:TW];
      wire signed [TW-1:0] t_imag = t[2*TW*out_index+TW+:TW];
      wire signed [TSUM_W-1:0] t_real_wide = {t_real[TW-1], t_real};
      wire signed [TSUM_W-1:0] t_imag_wide = {t_imag[TW-1], t_imag};

      reg [TSUM_W-1:0] t_sum_reg;
      reg [TW-1:0] t_real_reg;
      reg [TW-1:0] t_imag_reg;
      (* keep = "true" *) reg signed [EW-1:0] e_real_low_reg;
      (* keep = "true" *) reg signed [EW-1:0] e_real_high_reg;
      (* keep = "true" *) reg signed [EW-1:0] e_sum_low_reg;
      (* keep = "true" *) reg signed [EW-1:0] e_sum_high_reg;
      (* keep = "true" *) reg signed [EW-1:0] e_dif_low_reg;
      (* keep = "true" *) reg signed [EW-1:0] e_dif_high_reg;

      always @(posedge clk) begin
        t_sum_reg <= t_real_wide + t_imag_wide;
        t_real_reg <= t_real;
        t_imag_reg <= t_imag;
        e_real_low_reg <= e_real;
        e_real_high_reg <= e_real;
        e_sum_low_reg <= e_sum;
        e_sum_high_reg <= e_sum;
        e_dif_low_reg <= e_dif;
        e_dif_high_reg <= e_dif;
      end

      // PARTIAL PRODUCTS
      // A full product does not fit the cycle, so every t operand is split
      // into an unsigned low part and a signed high part. The high products
      // are sign-extended from their second bit down, because the one of
      // t_re + t_im fills the whole sum width once it is shifted.
      wire signed [LOW_W:0] sum_low = {1'b0, t_sum_reg[LOW_W-1:0]};
      wire signed [TSUM_W-LOW_W-1:0] sum_high = t_sum_reg[TSUM_W-1:LOW_W];
      wire signed [LOW_W:0] real_low = {1'b0, t_real_reg[LOW_W-1:0]};
      wire signed [TW-LOW_W-1:0] real_high = t_real_reg[TW-1:LOW_W];
      wire signed [LOW_W:0] imag_low = {1'b0, t_imag_reg[LOW_W-1:0]};
      wire signed [TW-LOW_W-1:0] imag_high = t_imag_reg[TW-1:LOW_W];

      reg signed [LOW_PRODUCT_W-1:0] k1_low_reg;
      reg signed [K1_HIGH_W-1:0] k1_high_reg;
      reg signed [LOW_PRODUCT_W-1:0] k2_low_reg;
      reg signed [K23_HIGH_W-1:0] k2_high_reg;
      reg signed [LOW_PRODUCT_W-1:0] k3_low_reg;
      reg signed [K23_HIGH_W-1:0] k3_high_reg;

      always @(posedge clk) begin
        k1_low_reg  <= sum_low * e_real_low_reg;
        k1_high_reg <= sum_high * e_real_high_reg;
        k2_low_reg  <= real_low * e_dif_low_reg;
        k2_high_reg <= real_high * e_dif_high_reg;
        k3_low_reg  <= imag_low * e_sum_low_reg;
        k3_high_reg <= imag_high * e_sum_high_reg;
      end

      wire [SUM_W-1:0] k1_low = {
        {(SUM_W - LOW_PRODUCT_W) {k1_low_reg[LOW_PRODUCT_W-1]}}, k1_low_reg
      };
      wire [SUM_W-1:0] k1_high = {
        {(SUM_W - K1_HIGH_W - LOW_W + 1) {k1_high_reg[K1_HIGH_W-1]}},
        k1_high_reg[K1_HIGH_W-2:0],
        {LOW_W{1'b0}}
      };
      wire [SUM_W-1:0] k2_low = {
        {(SUM_W - LOW_PRODUCT_W) {k2_low_reg[LOW_PRODUCT_W-1]}}, k2_low_reg
      };
      wire [SUM_W-1:0] k2_high = {
        {(SUM_W - K23_HIGH_W - LOW_W + 1) {k2_high_reg[K23_HIGH_W-1]}},
        k2_high_reg[K23_HIGH_W-2:0],
        {LOW_W{1'b0}}
      };
      wire [SUM_W-1:0] k3_low = {
        {(SUM_W - LOW_PRODUCT_W) {k3_low_reg[LOW_PRODUCT_W-1]}}, k3_low_reg
      };
      wire [SUM_W-1:0] k3_high = {
        {(SUM_W - K23_HIGH_W - LOW_W + 1) {k3_high_reg[K23_HIGH_W-1]}},
        k3_high_reg[K23_HIGH_W-2:0],
        {LOW_W{1'b0}}
      };

      // CARRY-SAVE SUMS
      wire [SUM_W-1:0] real_sum;
      wire [SUM_W-1:0] real_carry;
      wire [SUM_W-1:0] imag_sum;
      wire [SUM_W-1:0] imag_carry;

      bcpr_fd_csa #(
          .TERMS(REAL_TERMS),
          .WIDTH(SUM_W)
      ) u_real_csa (
          .terms({NEGATE_CARRY, ~k3_high, ~k3_low, k1_high, k1_low}),
          .sum  (real_sum),
          .carry(real_carry)
      );

      bcpr_fd_csa #(
          .TERMS(IMAG_TERMS),
          .WIDTH(SUM_W)
      ) u_imag_csa (
          .terms({k2_high, k2_low, k1_high, k1_low}),
          .sum  (imag_sum),
          .carry(imag_carry)
      );

      reg [SUM_W-1:0] real_sum_reg;
      reg [SUM_W-1:0] real_carry_reg;
      reg [SUM_W-1:0] imag_sum_reg;
      reg [SUM_W-1:0] imag_carry_reg;

      always @(posedge clk) begin
        real_sum_reg   <= real_sum;
        real_carry_reg <= real_carry;
        imag_sum_reg   <= imag_sum;
        imag_carry_reg <= imag_carry;
      end

      // FINAL ADD, ROUNDING AND SATURATION
      wire [TW-1:0] real_shift;
      wire [TW-1:0] imag_shift;

      bcpr_fd_round #(
          .IN_W   (SUM_W),
          .SHIFT  (14),
          .OUT_W  (TW),
          .SPLIT_W(SUM_W / 2)
      ) u_real_round (
          .clk   (clk),
          .sum   (real_sum_reg),
          .carry (real_carry_reg),
          .result(real_shift)
      );

      bcpr_fd_round #(
          .IN_W   (SUM_W),
          .SHIFT  (14),
          .OUT_W  (TW),
          .SPLIT_W(SUM_W / 2)
      ) u_imag_round (
          .clk   (clk),
          .sum   (imag_sum_reg),
          .carry (imag_carry_reg),
          .result(imag_shift)
      );

      assign t_shift[2*TW*out_index+:2*TW] = {imag_shift, real_shift};
    end
  endgenerate

endmodule
