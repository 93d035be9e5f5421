// Input handshake, slot ownership and credit assertions for bcpr_seg_buf
`include "bcpr_defines.vh"

module bcpr_seg_buf_checker #(
    parameter integer LANES = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic [LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [            `BCPR_TUSER_W-1:0] s_axis_tuser,
    input logic                                 admit,
    input logic                                 fft_in_valid,
    input logic                                 fft_in_first,
    input logic                                 fft_in_last,
    input logic                                 spec_release,
    input logic                                 store_rd_en,
    input logic [                          2:0] store_rd_slot,
    input logic                                 store_release,
    input logic                                 evt_frame_short,
    input logic                                 evt_frame_orphan,
    input logic                                 evt_window_illegal,
    // internal state
    input logic                                 open_reg,
    input logic                                 pad_reg,
    input logic                                 hold_valid_reg,
    input logic                                 admit_ok_reg,
    input logic [                          2:0] store_used_reg,
    input logic [                          2:0] store_next_reg,
    input logic [                          2:0] seg_store_reg,
    input logic [                          1:0] credit_reg,
    input logic                                 beat_valid_reg,
    input logic [                          2:0] beat_slot_reg
);

  localparam int SLOTS = `BCPR_STORE_SLOTS;
  localparam int CREDITS = `BCPR_SPEC_SLOTS;

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // AXI4-STREAM INPUT
  a_source_hold :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && s_axis_tdata == $past(
      s_axis_tdata
  ) && s_axis_tuser == $past(
      s_axis_tuser
  ))
  else $error("source changed or dropped a stalled beat");

  // Ready is a register, so it is low from the edge after rst_n is first
  // sampled low to the first edge with rst_n high.
  a_reset_not_ready :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !s_axis_tready)
  else $error("ready during reset or in the first cycle after it");

  // admit follows the start beat taken between segments, or the release of
  // the held start beat, by one cycle
  a_admit_handshake :
  assert property (admit == $past(
      rst_n && (hold_valid_reg ? !open_reg && admit_ok_reg :
                s_axis_tvalid && s_axis_tready && s_axis_tuser[`BCPR_TU_SOS] && !open_reg)
  ))
  else $error("admit without an accepted or held start beat in the cycle before");

  a_pad_not_ready :
  assert property (pad_reg |-> !s_axis_tready);

  // START BEAT HOLD
  a_hold_not_ready :
  assert property (hold_valid_reg |-> !s_axis_tready)
  else $error("ready while a start beat is held");
  a_hold_with_pad :
  assert property (pad_reg |-> hold_valid_reg)
  else $error("padding without a held start beat");
  a_hold_filled_by_cut :
  assert property (!hold_valid_reg ##1 hold_valid_reg |-> $past(
      s_axis_tvalid && s_axis_tready && s_axis_tuser[`BCPR_TU_SOS] && open_reg
  ))
  else $error("start beat held without a cut");
  a_hold_stable :
  assert property (hold_valid_reg |=> hold_valid_reg || admit)
  else $error("held start beat lost");
  a_ready_can_admit :
  assert property (s_axis_tready && !open_reg |-> admit_ok_reg)
  else $error("ready between segments with no slot or credit free");
  a_held_admit_prompt :
  assert property (hold_valid_reg && !open_reg && admit_ok_reg |=> admit)
  else $error("held start beat not admitted with a slot and credit free");

  // CREDITS
  a_credit_bound :
  assert property (credit_reg <= CREDITS);
  a_credit_return :
  assert property (spec_release |-> credit_reg < CREDITS || admit)
  else $error("spectrum credit returned with none taken");
  a_admit_credit :
  assert property (admit |-> $past(credit_reg) != 0)
  else $error("admission without a spectrum credit");

  // SLOT OWNERSHIP
  // The slots in use run from the oldest, which the reader releases first,
  // to the newest, which the writer owns while its segment is open.
  logic [2:0] oldest_slot;
  logic [2:0] read_rank;
  logic [2:0] reader_slots;

  always_comb begin
    oldest_slot = 3'((store_next_reg + SLOTS - store_used_reg) % SLOTS);
    read_rank = 3'((store_rd_slot + SLOTS - oldest_slot) % SLOTS);
    reader_slots = store_used_reg - 3'(open_reg);
  end

  a_used_bound :
  assert property (store_used_reg <= SLOTS);
  a_admit_slot :
  assert property (admit |-> $past(store_used_reg) < SLOTS)
  else $error("admission without a free store slot");
  a_release_owned :
  assert property (store_release |-> reader_slots != 0 || admit)
  else $error("store slot released while the reader owns none");
  a_read_slot_range :
  assert property (store_rd_en |-> store_rd_slot < SLOTS);
  a_read_owned :
  assert property (store_rd_en |-> read_rank < reader_slots)
  else $error("read of store slot %0d that the reader does not own", store_rd_slot);
  a_read_not_written :
  assert property (store_rd_en && beat_valid_reg |-> store_rd_slot != beat_slot_reg)
  else $error("read and write of one store slot in one cycle");
  a_writer_slot :
  assert property (open_reg |-> seg_store_reg == 3'((store_next_reg + SLOTS - 1) % SLOTS));

  // OUTPUT STREAM
  a_first_valid :
  assert property (fft_in_first |-> fft_in_valid);
  a_last_valid :
  assert property (fft_in_last |-> fft_in_valid);
  a_admit_first :
  assert property (admit |=> fft_in_first);
  a_pad_stream :
  assert property (pad_reg |-> ##2 fft_in_valid)
  else $error("padding beat missing");

  // EVENTS
  a_short_cause :
  assert property (evt_frame_short |-> $past(
      s_axis_tvalid && s_axis_tready && s_axis_tuser[`BCPR_TU_SOS] && open_reg
  ));
  a_orphan_cause :
  assert property (evt_frame_orphan |-> $past(
      s_axis_tvalid && s_axis_tready && !s_axis_tuser[`BCPR_TU_SOS] && !open_reg
  ));

endmodule

bind bcpr_seg_buf bcpr_seg_buf_checker #(
    .LANES(LANES)
) u_seg_buf_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tdata      (s_axis_tdata),
    .s_axis_tuser      (s_axis_tuser),
    .admit             (admit),
    .fft_in_valid      (fft_in_valid),
    .fft_in_first      (fft_in_first),
    .fft_in_last       (fft_in_last),
    .spec_release      (spec_release),
    .store_rd_en       (store_rd_en),
    .store_rd_slot     (store_rd_slot),
    .store_release     (store_release),
    .evt_frame_short   (evt_frame_short),
    .evt_frame_orphan  (evt_frame_orphan),
    .evt_window_illegal(evt_window_illegal),
    .open_reg          (open_reg),
    .pad_reg           (pad_reg),
    .hold_valid_reg    (hold_valid_reg),
    .admit_ok_reg      (admit_ok_reg),
    .store_used_reg    (store_used_reg),
    .store_next_reg    (store_next_reg),
    .seg_store_reg     (seg_store_reg),
    .credit_reg        (credit_reg),
    .beat_valid_reg    (beat_valid_reg),
    .beat_slot_reg     (beat_slot_reg)
);
