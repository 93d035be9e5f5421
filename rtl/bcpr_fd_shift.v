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
    input  wire [OUTS*2*`BCPR_IFFT_W-1:0] t_copy,  // t again, for the e_second products
    output wire [OUTS*2*`BCPR_IFFT_W-1:0] t_shift
);

  localparam integer TW = `BCPR_IFFT_W;
  localparam integer EW = `BCPR_TW_W;
  localparam integer T_LOW_W = TW / 2;  // unsigned low part of t
  localparam integer T_HIGH_W = TW - T_LOW_W;
  localparam integer E_LOW_W = EW / 2;  // unsigned low part of e
  localparam integer E_HIGH_W = EW - E_LOW_W;
  localparam integer LOW_LOW_W = T_LOW_W + E_LOW_W + 2;
  localparam integer LOW_HIGH_W = T_LOW_W + E_HIGH_W + 1;
  localparam integer HIGH_LOW_W = T_HIGH_W + E_LOW_W + 1;
  localparam integer HIGH_HIGH_W = T_HIGH_W + E_HIGH_W;
  localparam integer SUM_W = TW + EW + 1;
  localparam integer SPLIT_W = SUM_W / 2;  // low half of the final add
  localparam integer TERMS = 9;  // eight partial products and a constant
  localparam [SUM_W-1:0] NEGATE_CARRY = 4;  // the +1 of four inverted terms
  localparam signed [EW-1:0] ONE = `BCPR_UNIT_ONE;
  localparam signed [EW-1:0] MINUS_ONE = -`BCPR_UNIT_ONE;

  // Product order: t_real e_first, t_imag e_second, t_imag e_first,
  // t_real e_second
  localparam integer REAL_FIRST = 0;
  localparam integer IMAG_SECOND = 1;
  localparam integer IMAG_FIRST = 2;
  localparam integer REAL_SECOND = 3;

  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-2:0] majority;
    begin
      majority = (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) |
          (b[SUM_W-2:0] & c[SUM_W-2:0]);
      compress = {majority, 1'b0, a ^ b ^ c};
    end
  endfunction

  // Carry over sum of all terms, one 3:2 row per term
  function [2*SUM_W-1:0] reduce;
    input [TERMS*SUM_W-1:0] terms;
    reg [2*SUM_W-1:0] pair;
    integer index;
    begin
      pair = {terms[SUM_W+:SUM_W], terms[0+:SUM_W]};
      for (index = 2; index < TERMS; index = index + 1) begin
        pair = compress(pair[SUM_W-1:0], pair[2*SUM_W-1:SUM_W], terms[index*SUM_W+:SUM_W]);
      end
      reduce = pair;
    end
  endfunction

  // Weight of a partial product
  function [SUM_W-1:0] place;
    input [SUM_W-1:0] value;
    input integer weight;
    begin
      place = value << weight;
    end
  endfunction

  // TWIDDLE INDEX
  localparam integer PHASE_W = 9;

  wire [10:0] index = k * m;

  (* keep = "true" *) reg [PHASE_W-1:0] sine_phase_reg;
  (* keep = "true" *) reg [PHASE_W-1:0] cosine_phase_reg;
  reg [1:0] quadrant_index_reg;
  reg special_index_reg;
  reg odd_index_reg;

  always @(posedge clk) begin
    sine_phase_reg     <= index[PHASE_W-1:0];
    cosine_phase_reg   <= index[PHASE_W-1:0];
    quadrant_index_reg <= index[10:PHASE_W];
    special_index_reg  <= special;
    odd_index_reg      <= m[0];
  end

  // QUARTER-WAVE TABLES
  // The twiddle ROM is read in quadrant 3, where it gives the sine on wr and
  // the cosine on wi without negation, and the quadrant is folded in after its
  // register. This keeps the negation off the table path and gives each table
  // an address register of its own; with one ROM the address fanned out to
  // some 80 unbuffered loads.
  wire signed [EW-1:0] sine;
  wire signed [EW-1:0] cosine;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EW-1:0] sine_unused;  // cosine of the sine table read, not used
  wire [EW-1:0] cosine_unused;  // sine of the cosine table read, not used
  /* verilator lint_on UNUSEDSIGNAL */

  bcpr_twiddle_rom u_sine (
      .clk (clk),
      .addr({2'd3, sine_phase_reg}),
      .wr  (sine),
      .wi  (sine_unused)
  );

  bcpr_twiddle_rom u_cosine (
      .clk (clk),
      .addr({2'd3, cosine_phase_reg}),
      .wr  (cosine_unused),
      .wi  (cosine)
  );

  reg [1:0] quadrant_rom_reg;
  reg       special_rom_reg;
  reg       odd_rom_reg;

  always @(posedge clk) begin
    quadrant_rom_reg <= quadrant_index_reg;
    special_rom_reg  <= special_index_reg;
    odd_rom_reg      <= odd_index_reg;
  end

  // QUADRANT FOLDING
  wire signed [EW-1:0] sine_negated = -sine;
  wire signed [EW-1:0] cosine_negated = -cosine;
  reg signed  [EW-1:0] w_real;
  reg signed  [EW-1:0] w_imag;

  always @(*) begin
    case (quadrant_rom_reg)
      2'd0: begin
        w_real = cosine;
        w_imag = sine_negated;
      end
      2'd1: begin
        w_real = sine_negated;
        w_imag = cosine_negated;
      end
      2'd2: begin
        w_real = cosine_negated;
        w_imag = sine;
      end
      default: begin
        w_real = sine;
        w_imag = cosine;
      end
    endcase
  end

  // SPECIAL BIN FLAGS
  reg special_e_reg;
  reg special_product_reg;

  always @(posedge clk) begin
    special_e_reg       <= special_rom_reg;
    special_product_reg <= special_e_reg;
  end

  genvar out_index;
  genvar product;
  generate
    for (out_index = 0; out_index < OUTS; out_index = out_index + 1) begin : g_out
      // PARTIAL PRODUCTS
      // A 24 x 16 product does not fit the cycle, so t and e are both split in
      // halves and the four partial products enter the carry-save sum. E is
      // the conjugate of W, so the W imaginary part enters with its sign folded
      // into the sums. Bin 0 takes (1, 0) and bin 1,024 is negated for odd m
      // through the second coefficient. Each half of t reads its own copy of e.
      wire [SUM_W-1:0] terms[0:15];

      for (product = 0; product < 4; product = product + 1) begin : g_product
        localparam [0:0] SECOND = (product == IMAG_SECOND) || (product == REAL_SECOND);
        localparam [0:0] IMAG = (product == IMAG_SECOND) || (product == IMAG_FIRST);

        wire [2*TW-1:0] t_pair = SECOND ? t_copy[2*TW*out_index+:2*TW] : t[2*TW*out_index+:2*TW];
        wire [  TW-1:0] t_word = IMAG ? t_pair[TW+:TW] : t_pair[0+:TW];

        wire [  EW-1:0] e_special = (SECOND && odd_rom_reg) ? MINUS_ONE : ONE;
        wire [  EW-1:0] e_next = special_rom_reg ? e_special : (SECOND ? w_imag : w_real);

        (* keep = "true" *)reg  [  EW-1:0] e_reg;  // products with the low half of t
        (* keep = "true" *)reg  [  EW-1:0] e_copy_reg;  // products with the high half

        always @(posedge clk) begin
          e_reg      <= e_next;
          e_copy_reg <= e_next;
        end

        wire signed [T_LOW_W:0] t_low = {1'b0, t_word[T_LOW_W-1:0]};
        wire signed [T_HIGH_W-1:0] t_high = t_word[TW-1:T_LOW_W];
        wire signed [E_LOW_W:0] e_low = {1'b0, e_reg[E_LOW_W-1:0]};
        wire signed [E_HIGH_W-1:0] e_high = e_reg[EW-1:E_LOW_W];
        wire signed [E_LOW_W:0] e_copy_low = {1'b0, e_copy_reg[E_LOW_W-1:0]};
        wire signed [E_HIGH_W-1:0] e_copy_high = e_copy_reg[EW-1:E_LOW_W];

        reg signed [LOW_LOW_W-1:0] low_low_reg;
        reg signed [LOW_HIGH_W-1:0] low_high_reg;
        reg signed [HIGH_LOW_W-1:0] high_low_reg;
        reg signed [HIGH_HIGH_W-1:0] high_high_reg;

        always @(posedge clk) begin
          low_low_reg   <= t_low * e_low;
          low_high_reg  <= t_low * e_high;
          high_low_reg  <= t_high * e_copy_low;
          high_high_reg <= t_high * e_copy_high;
        end

        wire [SUM_W-1:0] low_low_wide = {
          {(SUM_W - LOW_LOW_W) {low_low_reg[LOW_LOW_W-1]}}, low_low_reg
        };
        wire [SUM_W-1:0] low_high_wide = {
          {(SUM_W - LOW_HIGH_W) {low_high_reg[LOW_HIGH_W-1]}}, low_high_reg
        };
        wire [SUM_W-1:0] high_low_wide = {
          {(SUM_W - HIGH_LOW_W) {high_low_reg[HIGH_LOW_W-1]}}, high_low_reg
        };
        wire [SUM_W-1:0] high_high_wide = {
          {(SUM_W - HIGH_HIGH_W) {high_high_reg[HIGH_HIGH_W-1]}}, high_high_reg
        };

        assign terms[4*product]   = low_low_wide;
        assign terms[4*product+1] = place(low_high_wide, E_LOW_W);
        assign terms[4*product+2] = place(high_low_wide, T_LOW_W);
        assign terms[4*product+3] = place(high_high_wide, T_LOW_W + E_LOW_W);
      end

      // CARRY-SAVE SUMS
      // The special bins keep t_real e_first and t_imag e_second alone.
      reg [TERMS*SUM_W-1:0] real_terms;
      reg [TERMS*SUM_W-1:0] imag_terms;
      reg [SUM_W-1:0] real_sum_reg;
      reg [SUM_W-1:0] real_carry_reg;
      reg [SUM_W-1:0] imag_sum_reg;
      reg [SUM_W-1:0] imag_carry_reg;

      integer term;
      always @(*) begin
        for (term = 0; term < 4; term = term + 1) begin
          real_terms[term*SUM_W+:SUM_W] = terms[4*REAL_FIRST+term];
          real_terms[(term+4)*SUM_W+:SUM_W] = special_product_reg ? {SUM_W{1'b0}} :
              terms[4*IMAG_SECOND+term];
          imag_terms[term*SUM_W+:SUM_W] = special_product_reg ? terms[4*IMAG_SECOND+term] :
              terms[4*IMAG_FIRST+term];
          imag_terms[(term+4)*SUM_W+:SUM_W] = special_product_reg ? {SUM_W{1'b1}} :
              ~terms[4*REAL_SECOND+term];
        end
        real_terms[8*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        imag_terms[8*SUM_W+:SUM_W] = NEGATE_CARRY;
      end

      wire [2*SUM_W-1:0] real_pair = reduce(real_terms);
      wire [2*SUM_W-1:0] imag_pair = reduce(imag_terms);

      always @(posedge clk) begin
        real_sum_reg   <= real_pair[SUM_W-1:0];
        real_carry_reg <= real_pair[2*SUM_W-1:SUM_W];
        imag_sum_reg   <= imag_pair[SUM_W-1:0];
        imag_carry_reg <= imag_pair[2*SUM_W-1:SUM_W];
      end

      // FINAL ADD
      // The carry propagate add takes two cycles, low half first.
      reg [SPLIT_W:0] real_low_reg;  // carry out over the low sum
      reg [SPLIT_W:0] imag_low_reg;
      reg [SUM_W-SPLIT_W-1:0] real_sum_high_reg;
      reg [SUM_W-SPLIT_W-1:0] real_carry_high_reg;
      reg [SUM_W-SPLIT_W-1:0] imag_sum_high_reg;
      reg [SUM_W-SPLIT_W-1:0] imag_carry_high_reg;
      reg [SUM_W-1:0] real_total_reg;
      reg [SUM_W-1:0] imag_total_reg;

      always @(posedge clk) begin
        real_low_reg <= {1'b0, real_sum_reg[SPLIT_W-1:0]} + {1'b0, real_carry_reg[SPLIT_W-1:0]};
        imag_low_reg <= {1'b0, imag_sum_reg[SPLIT_W-1:0]} + {1'b0, imag_carry_reg[SPLIT_W-1:0]};
        real_sum_high_reg <= real_sum_reg[SUM_W-1:SPLIT_W];
        real_carry_high_reg <= real_carry_reg[SUM_W-1:SPLIT_W];
        imag_sum_high_reg <= imag_sum_reg[SUM_W-1:SPLIT_W];
        imag_carry_high_reg <= imag_carry_reg[SUM_W-1:SPLIT_W];
      end

      always @(posedge clk) begin
        real_total_reg <= {
          real_sum_high_reg + real_carry_high_reg + real_low_reg[SPLIT_W], real_low_reg[SPLIT_W-1:0]
        };
        imag_total_reg <= {
          imag_sum_high_reg + imag_carry_high_reg + imag_low_reg[SPLIT_W], imag_low_reg[SPLIT_W-1:0]
        };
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
          .value (real_total_reg),
          .result(real_round)
      );

      bcpr_fd_round #(
          .IN_W (SUM_W),
          .SHIFT(14),
          .OUT_W(TW)
      ) u_imag_round (
          .value (imag_total_reg),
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
