// Error power of a window
`include "bceq_defines.vh"

module bceq_adapt_power #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                             valid,
    input wire                             first,
    input wire                             last,
    input wire [LANES*2*2*`BCEQ_ERR_W-1:0] errors, // X lanes then Y lanes, I low

    output wire                    done,  // pulse, four cycles after the last beat
    output wire [`BCEQ_EPOW_W-1:0] power
);

  localparam integer EW = `BCEQ_ERR_W;
  localparam integer TERMS = 4 * LANES;
  localparam integer SQ_W = 2 * EW - 1;
  localparam integer BEAT_W = SQ_W + $clog2(TERMS) + 1;
  localparam integer ACC_W = BEAT_W + 11;  // 1,024 beats at most
  localparam integer SHIFT = `BCEQ_EPOW_SHIFT;
  localparam integer PW = `BCEQ_EPOW_W;

  // SQUARES
  reg [TERMS*BEAT_W-1:0] squares_reg;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire signed [  EW-1:0] component = errors[EW*term+:EW];
      // a square is never negative, so its sign bit is unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*EW-1:0] square = component * component;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        squares_reg[BEAT_W*term+:BEAT_W] <= {{(BEAT_W - SQ_W) {1'b0}}, square[SQ_W-1:0]};
      end
    end
  endgenerate

  // BEAT SUM
  wire [BEAT_W-1:0] beat_sum;
  wire [BEAT_W-1:0] beat_carry;

  bceq_mimo_csa #(
      .COUNT           (TERMS),
      .WIDTH           (BEAT_W),
      .LEVELS_PER_STAGE(8)
  ) u_csa (
      .clk     (clk),
      .operands(squares_reg),
      .sum     (beat_sum),
      .carry   (beat_carry)
  );

  reg [BEAT_W-1:0] beat_power_reg;

  always @(posedge clk) begin
    beat_power_reg <= beat_sum + beat_carry;
  end

  // CONTROL
  reg [2:0] valid_reg;
  reg [2:0] first_reg;
  reg [2:0] last_reg;
  reg       done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 3'b000;
      done_reg  <= 1'b0;
    end else begin
      valid_reg <= {valid_reg[1:0], valid};
      done_reg  <= valid_reg[2] && last_reg[2];
    end
  end

  always @(posedge clk) begin
    first_reg <= {first_reg[1:0], first};
    last_reg  <= {last_reg[1:0], last};
  end

  // WINDOW SUM
  reg [ACC_W-1:0] total_reg;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      total_reg <= (first_reg[2] ? {ACC_W{1'b0}} : total_reg) +
          {{(ACC_W - BEAT_W) {1'b0}}, beat_power_reg};
    end
  end

  wire [ACC_W-SHIFT-1:0] scaled = total_reg[ACC_W-1:SHIFT];

  generate
    if (ACC_W - SHIFT > PW) begin : g_clamp
      assign power = |scaled[ACC_W-SHIFT-1:PW] ? {PW{1'b1}} : scaled[PW-1:0];
    end else begin : g_fit
      assign power = {{(PW - ACC_W + SHIFT) {1'b0}}, scaled};
    end
  endgenerate

  assign done = done_reg;

endmodule
