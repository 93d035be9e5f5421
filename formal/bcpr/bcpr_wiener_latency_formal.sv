// Latency of bcpr_wiener: every w beat leaves as a z beat a fixed number of cycles later
`include "bcpr_defines.vh"

module bcpr_wiener_latency_formal #(
    parameter integer LANES   = 4,
    parameter integer LATENCY = 24  // w beat to z beat
) (
    input logic clk,
    input logic rst_n,

    // ESTIMATES, FREE
    input logic                                  w_valid,
    input logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] w_y,
    input logic [   LANES*8*5*2*`BCPR_EST_W-1:0] w_est,
    input logic [                   LANES*5-1:0] w_row,
    input logic [                     LANES-1:0] w_lane_en,
    input logic [                     LANES-1:0] w_pilot,
    input logic                                  w_first,
    input logic                                  w_last,
    input logic [              `BCPR_DESC_W-1:0] w_desc,

    // D TABLE PORT, FREE
    input logic        tbl_bank,
    input logic        d_req,
    input logic        d_we,
    input logic [13:0] d_addr,
    input logic [31:0] d_wdata
);

  logic                                  d_ack;
  logic [                          31:0] d_rdata;
  logic                                  z_valid;
  logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] z_data;
  logic [                     LANES-1:0] z_pilot;
  logic                                  z_first;
  logic                                  z_last;
  logic [              `BCPR_DESC_W-1:0] z_desc;
  logic                                  evt_est_zero;

  bcpr_wiener #(
      .LANES(LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .w_valid     (w_valid),
      .w_y         (w_y),
      .w_est       (w_est),
      .w_row       (w_row),
      .w_lane_en   (w_lane_en),
      .w_pilot     (w_pilot),
      .w_first     (w_first),
      .w_last      (w_last),
      .w_desc      (w_desc),
      .tbl_bank    (tbl_bank),
      .d_req       (d_req),
      .d_we        (d_we),
      .d_addr      (d_addr),
      .d_wdata     (d_wdata),
      .d_ack       (d_ack),
      .d_rdata     (d_rdata),
      .z_valid     (z_valid),
      .z_data      (z_data),
      .z_pilot     (z_pilot),
      .z_first     (z_first),
      .z_last      (z_last),
      .z_desc      (z_desc),
      .evt_est_zero(evt_est_zero)
  );

  // EXPECTED Z BEATS
  logic               past_valid_reg = 1'b0;
  logic [LATENCY-1:0] valid_history_reg;
  logic [LATENCY-1:0] first_history_reg;
  logic [LATENCY-1:0] last_history_reg;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      valid_history_reg <= {LATENCY{1'b0}};
      first_history_reg <= {LATENCY{1'b0}};
      last_history_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_history_reg <= {valid_history_reg[LATENCY-2:0], w_valid};
      first_history_reg <= {first_history_reg[LATENCY-2:0], w_valid && w_first};
      last_history_reg  <= {last_history_reg[LATENCY-2:0], w_valid && w_last};
    end
  end

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      a_z_valid : assert (z_valid == valid_history_reg[LATENCY-1]);
      a_z_first : assert (!z_valid || z_first == first_history_reg[LATENCY-1]);
      a_z_last : assert (!z_valid || z_last == last_history_reg[LATENCY-1]);
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_z_last : cover (z_valid && z_last);
    end
  end

endmodule
