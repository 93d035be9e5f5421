// Carrier phase recovery slice
`include "bcpr_defines.vh"

module bcpr_top #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // INPUT STREAM
    input  wire                                 s_axis_tvalid,
    output wire                                 s_axis_tready,
    input  wire [LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input  wire [            `BCPR_TUSER_W-1:0] s_axis_tuser,

    // OUTPUT STREAM
    output wire                                  m_axis_tvalid,
    input  wire                                  m_axis_tready,
    output wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] m_axis_tdata,
    output wire [                   LANES*8-1:0] m_axis_tuser,
    output wire                                  m_axis_tlast,

    // APB4
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [`BCPR_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,

    output wire irq
);

  localparam integer IN_BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer OUT_BEAT_W = LANES * 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer BEAT_ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam integer FFT_BEAT_W = LANES * 2 * `BCPR_FFT_W;
  localparam integer SPEC_BEAT_W = LANES * 2 * `BCPR_IFFT_W;
  localparam integer INT_BEAT_W = LANES * 4 * `BCPR_INT_W;
  localparam integer EST_BEAT_W = LANES * 8 * 5 * 2 * `BCPR_EST_W;
  localparam integer CREDIT_W = 12;

  // CONFIGURATION AND ADMISSION
  wire [    `BCPR_CFG_W-1:0] cfg_next;
  wire                       admit;
  wire [                3:0] admit_seq;
  wire                       tbl_bank;

  // SEGMENT STORE TO INTENSITY FFT
  wire                       fft_in_valid;
  wire [      IN_BEAT_W-1:0] fft_in_data;
  wire                       fft_in_first;
  wire                       fft_in_last;
  wire [   `BCPR_DESC_W-1:0] fft_in_desc;

  // INTENSITY FFT TO FREQUENCY-DOMAIN MIMO
  wire                       bin_valid;
  wire [     FFT_BEAT_W-1:0] bin_data0;
  wire [     FFT_BEAT_W-1:0] bin_data1;
  wire                       bin_first;
  wire                       bin_last;
  wire [   `BCPR_DESC_W-1:0] bin_desc;

  // INTENSITY CAPTURE TAP
  wire                       int_valid;
  wire [     INT_BEAT_W-1:0] int_data;
  wire                       int_first;
  wire                       int_last;
  wire [   `BCPR_DESC_W-1:0] int_desc;

  // SPECTRUM SLOTS
  wire                       spec_done;
  wire [   `BCPR_DESC_W-1:0] spec_desc;
  wire                       spec_rd_en;
  wire [                1:0] spec_rd_slot;
  wire [    BEAT_ADDR_W-1:0] spec_rd_addr;
  wire [    SPEC_BEAT_W-1:0] spec_rd_data0;
  wire [    SPEC_BEAT_W-1:0] spec_rd_data1;
  wire                       spec_release;

  // ROTATION READ OF THE STORE
  wire                       store_rd_en;
  wire [                2:0] store_rd_slot;
  wire [    BEAT_ADDR_W-1:0] store_rd_addr;
  wire [      IN_BEAT_W-1:0] store_rd_data;
  wire                       store_release;

  // STAGE-2 START AND OUTPUT CREDITS
  wire [       CREDIT_W-1:0] out_credit;
  wire                       s2_start;
  wire [       CREDIT_W-1:0] s2_beats;
  wire                       s2_idle;

  // STAGE-1 OUTPUT
  wire                       y_valid;
  wire [     OUT_BEAT_W-1:0] y_data;
  wire                       y_first;
  wire [               10:0] y_index;
  wire [   `BCPR_DESC_W-1:0] y_desc;

  // PILOT ESTIMATES TO WIENER BANK
  wire                       w_valid;
  wire [     OUT_BEAT_W-1:0] w_y;
  wire [     EST_BEAT_W-1:0] w_est;
  wire [        LANES*5-1:0] w_row;
  wire [          LANES-1:0] w_lane_en;
  wire [          LANES-1:0] w_pilot;
  wire                       w_first;
  wire                       w_last;
  wire [   `BCPR_DESC_W-1:0] w_desc;

  // ESTIMATE CAPTURE TAP
  wire                       cap_valid;
  wire [8*2*`BCPR_EST_W-1:0] cap_est;
  wire [                6:0] cap_index;
  wire [                3:0] cap_seq;

  // STAGE-2 OUTPUT
  wire                       z_valid;
  wire [     OUT_BEAT_W-1:0] z_data;
  wire [          LANES-1:0] z_pilot;
  wire                       z_first;
  wire                       z_last;
  wire [   `BCPR_DESC_W-1:0] z_desc;

  wire                       seg_done;
  wire                       seg_done_bank;

  // TABLE ACCESS
  wire                       c_req;
  wire                       c_we;
  wire [               13:0] c_addr;
  wire [               31:0] c_wdata;
  wire                       c_ack;
  wire [               31:0] c_rdata;
  wire                       d_req;
  wire                       d_we;
  wire [               13:0] d_addr;
  wire [               31:0] d_wdata;
  wire                       d_ack;
  wire [               31:0] d_rdata;
  wire                       p_req;
  wire                       p_we;
  wire [                7:0] p_addr;
  wire [               15:0] p_wdata;
  wire                       p_ack;
  wire [               15:0] p_rdata;

  // EVENTS
  wire                       evt_frame_short;
  wire                       evt_frame_orphan;
  wire                       evt_window_illegal;
  wire                       evt_int_sat;
  wire                       evt_est_zero;

  bcpr_seg_buf #(
      .LANES(LANES)
  ) u_seg_buf (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .cfg_next          (cfg_next),
      .admit             (admit),
      .admit_seq         (admit_seq),
      .fft_in_valid      (fft_in_valid),
      .fft_in_data       (fft_in_data),
      .fft_in_first      (fft_in_first),
      .fft_in_last       (fft_in_last),
      .fft_in_desc       (fft_in_desc),
      .spec_release      (spec_release),
      .store_rd_en       (store_rd_en),
      .store_rd_slot     (store_rd_slot),
      .store_rd_addr     (store_rd_addr),
      .store_rd_data     (store_rd_data),
      .store_release     (store_release),
      .evt_frame_short   (evt_frame_short),
      .evt_frame_orphan  (evt_frame_orphan),
      .evt_window_illegal(evt_window_illegal)
  );

  bcpr_int_fft #(
      .LANES(LANES)
  ) u_int_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_data (fft_in_data),
      .fft_in_first(fft_in_first),
      .fft_in_last (fft_in_last),
      .fft_in_desc (fft_in_desc),
      .bin_valid   (bin_valid),
      .bin_data0   (bin_data0),
      .bin_data1   (bin_data1),
      .bin_first   (bin_first),
      .bin_last    (bin_last),
      .bin_desc    (bin_desc),
      .int_valid   (int_valid),
      .int_data    (int_data),
      .int_first   (int_first),
      .int_last    (int_last),
      .int_desc    (int_desc),
      .evt_int_sat (evt_int_sat)
  );

  bcpr_fd_mimo #(
      .LANES(LANES)
  ) u_fd_mimo (
      .clk          (clk),
      .rst_n        (rst_n),
      .bin_valid    (bin_valid),
      .bin_data0    (bin_data0),
      .bin_data1    (bin_data1),
      .bin_first    (bin_first),
      .bin_last     (bin_last),
      .bin_desc     (bin_desc),
      .tbl_bank     (tbl_bank),
      .c_req        (c_req),
      .c_we         (c_we),
      .c_addr       (c_addr),
      .c_wdata      (c_wdata),
      .c_ack        (c_ack),
      .c_rdata      (c_rdata),
      .spec_done    (spec_done),
      .spec_desc    (spec_desc),
      .spec_rd_en   (spec_rd_en),
      .spec_rd_slot (spec_rd_slot),
      .spec_rd_addr (spec_rd_addr),
      .spec_rd_data0(spec_rd_data0),
      .spec_rd_data1(spec_rd_data1)
  );

  bcpr_theta #(
      .LANES(LANES)
  ) u_theta (
      .clk          (clk),
      .rst_n        (rst_n),
      .spec_done    (spec_done),
      .spec_desc    (spec_desc),
      .spec_rd_en   (spec_rd_en),
      .spec_rd_slot (spec_rd_slot),
      .spec_rd_addr (spec_rd_addr),
      .spec_rd_data0(spec_rd_data0),
      .spec_rd_data1(spec_rd_data1),
      .spec_release (spec_release),
      .store_rd_en  (store_rd_en),
      .store_rd_slot(store_rd_slot),
      .store_rd_addr(store_rd_addr),
      .store_rd_data(store_rd_data),
      .store_release(store_release),
      .out_credit   (out_credit),
      .s2_start     (s2_start),
      .s2_beats     (s2_beats),
      .s2_idle      (s2_idle),
      .y_valid      (y_valid),
      .y_data       (y_data),
      .y_first      (y_first),
      .y_index      (y_index),
      .y_desc       (y_desc)
  );

  bcpr_pilot #(
      .LANES(LANES)
  ) u_pilot (
      .clk      (clk),
      .rst_n    (rst_n),
      .y_valid  (y_valid),
      .y_data   (y_data),
      .y_first  (y_first),
      .y_index  (y_index),
      .y_desc   (y_desc),
      .tbl_bank (tbl_bank),
      .p_req    (p_req),
      .p_we     (p_we),
      .p_addr   (p_addr),
      .p_wdata  (p_wdata),
      .p_ack    (p_ack),
      .p_rdata  (p_rdata),
      .s2_idle  (s2_idle),
      .w_valid  (w_valid),
      .w_y      (w_y),
      .w_est    (w_est),
      .w_row    (w_row),
      .w_lane_en(w_lane_en),
      .w_pilot  (w_pilot),
      .w_first  (w_first),
      .w_last   (w_last),
      .w_desc   (w_desc),
      .cap_valid(cap_valid),
      .cap_est  (cap_est),
      .cap_index(cap_index),
      .cap_seq  (cap_seq)
  );

  bcpr_wiener #(
      .LANES(LANES)
  ) u_wiener (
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

  bcpr_out #(
      .LANES(LANES)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .z_valid      (z_valid),
      .z_data       (z_data),
      .z_pilot      (z_pilot),
      .z_first      (z_first),
      .z_last       (z_last),
      .z_desc       (z_desc),
      .s2_start     (s2_start),
      .s2_beats     (s2_beats),
      .out_credit   (out_credit),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .seg_done     (seg_done),
      .seg_done_bank(seg_done_bank)
  );

  bcpr_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .cfg_next          (cfg_next),
      .admit             (admit),
      .admit_seq         (admit_seq),
      .tbl_bank          (tbl_bank),
      .c_req             (c_req),
      .c_we              (c_we),
      .c_addr            (c_addr),
      .c_wdata           (c_wdata),
      .c_ack             (c_ack),
      .c_rdata           (c_rdata),
      .d_req             (d_req),
      .d_we              (d_we),
      .d_addr            (d_addr),
      .d_wdata           (d_wdata),
      .d_ack             (d_ack),
      .d_rdata           (d_rdata),
      .p_req             (p_req),
      .p_we              (p_we),
      .p_addr            (p_addr),
      .p_wdata           (p_wdata),
      .p_ack             (p_ack),
      .p_rdata           (p_rdata),
      .int_valid         (int_valid),
      .int_data          (int_data),
      .int_first         (int_first),
      .int_last          (int_last),
      .int_desc          (int_desc),
      .cap_valid         (cap_valid),
      .cap_est           (cap_est),
      .cap_index         (cap_index),
      .cap_seq           (cap_seq),
      .evt_frame_short   (evt_frame_short),
      .evt_frame_orphan  (evt_frame_orphan),
      .evt_window_illegal(evt_window_illegal),
      .evt_int_sat       (evt_int_sat),
      .evt_est_zero      (evt_est_zero),
      .seg_done          (seg_done),
      .seg_done_bank     (seg_done_bank)
  );

endmodule
