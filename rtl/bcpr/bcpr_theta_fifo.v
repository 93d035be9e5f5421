// Theta of the kept inverse-FFT beats, two whole segments deep
`include "bcpr_defines.vh"

module bcpr_theta_fifo #(
    parameter integer LANES = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_keep,
    // theta keeps a modulo 2^13
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ LANES*2*`BCPR_IFFT_W-1:0] in_data0,
    input  wire [ LANES*2*`BCPR_IFFT_W-1:0] in_data1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             pop,
    output wire [LANES*4*`BCPR_THETA_W-1:0] out_data
);

  localparam integer DEPTH = 2 * `BCPR_NFFT / LANES;
  localparam integer WIDTH = LANES * 4 * `BCPR_THETA_W;
  localparam integer IFFT_W = `BCPR_IFFT_W;
  localparam integer THETA_W = `BCPR_THETA_W;

  // THETA = RNE(A / 2) MOD 4096
  // Only the low 13 bits of a matter, and the tie adds one when the
  // quotient is odd.
  reg  [WIDTH-1:0] theta_reg;
  reg              push_reg;
  wire [WIDTH-1:0] theta;

  genvar lane;
  genvar part;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [THETA_W:0] value0 = in_data0[(2*lane+part)*IFFT_W+:THETA_W+1];
        wire [THETA_W:0] value1 = in_data1[(2*lane+part)*IFFT_W+:THETA_W+1];

        assign theta[(4*lane+part)*THETA_W+:THETA_W] = value0[THETA_W:1] +
            {{(THETA_W - 1) {1'b0}}, value0[1] & value0[0]};
        assign theta[(4*lane+2+part)*THETA_W+:THETA_W] = value1[THETA_W:1] +
            {{(THETA_W - 1) {1'b0}}, value1[1] & value1[0]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    theta_reg <= theta;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= in_keep;
    end
  end

  // STORAGE
  // Room is reserved before each transform, so the head's valid flag is read
  // by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  bcpr_fifo_pr #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_reg),
      .push_data(theta_reg),
      .pop      (pop),
      .out_valid(out_valid),
      .out_data (out_data)
  );

endmodule
