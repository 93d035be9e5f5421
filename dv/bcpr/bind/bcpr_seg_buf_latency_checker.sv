// Latency from a segment's last input beat to its last fft_in beat in bcpr_seg_buf
`timescale 1ns / 1ps
`include "bcpr_defines.vh"
module bcpr_seg_buf_latency_checker #(
    parameter integer BEATS = 512
) (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic sos,
    input logic fft_in_valid,
    input logic fft_in_last
);

  localparam integer COUNT_W = $clog2(BEATS + 1);
  localparam [COUNT_W-1:0] LAST_BEAT = COUNT_W'(BEATS - 1);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // SEGMENT MODEL FROM THE PORTS
  logic               open_reg;
  logic [COUNT_W-1:0] count_reg;

  wire                accept = s_axis_tvalid && s_axis_tready;
  wire                in_last = accept && !sos && open_reg && count_reg == LAST_BEAT;
  wire                cut = accept && sos && open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      // The start beat that cuts a segment opens the next one, whose beats
      // follow once the padding is over.
      if (in_last) begin
        open_reg <= 1'b0;
      end
      if (accept && sos) begin
        open_reg  <= 1'b1;
        count_reg <= COUNT_W'(1);
      end else if (accept && open_reg) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  a_store_latency :
  assert property (in_last |-> ##2 fft_in_valid && fft_in_last)
  else $error("segment's last beat not on fft_in two cycles after its last input beat");

  a_pad_latency :
  assert property (cut |-> ##[1:BEATS+1] fft_in_valid && fft_in_last)
  else $error("cut segment's padding not finished within a segment of beats");

endmodule

bind bcpr_seg_buf bcpr_seg_buf_latency_checker #(
    .BEATS(BEATS)
) u_seg_buf_latency_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .sos          (s_axis_tuser[`BCPR_TU_SOS]),
    .fft_in_valid (fft_in_valid),
    .fft_in_last  (fft_in_last)
);
