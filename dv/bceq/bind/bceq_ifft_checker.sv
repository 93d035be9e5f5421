// Framing, span and descriptor assertions for bceq_ifft
`include "bceq_defines.vh"

module bceq_ifft_checker #(
    parameter integer LANES = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ifft_in_valid,
    input logic                    ifft_in_last,
    input logic [`BCEQ_DESC_W-1:0] ifft_in_desc,
    input logic                    core_valid,
    input logic                    core_first,
    input logic                    core_last,
    input logic [             1:0] write_ptr,
    input logic [             1:0] read_ptr,
    input logic                    eq_in_valid,
    input logic                    eq_in_first,
    input logic                    eq_in_last,
    input logic [`BCEQ_DESC_W-1:0] eq_in_desc
);

  localparam integer POINTS = 2 * LANES;
  localparam integer BEATS = `BCEQ_NFFT / POINTS;
  localparam integer BEAT_W = $clog2(BEATS);

  // last reset cycle
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_seen);

  // INPUT FRAMING
  logic [BEAT_W-1:0] in_count;

  always @(posedge clk) begin
    if (!rst_n) in_count <= '0;
    else if (ifft_in_valid) in_count <= in_count + 1'b1;
  end

  a_in_last_framing :
  assert property (ifft_in_valid |-> (ifft_in_last == (&in_count)))
  else $error("ifft_in_last off the block boundary");

  // the window of every segment is a possible one
  integer in_start;
  integer in_len;

  assign in_start = ifft_in_desc[`BCEQ_D_START];
  assign in_len   = ifft_in_desc[`BCEQ_D_LEN];

  a_window_possible :
  assert property (ifft_in_valid && ifft_in_last |->
      in_start >= 3 && in_len >= `BCEQ_MIN_LEN && in_len <= `BCEQ_MAX_LEN &&
      in_len % LANES == 0 && 2 * (in_start + in_len - 1) + 5 <= `BCEQ_NFFT - 1)
  else $error("window s %0d W %0d is not possible", in_start, in_len);

  // CORE OUTPUT FRAMING
  logic [BEAT_W-1:0] core_count;

  always @(posedge clk) begin
    if (!rst_n) core_count <= '0;
    else if (core_valid) core_count <= core_first ? 1'b1 : core_count + 1'b1;
  end

  a_core_first_framing :
  assert property (core_valid |-> (core_first == (core_count == '0)))
  else $error("inverse FFT block starts off the beat count");
  a_core_last_framing :
  assert property (core_valid |-> (core_last == (core_count == BEATS - 1)))
  else $error("inverse FFT block ends off the beat count");
  a_core_gap_free :
  assert property (core_valid && !core_last |=> core_valid)
  else $error("gap inside an inverse FFT block");

  // DESCRIPTOR QUEUE
  wire [1:0] queued = write_ptr - read_ptr;

  a_queue_bound :
  assert property (queued <= 2'd2)
  else $error("descriptor queue overflow");
  a_queue_pop :
  assert property (core_valid && core_first |-> queued != 2'd0)
  else $error("inverse FFT block without a descriptor");

  // SPAN
  // Beats floor((2s - 5) / (2 LANES)) through floor((2(s + W - 1) + 5) / (2 LANES))
  integer span_start;
  integer span_len;
  integer span_beats;
  integer span_count;
  logic   in_span;

  assign span_start = eq_in_desc[`BCEQ_D_START];
  assign span_len = eq_in_desc[`BCEQ_D_LEN];
  assign span_beats = (2 * (span_start + span_len - 1) + 5) / POINTS - (2 * span_start - 5) / POINTS + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_span <= 1'b0;
      span_count <= 0;
    end else if (eq_in_valid) begin
      in_span <= !eq_in_last;
      span_count <= eq_in_last ? 0 : (eq_in_first ? 1 : span_count + 1);
    end
  end

  a_markers_valid :
  assert property ((eq_in_first || eq_in_last) |-> eq_in_valid)
  else $error("span marker without eq_in_valid");
  a_one_first :
  assert property (eq_in_valid |-> (eq_in_first == !in_span))
  else $error("eq_in_first missing or repeated in a span");
  a_gap_free :
  assert property (eq_in_valid && !eq_in_last |=> eq_in_valid)
  else $error("gap inside a span");
  a_desc_stable :
  assert property (eq_in_valid && !eq_in_first |-> $stable(eq_in_desc))
  else $error("eq_in_desc changed inside a span");
  a_span_length :
  assert property (eq_in_valid && eq_in_last |-> (eq_in_first ? 0 : span_count) == span_beats - 1)
  else $error("span of %0d beats, window needs %0d", span_count + 1, span_beats);

endmodule

bind bceq_ifft bceq_ifft_checker #(
    .LANES(LANES)
) u_bceq_ifft_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ifft_in_valid(ifft_in_valid),
    .ifft_in_last (ifft_in_last),
    .ifft_in_desc (ifft_in_desc),
    .core_valid   (core_valid),
    .core_first   (core_first),
    .core_last    (core_last),
    .write_ptr    (write_ptr_reg),
    .read_ptr     (read_ptr_reg),
    .eq_in_valid  (eq_in_valid),
    .eq_in_first  (eq_in_first),
    .eq_in_last   (eq_in_last),
    .eq_in_desc   (eq_in_desc)
);
