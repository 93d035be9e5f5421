// Exact complex multiplier with three real multiplications
`include "bcpr_shared_defines.vh"

module bcpr_cmul3 #(
    parameter integer A_W = 18,  // a operand I or Q
    parameter integer B_W = `BCPR_TW_W,  // b operand I
    parameter integer BS_W = B_W + 1,  // b_sum and b_dif
    parameter integer IN_REG = 1,  // 0 when the caller drives every operand from registers
    parameter integer P_W = A_W + B_W + 1
) (
    input  wire                   clk,
    input  wire signed [ A_W-1:0] a_re,
    input  wire signed [ A_W-1:0] a_im,
    input  wire signed [ B_W-1:0] b_re,
    input  wire signed [BS_W-1:0] b_sum,  // b_re + b_im
    input  wire signed [BS_W-1:0] b_dif,  // b_im - b_re
    output wire signed [ P_W-1:0] p_re,
    output wire signed [ P_W-1:0] p_im
);

  // p_re = b_re (a_re + a_im) - a_im (b_re + b_im)
  // p_im = b_re (a_re + a_im) + a_re (b_im - b_re)
  // A product by conj(b) passes b_sum = b_re - b_im and b_dif = -b_im - b_re.

  // Latency from the operands to p is IN_REG + 3 cycles.

  localparam integer ASUM_W = A_W + 1;
  localparam integer K1_W = ASUM_W + B_W;
  localparam integer K23_W = A_W + BS_W;

  // OPERAND REGISTERS
  wire signed [ A_W-1:0] op_a_re;
  wire signed [ A_W-1:0] op_a_im;
  wire signed [ B_W-1:0] op_b_re;
  wire signed [BS_W-1:0] op_b_sum;
  wire signed [BS_W-1:0] op_b_dif;

  generate
    if (IN_REG != 0) begin : g_in_reg
      reg signed [ A_W-1:0] a_re_reg;
      reg signed [ A_W-1:0] a_im_reg;
      reg signed [ B_W-1:0] b_re_reg;
      reg signed [BS_W-1:0] b_sum_reg;
      reg signed [BS_W-1:0] b_dif_reg;

      always @(posedge clk) begin
        a_re_reg  <= a_re;
        a_im_reg  <= a_im;
        b_re_reg  <= b_re;
        b_sum_reg <= b_sum;
        b_dif_reg <= b_dif;
      end

      assign op_a_re  = a_re_reg;
      assign op_a_im  = a_im_reg;
      assign op_b_re  = b_re_reg;
      assign op_b_sum = b_sum_reg;
      assign op_b_dif = b_dif_reg;
    end else begin : g_in_wire
      assign op_a_re  = a_re;
      assign op_a_im  = a_im;
      assign op_b_re  = b_re;
      assign op_b_sum = b_sum;
      assign op_b_dif = b_dif;
    end
  endgenerate

  // PRE-ADD
  reg signed [ASUM_W-1:0] a_sum_reg;
  reg signed [   A_W-1:0] a_re_pre_reg;
  reg signed [   A_W-1:0] a_im_pre_reg;
  reg signed [   B_W-1:0] b_re_pre_reg;
  reg signed [  BS_W-1:0] b_sum_pre_reg;
  reg signed [  BS_W-1:0] b_dif_pre_reg;

  always @(posedge clk) begin
    a_sum_reg     <= {op_a_re[A_W-1], op_a_re} + {op_a_im[A_W-1], op_a_im};
    a_re_pre_reg  <= op_a_re;
    a_im_pre_reg  <= op_a_im;
    b_re_pre_reg  <= op_b_re;
    b_sum_pre_reg <= op_b_sum;
    b_dif_pre_reg <= op_b_dif;
  end

  // PRODUCTS
  reg signed [ K1_W-1:0] k1_reg;
  reg signed [K23_W-1:0] k2_reg;
  reg signed [K23_W-1:0] k3_reg;

  always @(posedge clk) begin
    k1_reg <= b_re_pre_reg * a_sum_reg;
    k2_reg <= a_re_pre_reg * b_dif_pre_reg;
    k3_reg <= a_im_pre_reg * b_sum_pre_reg;
  end

  // POST-ADD
  // The sums wrap at P_W bits, which is exact because the final products fit.
  wire signed [P_W-1:0] k1_ext = $signed(k1_reg);
  wire signed [P_W-1:0] k2_ext = $signed(k2_reg);
  wire signed [P_W-1:0] k3_ext = $signed(k3_reg);
  reg signed  [P_W-1:0] p_re_reg;
  reg signed  [P_W-1:0] p_im_reg;

  always @(posedge clk) begin
    p_re_reg <= k1_ext - k3_ext;
    p_im_reg <= k1_ext + k2_ext;
  end

  assign p_re = p_re_reg;
  assign p_im = p_im_reg;

endmodule
