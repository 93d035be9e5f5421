// Stage-2 Wiener bank, normalization and final rotation
`include "bcpr_defines.vh"

module bcpr_wiener #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // ESTIMATES FROM THE PILOT UNIT
    input wire                                  w_valid,
    input wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] w_y,
    input wire [   LANES*8*5*2*`BCPR_EST_W-1:0] w_est,
    input wire [                   LANES*5-1:0] w_row,
    input wire [                     LANES-1:0] w_lane_en,
    input wire [                     LANES-1:0] w_pilot,
    input wire                                  w_first,
    input wire                                  w_last,
    input wire [              `BCPR_DESC_W-1:0] w_desc,

    // D TABLE PORT
    input  wire        tbl_bank,
    input  wire        d_req,
    input  wire        d_we,
    input  wire [13:0] d_addr,
    // The upper half of a D word is ignored, as the table banks specify.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] d_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        d_ack,
    output wire [31:0] d_rdata,

    // STAGE-2 OUTPUT
    output wire                                  z_valid,
    output wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] z_data,
    output wire [                     LANES-1:0] z_pilot,
    output wire                                  z_first,
    output wire                                  z_last,
    output wire [              `BCPR_DESC_W-1:0] z_desc,

    output wire evt_est_zero
);

  localparam integer COMPONENTS = `BCPR_COMPONENTS;
  localparam integer SAMPLE_W = `BCPR_OUT_SAMPLE_W;
  localparam integer BEAT_W = LANES * COMPONENTS * SAMPLE_W;
  localparam integer TAP_W = `BCPR_TAP_W;
  localparam integer ROW_TAPS = 320;
  localparam integer COMP_TAPS = 40;
  localparam integer EST_C_W = 2 * `BCPR_EST_W;
  localparam integer LANE_EST_W = COMP_TAPS * EST_C_W;
  localparam integer VHAT_C_W = 2 * `BCPR_VHAT_W;
  localparam integer DESC_W = `BCPR_DESC_W;

  // PIPELINE
  // Stage 1 input registers, 3 multiplier inputs, 10 Wiener estimate,
  // 20 unit vector, 24 output.
  localparam integer VHAT_STAGE = 10;
  localparam integer UNIT_STAGE = 20;
  localparam integer LATENCY = 24;
  localparam integer LINE_DELAY = UNIT_STAGE - 1;  // odd, from the input
  localparam integer LINE_DEPTH = 32;
  localparam integer LINE_W = DESC_W + LANES + BEAT_W;

  integer stage;
  integer lane;
  integer comp;

  // CONTROL PIPELINE
  reg [LATENCY:1] valid_reg;
  reg [LATENCY:1] first_reg;
  reg [LATENCY:1] last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
      first_reg <= {LATENCY{1'b0}};
      last_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], w_valid};
      first_reg <= {first_reg[LATENCY-1:1], w_valid && w_first};
      last_reg  <= {last_reg[LATENCY-1:1], w_valid && w_last};
    end
  end

  // SEGMENT MODES UP TO THE WIENER ESTIMATE
  reg [  LANES-1:0] active_lane_reg[1:VHAT_STAGE];  // in window and S2
  reg [        1:0] nsub_reg       [1:VHAT_STAGE];
  reg               s2_reg         [1:VHAT_STAGE];
  reg               bank_reg;
  reg [LANES*5-1:0] row_reg;

  always @(posedge clk) begin
    active_lane_reg[1] <= w_lane_en & {LANES{w_desc[`BCPR_D_S2]}};
    nsub_reg[1]        <= w_desc[`BCPR_D_NSUB];
    s2_reg[1]          <= w_desc[`BCPR_D_S2];
    for (stage = 2; stage <= VHAT_STAGE; stage = stage + 1) begin
      active_lane_reg[stage] <= active_lane_reg[stage-1];
      nsub_reg[stage]        <= nsub_reg[stage-1];
      s2_reg[stage]          <= s2_reg[stage-1];
    end
    bank_reg <= w_desc[`BCPR_D_BANK];
    row_reg  <= w_row;
  end

  // D TABLE
  wire [LANES*ROW_TAPS*TAP_W-1:0] taps;

  generate
    if (LANES == 1) begin : g_table_ram
      bcpr_wiener_dtable_ram u_dtable (
          .clk     (clk),
          .rst_n   (rst_n),
          .rd_en   (valid_reg[1]),
          .rd_next (w_valid),
          .rd_bank (bank_reg),
          .rd_row  (row_reg),
          .rd_taps (taps),
          .tbl_bank(tbl_bank),
          .d_req   (d_req),
          .d_we    (d_we),
          .d_addr  (d_addr),
          .d_wdata (d_wdata[TAP_W-1:0]),
          .d_ack   (d_ack),
          .d_rdata (d_rdata)
      );
    end else begin : g_table_flop
      // One rotation of the row classes per segment
      reg [4:0] phase_reg;

      always @(posedge clk) begin
        if (w_valid && w_first) begin
          phase_reg <= w_desc[`BCPR_D_PHASE];
        end
      end

      bcpr_wiener_dtable #(
          .LANES(LANES)
      ) u_dtable (
          .clk     (clk),
          .rst_n   (rst_n),
          .rd_en   (valid_reg[1]),
          .rd_bank (bank_reg),
          .rd_rows (row_reg),
          .rd_phase(phase_reg),
          .rd_taps (taps),
          .tbl_bank(tbl_bank),
          .d_req   (d_req),
          .d_we    (d_we),
          .d_addr  (d_addr),
          .d_wdata (d_wdata[TAP_W-1:0]),
          .d_ack   (d_ack),
          .d_rdata (d_rdata)
      );
    end
  endgenerate

  // ESTIMATES TO THE MULTIPLIER INPUTS
  reg [LANES*LANE_EST_W-1:0] est_s1_reg;
  reg [LANES*LANE_EST_W-1:0] est_s2_reg;
  reg [LANES*LANE_EST_W-1:0] est_s3_reg;

  always @(posedge clk) begin
    est_s1_reg <= w_est;
    est_s2_reg <= est_s1_reg;
    est_s3_reg <= est_s2_reg;
  end

  // Y, FLAGS AND DESCRIPTOR DELAY
  wire [LINE_W-1:0] line_out;

  bcpr_pilot_delay #(
      .WIDTH(LINE_W),
      .DEPTH(LINE_DEPTH)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .delay   (LINE_DELAY[4:0]),
      .in_data ({w_desc, w_pilot, w_y}),
      .out_data(line_out)
  );

  // Y AT THE UNIT VECTOR STAGE
  reg [BEAT_W-1:0] y_reg;

  always @(posedge clk) begin
    y_reg <= line_out[BEAT_W-1:0];
  end

  // LANES
  wire [LANES*COMPONENTS*VHAT_C_W-1:0] vhat;
  wire [                   BEAT_W-1:0] z_beat;
  reg  [         LANES*COMPONENTS-1:0] unit;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin
        unit[COMPONENTS*lane+comp] = !active_lane_reg[VHAT_STAGE][lane];
      end
    end
  end

  genvar lane_index;
  genvar comp_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      for (comp_index = 0; comp_index < COMPONENTS; comp_index = comp_index + 1) begin : g_comp
        localparam integer INDEX = COMPONENTS * lane_index + comp_index;
        wire signed [15:0] u_real;
        wire signed [16:0] u_sum;
        wire signed [16:0] u_dif;

        bcpr_wiener_mac u_mac (
            .clk      (clk),
            .taps     (taps[TAP_W*(ROW_TAPS*lane_index+COMP_TAPS*comp_index)+:TAP_W*COMP_TAPS]),
            .estimates(est_s3_reg[LANE_EST_W*lane_index+:LANE_EST_W]),
            .vhat     (vhat[VHAT_C_W*INDEX+:VHAT_C_W])
        );

        bcpr_wiener_norm u_norm (
            .clk   (clk),
            .vhat  (vhat[VHAT_C_W*INDEX+:VHAT_C_W]),
            .unit  (unit[INDEX]),
            .u_real(u_real),
            .u_sum (u_sum),
            .u_dif (u_dif)
        );

        bcpr_wiener_rotate u_rotate (
            .clk   (clk),
            .y     (y_reg[SAMPLE_W*INDEX+:SAMPLE_W]),
            .u_real(u_real),
            .u_sum (u_sum),
            .u_dif (u_dif),
            .z     (z_beat[SAMPLE_W*INDEX+:SAMPLE_W])
        );
      end
    end
  endgenerate

  // ZERO ESTIMATES
  // A component counts when its subcarrier index is at most NSUB.
  reg zero_found;
  reg est_zero_reg;

  always @* begin
    zero_found = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin
        if (active_lane_reg[VHAT_STAGE][lane] && (comp / 2 <= nsub_reg[VHAT_STAGE]) &&
            vhat[VHAT_C_W*(COMPONENTS*lane+comp)+:VHAT_C_W] == {VHAT_C_W{1'b0}}) begin
          zero_found = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      est_zero_reg <= 1'b0;
    end else begin
      est_zero_reg <= valid_reg[VHAT_STAGE] && s2_reg[VHAT_STAGE] && zero_found;
    end
  end

  assign evt_est_zero = est_zero_reg;

  // FLAGS AND DESCRIPTOR TO THE OUTPUT
  reg [DESC_W+LANES-1:0] side_reg   [UNIT_STAGE:LATENCY];
  reg [      DESC_W-1:0] z_desc_reg;

  always @(posedge clk) begin
    side_reg[UNIT_STAGE] <= line_out[LINE_W-1:BEAT_W];
    for (stage = UNIT_STAGE + 1; stage <= LATENCY; stage = stage + 1) begin
      side_reg[stage] <= side_reg[stage-1];
    end
    if (valid_reg[LATENCY-1] && first_reg[LATENCY-1]) begin
      z_desc_reg <= side_reg[LATENCY-1][LANES+:DESC_W];
    end
  end

  assign z_valid = valid_reg[LATENCY];
  assign z_first = first_reg[LATENCY];
  assign z_last  = last_reg[LATENCY];
  assign z_data  = z_beat;
  assign z_pilot = side_reg[LATENCY][LANES-1:0];
  assign z_desc  = z_desc_reg;

endmodule
