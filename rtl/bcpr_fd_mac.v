// Complex product of C row words with the four intensity spectra of a bin
`include "bcpr_defines.vh"

module bcpr_fd_mac #(
    parameter integer OUTS = 4  // output subcarriers per cycle
) (
    input wire clk,

    input wire [OUTS*4*2*`BCPR_COEF_W-1:0] c_row,   // word s * 4 + t, imag over real
    input wire [  4*2*(`BCPR_FFT_W+1)-1:0] f,
    input wire                             special, // real c0 over c1024 products

    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t
);

  localparam integer CW = `BCPR_COEF_W;
  localparam integer FW = `BCPR_FFT_W + 1;
  localparam integer PRODUCT_W = CW + FW;
  localparam integer ACC_W = PRODUCT_W + 3;
  localparam integer TW = `BCPR_IFFT_W;
  localparam [ACC_W-1:0] NEGATE_CARRY = 4;  // the +1 of four inverted terms

  function [2*ACC_W-1:0] compress;
    input [ACC_W-1:0] a;
    input [ACC_W-1:0] b;
    input [ACC_W-1:0] c;
    reg [ACC_W-2:0] majority;
    begin
      majority = (a[ACC_W-2:0] & b[ACC_W-2:0]) | (a[ACC_W-2:0] & c[ACC_W-2:0]) |
          (b[ACC_W-2:0] & c[ACC_W-2:0]);
      compress = {majority, 1'b0, a ^ b ^ c};
    end
  endfunction

  function [ACC_W-1:0] extend;
    input [PRODUCT_W-1:0] value;
    begin
      extend = {{(ACC_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  // MULTIPLIER INPUTS
  reg [OUTS*4*2*CW-1:0] c_reg;
  reg [4*2*FW-1:0] f_reg;
  reg special_reg;
  reg special_product_reg;

  always @(posedge clk) begin
    c_reg               <= c_row;
    f_reg               <= f;
    special_reg         <= special;
    special_product_reg <= special_reg;
  end

  genvar out_index;
  genvar in_index;
  generate
    for (out_index = 0; out_index < OUTS; out_index = out_index + 1) begin : g_out
      // PRODUCTS
      reg [PRODUCT_W-1:0] ac_reg[0:3];
      reg [PRODUCT_W-1:0] bd_reg[0:3];
      reg [PRODUCT_W-1:0] ad_reg[0:3];
      reg [PRODUCT_W-1:0] bc_reg[0:3];

      for (in_index = 0; in_index < 4; in_index = in_index + 1) begin : g_in
        wire signed [CW-1:0] c_real = c_reg[2*CW*(4*out_index+in_index)+:CW];
        wire signed [CW-1:0] c_imag = c_reg[2*CW*(4*out_index+in_index)+CW+:CW];
        wire signed [FW-1:0] f_real = f_reg[2*FW*in_index+:FW];
        wire signed [FW-1:0] f_imag = f_reg[2*FW*in_index+FW+:FW];

        always @(posedge clk) begin
          ac_reg[in_index] <= c_real * f_real;
          bd_reg[in_index] <= c_imag * f_imag;
          ad_reg[in_index] <= c_real * f_imag;
          bc_reg[in_index] <= c_imag * f_real;
        end
      end

      // CARRY-SAVE TREES
      // The special row keeps c0 F(0) in the real part and c1024 F(1024) in
      // the imaginary part instead of forming a complex product.
      reg [ACC_W-1:0] real_op[0:8];
      reg [ACC_W-1:0] imag_op[0:8];
      reg [ACC_W-1:0] real_sum_reg;
      reg [ACC_W-1:0] real_carry_reg;
      reg [ACC_W-1:0] imag_sum_reg;
      reg [ACC_W-1:0] imag_carry_reg;
      reg [ACC_W-1:0] real_acc_reg;
      reg [ACC_W-1:0] imag_acc_reg;

      integer term;
      always @(*) begin
        for (term = 0; term < 4; term = term + 1) begin
          real_op[term]   = extend(ac_reg[term]);
          real_op[term+4] = special_product_reg ? {ACC_W{1'b1}} : ~extend(bd_reg[term]);
          imag_op[term]   = special_product_reg ? extend(bd_reg[term]) : extend(ad_reg[term]);
          imag_op[term+4] = special_product_reg ? {ACC_W{1'b0}} : extend(bc_reg[term]);
        end
        real_op[8] = NEGATE_CARRY;
        imag_op[8] = {ACC_W{1'b0}};
      end

      wire [2*ACC_W-1:0] real_l1_a = compress(real_op[0], real_op[1], real_op[2]);
      wire [2*ACC_W-1:0] real_l1_b = compress(real_op[3], real_op[4], real_op[5]);
      wire [2*ACC_W-1:0] real_l1_c = compress(real_op[6], real_op[7], real_op[8]);
      wire [2*ACC_W-1:0] real_l2_a = compress(
          real_l1_a[ACC_W-1:0], real_l1_a[2*ACC_W-1:ACC_W], real_l1_b[ACC_W-1:0]
      );
      wire [2*ACC_W-1:0] real_l2_b = compress(
          real_l1_b[2*ACC_W-1:ACC_W], real_l1_c[ACC_W-1:0], real_l1_c[2*ACC_W-1:ACC_W]
      );
      wire [2*ACC_W-1:0] real_l3 = compress(
          real_l2_a[ACC_W-1:0], real_l2_a[2*ACC_W-1:ACC_W], real_l2_b[ACC_W-1:0]
      );
      wire [2*ACC_W-1:0] real_l4 = compress(
          real_l3[ACC_W-1:0], real_l3[2*ACC_W-1:ACC_W], real_l2_b[2*ACC_W-1:ACC_W]
      );

      wire [2*ACC_W-1:0] imag_l1_a = compress(imag_op[0], imag_op[1], imag_op[2]);
      wire [2*ACC_W-1:0] imag_l1_b = compress(imag_op[3], imag_op[4], imag_op[5]);
      wire [2*ACC_W-1:0] imag_l1_c = compress(imag_op[6], imag_op[7], imag_op[8]);
      wire [2*ACC_W-1:0] imag_l2_a = compress(
          imag_l1_a[ACC_W-1:0], imag_l1_a[2*ACC_W-1:ACC_W], imag_l1_b[ACC_W-1:0]
      );
      wire [2*ACC_W-1:0] imag_l2_b = compress(
          imag_l1_b[2*ACC_W-1:ACC_W], imag_l1_c[ACC_W-1:0], imag_l1_c[2*ACC_W-1:ACC_W]
      );
      wire [2*ACC_W-1:0] imag_l3 = compress(
          imag_l2_a[ACC_W-1:0], imag_l2_a[2*ACC_W-1:ACC_W], imag_l2_b[ACC_W-1:0]
      );
      wire [2*ACC_W-1:0] imag_l4 = compress(
          imag_l3[ACC_W-1:0], imag_l3[2*ACC_W-1:ACC_W], imag_l2_b[2*ACC_W-1:ACC_W]
      );

      always @(posedge clk) begin
        real_sum_reg   <= real_l4[ACC_W-1:0];
        real_carry_reg <= real_l4[2*ACC_W-1:ACC_W];
        imag_sum_reg   <= imag_l4[ACC_W-1:0];
        imag_carry_reg <= imag_l4[2*ACC_W-1:ACC_W];
      end

      // FINAL ADD
      always @(posedge clk) begin
        real_acc_reg <= real_sum_reg + real_carry_reg;
        imag_acc_reg <= imag_sum_reg + imag_carry_reg;
      end

      // ROUND AND SATURATE
      wire [TW-1:0] real_round;
      wire [TW-1:0] imag_round;
      reg  [TW-1:0] real_t_reg;
      reg  [TW-1:0] imag_t_reg;

      bcpr_fd_round #(
          .IN_W (ACC_W),
          .SHIFT(7),
          .OUT_W(TW)
      ) u_real_round (
          .value (real_acc_reg),
          .result(real_round)
      );

      bcpr_fd_round #(
          .IN_W (ACC_W),
          .SHIFT(7),
          .OUT_W(TW)
      ) u_imag_round (
          .value (imag_acc_reg),
          .result(imag_round)
      );

      always @(posedge clk) begin
        real_t_reg <= real_round;
        imag_t_reg <= imag_round;
      end

      assign t[2*TW*out_index+:2*TW] = {imag_t_reg, real_t_reg};
    end
  endgenerate

endmodule
