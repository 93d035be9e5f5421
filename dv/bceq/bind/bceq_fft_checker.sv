// Framing, lockstep and descriptor assertions for bceq_fft
`include "bceq_defines.vh"

module bceq_fft_checker #(
    parameter integer LANES = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fft_in_valid,
    input logic                    fft_in_last,
    input logic [`BCEQ_DESC_W-1:0] fft_in_desc,
    input logic                    x_valid,
    input logic                    x_first,
    input logic                    x_last,
    input logic                    y_valid,
    input logic                    y_first,
    input logic                    y_last,
    input logic [             1:0] write_ptr,
    input logic [             1:0] read_ptr,
    input logic                    cd_in_valid,
    input logic                    cd_in_first,
    input logic                    cd_in_last,
    input logic [`BCEQ_DESC_W-1:0] cd_in_desc
);

  localparam integer BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer BEAT_W = $clog2(BEATS);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_seen);

  // INPUT FRAMING
  logic [BEAT_W-1:0] in_count;
  logic [`BCEQ_DESC_W-1:0] in_desc;
  wire [`BCEQ_DESC_W-1:0] aborted_mask = ~({{(`BCEQ_DESC_W - 1) {1'b0}}, 1'b1} << `BCEQ_D_ABORTED);

  always @(posedge clk) begin
    if (!rst_n) in_count <= '0;
    else if (fft_in_valid) in_count <= in_count + 1'b1;
    if (fft_in_valid && in_count == '0) in_desc <= fft_in_desc;
  end

  a_in_last_framing :
  assert property (fft_in_valid |-> (fft_in_last == (&in_count)))
  else $error("fft_in_last off the segment boundary");
  // every field but ABORTED holds through the segment
  a_in_desc_stable :
  assert property (fft_in_valid && in_count != '0 |->
      ((fft_in_desc & aborted_mask) == (in_desc & aborted_mask)))
  else $error("fft_in_desc changed inside a segment");

  // CORES
  a_cores_lockstep :
  assert property (x_valid == y_valid && x_first == y_first && x_last == y_last)
  else $error("the two forward FFTs left lockstep");

  // DESCRIPTOR QUEUE
  wire [1:0] queued = write_ptr - read_ptr;

  a_queue_bound :
  assert property (queued <= 2'd2)
  else $error("descriptor queue overflow");
  a_queue_pop :
  assert property (x_valid && x_last |-> queued != 2'd0)
  else $error("bins of a block without a descriptor");

  // OUTPUT FRAMING
  logic [BEAT_W-1:0] out_count;

  always @(posedge clk) begin
    if (!rst_n) out_count <= '0;
    else if (cd_in_valid) out_count <= out_count + 1'b1;
  end

  a_out_markers_valid :
  assert property ((cd_in_first || cd_in_last) |-> cd_in_valid)
  else $error("bin marker without cd_in_valid");
  a_out_first_framing :
  assert property (cd_in_valid |-> (cd_in_first == (out_count == '0)))
  else $error("cd_in_first off the block boundary");
  a_out_last_framing :
  assert property (cd_in_valid |-> (cd_in_last == (&out_count)))
  else $error("cd_in_last off the block boundary");
  a_out_gap_free :
  assert property (cd_in_valid && !cd_in_last |=> cd_in_valid)
  else $error("gap inside a bin block");
  a_out_desc_stable :
  assert property (cd_in_valid && !cd_in_last |=> $stable(cd_in_desc))
  else $error("cd_in_desc changed inside a block");

endmodule

bind bceq_fft bceq_fft_checker #(
    .LANES(LANES)
) u_bceq_fft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .fft_in_valid(fft_in_valid),
    .fft_in_last (fft_in_last),
    .fft_in_desc (fft_in_desc),
    .x_valid     (x_valid),
    .x_first     (x_first),
    .x_last      (x_last),
    .y_valid     (y_valid),
    .y_first     (y_first),
    .y_last      (y_last),
    .write_ptr   (write_ptr_reg),
    .read_ptr    (read_ptr_reg),
    .cd_in_valid (cd_in_valid),
    .cd_in_first (cd_in_first),
    .cd_in_last  (cd_in_last),
    .cd_in_desc  (cd_in_desc)
);
