// Exact product by a constant factor of a radix-2^4 group, from shifts and adds
`include "bcpr_shared_defines.vh"

module bcpr_fft_rotate #(
    parameter integer V_W     = 19,       // operand I or Q
    parameter integer INVERSE = 0,        // 1: E(128 m) in place of W(128 m)
    parameter integer P_W     = V_W + 15
) (
    input  wire                  clk,
    input  wire        [    2:0] m,     // factor W(128 m) or E(128 m)
    input  wire signed [V_W-1:0] v_re,
    input  wire signed [V_W-1:0] v_im,
    output wire signed [P_W-1:0] p_re,  // three cycles after v
    output wire signed [P_W-1:0] p_im
);

  localparam integer A_W = V_W + 1;  // a negated operand reaches +2^(V_W-1)
  localparam integer PROD_W = P_W;  // at least V_W + 15

  // OPERANDS
  // Factors 4 to 7 are the factors 0 to 3 turned by -j (j for the inverse),
  // which is applied to v here, exactly. Factor 3 swaps the parts so that
  // every product uses the pair (C, S).
  wire signed [A_W-1:0] re_ext = {v_re[V_W-1], v_re};
  wire signed [A_W-1:0] im_ext = {v_im[V_W-1], v_im};
  wire signed [A_W-1:0] turn_re = (INVERSE != 0) ? -im_ext : im_ext;
  wire signed [A_W-1:0] turn_im = (INVERSE != 0) ? re_ext : -re_ext;
  wire signed [A_W-1:0] quarter_re = m[2] ? turn_re : re_ext;
  wire signed [A_W-1:0] quarter_im = m[2] ? turn_im : im_ext;
  wire swap = (m[1:0] == 2'd3);

  reg signed [A_W-1:0] a_reg;
  reg signed [A_W-1:0] b_reg;
  reg [1:0] select_reg;

  always @(posedge clk) begin
    a_reg      <= swap ? quarter_im : quarter_re;
    b_reg      <= swap ? quarter_re : quarter_im;
    select_reg <= m[1:0];
  end

  // CONSTANT PRODUCTS
  // C = 15,137 = 2^14 - 2^10 - 2^8 + 2^5 + 1, S = 6,270 = 2^12 + 2^11 + 2^7 - 2
  // and K = 11,585 = 2^13 + 2^11 + 2^10 + 2^8 + 2^6 + 1, as in the twiddle table.
  wire signed [PROD_W-1:0] a_wide = {{(PROD_W - A_W) {a_reg[A_W-1]}}, a_reg};
  wire signed [PROD_W-1:0] b_wide = {{(PROD_W - A_W) {b_reg[A_W-1]}}, b_reg};

  wire signed [PROD_W-1:0] a_one = a_wide <<< 14;
  wire signed [PROD_W-1:0] a_c = (a_wide <<< 14) - (a_wide <<< 10) - (a_wide <<< 8) +
      (a_wide <<< 5) + a_wide;
  wire signed [PROD_W-1:0] a_s = (a_wide <<< 12) + (a_wide <<< 11) + (a_wide <<< 7) -
      (a_wide <<< 1);
  wire signed [PROD_W-1:0] a_k = (a_wide <<< 13) + (a_wide <<< 11) + (a_wide <<< 10) +
      (a_wide <<< 8) + (a_wide <<< 6) + a_wide;
  wire signed [PROD_W-1:0] b_one = b_wide <<< 14;
  wire signed [PROD_W-1:0] b_c = (b_wide <<< 14) - (b_wide <<< 10) - (b_wide <<< 8) +
      (b_wide <<< 5) + b_wide;
  wire signed [PROD_W-1:0] b_s = (b_wide <<< 12) + (b_wide <<< 11) + (b_wide <<< 7) -
      (b_wide <<< 1);
  wire signed [PROD_W-1:0] b_k = (b_wide <<< 13) + (b_wide <<< 11) + (b_wide <<< 10) +
      (b_wide <<< 8) + (b_wide <<< 6) + b_wide;

  // a and b times the cosine-like constant (16,384, C or K) and the sine-like
  // one (0, S or K)
  reg signed [PROD_W-1:0] a_cos_reg;
  reg signed [PROD_W-1:0] a_sin_reg;
  reg signed [PROD_W-1:0] b_cos_reg;
  reg signed [PROD_W-1:0] b_sin_reg;
  reg [1:0] select_prod_reg;

  always @(posedge clk) begin
    case (select_reg)
      2'd0: begin
        a_cos_reg <= a_one;
        a_sin_reg <= {PROD_W{1'b0}};
        b_cos_reg <= b_one;
        b_sin_reg <= {PROD_W{1'b0}};
      end
      2'd2: begin
        a_cos_reg <= a_k;
        a_sin_reg <= a_k;
        b_cos_reg <= b_k;
        b_sin_reg <= b_k;
      end
      default: begin
        a_cos_reg <= a_c;
        a_sin_reg <= a_s;
        b_cos_reg <= b_c;
        b_sin_reg <= b_s;
      end
    endcase
    select_prod_reg <= select_reg;
  end

  // SUMS
  // Forward: (a cos + b sin, b cos - a sin), the imaginary part negated for
  // factor 3. Inverse: (a cos - b sin, b cos + a sin), the real part negated
  // for factor 3.
  wire negate = (select_prod_reg == 2'd3);
  reg signed [P_W-1:0] p_re_reg;
  reg signed [P_W-1:0] p_im_reg;

  always @(posedge clk) begin
    if (INVERSE == 0) begin
      p_re_reg <= a_cos_reg + b_sin_reg;
      p_im_reg <= negate ? a_sin_reg - b_cos_reg : b_cos_reg - a_sin_reg;
    end else begin
      p_re_reg <= negate ? b_sin_reg - a_cos_reg : a_cos_reg - b_sin_reg;
      p_im_reg <= b_cos_reg + a_sin_reg;
    end
  end

  assign p_re = p_re_reg;
  assign p_im = p_im_reg;

endmodule
