// Input handshake, admission, credit and descriptor assertions for bceq_in
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_in_checker #(
    parameter integer LANES = 4,
    parameter integer CREDIT_W = 11
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [            `BCEQ_TUSER_W-1:0] s_axis_tuser,
    input logic                                 admit,
    input logic [              `BCEQ_LEN_W-1:0] adm_len,
    input logic [              `BCEQ_LEN_W-1:0] adm_len_max,
    input logic                                 ev_aborted,
    input logic                                 ev_orphan,
    input logic                                 ev_illegal,
    input logic [                 CREDIT_W-1:0] credit_avail,
    input logic                                 credit_take,
    input logic [              `BCEQ_LEN_W-1:0] credit_beats,
    input logic                                 fft_in_valid,
    input logic                                 fft_in_last,
    input logic [             `BCEQ_DESC_W-1:0] fft_in_desc,
    // internal state
    input logic                                 open_reg,
    input logic                                 pad_reg,
    input logic                                 hold_valid_reg,
    input logic                                 admit_ok_reg,
    input logic                                 desc_load_reg
);

  localparam int BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam int DEPTH = `BCEQ_OUT_SYMBOLS / LANES;
  localparam logic [`BCEQ_DESC_W-1:0] ABORTED_MASK = `BCEQ_DESC_W'(1) << `BCEQ_D_ABORTED;

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  wire sos = s_axis_tuser[`BCEQ_TU_SOS];
  wire accept = s_axis_tvalid && s_axis_tready;

  // AXI4-STREAM INPUT
  a_source_hold :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ))
  else $error("source changed or dropped a stalled beat");

  a_reset_not_ready :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !s_axis_tready)
  else $error("ready during reset or in the first cycle after it");

  // ADMISSION
  // One admission per start beat, in the cycle after the beat is taken
  // between segments or leaves the hold
  a_admit_handshake :
  assert property (admit == $past(
      rst_n && (hold_valid_reg ? !open_reg && admit_ok_reg : accept && sos && !open_reg)
  ))
  else $error("admit without an accepted or released start beat in the cycle before");
  a_admit_opens :
  assert property (admit |-> open_reg)
  else $error("admission without an open segment");
  a_ready_can_admit :
  assert property (s_axis_tready && !open_reg |-> admit_ok_reg)
  else $error("ready between segments without the credits for a window");

  // START BEAT HOLD AND PADDING
  a_pad_not_ready :
  assert property (pad_reg |-> !s_axis_tready)
  else $error("ready while a cut segment is padded");
  a_hold_not_ready :
  assert property (hold_valid_reg |-> !s_axis_tready)
  else $error("ready while a start beat is held");
  a_pad_with_hold :
  assert property (pad_reg |-> hold_valid_reg)
  else $error("padding without a held start beat");
  a_hold_from_cut :
  assert property (!hold_valid_reg ##1 hold_valid_reg |-> $past(accept && sos && open_reg))
  else $error("start beat held without a cut");
  a_hold_kept :
  assert property (hold_valid_reg |=> hold_valid_reg || admit)
  else $error("held start beat lost");
  a_hold_released :
  assert property (hold_valid_reg && !open_reg && admit_ok_reg |=> admit)
  else $error("held start beat not admitted with the credits free");
  a_cut_event :
  assert property (ev_aborted == $past(rst_n && accept && sos && open_reg))
  else $error("SEGMENT_ABORTED event without a cut");
  a_orphan_event :
  assert property (ev_orphan == $past(rst_n && accept && !sos && !open_reg))
  else $error("orphan event without an orphan beat");

  // CREDITS
  a_take_with_admit :
  assert property (credit_take == admit)
  else $error("credit taken apart from an admission");
  a_take_beats :
  assert property (credit_take |-> 32'(credit_beats) == 32'(adm_len) / LANES)
  else $error("credit taken for another length than the window");
  a_credit_not_negative :
  assert property (credit_take |-> 32'(credit_beats) <= 32'(credit_avail))
  else $error("admission with %0d beats left for %0d", credit_avail, credit_beats);
  a_credit_bound :
  assert property (32'(credit_avail) <= DEPTH)
  else $error("credit above the FIFO depth");
  a_len_bound :
  assert property (admit |-> adm_len <= $past(adm_len_max, 2))
  else $error("admitted window longer than the one the credits were checked for");

  // FFT_IN STREAM
  // The segment's first beat is the first valid beat after a last one.
  int beat_count;
  logic in_segment;
  logic [`BCEQ_DESC_W-1:0] seg_desc;
  wire fft_in_first = fft_in_valid && !in_segment;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 0;
      in_segment <= 1'b0;
    end else if (fft_in_valid) begin
      beat_count <= fft_in_last ? 0 : (fft_in_first ? 1 : beat_count + 1);
      in_segment <= !fft_in_last;
      seg_desc   <= fft_in_desc;
    end
  end

  a_last_valid :
  assert property (fft_in_last |-> fft_in_valid);
  a_segment_length :
  assert property (fft_in_valid |-> fft_in_last == (fft_in_first ? BEATS == 1 :
                                                        beat_count == BEATS - 1))
  else $error("fft_in segment not %0d beats long", BEATS);
  a_desc_constant :
  assert property (fft_in_valid && !fft_in_first |-> (fft_in_desc & ~ABORTED_MASK) == (
      seg_desc & ~ABORTED_MASK))
  else $error("descriptor changed inside a segment");
  a_aborted_stays :
  assert property (fft_in_valid && !fft_in_first && seg_desc[`BCEQ_D_ABORTED] |->
                       fft_in_desc[`BCEQ_D_ABORTED])
  else $error("ABORTED cleared inside a segment");
  a_desc_not_loaded_in_segment :
  assert property (desc_load_reg |-> !(in_segment && !(fft_in_valid && fft_in_last)))
  else $error("descriptor loaded while a segment is leaving");
  a_first_after_admit :
  assert property (admit |-> ##2 fft_in_first)
  else $error("first fft_in beat not two cycles after the admission");
  a_illegal_event :
  assert property (fft_in_valid && fft_in_first |-> fft_in_desc[`BCEQ_D_ILLEGAL] == ev_illegal)
  else $error("WINDOW_ILLEGAL event and descriptor disagree");

endmodule

bind bceq_in bceq_in_checker #(
    .LANES   (LANES),
    .CREDIT_W(CREDIT_W)
) u_in_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tuser  (s_axis_tuser),
    .admit         (admit),
    .adm_len       (adm_len),
    .adm_len_max   (adm_len_max),
    .ev_aborted    (ev_aborted),
    .ev_orphan     (ev_orphan),
    .ev_illegal    (ev_illegal),
    .credit_avail  (credit_avail),
    .credit_take   (credit_take),
    .credit_beats  (credit_beats),
    .fft_in_valid  (fft_in_valid),
    .fft_in_last   (fft_in_last),
    .fft_in_desc   (fft_in_desc),
    .open_reg      (open_reg),
    .pad_reg       (pad_reg),
    .hold_valid_reg(hold_valid_reg),
    .admit_ok_reg  (admit_ok_reg),
    .desc_load_reg (desc_load_reg)
);

// PROVED PROPERTIES
// Start beats against admissions and segments against fft_in, as proved by
// the in tasks of the formal proofs

module bceq_in_start_checker #(
    parameter integer LANES = 4,
    parameter integer CREDIT_W = 11
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   sos,
    input logic                   admit,
    input logic [`BCEQ_LEN_W-1:0] adm_len_max,
    input logic [   CREDIT_W-1:0] credit_avail,
    input logic                   fft_in_valid,
    input logic                   fft_in_last
);

  localparam int BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam int WAIT_LIMIT = BEATS + 3;

  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  wire accept = s_axis_tvalid && s_axis_tready;
  wire credits_free = 32'(credit_avail) >= 32'(adm_len_max) / LANES;

  int  starts;  // start beats taken and not yet admitted
  int  segments;  // admitted and not yet past their last fft_in beat
  int  wait_cycles;  // a start beat waiting with the credits free

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts <= 0;
      segments <= 0;
      wait_cycles <= 0;
    end else begin
      starts <= starts + int'(accept && sos) - int'(admit);
      segments <= segments + int'(admit) - int'(fft_in_last);
      wait_cycles <= (starts != 0 && !admit && credits_free) ? wait_cycles + 1 : 0;
    end
  end

  a_one_start_waiting :
  assert property (starts <= 1)
  else $error("second start beat taken while one waits for admission");
  a_admit_owed :
  assert property (admit |-> starts == 1)
  else $error("admission without a start beat");
  a_segments_in_flight :
  assert property (segments >= 0 && segments <= 2)
  else $error("%0d segments between admission and their last fft_in beat", segments);
  a_beat_owned :
  assert property (fft_in_valid |-> segments != 0)
  else $error("fft_in beat with no admitted segment");
  a_start_released :
  assert property (wait_cycles <= WAIT_LIMIT)
  else $error("start beat waited %0d cycles with the credits free", wait_cycles);

endmodule

bind bceq_in bceq_in_start_checker #(
    .LANES   (LANES),
    .CREDIT_W(CREDIT_W)
) u_in_start_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .sos          (s_axis_tuser[`BCEQ_TU_SOS]),
    .admit        (admit),
    .adm_len_max  (adm_len_max),
    .credit_avail (credit_avail),
    .fft_in_valid (fft_in_valid),
    .fft_in_last  (fft_in_last)
);
