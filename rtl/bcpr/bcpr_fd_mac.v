// Products of C row entries with the intensity spectra
`include "bcpr_defines.vh"

module bcpr_fd_mac #(
    parameter integer OUTS = 4  // output subcarriers per cycle
) (
    input wire clk,

    input wire [OUTS*4*(3*`BCPR_COEF_W+1)-1:0] c_row,   // entry s * 4 + t: sum, imag, real
    input wire [      4*2*(`BCPR_FFT_W+1)-1:0] f,
    input wire                                 special, // row 0: c1024 and c0 swapped, no sum

    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t  // five cycles after c_row and f
);

  localparam integer CW = `BCPR_COEF_W;
  localparam integer CSUM_W = CW + 1;
  localparam integer ENTRY_W = 2 * CW + CSUM_W;
  localparam integer FW = `BCPR_FFT_W + 1;
  localparam integer FSUM_W = FW + 1;
  localparam integer LOW_W = 10;  // unsigned low part of a spectrum operand
  localparam integer ACC_W = CW + FW + 3;
  localparam integer TW = `BCPR_IFFT_W;
  localparam integer REAL_TERMS = 17;  // 16 partial products and a constant
  localparam integer IMAG_TERMS = 16;
  localparam [ACC_W-1:0] NEGATE_CARRY = 8;  // the +1 of eight inverted terms

  // Partial product widths, spectrum part times coefficient part
  localparam integer K1_LOW_W = LOW_W + 1 + CSUM_W;
  localparam integer K1_HIGH_W = FW - LOW_W + CSUM_W;
  localparam integer K23_LOW_W = LOW_W + 1 + CW;
  localparam integer K23_HIGH_W = FSUM_W - LOW_W + CW;

  // SPECTRUM PRE-ADDS
  // With C entry (c_re, c_im, c_re + c_im) and F = (f_re, f_im):
  //   k1 = f_re (c_re + c_im), k2 = c_im (f_re + f_im), k3 = c_re (f_im - f_re)
  //   real = k1 - k2, imag = k1 + k3
  // Row 0 stores c1024 as c_re, c0 as c_im and a zero sum, and the special
  // pre-adds give -F(0) and F(1024), so that real = c0 F(0) and
  // imag = c1024 F(1024) come out of the same products.
  wire [4*FW-1:0] f_real;
  wire [4*FSUM_W-1:0] f_sum;
  wire [4*FSUM_W-1:0] f_dif;

  genvar spectrum;
  generate
    for (spectrum = 0; spectrum < 4; spectrum = spectrum + 1) begin : g_pre_add
      wire signed [FW-1:0] real_part = f[2*FW*spectrum+:FW];
      wire signed [FW-1:0] imag_part = f[2*FW*spectrum+FW+:FW];
      wire signed [FSUM_W-1:0] real_wide = {real_part[FW-1], real_part};
      wire signed [FSUM_W-1:0] imag_wide = {imag_part[FW-1], imag_part};

      assign f_real[FW*spectrum+:FW] = real_part;
      assign f_sum[FSUM_W*spectrum+:FSUM_W] = special ? -real_wide : real_wide + imag_wide;
      assign f_dif[FSUM_W*spectrum+:FSUM_W] = special ? imag_wide : imag_wide - real_wide;
    end
  endgenerate

  // MULTIPLIER INPUTS
  // Every output keeps its own copy of the spectrum operands, so that each
  // register drives a single multiplier. The keep attribute stops synthesis
  // from merging the copies.
  reg [OUTS*4*ENTRY_W-1:0] c_reg;

  always @(posedge clk) begin
    c_reg <= c_row;
  end

  genvar out_index;
  genvar in_index;
  generate
    for (out_index = 0; out_index < OUTS; out_index = out_index + 1) begin : g_out
      (* keep = "true" *) reg [4*FW-1:0] f_real_reg;
      (* keep = "true" *) reg [4*FSUM_W-1:0] f_sum_reg;
      (* keep = "true" *) reg [4*FSUM_W-1:0] f_dif_reg;

      always @(posedge clk) begin
        f_real_reg <= f_real;
        f_sum_reg  <= f_sum;
        f_dif_reg  <= f_dif;
      end

      // PARTIAL PRODUCTS
      // A full product does not fit the cycle, so every spectrum operand is
      // split into an unsigned low part and a signed high part, and the two
      // partial products enter the carry-save sum.
      wire [ACC_W-1:0] k1_terms[0:7];  // input, part
      wire [ACC_W-1:0] k2_terms[0:7];
      wire [ACC_W-1:0] k3_terms[0:7];

      for (in_index = 0; in_index < 4; in_index = in_index + 1) begin : g_in
        wire [ENTRY_W-1:0] entry = c_reg[ENTRY_W*(4*out_index+in_index)+:ENTRY_W];
        wire signed [CW-1:0] c_real = entry[0+:CW];
        wire signed [CW-1:0] c_imag = entry[CW+:CW];
        wire signed [CSUM_W-1:0] c_sum = entry[2*CW+:CSUM_W];

        wire [FW-1:0] real_word = f_real_reg[FW*in_index+:FW];
        wire [FSUM_W-1:0] sum_word = f_sum_reg[FSUM_W*in_index+:FSUM_W];
        wire [FSUM_W-1:0] dif_word = f_dif_reg[FSUM_W*in_index+:FSUM_W];

        wire signed [LOW_W:0] real_low = {1'b0, real_word[LOW_W-1:0]};
        wire signed [FW-LOW_W-1:0] real_high = real_word[FW-1:LOW_W];
        wire signed [LOW_W:0] sum_low = {1'b0, sum_word[LOW_W-1:0]};
        wire signed [FSUM_W-LOW_W-1:0] sum_high = sum_word[FSUM_W-1:LOW_W];
        wire signed [LOW_W:0] dif_low = {1'b0, dif_word[LOW_W-1:0]};
        wire signed [FSUM_W-LOW_W-1:0] dif_high = dif_word[FSUM_W-1:LOW_W];

        reg signed [K1_LOW_W-1:0] k1_low_reg;
        reg signed [K1_HIGH_W-1:0] k1_high_reg;
        reg signed [K23_LOW_W-1:0] k2_low_reg;
        reg signed [K23_HIGH_W-1:0] k2_high_reg;
        reg signed [K23_LOW_W-1:0] k3_low_reg;
        reg signed [K23_HIGH_W-1:0] k3_high_reg;

        always @(posedge clk) begin
          k1_low_reg  <= real_low * c_sum;
          k1_high_reg <= real_high * c_sum;
          k2_low_reg  <= sum_low * c_imag;
          k2_high_reg <= sum_high * c_imag;
          k3_low_reg  <= dif_low * c_real;
          k3_high_reg <= dif_high * c_real;
        end

        assign k1_terms[2*in_index] = {{(ACC_W - K1_LOW_W) {k1_low_reg[K1_LOW_W-1]}}, k1_low_reg};
        assign k1_terms[2*in_index+1] = {
          {(ACC_W - K1_HIGH_W - LOW_W) {k1_high_reg[K1_HIGH_W-1]}}, k1_high_reg, {LOW_W{1'b0}}
        };
        assign k2_terms[2*in_index] = {{(ACC_W - K23_LOW_W) {k2_low_reg[K23_LOW_W-1]}}, k2_low_reg};
        assign k2_terms[2*in_index+1] = {
          {(ACC_W - K23_HIGH_W - LOW_W) {k2_high_reg[K23_HIGH_W-1]}}, k2_high_reg, {LOW_W{1'b0}}
        };
        assign k3_terms[2*in_index] = {{(ACC_W - K23_LOW_W) {k3_low_reg[K23_LOW_W-1]}}, k3_low_reg};
        assign k3_terms[2*in_index+1] = {
          {(ACC_W - K23_HIGH_W - LOW_W) {k3_high_reg[K23_HIGH_W-1]}}, k3_high_reg, {LOW_W{1'b0}}
        };
      end

      // CARRY-SAVE SUMS
      reg [REAL_TERMS*ACC_W-1:0] real_terms;
      reg [IMAG_TERMS*ACC_W-1:0] imag_terms;

      integer part;
      always @(*) begin
        for (part = 0; part < 8; part = part + 1) begin
          real_terms[part*ACC_W+:ACC_W] = k1_terms[part];
          real_terms[(part+8)*ACC_W+:ACC_W] = ~k2_terms[part];
          imag_terms[part*ACC_W+:ACC_W] = k1_terms[part];
          imag_terms[(part+8)*ACC_W+:ACC_W] = k3_terms[part];
        end
        real_terms[16*ACC_W+:ACC_W] = NEGATE_CARRY;
      end

      wire [ACC_W-1:0] real_sum;
      wire [ACC_W-1:0] real_carry;
      wire [ACC_W-1:0] imag_sum;
      wire [ACC_W-1:0] imag_carry;

      bcpr_fd_csa #(
          .TERMS(REAL_TERMS),
          .WIDTH(ACC_W)
      ) u_real_csa (
          .terms(real_terms),
          .sum  (real_sum),
          .carry(real_carry)
      );

      bcpr_fd_csa #(
          .TERMS(IMAG_TERMS),
          .WIDTH(ACC_W)
      ) u_imag_csa (
          .terms(imag_terms),
          .sum  (imag_sum),
          .carry(imag_carry)
      );

      reg [ACC_W-1:0] real_sum_reg;
      reg [ACC_W-1:0] real_carry_reg;
      reg [ACC_W-1:0] imag_sum_reg;
      reg [ACC_W-1:0] imag_carry_reg;

      always @(posedge clk) begin
        real_sum_reg   <= real_sum;
        real_carry_reg <= real_carry;
        imag_sum_reg   <= imag_sum;
        imag_carry_reg <= imag_carry;
      end

      // FINAL ADD, ROUNDING AND SATURATION
      wire [TW-1:0] real_t;
      wire [TW-1:0] imag_t;

      bcpr_fd_round #(
          .IN_W   (ACC_W),
          .SHIFT  (7),
          .OUT_W  (TW),
          .SPLIT_W(ACC_W / 2)
      ) u_real_round (
          .clk   (clk),
          .sum   (real_sum_reg),
          .carry (real_carry_reg),
          .result(real_t)
      );

      bcpr_fd_round #(
          .IN_W   (ACC_W),
          .SHIFT  (7),
          .OUT_W  (TW),
          .SPLIT_W(ACC_W / 2)
      ) u_imag_round (
          .clk   (clk),
          .sum   (imag_sum_reg),
          .carry (imag_carry_reg),
          .result(imag_t)
      );

      assign t[2*TW*out_index+:2*TW] = {imag_t, real_t};
    end
  endgenerate

endmodule
