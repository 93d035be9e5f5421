// bceq_mimo and bceq_adapt wired as in bceq_top
`include "bceq_defines.vh"

module bceq_eq_pair #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                           eq_in_valid,
    input wire [LANES*4*2*`BCEQ_X_W-1:0] eq_in_data,
    input wire                           eq_in_first,
    input wire                           eq_in_last,
    input wire [       `BCEQ_DESC_W-1:0] eq_in_desc,

    output wire                                  out_in_valid,
    output wire [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] out_in_data,
    output wire                                  out_in_last,

    input wire [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_radius,
    input wire [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_threshold,
    input wire [    2*`BCEQ_RING_COUNT_W-1:0] ring_count,
    input wire [            2*`BCEQ_R2_W-1:0] cma_radius,

    input  wire                        stg_we,
    input  wire [`BCEQ_TAP_WORD_W-1:0] stg_addr,
    input  wire [     `BCEQ_TAP_W-1:0] stg_wdata,
    input  wire                        tap_rd_snapshot,
    input  wire [`BCEQ_TAP_WORD_W-1:0] tap_rd_addr,
    output wire [     `BCEQ_TAP_W-1:0] tap_rd_data,
    input  wire                        snap_req,
    output wire                        snap_done,
    output wire                        load_done,
    output wire                        seg_done,
    output wire                        seg_done_bank,
    output wire [    `BCEQ_EPOW_W-1:0] seg_epow,
    output wire                        tap_saturated,
    output wire [     `BCEQ_SEQ_W-1:0] event_seq
);

  wire [                    `BCEQ_TAPF_BUS_W-1:0] taps_filter;
  wire                                            err_valid;
  wire [          LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] err_y;
  wire [2*(2*LANES+`BCEQ_TAPS-2)*2*`BCEQ_X_W-1:0] err_x;
  wire                                            err_first;
  wire                                            err_last;
  wire [                        `BCEQ_DESC_W-1:0] err_desc;
  wire                                            err_open;
  wire [                        `BCEQ_DESC_W-1:0] err_open_desc;
  wire                                            err_close;

  bceq_mimo #(
      .LANES(LANES)
  ) u_mimo (
      .clk          (clk),
      .rst_n        (rst_n),
      .eq_in_valid  (eq_in_valid),
      .eq_in_data   (eq_in_data),
      .eq_in_first  (eq_in_first),
      .eq_in_last   (eq_in_last),
      .eq_in_desc   (eq_in_desc),
      .taps_filter  (taps_filter),
      .err_valid    (err_valid),
      .err_y        (err_y),
      .err_x        (err_x),
      .err_first    (err_first),
      .err_last     (err_last),
      .err_desc     (err_desc),
      .err_open     (err_open),
      .err_open_desc(err_open_desc),
      .err_close    (err_close),
      .out_in_valid (out_in_valid),
      .out_in_data  (out_in_data),
      .out_in_last  (out_in_last)
  );

  bceq_adapt #(
      .LANES(LANES)
  ) u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_valid      (err_valid),
      .err_y          (err_y),
      .err_x          (err_x),
      .err_first      (err_first),
      .err_last       (err_last),
      .err_desc       (err_desc),
      .err_open       (err_open),
      .err_open_desc  (err_open_desc),
      .err_close      (err_close),
      .taps_filter    (taps_filter),
      .ring_radius    (ring_radius),
      .ring_threshold (ring_threshold),
      .ring_count     (ring_count),
      .cma_radius     (cma_radius),
      .stg_we         (stg_we),
      .stg_addr       (stg_addr),
      .stg_wdata      (stg_wdata),
      .tap_rd_snapshot(tap_rd_snapshot),
      .tap_rd_addr    (tap_rd_addr),
      .tap_rd_data    (tap_rd_data),
      .snap_req       (snap_req),
      .snap_done      (snap_done),
      .load_done      (load_done),
      .seg_done       (seg_done),
      .seg_done_bank  (seg_done_bank),
      .seg_epow       (seg_epow),
      .tap_saturated  (tap_saturated),
      .event_seq      (event_seq)
  );

endmodule
