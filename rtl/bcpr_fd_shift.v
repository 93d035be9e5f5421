// Linear phase E(k m mod 2048) applied to the MIMO outputs of a bin
`include "bcpr_defines.vh"

module bcpr_fd_shift #(
    parameter integer OUTS = 4  // output subcarriers per cycle
) (
    input wire clk,

    // Bin and first sample, three cycles ahead of t
    input wire [ 9:0] k,
    input wire [10:0] m,
    input wire        special, // bins 0 and 1,024, no rotation

    input  wire [OUTS*2*`BCPR_IFFT_W-1:0] t,
    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t_shift
);

  localparam integer TW = `BCPR_IFFT_W;
  localparam integer EW = `BCPR_TW_W;
  localparam integer PRODUCT_W = TW + EW;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam signed [EW-1:0] ONE = `BCPR_UNIT_ONE;
  localparam signed [EW-1:0] MINUS_ONE = -`BCPR_UNIT_ONE;

  // TWIDDLE INDEX
  reg [10:0] index_reg;
  reg        special_index_reg;
  reg        odd_index_reg;

  always @(posedge clk) begin
    index_reg         <= k * m;
    special_index_reg <= special;
    odd_index_reg     <= m[0];
  end

  wire signed [EW-1:0] w_real;
  wire signed [EW-1:0] w_imag;
  reg                  special_rom_reg;
  reg                  odd_rom_reg;

  bcpr_twiddle_rom u_twiddle (
      .clk (clk),
      .addr(index_reg),
      .wr  (w_real),
      .wi  (w_imag)
  );

  always @(posedge clk) begin
    special_rom_reg <= special_index_reg;
    odd_rom_reg     <= odd_index_reg;
  end

  // MULTIPLIER INPUTS
  // E is the conjugate of W, so the W imaginary part enters with its sign
  // folded into the sums. Bin 0 takes (1, 0) and bin 1,024 is negated for odd m
  // through the second coefficient.
  reg signed [EW-1:0] e_first_reg;
  reg signed [EW-1:0] e_second_reg;
  reg                 special_e_reg;
  reg                 special_product_reg;

  always @(posedge clk) begin
    e_first_reg         <= special_rom_reg ? ONE : w_real;
    e_second_reg        <= special_rom_reg ? (odd_rom_reg ? MINUS_ONE : ONE) : w_imag;
    special_e_reg       <= special_rom_reg;
    special_product_reg <= special_e_reg;
  end

  genvar out_index;
  generate
    for (out_index = 0; out_index < OUTS; out_index = out_index + 1) begin : g_out
      wire signed [TW-1:0] t_real = t[2*TW*out_index+:TW];
      wire signed [TW-1:0] t_imag = t[2*TW*out_index+TW+:TW];

      // PRODUCTS
      reg signed [PRODUCT_W-1:0] real_first_reg;  // t_real e_first
      reg signed [PRODUCT_W-1:0] imag_second_reg;  // t_imag e_second
      reg signed [PRODUCT_W-1:0] imag_first_reg;  // t_imag e_first
      reg signed [PRODUCT_W-1:0] real_second_reg;  // t_real e_second

      always @(posedge clk) begin
        real_first_reg  <= t_real * e_first_reg;
        imag_second_reg <= t_imag * e_second_reg;
        imag_first_reg  <= t_imag * e_first_reg;
        real_second_reg <= t_real * e_second_reg;
      end

      // SUMS
      reg signed [SUM_W-1:0] real_sum_reg;
      reg signed [SUM_W-1:0] imag_sum_reg;

      always @(posedge clk) begin
        if (special_product_reg) begin
          real_sum_reg <= {real_first_reg[PRODUCT_W-1], real_first_reg};
          imag_sum_reg <= {imag_second_reg[PRODUCT_W-1], imag_second_reg};
        end else begin
          real_sum_reg <= real_first_reg + imag_second_reg;
          imag_sum_reg <= imag_first_reg - real_second_reg;
        end
      end

      // ROUND AND SATURATE
      wire [TW-1:0] real_round;
      wire [TW-1:0] imag_round;
      reg  [TW-1:0] real_shift_reg;
      reg  [TW-1:0] imag_shift_reg;

      bcpr_fd_round #(
          .IN_W (SUM_W),
          .SHIFT(14),
          .OUT_W(TW)
      ) u_real_round (
          .value (real_sum_reg),
          .result(real_round)
      );

      bcpr_fd_round #(
          .IN_W (SUM_W),
          .SHIFT(14),
          .OUT_W(TW)
      ) u_imag_round (
          .value (imag_sum_reg),
          .result(imag_round)
      );

      always @(posedge clk) begin
        real_shift_reg <= real_round;
        imag_shift_reg <= imag_round;
      end

      assign t_shift[2*TW*out_index+:2*TW] = {imag_shift_reg, real_shift_reg};
    end
  endgenerate

endmodule
