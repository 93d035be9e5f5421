// Exact complex multiplier, optionally by the conjugate of b
`include "bcpr_defines.vh"

module bcpr_cmul #(
    parameter integer A_W    = 18,  // a operand I or Q
    parameter integer B_W    = `BCPR_TW_W,  // b operand I or Q
    parameter integer CONJ_B = 0,  // 1 multiplies by conj(b)
    parameter integer IN_REG = 1,  // 0 when the caller drives a and b from registers
    parameter integer P_W    = A_W + B_W + 1
) (
    input  wire                  clk,
    input  wire signed [A_W-1:0] a_re,
    input  wire signed [A_W-1:0] a_im,
    input  wire signed [B_W-1:0] b_re,
    input  wire signed [B_W-1:0] b_im,
    output reg signed  [P_W-1:0] p_re,
    output reg signed  [P_W-1:0] p_im
);

  /* verilator lint_off UNUSEDPARAM */
  // Cycles from a and b to p, for instantiating modules to quote.
  localparam integer LATENCY = IN_REG + 2;
  /* verilator lint_on UNUSEDPARAM */

  // OPERAND REGISTERS
  wire signed [A_W-1:0] op_a_re;
  wire signed [A_W-1:0] op_a_im;
  wire signed [B_W-1:0] op_b_re;
  wire signed [B_W-1:0] op_b_im;

  generate
    if (IN_REG != 0) begin : g_in_reg
      reg signed [A_W-1:0] a_re_reg;
      reg signed [A_W-1:0] a_im_reg;
      reg signed [B_W-1:0] b_re_reg;
      reg signed [B_W-1:0] b_im_reg;

      always @(posedge clk) begin
        a_re_reg <= a_re;
        a_im_reg <= a_im;
        b_re_reg <= b_re;
        b_im_reg <= b_im;
      end

      assign op_a_re = a_re_reg;
      assign op_a_im = a_im_reg;
      assign op_b_re = b_re_reg;
      assign op_b_im = b_im_reg;
    end else begin : g_in_wire
      assign op_a_re = a_re;
      assign op_a_im = a_im;
      assign op_b_re = b_re;
      assign op_b_im = b_im;
    end
  endgenerate

  // PARTIAL PRODUCTS
  localparam integer MUL_W = A_W + B_W;

  reg signed [MUL_W-1:0] rr_reg;
  reg signed [MUL_W-1:0] ii_reg;
  reg signed [MUL_W-1:0] ri_reg;
  reg signed [MUL_W-1:0] ir_reg;

  always @(posedge clk) begin
    rr_reg <= op_a_re * op_b_re;
    ii_reg <= op_a_im * op_b_im;
    ri_reg <= op_a_re * op_b_im;
    ir_reg <= op_a_im * op_b_re;
  end

  // FINAL SUMS
  wire signed [P_W-1:0] rr_ext = {{(P_W - MUL_W) {rr_reg[MUL_W-1]}}, rr_reg};
  wire signed [P_W-1:0] ii_ext = {{(P_W - MUL_W) {ii_reg[MUL_W-1]}}, ii_reg};
  wire signed [P_W-1:0] ri_ext = {{(P_W - MUL_W) {ri_reg[MUL_W-1]}}, ri_reg};
  wire signed [P_W-1:0] ir_ext = {{(P_W - MUL_W) {ir_reg[MUL_W-1]}}, ir_reg};

  always @(posedge clk) begin
    if (CONJ_B != 0) begin
      p_re <= rr_ext + ii_ext;
      p_im <= ir_ext - ri_ext;
    end else begin
      p_re <= rr_ext - ii_ext;
      p_im <= ri_ext + ir_ext;
    end
  end

endmodule
