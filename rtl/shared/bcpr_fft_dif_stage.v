// Elastic radix-2^4 decimation-in-frequency stage with delay feedback
`include "bcpr_shared_defines.vh"

module bcpr_fft_dif_stage #(
    parameter integer LANES = 4,
    parameter integer W     = `BCPR_FFT_W,
    parameter integer STAGE = 0
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire [LANES*2*W-1:0] s_data,
    output wire                 m_valid,
    output wire [LANES*2*W-1:0] m_data,
    output wire                 m_first,
    output wire                 m_last
);

  localparam integer POS_W = `BCPR_LOG2_NFFT;
  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer HALF = (`BCPR_NFFT / 2) >> STAGE;
  localparam integer HALF_BEATS = HALF / LANES;
  localparam integer HALF_BIT = $clog2(HALF_BEATS);
  localparam integer BEAT_W = POS_W - LANE_BITS;
  localparam integer DIFF_W = W + 1;
  localparam integer ENTRY_W = 2 * DIFF_W;

  // POSITION IN THE RADIX-2^4 GROUP
  // Groups start at stages 0, 4 and 8. Phase 0 leaves -j, phase 1 carries the
  // W8 factors, phase 2 the W16 factors and phase 3 the general twiddle. The
  // last group has three stages, and its phase 2 has no factor.
  localparam integer GROUP = 4 * (STAGE / 4);
  localparam integer PHASE = STAGE - GROUP;
  localparam integer SPAN_BITS = POS_W - GROUP;
  localparam integer USE_TWIDDLE = (PHASE == 3) ? 1 : 0;
  localparam integer USE_ROTATE = (PHASE == 1 || (PHASE == 2 && SPAN_BITS >= 4)) ? 1 : 0;
  localparam integer LATENCY = (USE_TWIDDLE != 0 || USE_ROTATE != 0) ? 5 : 2;

  // SEQUENCING
  wire              second_half;
  wire              op_valid;
  wire [BEAT_W-1:0] out_beat;

  bcpr_fft_dif_ctrl #(
      .LANES     (LANES),
      .HALF_BEATS(HALF_BEATS),
      .BEAT_W    (BEAT_W)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (s_valid),
      .second_half(second_half),
      .out_valid  (op_valid),
      .out_beat   (out_beat)
  );

  wire op_first = op_valid && (out_beat == {BEAT_W{1'b0}});
  wire op_last = op_valid && (&out_beat);

  // MARKER PIPELINE
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY-1:0] first_pipe_reg;
  reg [LATENCY-1:0] last_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      first_pipe_reg <= {LATENCY{1'b0}};
      last_pipe_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], op_valid};
      first_pipe_reg <= {first_pipe_reg[LATENCY-2:0], op_first};
      last_pipe_reg  <= {last_pipe_reg[LATENCY-2:0], op_last};
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_first = first_pipe_reg[LATENCY-1];
  assign m_last  = last_pipe_reg[LATENCY-1];

  // -J FOLDING
  // Operands leave in position order, so the output beat gives the bits k1
  // to k4 of the group, for the fold here and the factors below. Bit
  // HALF_BIT of the beat is the position bit of the half-span.
  wire fold;  // this beat's second operands are multiplied by -j

  generate
    if (PHASE == 1) begin : g_fold_k1
      // phase 0 left -j on k1 and k2 set
      assign fold = s_valid && second_half && out_beat[HALF_BIT+1];
    end else if (PHASE == 2) begin : g_fold_w8
      // phase 1 left -j on the W8 factor m = 2
      assign fold = s_valid && second_half && out_beat[HALF_BIT+1] && !out_beat[HALF_BIT+2];
    end else if (PHASE == 3) begin : g_fold_w16
      // phase 2 left -j on the W16 factor m = 4
      assign fold = s_valid && second_half && out_beat[HALF_BIT+1] && !out_beat[HALF_BIT+2] &&
          !out_beat[HALF_BIT+3];
    end else begin : g_no_fold
      assign fold = 1'b0;
    end
  endgenerate

  // DELAY MEMORY
  // The lanes move in lockstep, so their delay lines share one memory word.
  wire [LANES*ENTRY_W-1:0] delay_push;
  wire [LANES*ENTRY_W-1:0] delay_head;

  bcpr_fft_delay #(
      .WIDTH(LANES * ENTRY_W),
      .DEPTH(HALF_BEATS)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s_valid),
      .push_data(delay_push),
      .pop      (op_valid),
      .head     (delay_head)
  );

  // BUTTERFLIES
  // The operand registers of all lanes, as the factor datapaths read them
  wire [LANES*ENTRY_W-1:0] op_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [W-1:0] in_re = s_data[2*W*lane+:W];
      wire signed [W-1:0] in_im = s_data[2*W*lane+W+:W];
      wire signed [DIFF_W-1:0] x_re = {in_re[W-1], in_re};
      wire signed [DIFF_W-1:0] x_im = {in_im[W-1], in_im};

      // delay memory holds first operands and raw differences
      wire [ENTRY_W-1:0] head = delay_head[ENTRY_W*lane+:ENTRY_W];
      wire signed [DIFF_W-1:0] head_re = head[0+:DIFF_W];
      wire signed [DIFF_W-1:0] head_im = head[DIFF_W+:DIFF_W];

      // a + c and a - c, or a - j c and a + j c with -j folded in
      // Folding keeps -j c out of every register, because -j times the most
      // negative code does not fit in W bits. The sum and difference always
      // fit in W + 1 bits.
      wire signed [DIFF_W-1:0] c_re = fold ? x_im : x_re;
      wire signed [DIFF_W-1:0] sum_re = head_re + c_re;
      wire signed [DIFF_W-1:0] diff_re = head_re - c_re;
      wire signed [DIFF_W-1:0] sum_im = fold ? head_im - x_re : head_im + x_im;
      wire signed [DIFF_W-1:0] diff_im = fold ? head_im + x_re : head_im - x_im;
      assign delay_push[ENTRY_W*lane+:ENTRY_W] = second_half ? {diff_im, diff_re} : {x_im, x_re};

      // butterfly output operand
      // The selects use registered state and s_valid only: a drain never falls
      // in the second half of a group, and an operand without a valid beat is
      // dropped.
      reg signed [DIFF_W-1:0] op_re_reg;
      reg signed [DIFF_W-1:0] op_im_reg;

      always @(posedge clk) begin
        op_re_reg <= second_half ? sum_re : head_re;
        op_im_reg <= second_half ? sum_im : head_im;
      end

      assign op_data[ENTRY_W*lane+:ENTRY_W] = {op_im_reg, op_re_reg};

      wire signed [DIFF_W-1:0] v_re = op_data[ENTRY_W*lane+:DIFF_W];
      wire signed [DIFF_W-1:0] v_im = op_data[ENTRY_W*lane+DIFF_W+:DIFF_W];
      wire signed [W-1:0] out_re;
      wire signed [W-1:0] out_im;

      // FACTOR AND ROUNDING
      if (USE_TWIDDLE != 0) begin : g_twiddle
        wire [BEAT_W-1:0] next_beat = out_beat + 1'b1;
        wire [3:0] k = {
          out_beat[HALF_BIT], out_beat[HALF_BIT+1], out_beat[HALF_BIT+2], out_beat[HALF_BIT+3]
        };
        wire [3:0] k_next = {
          next_beat[HALF_BIT], next_beat[HALF_BIT+1], next_beat[HALF_BIT+2], next_beat[HALF_BIT+3]
        };
        wire restart;

        if (HALF_BIT > 0) begin : g_run
          assign restart = ~|next_beat[HALF_BIT-1:0];
        end else begin : g_single
          assign restart = 1'b1;
        end

        bcpr_fft_dif_twiddle #(
            .LANES(LANES),
            .LANE (lane),
            .W    (W),
            .GROUP(GROUP)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .advance  (op_valid),
            .restart  (restart),
            .k        (k),
            .k_next   (k_next),
            .v_re     (v_re),
            .v_im     (v_im),
            .result_re(out_re),
            .result_im(out_im)
        );
      end else if (USE_ROTATE != 0) begin : g_rotate
        // W(256 m) on k3 set with m = k1 + 2 k2, or W(128 m) on k4 set with
        // m = k1 + 2 k2 + 4 k3, registered with the operand. -j stays for the
        // next stage, so W(512) counts as no factor here.
        // The bit that selects a factor lies just below the half-span, in the
        // lane number when the half-span is one beat.
        wire below_half;
        wire [2:0] m_next;

        if (HALF_BIT > 0) begin : g_beat_bit
          assign below_half = out_beat[HALF_BIT-1];
        end else begin : g_lane_bit
          localparam integer LANE_HIGH = (lane >> (LANE_BITS - 1)) & 1;
          assign below_half = (LANE_HIGH != 0);
        end

        if (PHASE == 1) begin : g_w8
          wire [1:0] m8 = {out_beat[HALF_BIT], out_beat[HALF_BIT+1]};
          assign m_next = (below_half && m8 != 2'd2) ? {m8, 1'b0} : 3'd0;
        end else begin : g_w16
          wire [2:0] m16 = {out_beat[HALF_BIT], out_beat[HALF_BIT+1], out_beat[HALF_BIT+2]};
          assign m_next = (below_half && m16 != 3'd4) ? m16 : 3'd0;
        end

        reg [2:0] m_reg;

        always @(posedge clk) begin
          m_reg <= m_next;
        end

        bcpr_fft_dif_rotate #(
            .W(W)
        ) u_rotate (
            .clk      (clk),
            .m        (m_reg),
            .v_re     (v_re),
            .v_im     (v_im),
            .result_re(out_re),
            .result_im(out_im)
        );
      end else begin : g_halve
        wire signed [W-1:0] half_re;
        wire signed [W-1:0] half_im;
        reg signed  [W-1:0] half_re_reg;
        reg signed  [W-1:0] half_im_reg;

        bcpr_fft_round #(
            .IN_W (DIFF_W),
            .SHIFT(1),
            .OUT_W(W)
        ) u_round_re (
            .value (v_re),
            .result(half_re)
        );

        bcpr_fft_round #(
            .IN_W (DIFF_W),
            .SHIFT(1),
            .OUT_W(W)
        ) u_round_im (
            .value (v_im),
            .result(half_im)
        );

        always @(posedge clk) begin
          half_re_reg <= half_re;
          half_im_reg <= half_im;
        end

        assign out_re = half_re_reg;
        assign out_im = half_im_reg;
      end

      assign m_data[2*W*lane+:2*W] = {out_im, out_re};
    end
  endgenerate

endmodule
