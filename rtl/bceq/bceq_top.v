// Dispersion compensator and 2x2 adaptive equalizer slice
`include "bceq_defines.vh"

module bceq_top #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // INPUT STREAM
    input  wire                                 s_axis_tvalid,
    output wire                                 s_axis_tready,
    input  wire [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] s_axis_tdata,
    input  wire [            `BCEQ_TUSER_W-1:0] s_axis_tuser,

    // OUTPUT STREAM
    output wire                                  m_axis_tvalid,
    input  wire                                  m_axis_tready,
    output wire [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] m_axis_tdata,
    output wire                                  m_axis_tlast,

    // APB4
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [`BCEQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,

    output wire irq
);

  localparam integer IN_BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam integer FFT_BEAT_W = LANES * 4 * 2 * `BCEQ_FFT_W;
  localparam integer SPEC_BEAT_W = LANES * 4 * 2 * `BCEQ_IFFT_W;
  localparam integer EQ_BEAT_W = LANES * 4 * 2 * `BCEQ_X_W;
  localparam integer OUT_BEAT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam integer CREDIT_W = $clog2(`BCEQ_OUT_SYMBOLS / LANES + 1);
  localparam integer RING_BUS_W = 2 * `BCEQ_RINGS * `BCEQ_R2_W;

  // ADMISSION
  wire                                            admit;
  wire [                        `BCEQ_CTRL_W-1:0] adm_ctrl;
  wire [                       `BCEQ_START_W-1:0] adm_start;
  wire [                         `BCEQ_LEN_W-1:0] adm_len;
  wire [                         `BCEQ_LEN_W-1:0] adm_len_max;
  wire                                            adm_bank;
  wire                                            adm_bank_valid;
  wire [                       `BCEQ_GUARD_W-1:0] adm_guard;
  wire                                            adm_load;
  wire                                            ev_aborted;
  wire                                            ev_orphan;
  wire                                            ev_illegal;
  wire                                            ev_bank_invalid;

  // OUTPUT CREDITS
  wire [                            CREDIT_W-1:0] credit_avail;
  wire                                            credit_take;
  wire [                         `BCEQ_LEN_W-1:0] credit_beats;

  // INPUT TO FORWARD FFTS
  wire                                            fft_in_valid;
  wire [                           IN_BEAT_W-1:0] fft_in_data;
  wire                                            fft_in_last;
  wire [                        `BCEQ_DESC_W-1:0] fft_in_desc;

  // FORWARD FFTS TO CD PRODUCT
  wire                                            cd_in_valid;
  wire [                          FFT_BEAT_W-1:0] cd_in_data;
  wire                                            cd_in_first;
  wire                                            cd_in_last;
  wire [                        `BCEQ_DESC_W-1:0] cd_in_desc;

  // CD PRODUCT TO INVERSE FFTS
  wire                                            ifft_in_valid;
  wire [                         SPEC_BEAT_W-1:0] ifft_in_data;
  wire                                            ifft_in_last;
  wire [                        `BCEQ_DESC_W-1:0] ifft_in_desc;

  // WINDOW SPAN TO EQUALIZER
  wire                                            eq_in_valid;
  wire [                           EQ_BEAT_W-1:0] eq_in_data;
  wire                                            eq_in_first;
  wire                                            eq_in_last;
  wire [                        `BCEQ_DESC_W-1:0] eq_in_desc;

  // EQUALIZER AND ADAPTATION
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

  // EQUALIZER TO OUTPUT FIFO
  wire                                            out_in_valid;
  wire [                          OUT_BEAT_W-1:0] out_in_data;
  wire                                            out_in_last;
  wire                                            seg_out;

  // TABLE ACCESS
  wire                                            cd_tbl_req;
  wire                                            cd_tbl_we;
  wire                                            cd_tbl_bank;
  wire [                     `BCEQ_LOG2_NFFT-1:0] cd_tbl_addr;
  wire [                                    31:0] cd_tbl_wdata;
  wire                                            cd_tbl_ack;
  wire [                                    31:0] cd_tbl_rdata;
  wire [                          RING_BUS_W-1:0] ring_radius;
  wire [                          RING_BUS_W-1:0] ring_threshold;
  wire [                2*`BCEQ_RING_COUNT_W-1:0] ring_count;
  wire [                        2*`BCEQ_R2_W-1:0] cma_radius;

  // TAP REGISTERS, LOAD AND SNAPSHOT
  wire                                            stg_we;
  wire [                    `BCEQ_TAP_WORD_W-1:0] stg_addr;
  wire [                         `BCEQ_TAP_W-1:0] stg_wdata;
  wire                                            tap_rd_snapshot;
  wire [                    `BCEQ_TAP_WORD_W-1:0] tap_rd_addr;
  wire [                         `BCEQ_TAP_W-1:0] tap_rd_data;
  wire                                            snap_req;
  wire                                            snap_done;
  wire                                            load_done;
  wire                                            seg_done;
  wire                                            seg_done_bank;
  wire [                        `BCEQ_EPOW_W-1:0] seg_epow;
  wire                                            tap_saturated;
  wire [                                     7:0] event_seq;

  // UNITS
  bceq_in #(
      .LANES   (LANES),
      .CREDIT_W(CREDIT_W)
  ) u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .admit          (admit),
      .adm_ctrl       (adm_ctrl),
      .adm_start      (adm_start),
      .adm_len        (adm_len),
      .adm_len_max    (adm_len_max),
      .adm_bank       (adm_bank),
      .adm_bank_valid (adm_bank_valid),
      .adm_guard      (adm_guard),
      .adm_load       (adm_load),
      .ev_aborted     (ev_aborted),
      .ev_orphan      (ev_orphan),
      .ev_illegal     (ev_illegal),
      .ev_bank_invalid(ev_bank_invalid),
      .credit_avail   (credit_avail),
      .credit_take    (credit_take),
      .credit_beats   (credit_beats),
      .fft_in_valid   (fft_in_valid),
      .fft_in_data    (fft_in_data),
      .fft_in_last    (fft_in_last),
      .fft_in_desc    (fft_in_desc)
  );

  bceq_fft #(
      .LANES(LANES)
  ) u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_data (fft_in_data),
      .fft_in_last (fft_in_last),
      .fft_in_desc (fft_in_desc),
      .cd_in_valid (cd_in_valid),
      .cd_in_data  (cd_in_data),
      .cd_in_first (cd_in_first),
      .cd_in_last  (cd_in_last),
      .cd_in_desc  (cd_in_desc)
  );

  bceq_cd #(
      .LANES(LANES)
  ) u_cd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cd_in_valid  (cd_in_valid),
      .cd_in_data   (cd_in_data),
      .cd_in_first  (cd_in_first),
      .cd_in_last   (cd_in_last),
      .cd_in_desc   (cd_in_desc),
      .ifft_in_valid(ifft_in_valid),
      .ifft_in_data (ifft_in_data),
      .ifft_in_last (ifft_in_last),
      .ifft_in_desc (ifft_in_desc),
      .cd_tbl_req   (cd_tbl_req),
      .cd_tbl_we    (cd_tbl_we),
      .cd_tbl_bank  (cd_tbl_bank),
      .cd_tbl_addr  (cd_tbl_addr),
      .cd_tbl_wdata (cd_tbl_wdata),
      .cd_tbl_ack   (cd_tbl_ack),
      .cd_tbl_rdata (cd_tbl_rdata)
  );

  bceq_ifft #(
      .LANES(LANES)
  ) u_ifft (
      .clk          (clk),
      .rst_n        (rst_n),
      .ifft_in_valid(ifft_in_valid),
      .ifft_in_data (ifft_in_data),
      .ifft_in_last (ifft_in_last),
      .ifft_in_desc (ifft_in_desc),
      .eq_in_valid  (eq_in_valid),
      .eq_in_data   (eq_in_data),
      .eq_in_first  (eq_in_first),
      .eq_in_last   (eq_in_last),
      .eq_in_desc   (eq_in_desc)
  );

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

  bceq_out #(
      .LANES   (LANES),
      .CREDIT_W(CREDIT_W)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_in_valid (out_in_valid),
      .out_in_data  (out_in_data),
      .out_in_last  (out_in_last),
      .credit_avail (credit_avail),
      .credit_take  (credit_take),
      .credit_beats (credit_beats),
      .seg_out      (seg_out),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  bceq_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .admit          (admit),
      .adm_ctrl       (adm_ctrl),
      .adm_start      (adm_start),
      .adm_len        (adm_len),
      .adm_len_max    (adm_len_max),
      .adm_bank       (adm_bank),
      .adm_bank_valid (adm_bank_valid),
      .adm_guard      (adm_guard),
      .adm_load       (adm_load),
      .ev_aborted     (ev_aborted),
      .ev_orphan      (ev_orphan),
      .ev_illegal     (ev_illegal),
      .ev_bank_invalid(ev_bank_invalid),
      .seg_out        (seg_out),
      .cd_tbl_req     (cd_tbl_req),
      .cd_tbl_we      (cd_tbl_we),
      .cd_tbl_bank    (cd_tbl_bank),
      .cd_tbl_addr    (cd_tbl_addr),
      .cd_tbl_wdata   (cd_tbl_wdata),
      .cd_tbl_ack     (cd_tbl_ack),
      .cd_tbl_rdata   (cd_tbl_rdata),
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
