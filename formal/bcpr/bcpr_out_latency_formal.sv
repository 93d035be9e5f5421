// Latency of bcpr_out with the sink ready: every z beat is on m_axis within OUT_LAT cycles
`include "bcpr_defines.vh"

module bcpr_out_latency_formal #(
    parameter integer LANES = 1,
    parameter integer OUT_LAT = 7,  // cycles from a z beat to its last m_axis beat
    parameter integer QUEUE_MAX = 7  // output beats complete and not yet on m_axis, at most
) (
    input logic clk,
    input logic rst_n,

    // PRODUCER, FREE
    input logic                                  s2_start,
    input logic [                          11:0] s2_beats,
    input logic                                  z_send,
    input logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] z_payload,
    input logic [                     LANES-1:0] z_pilot,
    input logic [              `BCPR_DESC_W-1:0] z_desc,
    input logic                                  watch_now,  // time this z beat
    input logic [                           1:0] watch_lane  // the lane tagged with it
);

  localparam integer LANE_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer BEAT_W = LANES * LANE_W;
  localparam integer LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam [11:0] DEPTH_BEATS = 12'(`BCPR_MAX_WINDOW / LANES);
  localparam integer COUNT_W = 12;

  // PRODUCER MODEL
  // Windows are reserved by s2_start ahead of their beats, which follow
  // without gaps. A window of W samples from sample s covers W / LANES
  // output beats and one more input beat when s is not a multiple of LANES,
  // and the start lane comes with the descriptor of its first beat.
  logic [         11:0] window_len_reg                                     [0:1];
  logic [          1:0] windows_reg;
  logic [         11:0] beat_in_window_reg;
  logic [LANE_BITS-1:0] start_lane_reg;  // of the open window, s mod LANES

  wire  [LANE_BITS-1:0] desc_lane;

  generate
    if (LANES > 1) begin : g_desc_lane
      assign desc_lane = z_desc[`BCPR_D_START];
    end else begin : g_desc_single
      assign desc_lane = 1'b0;
    end
  endgenerate

  wire z_valid = z_send;
  wire z_first = beat_in_window_reg == 12'd0;
  wire [LANE_BITS-1:0] start_lane = z_first ? desc_lane : start_lane_reg;
  wire rotated_now = start_lane != 0;
  wire z_last = beat_in_window_reg == window_len_reg[0] - 12'd1 + 12'(rotated_now);
  wire window_done = z_valid && z_last;

  // A z beat completes one output beat, except the first beat of a rotated
  // window, whose samples wait for the lanes of the next beat.
  wire beat_complete = z_valid && !(z_first && rotated_now);

  // TAGGED SAMPLE
  // Bit 0 of a lane is set only on the watched beat and lane, so the bound
  // tasks can follow the sample through the data path as well.
  logic [BEAT_W-1:0] z_data;
  integer in_lane;

  always @(*) begin
    z_data = z_payload;
    for (in_lane = 0; in_lane < LANES; in_lane = in_lane + 1) begin
      z_data[in_lane*LANE_W] = watch_now && (watch_lane == 2'(in_lane));
    end
  end

  logic               m_axis_tvalid;
  logic [ BEAT_W-1:0] m_axis_tdata;
  logic [LANES*8-1:0] m_axis_tuser;
  logic               m_axis_tlast;
  logic [       11:0] out_credit;
  logic               seg_done;
  logic               seg_done_bank;

  bcpr_out #(
      .LANES(LANES)
  ) dut (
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
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .seg_done     (seg_done),
      .seg_done_bank(seg_done_bank)
  );

  // OUTPUT BEATS OWED
  // queue_reg counts output beats whose samples have all arrived and that
  // have not yet left. The watched beat's last sample leaves on the
  // watch_left_reg-th m_axis beat from now. That is the beat its z beat
  // completes, or the next one for lane s mod LANES and up of a rotated
  // window.
  // FIFO OCCUPANCY
  // The FIFO keeps no count of its own, so the harness follows push and pop.
  logic [COUNT_W-1:0] fifo_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_reg <= {COUNT_W{1'b0}};
    end else begin
      fifo_count_reg <= fifo_count_reg + COUNT_W'(dut.push_reg) - COUNT_W'(dut.u_fifo.head_pop);
    end
  end

  logic [COUNT_W-1:0] queue_reg;

  wire                out_beat = m_axis_tvalid;
  wire  [COUNT_W-1:0] queue_next = queue_reg + COUNT_W'(beat_complete) - COUNT_W'(out_beat);
  wire                watch_extra = rotated_now && watch_lane >= 2'(start_lane);
  logic               past_valid_reg = 1'b0;
  logic               watch_taken_reg;
  logic               watch_pending_reg;
  logic [COUNT_W-1:0] watch_left_reg;
  logic [        3:0] age_reg;  // cycles since the watched beat arrived
  logic               last_valid_reg;  // the z beat of the previous cycle
  logic               last_complete_reg;

  wire                watch_out = watch_pending_reg && out_beat && watch_left_reg == COUNT_W'(1);

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      windows_reg        <= 2'd0;
      beat_in_window_reg <= 12'd0;
      start_lane_reg     <= {LANE_BITS{1'b0}};
      queue_reg          <= {COUNT_W{1'b0}};
      watch_taken_reg    <= 1'b0;
      watch_pending_reg  <= 1'b0;
      watch_left_reg     <= {COUNT_W{1'b0}};
      age_reg            <= 4'd0;
      last_valid_reg     <= 1'b0;
      last_complete_reg  <= 1'b0;
    end else begin
      if (z_valid) begin
        beat_in_window_reg <= z_last ? 12'd0 : beat_in_window_reg + 12'd1;
        start_lane_reg     <= z_last ? {LANE_BITS{1'b0}} : start_lane;
      end
      if (window_done) window_len_reg[0] <= window_len_reg[1];
      if (s2_start) window_len_reg[windows_reg-(window_done?2'd1 : 2'd0)] <= s2_beats;
      windows_reg       <= windows_reg + s2_start - window_done;
      queue_reg         <= queue_next;
      last_valid_reg    <= z_valid;
      last_complete_reg <= beat_complete;

      if (watch_now) begin
        watch_taken_reg   <= 1'b1;
        watch_pending_reg <= 1'b1;
        watch_left_reg    <= queue_next + COUNT_W'(watch_extra);
        age_reg           <= 4'd1;
      end else if (watch_pending_reg) begin
        if (out_beat) watch_left_reg <= watch_left_reg - COUNT_W'(1);
        if (watch_out) watch_pending_reg <= 1'b0;
        else if (age_reg != 4'd15) age_reg <= age_reg + 4'd1;
      end
    end
  end

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);

    // Stage 2 starts only on a free credit, one to a full window of beats
    if (s2_start) begin
      assume (s2_beats != 12'd0);
      assume (s2_beats <= DEPTH_BEATS);
      assume (s2_beats <= out_credit);
      assume (windows_reg < 2'd2 || window_done);
    end

    // Beats only for reserved windows, without gaps inside a window
    if (!rst_n || windows_reg == 2'd0) assume (!z_send);
    if (rst_n && beat_in_window_reg != 12'd0) assume (z_send);

    // One watched beat, tagged in a lane that belongs to the window: the
    // first input beat of a rotated window carries lanes s mod LANES and up,
    // its last input beat the lanes below.
    if (watch_now) begin
      assume (z_valid && !watch_taken_reg);
      assume ({1'b0, watch_lane} < 3'(LANES));
      if (z_first && rotated_now) assume (watch_lane >= 2'(start_lane));
      if (z_last && rotated_now) assume (watch_lane < 2'(start_lane));
    end
  end

  // PROPERTIES
  logic   tag_out;
  integer out_lane;

  always @(*) begin
    tag_out = 1'b0;
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      tag_out = tag_out || m_axis_tdata[out_lane*LANE_W];
    end
  end

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // The watched beat is on m_axis within OUT_LAT cycles of its z beat
      if (watch_pending_reg) begin
        a_out_latency : assert (age_reg <= OUT_LAT);
      end

`ifdef CHECK_TAG
      // The tagged sample leaves on the beat counted for it and on no other
      if (out_beat) begin
        a_tag_place : assert (tag_out == watch_out);
      end
`endif

      // INVARIANTS
      // The owed beats sit in the input register, the FIFO write register,
      // the FIFO and the output register. With the sink ready the skid entry
      // stays empty and few beats wait.
      a_queue :
      assert (queue_reg == COUNT_W'(dut.emit) + COUNT_W'(dut.push_reg) +
              fifo_count_reg + COUNT_W'(dut.u_skid.main_valid_reg));
      a_queue_max : assert (queue_reg <= COUNT_W'(QUEUE_MAX));
      a_skid_empty : assert (!dut.u_skid.skid_valid_reg);
      a_input : assert (dut.in_valid_reg == last_valid_reg);
      a_emit : assert (dut.emit == last_complete_reg);
      if (beat_in_window_reg != 12'd0) begin
        a_rotated : assert (dut.rotated_reg == (start_lane_reg != 0));
      end
      a_fifo_split :
      assert (fifo_count_reg == dut.u_fifo.unfetched_reg +
              COUNT_W'(dut.u_fifo.arrive_count_reg) + COUNT_W'(dut.u_fifo.head_count_reg));
      a_fifo_unfetched : assert (dut.u_fifo.unfetched_reg <= 2);
      a_fifo_head :
      assert (dut.u_fifo.head_count_reg <= 3'd2 &&
              dut.u_fifo.head_count_reg + 3'(dut.u_fifo.arrive_count_reg) <= 3'd3);
      a_fifo_parity :
      assert (dut.u_fifo.write_odd_reg == (dut.u_fifo.fetch_odd_reg ^ dut.u_fifo.unfetched_reg[0]));
      a_arrive : assert (dut.u_fifo.arrive_count_reg != 2'd3);
      if (dut.u_fifo.arrive_count_reg == 2'd2) begin
        a_arrive_pair : assert (!dut.u_fifo.arrive_odd_reg);
      end
      if (dut.u_fifo.arrive_count_reg == 2'd1) begin
        a_arrive_odd : assert (dut.u_fifo.arrive_odd_reg);
      end
      a_windows : assert (windows_reg <= 2'd2);
      if (windows_reg == 2'd0) begin
        a_idle_window : assert (beat_in_window_reg == 12'd0);
      end else begin
        a_window_len0 : assert (window_len_reg[0] != 12'd0 && window_len_reg[0] <= DEPTH_BEATS);
        a_window_pos : assert (beat_in_window_reg <= window_len_reg[0]);
        if (start_lane_reg == 0) begin
          a_window_pos_plain : assert (beat_in_window_reg < window_len_reg[0]);
        end
      end
      if (windows_reg == 2'd2) begin
        a_window_len1 : assert (window_len_reg[1] != 12'd0 && window_len_reg[1] <= DEPTH_BEATS);
      end
      if (beat_in_window_reg == 12'd0) begin
        a_closed : assert (start_lane_reg == 0);
      end
      if (watch_pending_reg) begin
        a_watch_left : assert (watch_left_reg != 0 && watch_left_reg <= queue_reg + COUNT_W'(1));
        if (watch_left_reg > queue_reg) begin
          a_watch_next : assert (age_reg == 4'd1 && beat_in_window_reg != 12'd0);
        end
      end
      a_watch_taken : assert (watch_taken_reg || !watch_pending_reg);
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_latest : cover (watch_out && age_reg == OUT_LAT);
    end
  end

endmodule
