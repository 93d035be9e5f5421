// Complex multiplier cut for the proofs: the products are left undriven and become free
module bcpr_cmul3 #(
    parameter integer A_W = 18,
    parameter integer B_W = 16,
    parameter integer BS_W = B_W + 1,
    parameter integer IN_REG = 1,
    parameter integer P_W = A_W + B_W + 1
) (
    input  wire                   clk,
    input  wire signed [ A_W-1:0] a_re,
    input  wire signed [ A_W-1:0] a_im,
    input  wire signed [ B_W-1:0] b_re,
    input  wire signed [BS_W-1:0] b_sum,
    input  wire signed [BS_W-1:0] b_dif,
    output wire signed [ P_W-1:0] p_re,
    output wire signed [ P_W-1:0] p_im
);

endmodule
