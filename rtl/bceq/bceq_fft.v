// Forward FFTs of both polarizations with the segment descriptors
`include "bceq_defines.vh"

module bceq_fft #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // SEGMENT BEATS
    input wire                                 fft_in_valid,
    input wire [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] fft_in_data,
    input wire                                 fft_in_last,
    input wire [             `BCEQ_DESC_W-1:0] fft_in_desc,

    // BINS
    output wire                             cd_in_valid,
    output wire [LANES*4*2*`BCEQ_FFT_W-1:0] cd_in_data,
    output wire                             cd_in_first,
    output wire                             cd_in_last,
    output wire [         `BCEQ_DESC_W-1:0] cd_in_desc
);

  localparam integer POINTS = 2 * LANES;  // points per beat of each core
  localparam integer IN_W = `BCEQ_IN_W;
  localparam integer SAMPLE_W = `BCEQ_IN_SAMPLE_W;
  localparam integer FFT_W = `BCEQ_FFT_W;
  localparam integer SHIFT = `BCEQ_IN_SHIFT;
  localparam integer EXTEND = FFT_W - IN_W - SHIFT;
  localparam integer CORE_BEAT_W = POINTS * 2 * FFT_W;
  localparam integer DESC_W = `BCEQ_DESC_W;

  // INPUT PLACEMENT
  // u = 2^9 x with the sign extended into the top bit
  wire [CORE_BEAT_W-1:0] place_x;
  wire [CORE_BEAT_W-1:0] place_y;

  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_place
      wire [IN_W-1:0] x_re = fft_in_data[SAMPLE_W*point+:IN_W];
      wire [IN_W-1:0] x_im = fft_in_data[SAMPLE_W*point+IN_W+:IN_W];
      wire [IN_W-1:0] y_re = fft_in_data[SAMPLE_W*(POINTS+point)+:IN_W];
      wire [IN_W-1:0] y_im = fft_in_data[SAMPLE_W*(POINTS+point)+IN_W+:IN_W];

      assign place_x[2*FFT_W*point+:FFT_W] = {{EXTEND{x_re[IN_W-1]}}, x_re, {SHIFT{1'b0}}};
      assign place_x[2*FFT_W*point+FFT_W+:FFT_W] = {{EXTEND{x_im[IN_W-1]}}, x_im, {SHIFT{1'b0}}};
      assign place_y[2*FFT_W*point+:FFT_W] = {{EXTEND{y_re[IN_W-1]}}, y_re, {SHIFT{1'b0}}};
      assign place_y[2*FFT_W*point+FFT_W+:FFT_W] = {{EXTEND{y_im[IN_W-1]}}, y_im, {SHIFT{1'b0}}};
    end
  endgenerate

  // INPUT REGISTERS
  reg                   in_valid_reg;
  reg                   in_last_reg;
  reg [CORE_BEAT_W-1:0] in_x_reg;
  reg [CORE_BEAT_W-1:0] in_y_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= fft_in_valid;
      in_last_reg  <= fft_in_valid && fft_in_last;
    end
  end

  always @(posedge clk) begin
    in_x_reg <= place_x;
    in_y_reg <= place_y;
  end

  // FORWARD FFTS
  wire                   x_valid;
  wire                   x_first;
  wire                   x_last;
  wire [CORE_BEAT_W-1:0] x_data;
  wire [CORE_BEAT_W-1:0] y_data;
  // both cores run in lockstep, the bound checker compares their markers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   y_valid;
  wire                   y_first;
  wire                   y_last;
  /* verilator lint_on UNUSEDSIGNAL */

  bcpr_fft_fwd #(
      .LANES(POINTS),
      .W    (FFT_W)
  ) u_fft_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid_reg),
      .in_data  (in_x_reg),
      .in_last  (in_last_reg),
      .out_valid(x_valid),
      .out_data (x_data),
      .out_first(x_first),
      .out_last (x_last)
  );

  bcpr_fft_fwd #(
      .LANES(POINTS),
      .W    (FFT_W)
  ) u_fft_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid_reg),
      .in_data  (in_y_reg),
      .in_last  (in_last_reg),
      .out_valid(y_valid),
      .out_data (y_data),
      .out_first(y_first),
      .out_last (y_last)
  );

  // DESCRIPTOR QUEUE
  // A block leaves the cores after its last input beat, which is also where
  // ABORTED is final, and the next segment may be entering meanwhile. The
  // head is shown for the whole output block and leaves with its last bin.
  // Two entries cover it because the cores' latency is shorter than a block.
  reg  [DESC_W-1:0] queue_reg                                [0:1];
  reg  [       1:0] write_ptr_reg;
  reg  [       1:0] read_ptr_reg;

  wire              queue_push = fft_in_valid && fft_in_last;
  wire              queue_pop = x_valid && x_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= 2'd0;
      read_ptr_reg  <= 2'd0;
    end else begin
      if (queue_push) begin
        write_ptr_reg <= write_ptr_reg + 2'd1;
      end
      if (queue_pop) begin
        read_ptr_reg <= read_ptr_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_reg[write_ptr_reg[0]] <= fft_in_desc;
    end
  end

  // BIN OUTPUT
  // The cores' outputs are registers.
  assign cd_in_valid = x_valid;
  assign cd_in_data  = {y_data, x_data};
  assign cd_in_first = x_valid && x_first;
  assign cd_in_last  = x_valid && x_last;
  assign cd_in_desc  = queue_reg[read_ptr_reg[0]];

endmodule
