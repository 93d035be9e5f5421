// Complex product of C row words with the four intensity spectra of a bin
`include "bcpr_defines.vh"

module bcpr_fd_mac #(
    parameter integer OUTS = 4  // output subcarriers per cycle
) (
    input wire clk,

    input wire [OUTS*4*2*`BCPR_COEF_W-1:0] c_row,   // word s * 4 + t, imag over real
    input wire [  4*2*(`BCPR_FFT_W+1)-1:0] f,
    input wire                             special, // real c0 over c1024 products

    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t,
    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t_copy  // t again, for the second shift products
);

  localparam integer CW = `BCPR_COEF_W;
  localparam integer FW = `BCPR_FFT_W + 1;
  localparam integer C_LOW_W = CW / 2;  // unsigned low part of a coefficient
  localparam integer C_HIGH_W = CW - C_LOW_W;
  localparam integer F_LOW_W = 10;  // unsigned low part of a spectrum value
  localparam integer F_HIGH_W = FW - F_LOW_W;
  localparam integer LOW_LOW_W = C_LOW_W + F_LOW_W + 2;
  localparam integer LOW_HIGH_W = C_LOW_W + F_HIGH_W + 1;
  localparam integer HIGH_LOW_W = C_HIGH_W + F_LOW_W + 1;
  localparam integer HIGH_HIGH_W = C_HIGH_W + F_HIGH_W;
  localparam integer ACC_W = CW + FW + 3;
  localparam integer SPLIT_W = ACC_W / 2;  // low half of the final add
  localparam integer TERMS = 33;  // 32 partial products and a constant
  localparam integer LEVELS = 8;  // 3:2 levels that take 33 terms to two
  localparam integer TW = `BCPR_IFFT_W;
  localparam [ACC_W-1:0] NEGATE_CARRY = 16;  // the +1 of 16 inverted terms

  // Product order within an input
  localparam integer AC = 0;
  localparam integer BD = 1;
  localparam integer AD = 2;
  localparam integer BC = 3;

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

  // Carry over sum of all terms by a tree of 3:2 compressors. Each level
  // compresses the rows in groups of three and passes one or two left over.
  function [2*ACC_W-1:0] reduce;
    input [TERMS*ACC_W-1:0] terms;
    reg [ACC_W-1:0] row[0:TERMS-1];
    reg [2*ACC_W-1:0] pair;
    integer count;
    integer next;
    integer index;
    integer level;
    begin
      for (index = 0; index < TERMS; index = index + 1) begin
        row[index] = terms[index*ACC_W+:ACC_W];
      end
      count = TERMS;
      for (level = 0; level < LEVELS; level = level + 1) begin
        next = 0;
        for (index = 0; index < TERMS; index = index + 3) begin
          if (index + 2 < count) begin
            pair = compress(row[index], row[index+1], row[index+2]);
            row[next] = pair[ACC_W-1:0];
            row[next+1] = pair[2*ACC_W-1:ACC_W];
            next = next + 2;
          end else if (index + 1 < count) begin
            row[next] = row[index];
            row[next+1] = row[index+1];
            next = next + 2;
          end else if (index < count) begin
            row[next] = row[index];
            next = next + 1;
          end
        end
        count = next;
      end
      reduce = {row[1], row[0]};
    end
  endfunction

  // Weight of a sign-extended partial product
  function [ACC_W-1:0] place;
    input [ACC_W-1:0] value;
    input integer weight;
    begin
      place = value << weight;
    end
  endfunction

  // MULTIPLIER INPUTS
  // The operand registers are copied per output and per pair of products.
  // The keep attribute stops synthesis from merging the copies, which left up
  // to 77 loads on one unbuffered register.
  (* keep = "true" *) reg [OUTS*4*2*CW-1:0] c_first_reg;  // ac and bd products
  (* keep = "true" *) reg [OUTS*4*2*CW-1:0] c_second_reg;  // ad and bc products
  reg special_reg;

  always @(posedge clk) begin
    c_first_reg  <= c_row;
    c_second_reg <= c_row;
    special_reg  <= special;
  end

  genvar out_index;
  genvar in_index;
  genvar product;
  genvar copy;
  generate
    for (out_index = 0; out_index < OUTS; out_index = out_index + 1) begin : g_out
      (* keep = "true" *) reg [4*2*FW-1:0] f_first_reg;  // ac and bd products
      (* keep = "true" *) reg [4*2*FW-1:0] f_second_reg;  // ad and bc products
      (* keep = "true" *) reg special_sum_reg;

      always @(posedge clk) begin
        f_first_reg     <= f;
        f_second_reg    <= f;
        special_sum_reg <= special_reg;
      end

      // PARTIAL PRODUCTS
      // A full 16 x 19 product does not fit the cycle, so the coefficient and
      // the spectrum value are both split in halves and the four partial
      // products enter the carry-save sum.
      wire [ACC_W-1:0] terms[0:63];  // input, product, part

      for (in_index = 0; in_index < 4; in_index = in_index + 1) begin : g_in
        localparam integer WORD = 2 * CW * (4 * out_index + in_index);

        for (product = 0; product < 4; product = product + 1) begin : g_product
          localparam [0:0] SECOND = (product == AD) || (product == BC);
          localparam [0:0] C_IMAG = (product == BD) || (product == BC);
          localparam [0:0] F_IMAG = (product == BD) || (product == AD);

          wire [2*CW-1:0] c_word = SECOND ? c_second_reg[WORD+:2*CW] : c_first_reg[WORD+:2*CW];
          wire [CW-1:0] c_value = C_IMAG ? c_word[CW+:CW] : c_word[0+:CW];
          wire [2*FW-1:0] f_pair = SECOND ? f_second_reg[2*FW*in_index+:2*FW] :
              f_first_reg[2*FW*in_index+:2*FW];
          wire [FW-1:0] f_value = F_IMAG ? f_pair[FW+:FW] : f_pair[0+:FW];

          wire signed [C_LOW_W:0] c_low = {1'b0, c_value[C_LOW_W-1:0]};
          wire signed [C_HIGH_W-1:0] c_high = c_value[CW-1:C_LOW_W];
          wire signed [F_LOW_W:0] f_low = {1'b0, f_value[F_LOW_W-1:0]};
          wire signed [F_HIGH_W-1:0] f_high = f_value[FW-1:F_LOW_W];

          reg signed [LOW_LOW_W-1:0] low_low_reg;
          reg signed [LOW_HIGH_W-1:0] low_high_reg;
          reg signed [HIGH_LOW_W-1:0] high_low_reg;
          reg signed [HIGH_HIGH_W-1:0] high_high_reg;

          always @(posedge clk) begin
            low_low_reg   <= c_low * f_low;
            low_high_reg  <= c_low * f_high;
            high_low_reg  <= c_high * f_low;
            high_high_reg <= c_high * f_high;
          end

          localparam integer BASE = 4 * (4 * in_index + product);

          assign terms[BASE] = {{(ACC_W - LOW_LOW_W) {low_low_reg[LOW_LOW_W-1]}}, low_low_reg};
          assign terms[BASE+1] = place(
              {{(ACC_W - LOW_HIGH_W) {low_high_reg[LOW_HIGH_W-1]}}, low_high_reg}, F_LOW_W
          );
          assign terms[BASE+2] = place(
              {{(ACC_W - HIGH_LOW_W) {high_low_reg[HIGH_LOW_W-1]}}, high_low_reg}, C_LOW_W
          );
          assign terms[BASE+3] = place(
              {
                {(ACC_W - HIGH_HIGH_W) {high_high_reg[HIGH_HIGH_W-1]}}, high_high_reg
              },
              C_LOW_W + F_LOW_W
          );
        end
      end

      // CARRY-SAVE SUMS
      // The special row keeps c0 F(0) in the real part and c1024 F(1024) in
      // the imaginary part instead of forming a complex product.
      reg [TERMS*ACC_W-1:0] real_terms;
      reg [TERMS*ACC_W-1:0] imag_terms;
      reg [ACC_W-1:0] real_sum_reg;
      reg [ACC_W-1:0] real_carry_reg;
      reg [ACC_W-1:0] imag_sum_reg;
      reg [ACC_W-1:0] imag_carry_reg;

      integer term;
      integer part;
      always @(*) begin
        for (term = 0; term < 4; term = term + 1) begin
          for (part = 0; part < 4; part = part + 1) begin
            real_terms[(4*term+part)*ACC_W+:ACC_W] = terms[4*(4*term+AC)+part];
            real_terms[(4*term+part+16)*ACC_W+:ACC_W] = special_sum_reg ? {ACC_W{1'b1}} :
                ~terms[4*(4*term+BD)+part];
            imag_terms[(4*term+part)*ACC_W+:ACC_W] = special_sum_reg ?
                terms[4*(4*term+BD)+part] : terms[4*(4*term+AD)+part];
            imag_terms[(4*term+part+16)*ACC_W+:ACC_W] = special_sum_reg ? {ACC_W{1'b0}} :
                terms[4*(4*term+BC)+part];
          end
        end
        real_terms[32*ACC_W+:ACC_W] = NEGATE_CARRY;
        imag_terms[32*ACC_W+:ACC_W] = {ACC_W{1'b0}};
      end

      wire [2*ACC_W-1:0] real_pair = reduce(real_terms);
      wire [2*ACC_W-1:0] imag_pair = reduce(imag_terms);

      always @(posedge clk) begin
        real_sum_reg   <= real_pair[ACC_W-1:0];
        real_carry_reg <= real_pair[2*ACC_W-1:ACC_W];
        imag_sum_reg   <= imag_pair[ACC_W-1:0];
        imag_carry_reg <= imag_pair[2*ACC_W-1:ACC_W];
      end

      // FINAL ADD
      // The carry propagate add takes two cycles, low half first.
      reg [SPLIT_W:0] real_low_reg;  // carry out over the low sum
      reg [SPLIT_W:0] imag_low_reg;
      reg [ACC_W-SPLIT_W-1:0] real_sum_high_reg;
      reg [ACC_W-SPLIT_W-1:0] real_carry_high_reg;
      reg [ACC_W-SPLIT_W-1:0] imag_sum_high_reg;
      reg [ACC_W-SPLIT_W-1:0] imag_carry_high_reg;

      always @(posedge clk) begin
        real_low_reg <= {1'b0, real_sum_reg[SPLIT_W-1:0]} + {1'b0, real_carry_reg[SPLIT_W-1:0]};
        imag_low_reg <= {1'b0, imag_sum_reg[SPLIT_W-1:0]} + {1'b0, imag_carry_reg[SPLIT_W-1:0]};
        real_sum_high_reg <= real_sum_reg[ACC_W-1:SPLIT_W];
        real_carry_high_reg <= real_carry_reg[ACC_W-1:SPLIT_W];
        imag_sum_high_reg <= imag_sum_reg[ACC_W-1:SPLIT_W];
        imag_carry_high_reg <= imag_carry_reg[ACC_W-1:SPLIT_W];
      end

      // ROUND AND SATURATE
      // The shift reads each t word in two products, so t is built twice, each
      // copy with its own high add and rounding to halve the saturation loads.
      for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
        (* keep = "true" *) reg [ACC_W-1:0] real_acc_reg;
        (* keep = "true" *) reg [ACC_W-1:0] imag_acc_reg;
        (* keep = "true" *) reg [TW-1:0] real_t_reg;
        (* keep = "true" *) reg [TW-1:0] imag_t_reg;
        wire [TW-1:0] real_round;
        wire [TW-1:0] imag_round;

        always @(posedge clk) begin
          real_acc_reg <= {
            real_sum_high_reg + real_carry_high_reg + real_low_reg[SPLIT_W],
            real_low_reg[SPLIT_W-1:0]
          };
          imag_acc_reg <= {
            imag_sum_high_reg + imag_carry_high_reg + imag_low_reg[SPLIT_W],
            imag_low_reg[SPLIT_W-1:0]
          };
        end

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

        if (copy == 0) begin : g_first
          assign t[2*TW*out_index+:2*TW] = {imag_t_reg, real_t_reg};
        end else begin : g_second
          assign t_copy[2*TW*out_index+:2*TW] = {imag_t_reg, real_t_reg};
        end
      end
    end
  endgenerate

endmodule
