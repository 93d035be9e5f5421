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
  localparam integer BIN_LAT = (LANES == 4) ? 552 : 2088;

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

// FORWARD RADIX-2^3 COVERAGE
// Each cover also keeps a count, printed at the end of the run as
// "cover <instance>.<name> <count>", because the unit test fails on a cover
// that was never reached.

module bcpr_fft_quadrant_count #(
    parameter integer W = 18
) (
    input wire                clk,
    input wire                hit,
    input wire signed [W-1:0] value_re,
    input wire signed [W-1:0] value_im
);

  // quadrants as (re > 0, im >= 0) and its turns by j
  wire [3:0] quadrant;
  assign quadrant[0] = hit && (value_re > 0) && (value_im >= 0);
  assign quadrant[1] = hit && (value_re <= 0) && (value_im > 0);
  assign quadrant[2] = hit && (value_re < 0) && (value_im <= 0);
  assign quadrant[3] = hit && (value_re >= 0) && (value_im < 0);

  integer count [0:3];
  integer index;

  initial begin
    for (index = 0; index < 4; index = index + 1) count[index] = 0;
  end

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      if (quadrant[index] === 1'b1) count[index] <= count[index] + 1;
    end
  end

  c_quadrant_0 :
  cover property (@(posedge clk) quadrant[0]);
  c_quadrant_1 :
  cover property (@(posedge clk) quadrant[1]);
  c_quadrant_2 :
  cover property (@(posedge clk) quadrant[2]);
  c_quadrant_3 :
  cover property (@(posedge clk) quadrant[3]);

  final begin
    for (index = 0; index < 4; index = index + 1)
    $display("cover %m.quadrant_%0d %0d", index, count[index]);
  end

endmodule

module bcpr_fft_tie_count #(
    parameter integer IN_W  = 19,
    parameter integer SHIFT = 1
) (
    input wire            clk,
    input wire            hit,
    input wire [IN_W-1:0] value
);

  // an exact half, rounded down to an even floor or up from an odd one
  wire below_half_zero;
  wire tie = hit && value[SHIFT-1] && below_half_zero;
  wire tie_down = tie && !value[SHIFT];
  wire tie_up = tie && value[SHIFT];

  integer down_count = 0;
  integer up_count = 0;

  generate
    if (SHIFT > 1) begin : g_sticky
      assign below_half_zero = (value[SHIFT-2:0] == '0);
    end else begin : g_no_sticky
      assign below_half_zero = 1'b1;
    end
  endgenerate

  always @(posedge clk) begin
    if (tie_down === 1'b1) down_count <= down_count + 1;
    if (tie_up === 1'b1) up_count <= up_count + 1;
  end

  c_tie_down :
  cover property (@(posedge clk) tie_down);
  c_tie_up :
  cover property (@(posedge clk) tie_up);

  final begin
    $display("cover %m.tie_down %0d", down_count);
    $display("cover %m.tie_up %0d", up_count);
  end

endmodule

module bcpr_fft_dif_cover #(
    parameter integer LANES = 4,
    parameter integer W     = 18,
    parameter integer STAGE = 0
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     fold,
    input wire [    LANES*2*W-1:0] s_data,
    input wire                     op_valid_reg,
    input wire [LANES*2*(W+1)-1:0] op_data
);

  localparam integer GROUP = 3 * (STAGE / 3);
  localparam integer PHASE = STAGE - GROUP;
  localparam integer GROUP_SPAN = 2048 >> GROUP;
  localparam integer HALVES = (PHASE == 0 || (PHASE == 1 && GROUP_SPAN < 8)) ? 1 : 0;
  localparam logic signed [W-1:0] MOST_NEGATIVE = {1'b1, {(W - 1) {1'b0}}};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [W-1:0] c_re = s_data[2*W*lane+:W];
      wire signed [W-1:0] c_im = s_data[2*W*lane+W+:W];

      if (PHASE != 0) begin : g_fold
        // the second operand that -j multiplies, and the code it cannot negate
        wire most_negative = rst_n && fold && (c_re == MOST_NEGATIVE || c_im == MOST_NEGATIVE);
        integer most_negative_count = 0;

        always @(posedge clk) begin
          if (most_negative === 1'b1) most_negative_count <= most_negative_count + 1;
        end

        c_fold_most_negative :
        cover property (@(posedge clk) most_negative);

        final $display("cover %m.fold_most_negative %0d", most_negative_count);

        bcpr_fft_quadrant_count #(
            .W(W)
        ) u_fold (
            .clk     (clk),
            .hit     (rst_n && fold),
            .value_re(c_re),
            .value_im(c_im)
        );
      end

      if (HALVES != 0) begin : g_halve
        bcpr_fft_tie_count #(
            .IN_W (W + 1),
            .SHIFT(1)
        ) u_tie_re (
            .clk  (clk),
            .hit  (rst_n && op_valid_reg),
            .value(op_data[2*(W+1)*lane+:W+1])
        );

        bcpr_fft_tie_count #(
            .IN_W (W + 1),
            .SHIFT(1)
        ) u_tie_im (
            .clk  (clk),
            .hit  (rst_n && op_valid_reg),
            .value(op_data[2*(W+1)*lane+W+1+:W+1])
        );
      end
    end
  endgenerate

endmodule

module bcpr_fft_dif_w8_cover #(
    parameter integer W = 18,
    parameter integer PROD_W = W + 17
) (
    input wire                     clk,
    input wire                     scale,
    input wire                     minus,
    input wire signed [       W:0] v_re,
    input wire signed [       W:0] v_im,
    input wire                     scale_pre_reg,
    input wire        [PROD_W-1:0] prod_re_reg,
    input wire        [PROD_W-1:0] prod_im_reg
);

  reg scale_prod_reg = 1'b0;

  always @(posedge clk) scale_prod_reg <= scale_pre_reg;

  // the value that (K, -K) and (-K, -K) multiply
  bcpr_fft_quadrant_count #(
      .W(W + 1)
  ) u_m1 (
      .clk     (clk),
      .hit     (scale && !minus),
      .value_re(v_re),
      .value_im(v_im)
  );

  bcpr_fft_quadrant_count #(
      .W(W + 1)
  ) u_m3 (
      .clk     (clk),
      .hit     (scale && minus),
      .value_re(v_re),
      .value_im(v_im)
  );

  // ties of the products by K
  bcpr_fft_tie_count #(
      .IN_W (PROD_W),
      .SHIFT(15)
  ) u_tie_re (
      .clk  (clk),
      .hit  (scale_prod_reg),
      .value(prod_re_reg)
  );

  bcpr_fft_tie_count #(
      .IN_W (PROD_W),
      .SHIFT(15)
  ) u_tie_im (
      .clk  (clk),
      .hit  (scale_prod_reg),
      .value(prod_im_reg)
  );

endmodule

module bcpr_fft_dif_twiddle_cover #(
    parameter integer PROD_W = 36
) (
    input wire              clk,
    input wire              rst_n,
    input wire              advance,
    input wire [PROD_W-1:0] prod_re,
    input wire [PROD_W-1:0] prod_im
);

  // operand register, pre-add, products, post-add
  reg [3:0] advance_pipe_reg = 4'd0;

  always @(posedge clk) advance_pipe_reg <= {advance_pipe_reg[2:0], rst_n && advance};

  bcpr_fft_tie_count #(
      .IN_W (PROD_W),
      .SHIFT(15)
  ) u_tie_re (
      .clk  (clk),
      .hit  (advance_pipe_reg[3]),
      .value(prod_re)
  );

  bcpr_fft_tie_count #(
      .IN_W (PROD_W),
      .SHIFT(15)
  ) u_tie_im (
      .clk  (clk),
      .hit  (advance_pipe_reg[3]),
      .value(prod_im)
  );

endmodule

module bcpr_fft_beat_cover #(
    parameter integer LANES   = 4,
    parameter integer W       = 18,
    parameter integer HALF    = 1,
    parameter integer INVERSE = 0
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_valid,
    input wire [    LANES*2*W-1:0] s_data,
    input wire                     valid_reg,
    input wire [LANES*2*(W+1)-1:0] sum_data
);

  localparam logic signed [W-1:0] MOST_NEGATIVE = {1'b1, {(W - 1) {1'b0}}};

  genvar lane;
  generate
    if (INVERSE == 0) begin : g_forward
      if (HALF == 1) begin : g_fold
        // position 3 of every four carries the -j of the half-span 2 stage
        wire signed [W-1:0] c_re = s_data[2*W*3+:W];
        wire signed [W-1:0] c_im = s_data[2*W*3+W+:W];
        wire most_negative = rst_n && s_valid && (c_re == MOST_NEGATIVE || c_im == MOST_NEGATIVE);
        integer most_negative_count = 0;

        always @(posedge clk) begin
          if (most_negative === 1'b1) most_negative_count <= most_negative_count + 1;
        end

        c_fold_most_negative :
        cover property (@(posedge clk) most_negative);

        final $display("cover %m.fold_most_negative %0d", most_negative_count);

        bcpr_fft_quadrant_count #(
            .W(W)
        ) u_fold (
            .clk     (clk),
            .hit     (rst_n && s_valid),
            .value_re(c_re),
            .value_im(c_im)
        );
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        bcpr_fft_tie_count #(
            .IN_W (W + 1),
            .SHIFT(1)
        ) u_tie_re (
            .clk  (clk),
            .hit  (rst_n && valid_reg),
            .value(sum_data[2*(W+1)*lane+:W+1])
        );

        bcpr_fft_tie_count #(
            .IN_W (W + 1),
            .SHIFT(1)
        ) u_tie_im (
            .clk  (clk),
            .hit  (rst_n && valid_reg),
            .value(sum_data[2*(W+1)*lane+W+1+:W+1])
        );
      end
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
    .clk         (clk),
    .rst_n       (rst_n),
    .fold        (fold),
    .s_data      (s_data),
    .op_valid_reg(valid_pipe_reg[0]),
    .op_data     (op_data)
);

bind bcpr_fft_dif_w8 bcpr_fft_dif_w8_cover #(
    .W     (W),
    .PROD_W(PROD_W)
) u_fft_dif_w8_cover (
    .clk          (clk),
    .scale        (scale),
    .minus        (minus),
    .v_re         (v_re),
    .v_im         (v_im),
    .scale_pre_reg(scale_pre_reg),
    .prod_re_reg  (prod_re_reg),
    .prod_im_reg  (prod_im_reg)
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

bind bcpr_fft_beat_stage bcpr_fft_beat_cover #(
    .LANES  (LANES),
    .W      (W),
    .HALF   (HALF),
    .INVERSE(0)
) u_fft_beat_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .s_data   (s_data),
    .valid_reg(valid_reg),
    .sum_data (sum_data)
);
