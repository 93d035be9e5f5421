// Latency, bypass and table-port assertions for bcpr_wiener
`include "bcpr_defines.vh"

module bcpr_wiener_checker #(
    parameter integer LANES = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  w_valid,
    input logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] w_y,
    input logic [                   LANES*5-1:0] w_row,
    input logic [                     LANES-1:0] w_lane_en,
    input logic                                  w_first,
    input logic                                  w_last,
    input logic [              `BCPR_DESC_W-1:0] w_desc,
    input logic                                  tbl_bank,
    input logic                                  d_req,
    input logic                                  d_we,
    input logic [                          13:0] d_addr,
    input logic [                          31:0] d_wdata,
    input logic                                  d_ack,
    input logic                                  z_valid,
    input logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] z_data,
    input logic                                  z_first,
    input logic                                  z_last,
    input logic [              `BCPR_DESC_W-1:0] z_desc,
    input logic                                  evt_est_zero
);

  localparam integer LATENCY = 24;  // w beat to z beat
  localparam integer EVT_LATENCY = 11;  // w beat to its zero-estimate pulse
  localparam integer SYMBOL_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer TABLE_WAIT = `BCPR_MAX_WINDOW + 8;  // a LANES 1 access waits out a window

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // W STREAM RULES
  a_w_flags :
  assert property ((w_first || w_last) |-> w_valid);
  a_w_gapless :
  assert property (w_valid && !w_last |=> w_valid && !w_first)
  else $error("gap or restart inside a w segment");
  a_w_desc_stable :
  assert property (w_valid && !w_last |=> $stable(w_desc))
  else $error("w_desc changed inside a segment");

  // ROW CLASSES
  // Lane j reads rows of offset j - phi modulo LANES, on every lane of every
  // beat, which lets the D table read each class through one lane.
  genvar lane;
  genvar amount;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_row_class
      a_row_class :
      assert property (w_valid |->
          (w_row[5*lane+:5] + w_desc[`BCPR_D_PHASE] + LANES - lane) % LANES == 0)
      else
        $error(
            "lane %0d row %0d outside its class for phase %0d",
            lane,
            w_row[5*lane+:5],
            w_desc[`BCPR_D_PHASE]
        );
    end

    for (amount = 0; amount < LANES; amount = amount + 1) begin : g_rotation
      c_rotation :
      cover property (w_valid && w_first && w_desc[`BCPR_D_S2] &&
                      w_desc[`BCPR_D_PHASE] % LANES == amount);
    end
  endgenerate

  // FIXED LATENCY
  a_z_follows_w :
  assert property (w_valid |-> ##LATENCY z_valid && z_first == $past(
      w_first, LATENCY
  ) && z_last == $past(
      w_last, LATENCY
  ))
  else $error("z beat missing or misflagged %0d cycles after its w beat", LATENCY);
  a_z_from_w :
  assert property (z_valid |-> $past(w_valid, LATENCY))
  else $error("z beat without a w beat");

  // BYPASS IS EXACT
  // With S2 clear, and on lanes outside the window, z equals y.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      a_bypass :
      assert property (z_valid && (!z_desc[`BCPR_D_S2] || !$past(
          w_lane_en[lane], LATENCY
      )) |-> z_data[SYMBOL_W*lane+:SYMBOL_W] == $past(
          w_y[SYMBOL_W*lane+:SYMBOL_W], LATENCY
      ))
      else $error("bypassed lane %0d changed", lane);
    end
  endgenerate

  // ZERO ESTIMATE EVENT
  a_est_zero_source :
  assert property (evt_est_zero |-> $past(
      w_valid && w_desc[`BCPR_D_S2] && (w_lane_en != 0), EVT_LATENCY
  ))
  else $error("zero-estimate pulse without an active w beat");

  // TABLE PORT
  a_d_hold :
  assert property (d_req && !d_ack |=> d_req && $stable(
      d_we
  ) && $stable(
      d_addr
  ) && $stable(
      d_wdata
  ))
  else $error("table request dropped or changed before its acknowledge");
  a_d_ack_request :
  assert property (d_ack |-> d_req);
  a_d_ack_pulse :
  assert property (d_ack |=> !d_ack);
  a_d_ack_time :
  assert property ($rose(d_req) |-> ##[2:TABLE_WAIT] d_ack)
  else $error("table access not acknowledged within one window");
  a_d_shadow :
  assert property (d_req && w_valid |-> w_desc[`BCPR_D_BANK] != tbl_bank)
  else $error("table access to the bank a w beat reads");
  a_d_slot :
  assert property (d_req |-> d_addr[2:0] < 3'd5)
  else $error("table request for slot 5 to 7");

endmodule

bind bcpr_wiener bcpr_wiener_checker #(
    .LANES(LANES)
) u_wiener_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .w_valid     (w_valid),
    .w_y         (w_y),
    .w_row       (w_row),
    .w_lane_en   (w_lane_en),
    .w_first     (w_first),
    .w_last      (w_last),
    .w_desc      (w_desc),
    .tbl_bank    (tbl_bank),
    .d_req       (d_req),
    .d_we        (d_we),
    .d_addr      (d_addr),
    .d_wdata     (d_wdata),
    .d_ack       (d_ack),
    .z_valid     (z_valid),
    .z_data      (z_data),
    .z_first     (z_first),
    .z_last      (z_last),
    .z_desc      (z_desc),
    .evt_est_zero(evt_est_zero)
);
