// Formal harness for bcpr_seg_buf at LANES 4 with a reference slot model and a watched beat
`include "bcpr_defines.vh"

module bcpr_seg_buf_formal (
    input logic clk,
    input logic rst_n,

    // SOURCE, FREE
    input logic                             s_axis_tvalid,
    input logic [4*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tpayload,
    input logic [        `BCPR_TUSER_W-1:0] s_axis_tuser,
    input logic [          `BCPR_CFG_W-1:0] cfg_next,
    input logic                             watch_now,        // tag this accepted beat

    // DOWNSTREAM, FREE
    input logic       spec_release,
    input logic       store_rd_en,
    input logic [2:0] store_rd_slot,
    input logic [8:0] store_rd_addr,
    input logic       store_release
);

  localparam integer LANES = 4;
  localparam integer BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam [9:0] LAST_BEAT = BEATS - 1;
  localparam integer SLOTS = `BCPR_STORE_SLOTS;
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_WRITE = 2'd1;
  localparam [1:0] ST_READ = 2'd2;

  // The watched beat alone carries bit 0
  wire  [      BEAT_W-1:0] s_axis_tdata = {s_axis_tpayload[BEAT_W-1:1], watch_now};

  logic                    s_axis_tready;
  logic                    admit;
  logic [             3:0] admit_seq;
  logic                    fft_in_valid;
  logic [      BEAT_W-1:0] fft_in_data;
  logic                    fft_in_first;
  logic                    fft_in_last;
  logic [`BCPR_DESC_W-1:0] fft_in_desc;
  logic [      BEAT_W-1:0] store_rd_data;
  logic evt_frame_short, evt_frame_orphan, evt_window_illegal;

  bcpr_seg_buf #(
      .LANES(LANES)
  ) dut (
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

  wire accept = s_axis_tvalid && s_axis_tready;
  wire sos = s_axis_tuser[`BCPR_TU_SOS];
  wire in_valid = dut.in_valid_reg;
  wire in_last = dut.in_last_reg;
  wire write = dut.u_store.wr_en;
  wire [2:0] write_slot = dut.u_store.wr_slot;

  // REFERENCE SLOT MODEL
  // Slots are taken round robin at admit, pass to the reader with the
  // segment's last store write and come back in order at store_release. The
  // unit counts a slot and a credit one cycle before admit, when it takes the
  // start beat.
  logic [1:0] slot_state_reg[0:SLOTS-1];
  logic [2:0] alloc_reg;
  logic [2:0] release_reg;
  logic [1:0] spec_used_reg;
  logic [9:0] fft_count_reg;  // fft_in beats of the open segment
  logic [9:0] in_count_reg;  // beats of the segment that left the input beat register
  logic watch_done_reg;
  logic past_watch_reg;
  logic past_watch_body_reg;
  logic watch_body_in_reg;  // the watched beat reached fft_in one cycle ago
  logic watch_held_reg;  // the watched beat cut a segment and is held
  logic past_held_admit_reg;
  logic [`BCPR_IN_SAMPLE_W-1:0] watch_sample_reg;
  logic past_reset_reg;
  logic past_valid_reg = 1'b0;

  function automatic [2:0] next_slot(input [2:0] slot);
    next_slot = (slot == SLOTS - 1) ? 3'd0 : slot + 3'd1;
  endfunction

  function automatic [2:0] slot_offset(input [2:0] slot, input [2:0] base);
    slot_offset = (slot >= base) ? slot - base : slot + 3'(SLOTS) - base;
  endfunction

  wire [2:0] busy_slots = 3'(slot_state_reg[0] != ST_FREE) + 3'(slot_state_reg[1] != ST_FREE) +
      3'(slot_state_reg[2] != ST_FREE) + 3'(slot_state_reg[3] != ST_FREE) +
      3'(slot_state_reg[4] != ST_FREE);

  integer slot;
  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_watch_reg <= rst_n && watch_now;
    past_watch_body_reg <= rst_n && watch_now && (sos != dut.open_reg);
    watch_body_in_reg <= rst_n && past_watch_body_reg;
    past_held_admit_reg <= rst_n && watch_held_reg && admit;
    past_reset_reg <= !rst_n;
    if (watch_now) watch_sample_reg <= s_axis_tdata[`BCPR_IN_SAMPLE_W-1:0];
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) slot_state_reg[slot] <= ST_FREE;
      alloc_reg      <= 3'd0;
      release_reg    <= 3'd0;
      spec_used_reg  <= 2'd0;
      fft_count_reg  <= 10'd0;
      in_count_reg   <= 10'd0;
      watch_done_reg <= 1'b0;
      watch_held_reg <= 1'b0;
    end else begin
      if (write && dut.beat_last_reg) slot_state_reg[write_slot] <= ST_READ;
      if (store_release) begin
        slot_state_reg[release_reg] <= ST_FREE;
        release_reg <= next_slot(release_reg);
      end
      if (admit) begin
        slot_state_reg[alloc_reg] <= ST_WRITE;
        alloc_reg <= next_slot(alloc_reg);
      end
      spec_used_reg <= spec_used_reg + admit - spec_release;
      if (fft_in_valid) fft_count_reg <= fft_in_last ? 10'd0 : fft_count_reg + 10'd1;
      if (in_valid) in_count_reg <= in_last ? 10'd0 : in_count_reg + 10'd1;
      if (watch_now) watch_done_reg <= 1'b1;
      if (watch_now && sos && dut.open_reg) watch_held_reg <= 1'b1;
      else if (admit) watch_held_reg <= 1'b0;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);

    // The reader releases only a slot it owns, the oldest, and a spectrum
    // credit only for a reserved slot
    if (store_release) assume (rst_n && slot_state_reg[release_reg] == ST_READ);
    if (spec_release) assume (rst_n && spec_used_reg != 2'd0);

    // One watched beat, taken at its acceptance
    if (watch_now) assume (accept && !watch_done_reg);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg) begin
      // No ready from the edge after rst_n is sampled low to the first edge
      // after reset
      a_ready_reset : assert (!past_reset_reg || !s_axis_tready);
    end

    if (past_valid_reg && rst_n) begin
      // Store slots
      if (write) begin
        a_write_owned : assert (slot_state_reg[write_slot] == ST_WRITE);
      end
      if (admit) begin
        a_admit_slot : assert (busy_slots < SLOTS && slot_state_reg[alloc_reg] == ST_FREE);
        a_admit_credit : assert (spec_used_reg < `BCPR_SPEC_SLOTS);
      end
      a_store_used : assert (dut.store_used_reg == busy_slots + 3'(admit));
      a_credit : assert ({1'b0, dut.credit_reg} == `BCPR_SPEC_SLOTS - spec_used_reg - 2'(admit));
      a_next_slot : assert (dut.store_next_reg == (admit ? next_slot(alloc_reg) : alloc_reg));

      // Segment framing on fft_in
      if (fft_in_valid) begin
        a_first_place : assert (fft_in_first == (fft_count_reg == 10'd0));
        a_last_place : assert (fft_in_last == (fft_count_reg == LAST_BEAT));
      end

      // The watched beat reaches fft_in exactly once, unless it was an
      // orphan: two cycles after it was taken, or in the cycle after admit
      // when it cut a segment and was held
      if (fft_in_valid && fft_in_data[0]) begin
        a_watch_only : assert (watch_body_in_reg || past_held_admit_reg);
      end
      if (watch_body_in_reg || past_held_admit_reg) begin
        a_watch_arrives :
        assert (fft_in_valid && fft_in_data[`BCPR_IN_SAMPLE_W-1:0] == watch_sample_reg);
      end
      if (watch_held_reg || past_watch_body_reg || watch_body_in_reg || past_held_admit_reg) begin
        a_watch_taken : assert (watch_done_reg);
      end
      if (dut.hold_valid_reg) begin
        a_hold_watch : assert (dut.hold_data_reg[0] == watch_held_reg);
      end
      if (watch_held_reg && !admit) begin
        a_held_kept :
        assert (dut.hold_valid_reg && dut.hold_data_reg[`BCPR_IN_SAMPLE_W-1:0] == watch_sample_reg);
      end

      // Helpers for the induction
      a_alloc_range : assert (alloc_reg < SLOTS && release_reg < SLOTS);
      a_alloc_ahead :
      assert (slot_offset(
          alloc_reg, release_reg
      ) == busy_slots || (busy_slots == SLOTS && alloc_reg == release_reg));
      a_busy_run0 :
      assert ((slot_state_reg[0] != ST_FREE) == (slot_offset(3'd0, release_reg) < busy_slots));
      a_busy_run1 :
      assert ((slot_state_reg[1] != ST_FREE) == (slot_offset(3'd1, release_reg) < busy_slots));
      a_busy_run2 :
      assert ((slot_state_reg[2] != ST_FREE) == (slot_offset(3'd2, release_reg) < busy_slots));
      a_busy_run3 :
      assert ((slot_state_reg[3] != ST_FREE) == (slot_offset(3'd3, release_reg) < busy_slots));
      a_busy_run4 :
      assert ((slot_state_reg[4] != ST_FREE) == (slot_offset(3'd4, release_reg) < busy_slots));
      a_admit_ok :
      assert (dut.admit_ok_reg == (busy_slots + 3'(admit) != SLOTS &&
                                   spec_used_reg + 2'(admit) != `BCPR_SPEC_SLOTS));
      a_spec_range : assert (spec_used_reg <= `BCPR_SPEC_SLOTS);
      a_count_range : assert (fft_count_reg <= LAST_BEAT);
      a_flags_valid : assert (fft_in_valid || !(fft_in_first || fft_in_last));
      a_pad_held : assert (!dut.pad_reg || dut.hold_valid_reg);
      a_hold_state : assert (!dut.hold_valid_reg || dut.pad_reg || !dut.open_reg);
      a_hold_not_ready : assert (!dut.hold_valid_reg || !s_axis_tready);
      a_ready_open : assert (!s_axis_tready || dut.open_reg || dut.admit_ok_reg);
      a_writer_open :
      assert (!dut.open_reg || admit || slot_state_reg[dut.seg_store_reg] == ST_WRITE);
      if (admit) begin
        a_admit_slot_taken : assert (dut.seg_store_reg == alloc_reg && dut.open_reg);
      end
      if (dut.open_reg) begin
        a_beat_count : assert (dut.beat_reg == 9'(in_count_reg + in_valid));
        a_open_started : assert (dut.beat_reg != 9'd0);
        a_open_first : assert (in_count_reg != 10'd0 || (in_valid && admit));
      end
      if (dut.open_reg && !admit) begin
        a_open_slot : assert (next_slot(dut.seg_store_reg) == alloc_reg);
        a_open_mask : assert (&dut.seg_mask_reg[`BCPR_IN_SAMPLE_W-1:0]);
      end
      if (!dut.open_reg) begin
        a_closed_count : assert (in_count_reg == 10'd0 || (in_valid && in_last));
      end

      // Input beat register and fft_in, one cycle apart
      a_in_range : assert (in_count_reg <= LAST_BEAT);
      a_in_flags : assert (in_valid || !(admit || in_last));
      if (in_valid) begin
        a_in_first : assert (admit == (in_count_reg == 10'd0));
        a_in_last : assert (in_last == (in_count_reg == LAST_BEAT));
        a_in_open : assert (in_last != dut.open_reg);
        a_in_slot : assert (dut.in_slot_reg == (admit ? alloc_reg : dut.seg_store_reg));
        a_in_watch :
        assert (dut.in_data_reg[0] == (past_watch_body_reg || (watch_held_reg && admit)));
        if (past_watch_body_reg || (watch_held_reg && admit)) begin
          a_in_watch_sample : assert (dut.in_data_reg[`BCPR_IN_SAMPLE_W-1:0] == watch_sample_reg);
        end
      end
      if (!in_valid) begin
        a_in_no_watch : assert (!past_watch_body_reg && !(watch_held_reg && admit));
      end
      if (in_valid && !admit) begin
        a_in_slot_owned : assert (slot_state_reg[dut.in_slot_reg] == ST_WRITE);
        a_in_mask : assert (&dut.seg_mask_reg[`BCPR_IN_SAMPLE_W-1:0]);
      end
      if (fft_in_valid && fft_in_last) begin
        a_stage_last : assert (in_count_reg == 10'd0);
      end else if (fft_in_valid) begin
        a_stage_mid : assert (in_count_reg == fft_count_reg + 10'd1);
      end else begin
        a_stage_idle : assert (in_count_reg == fft_count_reg);
      end
      if (fft_in_valid) begin
        a_write_slot : assert (slot_state_reg[write_slot] == ST_WRITE);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_admit : cover (admit && spec_used_reg == 2'd0);
      c_watch : cover (watch_body_in_reg && fft_in_valid);
      c_pad : cover (dut.pad_reg);
      c_hold_watch : cover (watch_held_reg);
    end
  end

endmodule
