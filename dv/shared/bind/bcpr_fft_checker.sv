module bcpr_fft_ctrl_checker #(
    parameter integer LANES = 4,
    parameter integer HALF_BEATS = 256
) (
    input wire clk,
    input wire rst_n,
    input wire ev_second,
    input wire drain,
    input wire out_first,
    input wire out_last
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  reg reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  // a second operand never meets a difference still waiting to leave
  property p_no_second_while_draining;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) !(ev_second && drain);
  endproperty
  a_no_second_while_draining :
  assert property (p_no_second_while_draining)
  else $error("second operand arrived while the tail drains");

  property p_markers_exclusive;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) !(out_first && out_last);
  endproperty
  a_markers_exclusive :
  assert property (p_markers_exclusive)
  else $error("first and last marker on one beat");

endmodule

module bcpr_fft_delay_checker #(
    parameter integer WIDTH = 38,
    parameter integer DEPTH = 256
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire pop,
    input wire head_valid
);

  // last reset cycle
  reg reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  localparam integer COUNT_W = $clog2(DEPTH + 1) + 1;

  // a macro FIFO needs a few cycles from push to head
  initial begin
    if (WIDTH * DEPTH > 4096 && DEPTH < 8)
      $error("macro delay memory of depth %0d is too shallow", DEPTH);
  end

  reg [COUNT_W-1:0] occupancy_reg;

  always @(posedge clk) begin
    if (!rst_n) occupancy_reg <= '0;
    else occupancy_reg <= occupancy_reg + push - pop;
  end

  // entries held never exceed the half-span
  property p_occupancy;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) occupancy_reg + push - pop <= DEPTH;
  endproperty
  a_occupancy :
  assert property (p_occupancy)
  else $error("delay memory holds more than its depth");

  // the stage reads an entry only once it is there
  property p_pop_has_data;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) pop |-> head_valid;
  endproperty
  a_pop_has_data :
  assert property (p_pop_has_data)
  else $error("delay memory popped while empty");

endmodule

module bcpr_fft_core_checker #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire in_last,
    input wire out_valid,
    input wire out_first,
    input wire out_last
);

  // last reset cycle
  reg reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  localparam integer BEATS = 2048 / LANES;
  localparam integer BEAT_W = $clog2(BEATS);

  reg [BEAT_W-1:0] in_count_reg;
  reg [BEAT_W-1:0] out_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_count_reg  <= '0;
      out_count_reg <= '0;
    end else begin
      if (in_valid) in_count_reg <= in_count_reg + 1'b1;
      if (out_valid) out_count_reg <= out_count_reg + 1'b1;
    end
  end

  // in_last marks exactly every 2,048th point
  property p_in_last_framing;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) in_valid |-> (in_last == (&in_count_reg));
  endproperty
  a_in_last_framing :
  assert property (p_in_last_framing)
  else $error("in_last off the block boundary");

  property p_out_first_framing;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) out_valid |-> (out_first == (out_count_reg == '0));
  endproperty
  a_out_first_framing :
  assert property (p_out_first_framing)
  else $error("out_first off the block boundary");

  property p_out_last_framing;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) out_valid |-> (out_last == (&out_count_reg));
  endproperty
  a_out_last_framing :
  assert property (p_out_last_framing)
  else $error("out_last off the block boundary");

  property p_markers_valid;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) (out_first || out_last) |-> out_valid;
  endproperty
  a_markers_valid :
  assert property (p_markers_valid)
  else $error("output marker without out_valid");

endmodule

module bcpr_int_fft_checker #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire fft_in_valid,
    input wire fft_in_last,
    input wire bin_last,
    input wire fft0_valid,
    input wire fft1_valid,
    input wire fft0_last,
    input wire fft1_last,
    input wire int_valid,
    input wire evt_int_sat,
    input wire bin_first,
    input wire bin_valid
);

  // last reset cycle
  reg reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  property p_cores_lockstep;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) (fft0_valid == fft1_valid) && (fft0_last == fft1_last);
  endproperty
  a_cores_lockstep :
  assert property (p_cores_lockstep)
  else $error("the two forward FFTs left lockstep");

  property p_sat_with_beat;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) evt_int_sat |-> int_valid;
  endproperty
  a_sat_with_beat :
  assert property (p_sat_with_beat)
  else $error("evt_int_sat without an intensity beat");

  property p_bin_first_valid;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) bin_first |-> bin_valid;
  endproperty
  a_bin_first_valid :
  assert property (p_bin_first_valid)
  else $error("bin_first without bin_valid");

  // BLOCK LATENCY
  localparam integer BIN_LAT = (LANES == 4) ? 558 : 2094;

  property p_bin_latency;
    @(posedge clk) disable iff (!rst_n || reset_cycle_reg) fft_in_valid && fft_in_last |-> ##BIN_LAT bin_last;
  endproperty
  a_bin_latency :
  assert property (p_bin_latency)
  else $error("last bin not %0d cycles after the block's last input beat", BIN_LAT);

endmodule

bind bcpr_fft_delay bcpr_fft_delay_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fft_delay_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid)
);

bind bcpr_fft_fwd bcpr_fft_core_checker #(
    .LANES(LANES)
) u_fft_core_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_last  (in_last),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last (out_last)
);

bind bcpr_fft_inv bcpr_fft_core_checker #(
    .LANES(LANES)
) u_fft_core_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_last  (in_last),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last (out_last)
);

bind bcpr_int_fft bcpr_int_fft_checker #(
    .LANES(LANES)
) u_int_fft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .fft_in_valid(fft_in_valid),
    .fft_in_last (fft_in_last),
    .bin_last    (bin_last),
    .fft0_valid  (fft0_valid),
    .fft1_valid  (fft1_valid),
    .fft0_last   (fft0_last),
    .fft1_last   (fft1_last),
    .int_valid   (int_valid),
    .evt_int_sat (evt_int_sat),
    .bin_first   (bin_first),
    .bin_valid   (bin_valid)
);

// COVER POINTS
// Every point is counted and printed at the end as "cover <scope> <point>
// hits <n>", and the unit tests fail on a point with no hits. A quadrant is
// that of the operand a factor multiplies, 0 for re >= 0 and im >= 0, then
// counterclockwise. A tie is a rounding input exactly halfway, kept when the
// part above is even and raised when it is odd. The inverse checker uses the
// same counters.

module bcpr_fft_cover_counter #(
    parameter string  NAME  = "point",
    parameter integer WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] events
);

  longint unsigned total = 0;

  always @(posedge clk) begin
    if (rst_n) total <= total + $countones(events);
  end

  final $display("cover %m %s hits %0d", NAME, total);

endmodule

// Counts for the four quadrants of the operands flagged in use.
module bcpr_fft_quadrant_cover #(
    parameter string  NAME          = "fold",
    parameter integer W             = 18,
    parameter integer PATHS         = 4,
    parameter integer MOST_NEGATIVE = 1        // 1: also count -2^(W-1) in either part
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    PATHS-1:0] use_path,
    input logic [PATHS*2*W-1:0] operand
);

  localparam logic [W-1:0] BOTTOM = {1'b1, {(W - 1) {1'b0}}};

  logic [PATHS-1:0] in_quadrant[4];
  logic [PATHS-1:0] most_negative;

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      automatic logic [W-1:0] re = operand[2*W*path+:W];
      automatic logic [W-1:0] im = operand[2*W*path+W+:W];
      in_quadrant[0][path] = use_path[path] && !re[W-1] && !im[W-1];
      in_quadrant[1][path] = use_path[path] && re[W-1] && !im[W-1];
      in_quadrant[2][path] = use_path[path] && re[W-1] && im[W-1];
      in_quadrant[3][path] = use_path[path] && !re[W-1] && im[W-1];
      most_negative[path]  = use_path[path] && (re == BOTTOM || im == BOTTOM);
    end
  end

  genvar q;
  generate
    for (q = 0; q < 4; q++) begin : g_quadrant
      bcpr_fft_cover_counter #(
          .NAME ($sformatf("%s_quadrant%0d", NAME, q)),
          .WIDTH(PATHS)
      ) u_count (
          .clk   (clk),
          .rst_n (rst_n),
          .events(in_quadrant[q])
      );
    end
    if (MOST_NEGATIVE != 0) begin : g_most_negative
      bcpr_fft_cover_counter #(
          .NAME ($sformatf("%s_most_negative", NAME)),
          .WIDTH(PATHS)
      ) u_count (
          .clk   (clk),
          .rst_n (rst_n),
          .events(most_negative)
      );
    end
  endgenerate

endmodule

// Counts the ties among rounding inputs whose guard bit is GUARD and whose
// lower bits, if any, are summarized in a sticky bit at STICKY.
module bcpr_fft_tie_cover #(
    parameter integer IN_W   = 19,
    parameter integer COUNT  = 8,
    parameter integer GUARD  = 0,
    parameter integer STICKY = -1   // -1: no bits below the guard
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  valid,
    input logic [COUNT*IN_W-1:0] values
);

  logic [COUNT-1:0] tie_even;
  logic [COUNT-1:0] tie_odd;

  always_comb begin
    for (int index = 0; index < COUNT; index++) begin
      automatic logic [IN_W-1:0] value = values[IN_W*index+:IN_W];
      automatic logic below = (STICKY < 0) ? 1'b0 : |(value & ((1 << (STICKY + 1)) - 1));
      automatic logic tie = valid && value[GUARD] && !below;
      tie_even[index] = tie && !value[GUARD+1];
      tie_odd[index]  = tie && value[GUARD+1];
    end
  end

  bcpr_fft_cover_counter #(
      .NAME ("tie_even"),
      .WIDTH(COUNT)
  ) u_tie_even (
      .clk   (clk),
      .rst_n (rst_n),
      .events(tie_even)
  );

  bcpr_fft_cover_counter #(
      .NAME ("tie_odd"),
      .WIDTH(COUNT)
  ) u_tie_odd (
      .clk   (clk),
      .rst_n (rst_n),
      .events(tie_odd)
  );

endmodule

// Constant factors m = 1 to 7 of a rotation, each by quadrant of the exact
// operand, the most negative butterfly result, -2^W, under any factor, and
// the ties of the rounding by 2^15.
module bcpr_fft_rotate_cover #(
    parameter integer W       = 18,
    parameter integer PATHS   = 4,
    parameter integer FACTORS = 8'b1110_1110  // the factors m that occur
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      valid,
    input logic [       3*PATHS-1:0] m,
    input logic [ PATHS*2*(W+1)-1:0] operand,
    input logic                      product_valid,
    input logic [PATHS*2*(W+16)-1:0] product
);

  logic [PATHS-1:0] rotated;
  logic [PATHS-1:0] with_factor[8];

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      rotated[path] = valid && (m[3*path+:3] != 3'd0);
      for (int factor = 0; factor < 8; factor++) begin
        with_factor[factor][path] = valid && (m[3*path+:3] == factor);
      end
    end
  end

  genvar factor;
  generate
    for (factor = 1; factor < 8; factor++) begin : g_factor
      if (FACTORS[factor]) begin : g_used
        bcpr_fft_quadrant_cover #(
            .NAME         ($sformatf("m%0d", factor)),
            .W            (W + 1),
            .PATHS        (PATHS),
            .MOST_NEGATIVE(0)
        ) u_factor (
            .clk     (clk),
            .rst_n   (rst_n),
            .use_path(with_factor[factor]),
            .operand (operand)
        );
      end
    end
  endgenerate

  bcpr_fft_quadrant_cover #(
      .NAME ("rotated"),
      .W    (W + 1),
      .PATHS(PATHS)
  ) u_rotated (
      .clk     (clk),
      .rst_n   (rst_n),
      .use_path(rotated),
      .operand (operand)
  );

  bcpr_fft_tie_cover #(
      .IN_W  (W + 16),
      .COUNT (2 * PATHS),
      .GUARD (14),
      .STICKY(13)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (product_valid),
      .values(product)
  );

endmodule

// FORWARD STAGES
// -j folded into a second operand, by quadrant and with the most negative
// code, the ties of the halving stages and the rotations of the W8 and W16
// stages

module bcpr_fft_dif_cover #(
    parameter integer LANES = 4,
    parameter integer W     = 18,
    parameter integer STAGE = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fold,
    input logic [    LANES*2*W-1:0] s_data,
    input logic [              4:0] valid_pipe,
    input logic [LANES*2*(W+1)-1:0] op_data
);

  localparam integer GROUP = (STAGE < 8) ? 4 * (STAGE / 4) : 8;
  localparam integer PHASE = STAGE - GROUP;
  localparam integer USE_TWIDDLE = (PHASE == 3) ? 1 : 0;
  localparam integer USE_ROTATE = (PHASE == 1 || (PHASE == 2 && GROUP < 8)) ? 1 : 0;
  localparam integer FACTORS = (PHASE == 1) ? 8'b0100_0100 : 8'b1110_1110;

  genvar lane;
  generate
    if (PHASE != 0) begin : g_fold
      bcpr_fft_quadrant_cover #(
          .NAME ("fold"),
          .W    (W),
          .PATHS(LANES)
      ) u_fold (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path({LANES{fold}}),
          .operand (s_data)
      );
    end

    if (USE_ROTATE != 0) begin : g_rotate
      logic [3*LANES-1:0] m;
      logic [LANES*2*(W+16)-1:0] product;

      for (lane = 0; lane < LANES; lane++) begin : g_lane
        assign m[3*lane+:3] = bcpr_fft_dif_stage.g_lane[lane].g_rotate.m_reg;
        assign product[2*(W+16)*lane+:W+16] =
            bcpr_fft_dif_stage.g_lane[lane].g_rotate.u_rotate.prod_re;
        assign product[2*(W+16)*lane+W+16+:W+16] =
            bcpr_fft_dif_stage.g_lane[lane].g_rotate.u_rotate.prod_im;
      end

      bcpr_fft_rotate_cover #(
          .W      (W),
          .PATHS  (LANES),
          .FACTORS(FACTORS)
      ) u_rotate (
          .clk          (clk),
          .rst_n        (rst_n),
          .valid        (valid_pipe[0]),
          .m            (m),
          .operand      (op_data),
          .product_valid(valid_pipe[3]),
          .product      (product)
      );
    end else if (USE_TWIDDLE == 0) begin : g_halve
      bcpr_fft_tie_cover #(
          .IN_W (W + 1),
          .COUNT(2 * LANES),
          .GUARD(0)
      ) u_ties (
          .clk   (clk),
          .rst_n (rst_n),
          .valid (valid_pipe[0]),
          .values(op_data)
      );
    end
  endgenerate

endmodule

module bcpr_fft_dif_twiddle_cover #(
    parameter integer PROD_W = 36
) (
    input logic              clk,
    input logic              rst_n,
    input logic              advance,
    input logic [PROD_W-1:0] prod_re,
    input logic [PROD_W-1:0] prod_im
);

  // operand register, pre-add, products, post-add
  logic [3:0] advance_pipe_reg = 4'd0;

  always @(posedge clk) advance_pipe_reg <= {advance_pipe_reg[2:0], rst_n && advance};

  bcpr_fft_tie_cover #(
      .IN_W  (PROD_W),
      .COUNT (2),
      .GUARD (14),
      .STICKY(13)
  ) u_ties (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (advance_pipe_reg[3]),
      .values({prod_im, prod_re})
  );

endmodule

// Stages inside a beat: stage 9 folds on position bit 2 and carries the W8
// factors, stage 10 folds on position bits 1 and 2.
module bcpr_fft_dif_lanes_cover #(
    parameter integer LANES = 4,
    parameter integer W     = 18,
    parameter integer STAGE = 10
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          4:0] valid_pipe,
    input logic                 s_valid,
    input logic [LANES*2*W-1:0] s_data
);

  localparam integer HALF = 1024 >> STAGE;
  localparam integer PAIRS = LANES / 2;
  localparam integer PHASE = STAGE - 8;

  logic [PAIRS-1:0] fold;
  logic [PAIRS*2*W-1:0] second;
  logic [LANES*2*(W+1)-1:0] sums;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair++) begin : g_pair
      localparam integer LO = (pair / HALF) * 2 * HALF + pair % HALF;
      localparam integer HI = LO + HALF;
      assign fold[pair] = s_valid && bcpr_fft_dif_lanes.g_pair[pair].fold;
      assign second[2*W*pair+:2*W] = s_data[2*W*HI+:2*W];
      assign sums[2*(W+1)*LO+:2*(W+1)] = {
        bcpr_fft_dif_lanes.g_pair[pair].lo_im_reg, bcpr_fft_dif_lanes.g_pair[pair].lo_re_reg
      };
      assign sums[2*(W+1)*HI+:2*(W+1)] = {
        bcpr_fft_dif_lanes.g_pair[pair].hi_im_reg, bcpr_fft_dif_lanes.g_pair[pair].hi_re_reg
      };
    end

    if (PHASE != 0) begin : g_fold
      bcpr_fft_quadrant_cover #(
          .NAME ("fold"),
          .W    (W),
          .PATHS(PAIRS)
      ) u_fold (
          .clk     (clk),
          .rst_n   (rst_n),
          .use_path(fold),
          .operand (second)
      );
    end

    if (PHASE == 1) begin : g_rotate
      logic [3*LANES-1:0] m;
      logic [LANES*2*(W+16)-1:0] product;

      for (pair = 0; pair < PAIRS; pair++) begin : g_point
        localparam integer LO = (pair / HALF) * 2 * HALF + pair % HALF;
        localparam integer HI = LO + HALF;
        assign m[3*LO+:3] = bcpr_fft_dif_lanes.g_pair[pair].g_side[0].g_rotate.m_reg;
        assign m[3*HI+:3] = bcpr_fft_dif_lanes.g_pair[pair].g_side[1].g_rotate.m_reg;
        assign product[2*(W+16)*LO+:2*(W+16)] = {
          bcpr_fft_dif_lanes.g_pair[pair].g_side[0].g_rotate.u_rotate.prod_im,
          bcpr_fft_dif_lanes.g_pair[pair].g_side[0].g_rotate.u_rotate.prod_re
        };
        assign product[2*(W+16)*HI+:2*(W+16)] = {
          bcpr_fft_dif_lanes.g_pair[pair].g_side[1].g_rotate.u_rotate.prod_im,
          bcpr_fft_dif_lanes.g_pair[pair].g_side[1].g_rotate.u_rotate.prod_re
        };
      end

      bcpr_fft_rotate_cover #(
          .W      (W),
          .PATHS  (LANES),
          .FACTORS(8'b0100_0100)
      ) u_rotate (
          .clk          (clk),
          .rst_n        (rst_n),
          .valid        (valid_pipe[0]),
          .m            (m),
          .operand      (sums),
          .product_valid(valid_pipe[3]),
          .product      (product)
      );
    end else begin : g_halve
      bcpr_fft_tie_cover #(
          .IN_W (W + 1),
          .COUNT(2 * LANES),
          .GUARD(0)
      ) u_ties (
          .clk   (clk),
          .rst_n (rst_n),
          .valid (valid_pipe[0]),
          .values(sums)
      );
    end
  endgenerate

endmodule

bind bcpr_fft_dif_ctrl bcpr_fft_ctrl_checker #(
    .LANES     (LANES),
    .HALF_BEATS(HALF_BEATS)
) u_fft_ctrl_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .ev_second(ev_second),
    .drain    (drain),
    .out_first(out_valid && out_beat == '0),
    .out_last (out_valid && (&out_beat))
);

bind bcpr_fft_dif_stage bcpr_fft_dif_cover #(
    .LANES(LANES),
    .W    (W),
    .STAGE(STAGE)
) u_fft_dif_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .fold      (fold),
    .s_data    (s_data),
    .valid_pipe(5'(valid_pipe_reg)),
    .op_data   (op_data)
);

bind bcpr_fft_dif_twiddle bcpr_fft_dif_twiddle_cover #(
    .PROD_W(PROD_W)
) u_fft_dif_twiddle_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .advance(advance),
    .prod_re(prod_re),
    .prod_im(prod_im)
);

bind bcpr_fft_dif_lanes bcpr_fft_dif_lanes_cover #(
    .LANES(LANES),
    .W    (W),
    .STAGE(STAGE)
) u_fft_dif_lanes_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_pipe(5'(valid_pipe_reg)),
    .s_valid   (s_valid),
    .s_data    (s_data)
);
