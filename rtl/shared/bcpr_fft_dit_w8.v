// Elastic inverse radix-2 delay-feedback stage with the W8 factors
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_w8 #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer STAGE      = 4,
    parameter integer TRANSFORMS = 1              // transforms run in lockstep
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [TRANSFORMS*LANES*2*W-1:0] s_data,
    output wire                            m_valid,
    output wire [TRANSFORMS*LANES*2*W-1:0] m_data
);

  localparam integer HALF_BEATS = (1 << STAGE) / LANES;
  localparam integer UNIT_SHIFT = `BCPR_TW_W - 2;  // 1.0 = 2^14
  localparam integer PRE_W = W + 1;
  localparam integer T_W = PRE_W + UNIT_SHIFT;  // K x and 2^14 x
  localparam integer HIGH_W = T_W + 1 - UNIT_SHIFT;  // 2^14 a +- t above bit 14
  // kept bits of a sum: everything from bit 14 up and a sticky bit
  localparam integer PART_W = HIGH_W + 1;
  localparam integer ENTRY_W = 2 * PART_W;
  localparam integer PATHS = TRANSFORMS * LANES;

  // SEQUENCING
  // The control runs at the stage input and its decisions reach the
  // butterfly two cycles later, with the data.
  wire       second_half;
  wire [1:0] select;
  wire       take;

  bcpr_fft_dit_ctrl #(
      .HALF_BEATS(HALF_BEATS),
      .SELECT_W  (2)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (s_valid),
      .second_half(second_half),
      .select     (select),
      .take       (take)
  );

  // W8 factor of a second operand, m = 2 m2 + m3 from the top offset bits:
  // 1, (K, K), j and (-K, K). The real part of t is subtracted for m2 set.
  wire factor_k = second_half && select[0];
  wire factor_m2 = second_half && select[1];

  reg [1:0] valid_pipe_reg;
  reg [1:0] take_pipe_reg;
  reg [1:0] second_pipe_reg;
  reg pre_k_reg;
  reg pre_m2_reg;
  reg scale_m2_reg;
  reg op_valid_reg;
  reg m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg  <= 2'b00;
      take_pipe_reg   <= 2'b00;
      second_pipe_reg <= 2'b00;
      pre_k_reg       <= 1'b0;
      pre_m2_reg      <= 1'b0;
      scale_m2_reg    <= 1'b0;
      op_valid_reg    <= 1'b0;
      m_valid_reg     <= 1'b0;
    end else begin
      valid_pipe_reg  <= {valid_pipe_reg[0], s_valid};
      take_pipe_reg   <= {take_pipe_reg[0], take};
      second_pipe_reg <= {second_pipe_reg[0], second_half};
      pre_k_reg       <= factor_k;
      pre_m2_reg      <= factor_m2;
      scale_m2_reg    <= pre_m2_reg;
      op_valid_reg    <= take_pipe_reg[1];
      m_valid_reg     <= op_valid_reg;
    end
  end

  assign m_valid = m_valid_reg;

  wire bf_valid = valid_pipe_reg[1];
  wire bf_take = take_pipe_reg[1];
  wire bf_second = second_pipe_reg[1];

  // DELAY MEMORY
  // First operands wait here for their pair, then the partly rounded
  // differences for their turn. Every lane of every transform shares one
  // memory word.
  wire [PATHS*ENTRY_W-1:0] delay_push;
  wire [PATHS*ENTRY_W-1:0] delay_head;

  bcpr_fft_delay #(
      .WIDTH(PATHS * ENTRY_W),
      .DEPTH(HALF_BEATS)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bf_valid),
      .push_data(delay_push),
      .pop      (bf_take),
      .head     (delay_head)
  );

  // LANE DATAPATHS
  // Path t LANES + l is lane l of transform t.
  genvar path;
  genvar part;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      wire signed [    W-1:0] in_re = s_data[2*W*path+:W];
      wire signed [    W-1:0] in_im = s_data[2*W*path+W+:W];
      wire signed [PRE_W-1:0] in_re_ext = {in_re[W-1], in_re};
      wire signed [PRE_W-1:0] in_im_ext = {in_im[W-1], in_im};
      wire signed [PRE_W-1:0] sum = in_re_ext + in_im_ext;
      wire signed [PRE_W-1:0] dif = in_re_ext - in_im_ext;

      // Part 0 is the real component and part 1 the imaginary one.
      for (part = 0; part < 2; part = part + 1) begin : g_part
        // pre-add, x of t = K x or 2^14 x, negated later for m2 on the real part
        reg signed [PRE_W-1:0] pre_reg;

        always @(posedge clk) begin
          if (factor_k) begin
            pre_reg <= (factor_m2 == (part == 0)) ? sum : dif;
          end else begin
            pre_reg <= (factor_m2 == (part == 0)) ? in_im_ext : in_re_ext;
          end
        end

        // scaling by K = 2^13 + 2^11 + 2^10 + 2^8 + 2^6 + 1 in carry-save form
        wire signed [T_W-1:0] x = {{UNIT_SHIFT{pre_reg[PRE_W-1]}}, pre_reg};
        wire [T_W-1:0] term0 = x <<< 13;
        wire [T_W-1:0] term1 = x <<< 11;
        wire [T_W-1:0] term2 = x <<< 10;
        wire [T_W-1:0] term3 = x <<< 8;
        wire [T_W-1:0] term4 = x <<< 6;
        wire [T_W-1:0] term5 = x;
        wire [T_W-1:0] sum_a = term0 ^ term1 ^ term2;
        wire [T_W-1:0] carry_a = ((term0 & term1) | (term0 & term2) | (term1 & term2)) << 1;
        wire [T_W-1:0] sum_b = term3 ^ term4 ^ term5;
        wire [T_W-1:0] carry_b = ((term3 & term4) | (term3 & term5) | (term4 & term5)) << 1;
        wire [T_W-1:0] sum_c = sum_a ^ carry_a ^ sum_b;
        wire [T_W-1:0] carry_c = ((sum_a & carry_a) | (sum_a & sum_b) | (carry_a & sum_b)) << 1;
        wire [T_W-1:0] sum_d = sum_c ^ carry_c ^ carry_b;
        wire [T_W-1:0] carry_d = ((sum_c & carry_c) | (sum_c & carry_b) | (carry_c & carry_b)) << 1;
        wire [T_W-1:0] unit = x <<< UNIT_SHIFT;
        reg [T_W-1:0] t_reg;

        always @(posedge clk) begin
          t_reg <= pre_k_reg ? sum_d + carry_d : unit;
        end

        // butterfly on 2^14 a + t and 2^14 a - t, above bit 14
        // The low bits of 2^14 a are zero, so those of the sum are those of t
        // and the difference borrows exactly when they are not zero.
        wire [PART_W-1:0] head = delay_head[ENTRY_W*path+PART_W*part+:PART_W];
        wire signed [HIGH_W-1:0] first = {{(HIGH_W - W) {head[W-1]}}, head[W-1:0]};
        wire signed [HIGH_W-1:0] t_high = {t_reg[T_W-1], t_reg[T_W-1:UNIT_SHIFT]};
        wire sticky = |t_reg[UNIT_SHIFT-1:0];
        wire signed [HIGH_W-1:0] borrow = {{(HIGH_W - 1) {1'b0}}, sticky};
        wire signed [HIGH_W-1:0] add_high = first + t_high;
        wire signed [HIGH_W-1:0] sub_high = first - t_high - borrow;
        wire negate = (part == 0) && scale_m2_reg;
        wire [PART_W-1:0] plus_part = {negate ? sub_high : add_high, sticky};
        wire [PART_W-1:0] minus_part = {negate ? add_high : sub_high, sticky};
        // a first operand passed the scaling as 2^14 a
        wire [W-1:0] first_in = t_reg[UNIT_SHIFT+:W];
        wire [PART_W-1:0] first_ext = {{(PART_W - W) {first_in[W-1]}}, first_in};

        assign delay_push[ENTRY_W*path+PART_W*part+:PART_W] = bf_second ? minus_part : first_ext;

        // rounding and saturation
        reg  [PART_W-1:0] op_reg;
        wire [     W-1:0] result;
        reg  [     W-1:0] out_reg;

        always @(posedge clk) begin
          op_reg <= bf_second ? plus_part : head;
        end

        bcpr_fft_round #(
            .IN_W (PART_W),
            .SHIFT(2),
            .OUT_W(W)
        ) u_round (
            .value (op_reg),
            .result(result)
        );

        always @(posedge clk) begin
          out_reg <= result;
        end

        assign m_data[2*W*path+W*part+:W] = out_reg;
      end
    end
  endgenerate

endmodule
