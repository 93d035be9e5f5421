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

  // a second operand never meets a difference still waiting to leave
  property p_no_second_while_draining;
    @(posedge clk) disable iff (!rst_n) !(ev_second && drain);
  endproperty
  a_no_second_while_draining :
  assert property (p_no_second_while_draining)
  else $error("second operand arrived while the tail drains");

  property p_markers_exclusive;
    @(posedge clk) disable iff (!rst_n) !(out_first && out_last);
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
    @(posedge clk) disable iff (!rst_n) occupancy_reg + push - pop <= DEPTH;
  endproperty
  a_occupancy :
  assert property (p_occupancy)
  else $error("delay memory holds more than its depth");

  // the stage reads an entry only once it is there
  property p_pop_has_data;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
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
    @(posedge clk) disable iff (!rst_n) in_valid |-> (in_last == (&in_count_reg));
  endproperty
  a_in_last_framing :
  assert property (p_in_last_framing)
  else $error("in_last off the block boundary");

  property p_out_first_framing;
    @(posedge clk) disable iff (!rst_n) out_valid |-> (out_first == (out_count_reg == '0));
  endproperty
  a_out_first_framing :
  assert property (p_out_first_framing)
  else $error("out_first off the block boundary");

  property p_out_last_framing;
    @(posedge clk) disable iff (!rst_n) out_valid |-> (out_last == (&out_count_reg));
  endproperty
  a_out_last_framing :
  assert property (p_out_last_framing)
  else $error("out_last off the block boundary");

  property p_markers_valid;
    @(posedge clk) disable iff (!rst_n) (out_first || out_last) |-> out_valid;
  endproperty
  a_markers_valid :
  assert property (p_markers_valid)
  else $error("output marker without out_valid");

endmodule

module bcpr_int_fft_checker (
    input wire clk,
    input wire rst_n,
    input wire fft0_valid,
    input wire fft1_valid,
    input wire fft0_last,
    input wire fft1_last,
    input wire int_valid,
    input wire evt_int_sat,
    input wire bin_first,
    input wire bin_valid
);

  property p_cores_lockstep;
    @(posedge clk) disable iff (!rst_n) (fft0_valid == fft1_valid) && (fft0_last == fft1_last);
  endproperty
  a_cores_lockstep :
  assert property (p_cores_lockstep)
  else $error("the two forward FFTs left lockstep");

  property p_sat_with_beat;
    @(posedge clk) disable iff (!rst_n) evt_int_sat |-> int_valid;
  endproperty
  a_sat_with_beat :
  assert property (p_sat_with_beat)
  else $error("evt_int_sat without an intensity beat");

  property p_bin_first_valid;
    @(posedge clk) disable iff (!rst_n) bin_first |-> bin_valid;
  endproperty
  a_bin_first_valid :
  assert property (p_bin_first_valid)
  else $error("bin_first without bin_valid");

endmodule

bind bcpr_fft_sdf_ctrl bcpr_fft_ctrl_checker #(
    .LANES     (LANES),
    .HALF_BEATS(HALF_BEATS)
) u_fft_ctrl_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .ev_second(ev_second),
    .drain    (drain),
    .out_first(out_first),
    .out_last (out_last)
);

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

bind bcpr_int_fft bcpr_int_fft_checker u_int_fft_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fft0_valid (fft0_valid),
    .fft1_valid (fft1_valid),
    .fft0_last  (fft0_last),
    .fft1_last  (fft1_last),
    .int_valid  (int_valid),
    .evt_int_sat(evt_int_sat),
    .bin_first  (bin_first),
    .bin_valid  (bin_valid)
);
