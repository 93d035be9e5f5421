// Elastic inverse radix-2 delay-feedback stage with the W8 or W16 factors
`include "bcpr_shared_defines.vh"

module bcpr_fft_dit_rotate #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer STAGE      = 6,
    parameter integer DIGITS     = 2,             // 2: W8 factors, 3: W16 factors
    parameter integer TRANSFORMS = 1              // transforms run in lockstep
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [TRANSFORMS*LANES*2*W-1:0] s_data,
    output wire                            m_valid,
    output wire [TRANSFORMS*LANES*2*W-1:0] m_data
);

  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer HALF_BEATS = (1 << STAGE) / LANES;
  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer UNIT_SHIFT = `BCPR_TW_W - 2;  // 1.0 = 2^14
  localparam integer T_W = W + 15;  // exact product by a factor
  localparam integer HIGH_W = T_W + 1 - UNIT_SHIFT;  // 2^14 a +- t above bit 14
  // kept bits of a sum: everything from bit 14 up and a sticky bit
  localparam integer PART_W = HIGH_W + 1;
  localparam integer ENTRY_W = 2 * PART_W;
  localparam integer PATHS = TRANSFORMS * LANES;
  // The factor of a second operand comes from its position bits STAGE -
  // DIGITS to STAGE - 1, the top beat offset bits and below them, when the
  // offset is short, the top lane bits.
  localparam integer OFFSET_BITS = (HALF_BIT < DIGITS) ? HALF_BIT : DIGITS;
  localparam integer OFFSET_W = (OFFSET_BITS > 0) ? OFFSET_BITS : 1;
  localparam integer DIGIT_SHIFT = OFFSET_BITS + LANE_BITS - DIGITS;

  // SEQUENCING
  // The control runs at the stage input and its decisions reach the
  // butterfly three cycles later, with the data.
  wire                second_half;
  wire [OFFSET_W-1:0] offset;
  wire                take;

  bcpr_fft_dit_ctrl #(
      .HALF_BEATS(HALF_BEATS),
      .OFFSET_W  (OFFSET_W)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (s_valid),
      .second_half(second_half),
      .offset     (offset),
      .take       (take)
  );

  reg [2:0] valid_pipe_reg;
  reg [2:0] take_pipe_reg;
  reg [2:0] second_pipe_reg;
  reg       op_valid_reg;
  reg       m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg  <= 3'b000;
      take_pipe_reg   <= 3'b000;
      second_pipe_reg <= 3'b000;
      op_valid_reg    <= 1'b0;
      m_valid_reg     <= 1'b0;
    end else begin
      valid_pipe_reg  <= {valid_pipe_reg[1:0], s_valid};
      take_pipe_reg   <= {take_pipe_reg[1:0], take};
      second_pipe_reg <= {second_pipe_reg[1:0], second_half};
      op_valid_reg    <= take_pipe_reg[2];
      m_valid_reg     <= op_valid_reg;
    end
  end

  assign m_valid = m_valid_reg;

  wire bf_valid = valid_pipe_reg[2];
  wire bf_take = take_pipe_reg[2];
  wire bf_second = second_pipe_reg[2];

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
  genvar entry;
  genvar part;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam integer LANE = path % LANES;

      // factor E(128 m) of a second operand by its beat offset, m = digit for
      // W16 and 2 digit for W8, with digit the position bits from STAGE -
      // DIGITS up
      wire [2:0] factor_table[0:(1<<OFFSET_W)-1];

      for (entry = 0; entry < (1 << OFFSET_W); entry = entry + 1) begin : g_entry
        localparam integer POSITION = (entry << LANE_BITS) + LANE;
        localparam integer DIGIT = (POSITION >> DIGIT_SHIFT) % (1 << DIGITS);
        localparam integer FACTOR = DIGIT << (3 - DIGITS);
        assign factor_table[entry] = FACTOR[2:0];
      end

      wire [2:0] m = second_half ? factor_table[offset] : 3'd0;

      // exact product t, 2^14 a for a first operand
      wire signed [T_W-1:0] t_re;
      wire signed [T_W-1:0] t_im;

      bcpr_fft_rotate #(
          .V_W    (W),
          .INVERSE(1),
          .P_W    (T_W)
      ) u_rotate (
          .clk (clk),
          .m   (m),
          .v_re(s_data[2*W*path+:W]),
          .v_im(s_data[2*W*path+W+:W]),
          .p_re(t_re),
          .p_im(t_im)
      );

      // Part 0 is the real component and part 1 the imaginary one.
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [T_W-1:0] t = (part == 0) ? t_re : t_im;

        // butterfly on 2^14 a + t and 2^14 a - t, above bit 14
        // The low bits of 2^14 a are zero, so those of the sum are those of t
        // and the difference borrows exactly when they are not zero.
        wire [PART_W-1:0] head = delay_head[ENTRY_W*path+PART_W*part+:PART_W];
        wire signed [HIGH_W-1:0] first = {{(HIGH_W - W) {head[W-1]}}, head[W-1:0]};
        wire signed [HIGH_W-1:0] t_high = {t[T_W-1], t[T_W-1:UNIT_SHIFT]};
        wire sticky = |t[UNIT_SHIFT-1:0];
        wire signed [HIGH_W-1:0] borrow = {{(HIGH_W - 1) {1'b0}}, sticky};
        wire signed [HIGH_W-1:0] add_high = first + t_high;
        wire signed [HIGH_W-1:0] sub_high = first - t_high - borrow;
        wire [PART_W-1:0] plus_part = {add_high, sticky};
        wire [PART_W-1:0] minus_part = {sub_high, sticky};
        // a first operand passed the product as 2^14 a
        wire [W-1:0] first_in = t[UNIT_SHIFT+:W];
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
