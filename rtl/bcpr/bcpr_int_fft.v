// Intensities of the input beats and their two forward FFTs
`include "bcpr_defines.vh"

module bcpr_int_fft #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // SEGMENT BEATS
    input wire                                 fft_in_valid,
    input wire [LANES*8*`BCPR_IN_SAMPLE_W-1:0] fft_in_data,
    input wire                                 fft_in_first,
    input wire                                 fft_in_last,
    input wire [             `BCPR_DESC_W-1:0] fft_in_desc,

    // BINS
    output wire                           bin_valid,
    output wire [LANES*2*`BCPR_FFT_W-1:0] bin_data0,
    output wire [LANES*2*`BCPR_FFT_W-1:0] bin_data1,
    output wire                           bin_first,
    output wire                           bin_last,
    output wire [       `BCPR_DESC_W-1:0] bin_desc,

    // INTENSITIES
    output wire                           int_valid,
    output wire [LANES*4*`BCPR_INT_W-1:0] int_data,
    output wire                           int_first,
    output wire                           int_last,
    output wire [       `BCPR_DESC_W-1:0] int_desc,

    output wire evt_int_sat
);

  localparam integer IN_W = `BCPR_IN_W;
  localparam integer SAMPLE_W = `BCPR_IN_SAMPLE_W;
  localparam integer INT_W = `BCPR_INT_W;
  localparam integer FFT_W = `BCPR_FFT_W;
  localparam integer SQUARE_W = 2 * IN_W - 1;  // (-512)^2 = 2^18
  localparam integer POWER_W = SQUARE_W + 2;  // sum of four squares, up to 2^20
  localparam integer SUBCARRIERS = `BCPR_SUBCARRIERS;
  localparam integer ENTRIES = LANES * SUBCARRIERS;
  localparam integer FFT_BEAT_W = LANES * 2 * FFT_W;
  localparam integer DESC_W = `BCPR_DESC_W;

  // INPUT REGISTERS
  reg in_valid_reg;
  reg in_first_reg;
  reg in_last_reg;
  reg [LANES*8*SAMPLE_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= fft_in_valid;
      in_first_reg <= fft_in_valid && fft_in_first;
      in_last_reg  <= fft_in_valid && fft_in_last;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= fft_in_data;
  end

  // DESCRIPTOR CAPTURE
  // The descriptor comes with the last input beat. The int stream shows it on
  // its own last beat, and the bin stream on the first bin, which always
  // follows the last input of the block.
  reg [DESC_W-1:0] desc_reg;

  always @(posedge clk) begin
    if (fft_in_valid && fft_in_last) begin
      desc_reg <= fft_in_desc;
    end
  end

  // SQUARES
  reg square_valid_reg;
  reg square_first_reg;
  reg square_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg <= 1'b0;
      square_first_reg <= 1'b0;
      square_last_reg  <= 1'b0;
    end else begin
      square_valid_reg <= in_valid_reg;
      square_first_reg <= in_first_reg;
      square_last_reg  <= in_last_reg;
    end
  end

  // SUM, SCALE AND SATURATION
  wire [ENTRIES-1:0] entry_sat;
  reg [LANES*4*INT_W-1:0] int_data_reg;
  wire [LANES*4*INT_W-1:0] int_next;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      // entry 4 lane + subcarrier has its X and Y at samples 2 entry and 2 entry + 1
      wire signed [IN_W-1:0] xr = in_data_reg[SAMPLE_W*(2*entry)+:IN_W];
      wire signed [IN_W-1:0] xi = in_data_reg[SAMPLE_W*(2*entry)+IN_W+:IN_W];
      wire signed [IN_W-1:0] yr = in_data_reg[SAMPLE_W*(2*entry+1)+:IN_W];
      wire signed [IN_W-1:0] yi = in_data_reg[SAMPLE_W*(2*entry+1)+IN_W+:IN_W];
      reg [SQUARE_W-1:0] xr_sq_reg;
      reg [SQUARE_W-1:0] xi_sq_reg;
      reg [SQUARE_W-1:0] yr_sq_reg;
      reg [SQUARE_W-1:0] yi_sq_reg;

      // the sign bit of a square is always clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*IN_W-1:0] xr_sq = xr * xr;
      wire signed [2*IN_W-1:0] xi_sq = xi * xi;
      wire signed [2*IN_W-1:0] yr_sq = yr * yr;
      wire signed [2*IN_W-1:0] yi_sq = yi * yi;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        xr_sq_reg <= xr_sq[SQUARE_W-1:0];
        xi_sq_reg <= xi_sq[SQUARE_W-1:0];
        yr_sq_reg <= yr_sq[SQUARE_W-1:0];
        yi_sq_reg <= yi_sq[SQUARE_W-1:0];
      end

      // four-to-two carry-save compression, then one add
      wire [POWER_W-1:0] op_a = {2'b00, xr_sq_reg};
      wire [POWER_W-1:0] op_b = {2'b00, xi_sq_reg};
      wire [POWER_W-1:0] op_c = {2'b00, yr_sq_reg};
      wire [POWER_W-1:0] op_d = {2'b00, yi_sq_reg};
      wire [POWER_W-1:0] sum_1 = op_a ^ op_b ^ op_c;
      wire [POWER_W-1:0] carry_1 = {
        (op_a[POWER_W-2:0] & op_b[POWER_W-2:0]) |
                                    (op_a[POWER_W-2:0] & op_c[POWER_W-2:0]) |
                                    (op_b[POWER_W-2:0] & op_c[POWER_W-2:0]),
        1'b0
      };
      wire [POWER_W-1:0] sum_2 = sum_1 ^ carry_1 ^ op_d;
      wire [POWER_W-1:0] carry_2 = {
        (sum_1[POWER_W-2:0] & carry_1[POWER_W-2:0]) |
                                    (sum_1[POWER_W-2:0] & op_d[POWER_W-2:0]) |
                                    (carry_1[POWER_W-2:0] & op_d[POWER_W-2:0]),
        1'b0
      };
      wire [POWER_W-1:0] power = sum_2 + carry_2;

      // I16 clips from S = 2^19 on, and the event already flags S / 16 above
      // 32,767 with a fraction (S from 524,273 to 524,287).
      wire clip = |power[POWER_W-1:POWER_W-2];
      assign entry_sat[entry] = clip | ((&power[POWER_W-3:4]) & (|power[3:0]));
      assign int_next[INT_W*entry+:INT_W] = clip ? `BCPR_INT_MAX : {1'b0, power[POWER_W-3:4]};
    end
  endgenerate

  reg                    int_valid_reg;
  reg                    int_first_reg;
  reg                    int_last_reg;
  reg [`BCPR_DESC_W-1:0] int_desc_reg;
  reg                    evt_int_sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_valid_reg   <= 1'b0;
      int_first_reg   <= 1'b0;
      int_last_reg    <= 1'b0;
      evt_int_sat_reg <= 1'b0;
    end else begin
      int_valid_reg   <= square_valid_reg;
      int_first_reg   <= square_first_reg;
      int_last_reg    <= square_last_reg;
      evt_int_sat_reg <= square_valid_reg && (|entry_sat);
    end
  end

  always @(posedge clk) begin
    int_data_reg <= int_next;
    if (square_last_reg) begin
      int_desc_reg <= desc_reg;
    end
  end

  assign int_valid   = int_valid_reg;
  assign int_data    = int_data_reg;
  assign int_first   = int_first_reg;
  assign int_last    = int_last_reg;
  assign int_desc    = int_desc_reg;
  assign evt_int_sat = evt_int_sat_reg;

  // TWO-FOR-ONE PACKING
  // u0 = (2 I16[0], 2 I16[1]) and u1 = (2 I16[2], 2 I16[3]) per lane
  wire [FFT_BEAT_W-1:0] pack0;
  wire [FFT_BEAT_W-1:0] pack1;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack
      wire [INT_W-1:0] i0 = int_data_reg[INT_W*(4*lane+0)+:INT_W];
      wire [INT_W-1:0] i1 = int_data_reg[INT_W*(4*lane+1)+:INT_W];
      wire [INT_W-1:0] i2 = int_data_reg[INT_W*(4*lane+2)+:INT_W];
      wire [INT_W-1:0] i3 = int_data_reg[INT_W*(4*lane+3)+:INT_W];

      assign pack0[2*FFT_W*lane+:2*FFT_W] = {1'b0, i1, 1'b0, 1'b0, i0, 1'b0};
      assign pack1[2*FFT_W*lane+:2*FFT_W] = {1'b0, i3, 1'b0, 1'b0, i2, 1'b0};
    end
  endgenerate

  // FORWARD FFTS
  wire fft0_valid;
  wire fft0_first;
  wire fft0_last;
  wire [FFT_BEAT_W-1:0] fft0_data;
  wire [FFT_BEAT_W-1:0] fft1_data;
  // Both cores run in lockstep, so the markers of the second are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fft1_valid;
  wire fft1_first;
  wire fft1_last;
  /* verilator lint_on UNUSEDSIGNAL */

  bcpr_fft_fwd #(
      .LANES(LANES),
      .W    (FFT_W)
  ) u_fft0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (int_valid_reg),
      .in_data  (pack0),
      .in_last  (int_last_reg),
      .out_valid(fft0_valid),
      .out_data (fft0_data),
      .out_first(fft0_first),
      .out_last (fft0_last)
  );

  bcpr_fft_fwd #(
      .LANES(LANES),
      .W    (FFT_W)
  ) u_fft1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (int_valid_reg),
      .in_data  (pack1),
      .in_last  (int_last_reg),
      .out_valid(fft1_valid),
      .out_data (fft1_data),
      .out_first(fft1_first),
      .out_last (fft1_last)
  );

  // BIN OUTPUT
  reg                    bin_valid_reg;
  reg [  FFT_BEAT_W-1:0] bin_data0_reg;
  reg [  FFT_BEAT_W-1:0] bin_data1_reg;
  reg                    bin_first_reg;
  reg                    bin_last_reg;
  reg [`BCPR_DESC_W-1:0] bin_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_valid_reg <= 1'b0;
      bin_first_reg <= 1'b0;
      bin_last_reg  <= 1'b0;
    end else begin
      bin_valid_reg <= fft0_valid;
      bin_first_reg <= fft0_first;
      bin_last_reg  <= fft0_last;
    end
  end

  always @(posedge clk) begin
    bin_data0_reg <= fft0_data;
    bin_data1_reg <= fft1_data;
    if (fft0_first) begin
      bin_desc_reg <= desc_reg;
    end
  end

  assign bin_valid = bin_valid_reg;
  assign bin_data0 = bin_data0_reg;
  assign bin_data1 = bin_data1_reg;
  assign bin_first = bin_first_reg;
  assign bin_last  = bin_last_reg;
  assign bin_desc  = bin_desc_reg;

endmodule
