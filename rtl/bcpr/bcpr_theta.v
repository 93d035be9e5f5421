// Stage-1 inverse FFTs, theta FIFO and rotation
`include "bcpr_defines.vh"

module bcpr_theta #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // SPECTRUM SLOTS
    input  wire                                     spec_done,
    input  wire [                 `BCPR_DESC_W-1:0] spec_desc,
    output wire                                     spec_rd_en,
    output wire [                              1:0] spec_rd_slot,
    output wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] spec_rd_addr,
    input  wire [         LANES*2*`BCPR_IFFT_W-1:0] spec_rd_data0,
    input  wire [         LANES*2*`BCPR_IFFT_W-1:0] spec_rd_data1,
    output wire                                     spec_release,

    // ROTATION READ OF THE STORE
    output wire                                     store_rd_en,
    output wire [                              2:0] store_rd_slot,
    output wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] store_rd_addr,
    input  wire [    LANES*8*`BCPR_IN_SAMPLE_W-1:0] store_rd_data,
    output wire                                     store_release,

    // STAGE-2 START
    input  wire [11:0] out_credit,
    output wire        s2_start,
    output wire [11:0] s2_beats,
    input  wire        s2_idle,

    // STAGE-1 OUTPUT
    output wire                                  y_valid,
    output wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] y_data,
    output wire                                  y_first,
    output wire [                          10:0] y_index,
    output wire [              `BCPR_DESC_W-1:0] y_desc
);

  localparam integer SPEC_BEAT_W = LANES * 2 * `BCPR_IFFT_W;
  localparam integer THETA_BEAT_W = LANES * 4 * `BCPR_THETA_W;
  localparam integer THETA_W = `BCPR_THETA_W;
  localparam integer TW_W = `BCPR_TW_W;
  localparam integer IN_SAMPLE_W = `BCPR_IN_SAMPLE_W;
  localparam integer OUT_SAMPLE_W = `BCPR_OUT_SAMPLE_W;

  // CONTROL
  wire                     ifft_in_valid;
  wire                     ifft_in_last;
  reg  [2*SPEC_BEAT_W-1:0] ifft_in_data_reg;
  wire                     ifft_out_valid;
  wire                     ifft_out_first;
  wire [2*SPEC_BEAT_W-1:0] ifft_out_data;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     ifft_out_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     theta_keep;
  wire                     theta_pop;
  wire                     rotate_enable;

  bcpr_theta_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .spec_done     (spec_done),
      .spec_desc     (spec_desc),
      .spec_rd_en    (spec_rd_en),
      .spec_rd_slot  (spec_rd_slot),
      .spec_rd_addr  (spec_rd_addr),
      .spec_release  (spec_release),
      .ifft_in_valid (ifft_in_valid),
      .ifft_in_last  (ifft_in_last),
      .ifft_out_valid(ifft_out_valid),
      .ifft_out_first(ifft_out_first),
      .theta_keep    (theta_keep),
      .theta_pop     (theta_pop),
      .rotate_enable (rotate_enable),
      .store_rd_en   (store_rd_en),
      .store_rd_slot (store_rd_slot),
      .store_rd_addr (store_rd_addr),
      .store_release (store_release),
      .out_credit    (out_credit),
      .s2_start      (s2_start),
      .s2_beats      (s2_beats),
      .s2_idle       (s2_idle),
      .y_valid       (y_valid),
      .y_first       (y_first),
      .y_index       (y_index),
      .y_desc        (y_desc)
  );

  // INVERSE FFTS
  // Both transforms run in lockstep in one core, which shares their control,
  // delay memories and twiddle ROMs.
  always @(posedge clk) begin
    ifft_in_data_reg <= {spec_rd_data1, spec_rd_data0};
  end

  bcpr_fft_inv #(
      .LANES     (LANES),
      .W         (`BCPR_IFFT_W),
      .TRANSFORMS(2)
  ) u_ifft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ifft_in_valid),
      .in_data  (ifft_in_data_reg),
      .in_last  (ifft_in_last),
      .out_valid(ifft_out_valid),
      .out_data (ifft_out_data),
      .out_first(ifft_out_first),
      .out_last (ifft_out_last)
  );

  // THETA FIFO
  wire [THETA_BEAT_W-1:0] theta_data;

  bcpr_theta_fifo #(
      .LANES(LANES)
  ) u_theta_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_keep (theta_keep),
      .in_data0(ifft_out_data[0+:SPEC_BEAT_W]),
      .in_data1(ifft_out_data[SPEC_BEAT_W+:SPEC_BEAT_W]),
      .pop     (theta_pop),
      .out_data(theta_data)
  );

  // SINE AND COSINE
  // A segment without stage 1 is rotated by zero through the same pipeline.
  wire [LANES*4*TW_W-1:0] cos_data;
  wire [LANES*4*TW_W-1:0] sin_data;

  genvar angle;
  generate
    for (angle = 0; angle < LANES * 4; angle = angle + 1) begin : g_angle
      bcpr_theta_sincos u_sincos (
          .clk    (clk),
          .angle  (rotate_enable ? theta_data[angle*THETA_W+:THETA_W] : {THETA_W{1'b0}}),
          .cos_out(cos_data[angle*TW_W+:TW_W]),
          .sin_out(sin_data[angle*TW_W+:TW_W])
      );
    end
  endgenerate

  // ROTATION
  // Store data is registered once here and once at the multiplier inputs,
  // which lines it up with the cosine and sine.
  reg [LANES*8*IN_SAMPLE_W-1:0] store_data_reg;

  always @(posedge clk) begin
    store_data_reg <= store_rd_data;
  end

  genvar sample;
  generate
    for (sample = 0; sample < LANES * 8; sample = sample + 1) begin : g_sample
      // Sample 8 lane + c belongs to subcarrier c / 2 of its lane.
      localparam integer ANGLE = sample / 2;

      bcpr_theta_rot u_rot (
          .clk   (clk),
          .x_data(store_data_reg[sample*IN_SAMPLE_W+:IN_SAMPLE_W]),
          .cos_in(cos_data[ANGLE*TW_W+:TW_W]),
          .sin_in(sin_data[ANGLE*TW_W+:TW_W]),
          .y_data(y_data[sample*OUT_SAMPLE_W+:OUT_SAMPLE_W])
      );
    end
  endgenerate

endmodule
