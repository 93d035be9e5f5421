// Stream, table-port and idle assertions for bcpr_pilot
`include "bcpr_defines.vh"

module bcpr_pilot_checker #(
    parameter integer LANES = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    y_valid,
    input logic                    y_first,
    input logic                    y_last,
    input logic [            10:0] y_index,
    input logic                    p_req,
    input logic                    p_we,
    input logic [             7:0] p_addr,
    input logic [            15:0] p_wdata,
    input logic                    p_ack,
    input logic                    s2_idle,
    input logic                    w_valid,
    input logic [     LANES*5-1:0] w_row,
    input logic [       LANES-1:0] w_lane_en,
    input logic                    w_first,
    input logic                    w_last,
    input logic [`BCPR_DESC_W-1:0] w_desc,
    input logic                    cap_valid
);

  localparam integer PILOT_GAP = 16 / LANES - 1;  // idle cycles between two captures of a segment

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // Y STREAM RULES
  a_y_start_idle :
  assert property (y_valid && y_first |-> s2_idle)
  else $error("y segment started while stage 2 was busy");
  a_y_gapless :
  assert property (y_valid && !y_last |=> y_valid && !y_first)
  else $error("gap or restart inside a y segment");
  a_y_step :
  assert property (y_valid && !y_last |=> y_index == $past(y_index) + LANES)
  else $error("y_index does not advance by one beat");
  a_y_aligned :
  assert property (y_valid |-> (y_index & (LANES - 1)) == 0);
  a_y_spacing :
  assert property (y_valid && y_last |=> !y_valid)
  else $error("next y segment without the idle cycle");

  // TABLE PORT
  a_p_hold :
  assert property (p_req && !p_ack |=> p_req && $stable(
      p_we
  ) && $stable(
      p_addr
  ) && $stable(
      p_wdata
  ))
  else $error("table request dropped or changed before its acknowledge");
  a_p_ack_request :
  assert property (p_ack |-> p_req);
  a_p_ack_pulse :
  assert property (p_ack |=> !p_ack);
  a_p_ack_time :
  assert property ($rose(p_req) |-> ##2 p_ack)
  else $error("table access not acknowledged two cycles after the request");

  // W STREAM
  a_w_flags :
  assert property ((w_first || w_last) |-> w_valid);
  a_w_gapless :
  assert property (w_valid && !w_last |=> w_valid && !w_first)
  else $error("gap or restart inside a w segment");
  a_w_start :
  assert property (w_valid && !$past(w_valid) |-> w_first)
  else $error("w segment without a first beat");
  a_w_window :
  assert property (w_valid |-> w_lane_en != 0)
  else $error("w beat without a window symbol");
  a_w_window_run :
  assert property (w_valid && !w_last |-> w_lane_en[LANES-1])
  else $error("window ends before the last w beat");

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      a_w_row :
      assert property (w_valid && !w_desc[`BCPR_D_P32] |-> w_row[5*lane+4] == 1'b0)
      else $error("row past P - 1 on lane %0d", lane);
    end
  endgenerate

  // IDLE
  a_idle_y :
  assert property (y_valid |=> !s2_idle);
  a_idle_w :
  assert property (w_valid |-> !s2_idle);
  // Reset also makes stage 2 idle.
  a_idle_rise :
  assert property ($rose(s2_idle) && $past(rst_n) |-> $past(w_valid && w_last))
  else $error("s2_idle rose without a last w beat");
  a_idle_fall :
  assert property ($fell(s2_idle) |-> $past(y_valid));

  // CAPTURE
  // Pilots of one segment are one period apart. A segment start clears the count.
  int cap_gap;

  always_ff @(posedge clk) begin
    if (!rst_n || (y_valid && y_first)) cap_gap <= PILOT_GAP;
    else if (cap_valid) cap_gap <= 0;
    else if (cap_gap < PILOT_GAP) cap_gap <= cap_gap + 1;
  end

  a_cap_spacing :
  assert property (cap_valid |-> cap_gap >= PILOT_GAP)
  else $error("two pilot captures closer than one pilot period");

  // FIRST W BEAT
  // The first w beat comes 7 cycles and the y delay after the y beat that
  // holds s, whatever the window, P and N_d.
  localparam integer LANE_BITS = $clog2(LANES);

  int          since_first_y;
  logic [10:0] first_y_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_first_y <= 0;
    end else if (y_valid && y_first) begin
      since_first_y <= 1;
      first_y_index <= y_index;
    end else begin
      since_first_y <= since_first_y + 1;
    end
  end

  function automatic int first_w_cycles(input logic [`BCPR_DESC_W-1:0] desc,
                                        input logic [10:0] first_index);
    int delay_symbols;
    delay_symbols = desc[`BCPR_D_P32] ? (desc[`BCPR_D_ND5] ? 80 : 48) :
        (desc[`BCPR_D_ND5] ? 40 : 24);
    return int'(desc[`BCPR_D_START] >> LANE_BITS) - int'(first_index >> LANE_BITS) + 7 +
        delay_symbols / LANES;
  endfunction

  a_first_w_latency :
  assert property (w_valid && w_first |-> since_first_y == first_w_cycles(w_desc, first_y_index))
  else
    $error(
        "first w beat %0d cycles after the first y beat, expected %0d",
        $sampled(
            since_first_y
        ),
        first_w_cycles(
            $sampled(w_desc), $sampled(first_y_index)
        )
    );

endmodule

bind bcpr_pilot bcpr_pilot_checker #(
    .LANES(LANES)
) u_pilot_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .y_valid  (y_valid),
    .y_first  (y_first),
    // the y stream ends with the beat that holds e, the descriptor's LAST
    .y_last   (y_valid && (y_index == (y_desc[`BCPR_D_LAST] & ~11'(LANES - 1)))),
    .y_index  (y_index),
    .p_req    (p_req),
    .p_we     (p_we),
    .p_addr   (p_addr),
    .p_wdata  (p_wdata),
    .p_ack    (p_ack),
    .s2_idle  (s2_idle),
    .w_valid  (w_valid),
    .w_row    (w_row),
    .w_lane_en(w_lane_en),
    .w_first  (w_first),
    .w_last   (w_last),
    .w_desc   (w_desc),
    .cap_valid(cap_valid)
);
