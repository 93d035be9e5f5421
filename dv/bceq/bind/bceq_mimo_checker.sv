// Span, window framing and latency assertions for bceq_mimo
`include "bceq_defines.vh"

module bceq_mimo_checker #(
    parameter integer LANES = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    eq_in_valid,
    input logic                    eq_in_first,
    input logic                    eq_in_last,
    input logic [`BCEQ_DESC_W-1:0] eq_in_desc,
    input logic                    win_valid_reg,
    input logic                    err_valid,
    input logic                    err_first,
    input logic                    err_last,
    input logic [`BCEQ_DESC_W-1:0] err_desc,
    input logic                    err_open,
    input logic                    err_close,
    input logic                    out_in_valid,
    input logic                    out_in_last
);

  localparam integer LOG2_LANES = $clog2(LANES);
  localparam integer TAKE_TO_BEAT = 7;  // window stage to err beat, taps taken in between
  localparam integer END_LATENCY = 3;  // eq_in_last to err_close

  // last reset cycle
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_seen);

  // SPAN CONTRACT
  a_in_flags :
  assert property ((eq_in_first || eq_in_last) |-> eq_in_valid);
  a_in_gapless :
  assert property (eq_in_valid && !eq_in_last |=> eq_in_valid && !eq_in_first)
  else $error("gap or restart inside a span");
  a_in_desc_stable :
  assert property (eq_in_valid && !eq_in_last |=> $stable(eq_in_desc))
  else $error("eq_in_desc changed inside a span");

  logic in_open;

  always @(posedge clk) begin
    if (!rst_n) in_open <= 1'b0;
    else if (eq_in_valid) in_open <= !eq_in_last;
  end

  a_in_starts :
  assert property (eq_in_valid && !in_open |-> eq_in_first)
  else $error("span beat without a first beat");

  logic [`BCEQ_LEN_W-1:0] in_count;
  wire [`BCEQ_LEN_W+1:0] span_first = (2 * eq_in_desc[`BCEQ_D_START] - 5) >> (LOG2_LANES + 1);
  wire [`BCEQ_LEN_W+1:0] span_last =
      (2 * (eq_in_desc[`BCEQ_D_START] + eq_in_desc[`BCEQ_D_LEN] - 1) + 5) >> (LOG2_LANES + 1);

  always @(posedge clk) begin
    if (!rst_n) in_count <= '0;
    else if (eq_in_valid) in_count <= eq_in_last ? '0 : (eq_in_first ? 1 : in_count + 1'b1);
  end

  a_span_beats :
  assert property (eq_in_valid && eq_in_last |->
      (eq_in_first ? 0 : in_count) == span_last - span_first)
  else $error("span length differs from the window's");

  // WINDOW BEATS
  logic [`BCEQ_LEN_W-1:0] out_count;
  logic                   out_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
      out_open  <= 1'b0;
    end else if (err_valid) begin
      out_count <= err_last ? '0 : out_count + 1'b1;
      out_open  <= !err_last;
    end
  end

  a_err_is_out :
  assert property (err_valid == out_in_valid && (!err_valid || err_last == out_in_last));
  a_err_first :
  assert property (err_valid |-> err_first == !out_open)
  else $error("err_first off the window's first beat");
  a_err_gapless :
  assert property (err_valid && !err_last |=> err_valid)
  else $error("gap inside a window");
  a_err_desc_stable :
  assert property (err_valid && !err_last |=> $stable(err_desc));
  a_window_beats :
  assert property (err_valid && err_last |->
      out_count + 1'b1 == (err_desc[`BCEQ_D_LEN] >> LOG2_LANES))
  else
    $error("window of %0d beats, expected %0d", out_count + 1, err_desc[`BCEQ_D_LEN] >> LOG2_LANES);

  // FIXED LATENCIES THE LOOP DELAY RESTS ON
  a_take_to_beat :
  assert property (win_valid_reg |-> ##TAKE_TO_BEAT err_valid);
  a_beat_from_take :
  assert property (err_valid |-> $past(win_valid_reg, TAKE_TO_BEAT));
  a_close :
  assert property (err_close |-> $past(eq_in_valid && eq_in_last, END_LATENCY))
  else $error("window end not three cycles after the span's last beat");
  a_close_beat :
  assert property (eq_in_valid && eq_in_last |-> ##END_LATENCY err_close);
  a_open :
  assert property (err_open == $past(eq_in_valid && eq_in_first, 2));
  a_close_to_last :
  assert property (err_close |-> ##(TAKE_TO_BEAT-1) err_valid && err_last);

  // OPEN AND CLOSE ALTERNATE
  logic window_open;

  always @(posedge clk) begin
    if (!rst_n) window_open <= 1'b0;
    else if (err_open || err_close) window_open <= err_open;
  end

  a_open_after_close :
  assert property (err_open && !err_close |-> !window_open)
  else $error("span opened before the previous window ended");
  a_close_after_open :
  assert property (err_close |-> window_open)
  else $error("window end without an open span");

endmodule

bind bceq_mimo bceq_mimo_checker #(
    .LANES(LANES)
) u_mimo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .eq_in_valid  (eq_in_valid),
    .eq_in_first  (eq_in_first),
    .eq_in_last   (eq_in_last),
    .eq_in_desc   (eq_in_desc),
    .win_valid_reg(win_valid_reg),
    .err_valid    (err_valid),
    .err_first    (err_first),
    .err_last     (err_last),
    .err_desc     (err_desc),
    .err_open     (err_open),
    .err_close    (err_close),
    .out_in_valid (out_in_valid),
    .out_in_last  (out_in_last)
);
