// Block gradient, update rounding and saturating state of one complex tap
`include "bceq_defines.vh"

module bceq_adapt_tap #(
    parameter integer LANES = 4,
    parameter integer RESET_RE = 0  // state I after reset
) (
    input wire clk,
    input wire rst_n,

    input wire [  LANES*2*`BCEQ_ERR_W-1:0] error,   // e of the tap's output polarization
    input wire [LANES*(3*`BCEQ_X_W+5)-1:0] samples, // conj x: I, I - Q, -I - Q

    // ROUNDING, IN THE CYCLE OF THE GRADIENT
    input wire [`BCEQ_STEP_W-1:0] step,
    input wire [            32:0] half_bit,   // one-hot at step - 1, zero for step 0
    input wire [            32:0] below_half, // ones under the half bit

    input wire update,  // in the cycle of the rounded update

    input wire                     load,
    input wire [2*`BCEQ_TAP_W-1:0] load_value,

    output wire [2*`BCEQ_TAP_W-1:0] state,     // I low
    output wire                     saturated  // one cycle after the saturating write
);

  localparam integer LOG2_LANES = $clog2(LANES);
  localparam integer EW = `BCEQ_ERR_W;
  localparam integer XW = `BCEQ_X_W;
  localparam integer XS_W = XW + 2;
  localparam integer ENTRY_W = (XW + 1) + 2 * XS_W;
  localparam integer P_W = EW + XW + 2;
  localparam integer G_W = P_W + LOG2_LANES;
  localparam integer EXT_W = 33;
  localparam integer TW = `BCEQ_TAP_W;
  localparam integer SUM_W = G_W + 2;
  localparam [TW-1:0] RESET_STATE = RESET_RE[TW-1:0];
  localparam signed [SUM_W-1:0] MAX_TAP = (1 <<< (TW - 1)) - 1;
  localparam signed [SUM_W-1:0] MIN_TAP = -(1 <<< (TW - 1));

  // LANE PRODUCTS
  wire [LANES*G_W-1:0] real_products;
  wire [LANES*G_W-1:0] imag_products;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ENTRY_W-1:0] entry = samples[ENTRY_W*lane+:ENTRY_W];
      wire signed [P_W-1:0] p_re;
      wire signed [P_W-1:0] p_im;

      bcpr_cmul3 #(
          .A_W   (EW),
          .B_W   (XW + 1),
          .BS_W  (XS_W),
          .IN_REG(0),
          .P_W   (P_W)
      ) u_cmul (
          .clk  (clk),
          .a_re (error[2*EW*lane+:EW]),
          .a_im (error[2*EW*lane+EW+:EW]),
          .b_re (entry[0+:XW+1]),
          .b_sum(entry[XW+1+:XS_W]),
          .b_dif(entry[XW+1+XS_W+:XS_W]),
          .p_re (p_re),
          .p_im (p_im)
      );

      assign real_products[G_W*lane+:G_W] = {{(G_W - P_W) {p_re[P_W-1]}}, p_re};
      assign imag_products[G_W*lane+:G_W] = {{(G_W - P_W) {p_im[P_W-1]}}, p_im};
    end
  endgenerate

  // LANE SUM
  // A pairwise tree with one register per level.
  genvar level;
  genvar pair;
  generate
    for (level = 0; level <= LOG2_LANES; level = level + 1) begin : g_level
      localparam integer COUNT = LANES >> level;
      wire [COUNT*G_W-1:0] real_level;
      wire [COUNT*G_W-1:0] imag_level;

      if (level == 0) begin : g_first
        assign real_level = real_products;
        assign imag_level = imag_products;
      end else begin : g_add
        reg [COUNT*G_W-1:0] real_reg;
        reg [COUNT*G_W-1:0] imag_reg;

        for (pair = 0; pair < COUNT; pair = pair + 1) begin : g_pair
          always @(posedge clk) begin
            real_reg[G_W*pair+:G_W] <= g_level[level-1].real_level[G_W*2*pair+:G_W] +
                g_level[level-1].real_level[G_W*(2*pair+1)+:G_W];
            imag_reg[G_W*pair+:G_W] <= g_level[level-1].imag_level[G_W*2*pair+:G_W] +
                g_level[level-1].imag_level[G_W*(2*pair+1)+:G_W];
          end
        end

        assign real_level = real_reg;
        assign imag_level = imag_reg;
      end
    end
  endgenerate

  wire signed [G_W-1:0] gradient_re = g_level[LOG2_LANES].real_level;
  wire signed [G_W-1:0] gradient_im = g_level[LOG2_LANES].imag_level;

  // UPDATE ROUNDING
  // rne(g / 2^k) is floor(g / 2^k) plus one when the half bit is set and
  // either a lower bit or the quotient's LSB is set.
  wire signed [EXT_W-1:0] extended_re = {{(EXT_W - G_W) {gradient_re[G_W-1]}}, gradient_re};
  wire signed [EXT_W-1:0] extended_im = {{(EXT_W - G_W) {gradient_im[G_W-1]}}, gradient_im};
  // the quotient is never wider than the gradient
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EXT_W-1:0] quotient_re = extended_re >>> step;
  wire signed [EXT_W-1:0] quotient_im = extended_im >>> step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire round_re = |(extended_re & half_bit) && (|(extended_re & below_half) || quotient_re[0]);
  wire round_im = |(extended_im & half_bit) && (|(extended_im & below_half) || quotient_im[0]);
  reg signed [G_W-1:0] quotient_re_reg;
  reg signed [G_W-1:0] quotient_im_reg;
  reg round_re_reg;
  reg round_im_reg;

  always @(posedge clk) begin
    quotient_re_reg <= quotient_re[G_W-1:0];
    quotient_im_reg <= quotient_im[G_W-1:0];
    round_re_reg    <= round_re;
    round_im_reg    <= round_im;
  end

  // STATE
  reg signed [TW-1:0] state_re_reg;
  reg signed [TW-1:0] state_im_reg;
  reg saturated_reg;
  wire signed [SUM_W-1:0] sum_re = {{(SUM_W - TW) {state_re_reg[TW-1]}}, state_re_reg} +
      {{(SUM_W - G_W) {quotient_re_reg[G_W-1]}}, quotient_re_reg} +
      {{(SUM_W - 1) {1'b0}}, round_re_reg};
  wire signed [SUM_W-1:0] sum_im = {{(SUM_W - TW) {state_im_reg[TW-1]}}, state_im_reg} +
      {{(SUM_W - G_W) {quotient_im_reg[G_W-1]}}, quotient_im_reg} +
      {{(SUM_W - 1) {1'b0}}, round_im_reg};
  wire high_re = sum_re > MAX_TAP;
  wire low_re = sum_re < MIN_TAP;
  wire high_im = sum_im > MAX_TAP;
  wire low_im = sum_im < MIN_TAP;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_re_reg  <= RESET_STATE;
      state_im_reg  <= {TW{1'b0}};
      saturated_reg <= 1'b0;
    end else begin
      saturated_reg <= update && !load && (high_re || low_re || high_im || low_im);
      if (load) begin
        state_re_reg <= load_value[0+:TW];
        state_im_reg <= load_value[TW+:TW];
      end else if (update) begin
        state_re_reg <= high_re ? MAX_TAP[TW-1:0] : low_re ? MIN_TAP[TW-1:0] : sum_re[TW-1:0];
        state_im_reg <= high_im ? MAX_TAP[TW-1:0] : low_im ? MIN_TAP[TW-1:0] : sum_im[TW-1:0];
      end
    end
  end

  assign state = {state_im_reg, state_re_reg};
  assign saturated = saturated_reg;

endmodule
