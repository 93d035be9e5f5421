// One output symbol of the butterfly: 22 complex products, sum, rounding
`include "bceq_defines.vh"

module bceq_mimo_fir #(
    parameter integer PRODUCTS = 2 * `BCEQ_TAPS
) (
    input wire clk,

    input wire [ PRODUCTS*2*`BCEQ_TAPF_W-1:0] taps,    // product t: I at word 2t, Q at 2t + 1
    input wire [PRODUCTS*(3*`BCEQ_X_W+2)-1:0] samples, // product t: I, I + Q, Q - I

    output wire [`BCEQ_OUT_SAMPLE_W-1:0] symbol  // seven cycles after taps and samples
);

  localparam integer TW = `BCEQ_TAPF_W;
  localparam integer XW = `BCEQ_X_W;
  localparam integer XS_W = XW + 1;
  localparam integer ENTRY_W = XW + 2 * XS_W;
  localparam integer P_W = TW + XW + 1;
  localparam integer ACC_W = 34;
  localparam integer YW = `BCEQ_Y_W;

  // COMPLEX PRODUCTS
  wire [PRODUCTS*ACC_W-1:0] real_terms;
  wire [PRODUCTS*ACC_W-1:0] imag_terms;

  genvar product;
  generate
    for (product = 0; product < PRODUCTS; product = product + 1) begin : g_product
      wire [ENTRY_W-1:0] entry = samples[ENTRY_W*product+:ENTRY_W];
      wire signed [P_W-1:0] p_re;
      wire signed [P_W-1:0] p_im;

      bcpr_cmul3 #(
          .A_W   (TW),
          .B_W   (XW),
          .BS_W  (XS_W),
          .IN_REG(0),
          .P_W   (P_W)
      ) u_cmul (
          .clk  (clk),
          .a_re (taps[2*TW*product+:TW]),
          .a_im (taps[2*TW*product+TW+:TW]),
          .b_re (entry[0+:XW]),
          .b_sum(entry[XW+:XS_W]),
          .b_dif(entry[XW+XS_W+:XS_W]),
          .p_re (p_re),
          .p_im (p_im)
      );

      assign real_terms[ACC_W*product+:ACC_W] = {{(ACC_W - P_W) {p_re[P_W-1]}}, p_re};
      assign imag_terms[ACC_W*product+:ACC_W] = {{(ACC_W - P_W) {p_im[P_W-1]}}, p_im};
    end
  endgenerate

  // CARRY-SAVE SUMS
  wire [ACC_W-1:0] real_sum;
  wire [ACC_W-1:0] real_carry;
  wire [ACC_W-1:0] imag_sum;
  wire [ACC_W-1:0] imag_carry;

  bceq_mimo_csa #(
      .COUNT(PRODUCTS),
      .WIDTH(ACC_W)
  ) u_real_csa (
      .clk     (clk),
      .operands(real_terms),
      .sum     (real_sum),
      .carry   (real_carry)
  );

  bceq_mimo_csa #(
      .COUNT(PRODUCTS),
      .WIDTH(ACC_W)
  ) u_imag_csa (
      .clk     (clk),
      .operands(imag_terms),
      .sum     (imag_sum),
      .carry   (imag_carry)
  );

  // ROUNDING AND SATURATION
  wire [YW-1:0] y_re;
  wire [YW-1:0] y_im;

  bceq_mimo_round #(
      .IN_W (ACC_W),
      .SHIFT(`BCEQ_ACC_SHIFT),
      .OUT_W(YW)
  ) u_real_round (
      .clk  (clk),
      .sum  (real_sum),
      .carry(real_carry),
      .value(y_re)
  );

  bceq_mimo_round #(
      .IN_W (ACC_W),
      .SHIFT(`BCEQ_ACC_SHIFT),
      .OUT_W(YW)
  ) u_imag_round (
      .clk  (clk),
      .sum  (imag_sum),
      .carry(imag_carry),
      .value(y_im)
  );

  assign symbol = {y_im, y_re};

endmodule
