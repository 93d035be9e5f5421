// Formal harness for bcpr_out at LANES 1 with a watched beat and a credit-respecting producer
`include "bcpr_defines.vh"

module bcpr_out_formal #(
    parameter integer COUNT_W = 8  // beat numbers, wide enough for the proof depth
) (
    input logic clk,
    input logic rst_n,

    // PRODUCER, FREE
    input logic                            s2_start,
    input logic [                    11:0] s2_beats,
    input logic                            z_send,
    input logic [8*`BCPR_OUT_SAMPLE_W-1:0] z_payload,
    input logic                            z_pilot,
    input logic [        `BCPR_DESC_W-1:0] z_desc,

    // SINK, FREE
    input logic m_axis_tready,

    // WATCHED BEAT, HELD CONSTANT
    input logic [COUNT_W-1:0] watch_index,
    input logic [8*`BCPR_OUT_SAMPLE_W-1:0] watch_data,
    input logic watch_pilot
);

  localparam integer LANES = 1;
  localparam integer BEAT_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer FIFO_DEPTH = `BCPR_MAX_WINDOW / LANES;
  localparam [11:0] DEPTH_BEATS = FIFO_DEPTH[11:0];
  localparam integer DRAIN_CYCLES = FIFO_DEPTH + 8;  // a full FIFO and the pipeline empty

  // PRODUCER MODEL
  // Up to two windows are reserved ahead of their beats, which follow
  // without gaps and carry first and last marks.
  logic [11:0] window_len_reg[0:1];
  logic [1:0] windows_reg;
  logic [11:0] beat_in_window_reg;
  logic [COUNT_W-1:0] in_count_reg;
  logic [COUNT_W-1:0] out_count_reg;
  logic watch_last_reg;
  logic watch_seen_reg;

  wire z_valid = z_send;
  wire z_first = beat_in_window_reg == 12'd0;
  wire z_last = beat_in_window_reg == window_len_reg[0] - 12'd1;
  wire watched_in = z_valid && (in_count_reg == watch_index);
  wire [BEAT_W-1:0] z_data = watched_in ? watch_data : {z_payload[BEAT_W-1:1], 1'b0};
  wire window_done = z_valid && z_last;
  wire [12:0] owed_beats = (windows_reg == 2'd0) ? 13'd0 :
      {1'b0, window_len_reg[0] - beat_in_window_reg} +
      ((windows_reg == 2'd2) ? {1'b0, window_len_reg[1]} : 13'd0);

  logic m_axis_tvalid;
  logic [BEAT_W-1:0] m_axis_tdata;
  logic [7:0] m_axis_tuser;
  logic m_axis_tlast;
  logic [11:0] out_credit;
  logic seg_done;
  logic seg_done_bank;

  bcpr_out #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .z_valid      (z_valid),
      .z_data       (z_data),
      .z_pilot      (watched_in ? watch_pilot : z_pilot),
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

  // FIFO OCCUPANCY
  // The FIFO keeps no count of its own, so the harness follows push and pop.
  logic [12:0] fifo_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_reg <= 13'd0;
    end else begin
      fifo_count_reg <= fifo_count_reg + 13'(dut.push_reg) - 13'(dut.u_fifo.head_pop);
    end
  end

  wire fifo_full = fifo_count_reg == 13'(DEPTH_BEATS);

  // The window settings of bcpr_out carry no reset and are loaded by the
  // first beat after reset
  logic started_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      windows_reg        <= 2'd0;
      beat_in_window_reg <= 12'd0;
      in_count_reg       <= {COUNT_W{1'b0}};
      out_count_reg      <= {COUNT_W{1'b0}};
      watch_seen_reg     <= 1'b0;
      started_reg        <= 1'b0;
    end else begin
      if (z_valid) begin
        started_reg        <= 1'b1;
        in_count_reg       <= in_count_reg + 1'b1;
        beat_in_window_reg <= z_last ? 12'd0 : beat_in_window_reg + 12'd1;
      end
      if (window_done) begin
        window_len_reg[0] <= window_len_reg[1];
      end
      if (s2_start) begin
        window_len_reg[windows_reg-(window_done?2'd1 : 2'd0)] <= s2_beats;
      end
      windows_reg <= windows_reg + s2_start - window_done;
      if (m_axis_tvalid && m_axis_tready) begin
        out_count_reg <= out_count_reg + 1'b1;
      end
      if (watched_in) begin
        watch_seen_reg <= 1'b1;
      end
    end
  end

  // The last mark of the watched beat
  always @(posedge clk) begin
    if (watched_in) watch_last_reg <= z_last;
  end

  // HISTORY
  logic past_valid_reg = 1'b0;
  logic [COUNT_W-1:0] past_watch_index_reg;
  logic [BEAT_W-1:0] past_watch_data_reg;
  logic past_watch_pilot_reg;
  logic [4:0] drain_reg;  // cycles without a z beat and with the sink ready

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_watch_index_reg <= watch_index;
    past_watch_data_reg <= watch_data;
    past_watch_pilot_reg <= watch_pilot;
    if (!rst_n || z_valid || !m_axis_tready) begin
      drain_reg <= 5'd0;
    end else if (drain_reg != 5'd31) begin
      drain_reg <= drain_reg + 5'd1;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    // One reset at the start, since a reset mid-stream clears every count
    assume (rst_n == past_valid_reg);

    // The watched beat is one choice for the whole trace, marked by bit 0
    if (past_valid_reg) begin
      assume (watch_index == past_watch_index_reg);
      assume (watch_data == past_watch_data_reg);
      assume (watch_pilot == past_watch_pilot_reg);
    end
    assume (watch_data[0]);

    // Stage 2 starts only on a free credit, one to FIFO_DEPTH beats
    if (s2_start) begin
      assume (s2_beats != 12'd0);
      assume (s2_beats <= DEPTH_BEATS);
      assume (s2_beats <= out_credit);
      assume (windows_reg < 2'd2 || window_done);
    end

    // Beats only for reserved windows, without gaps inside a window
    if (!rst_n || windows_reg == 2'd0) assume (!z_send);
    if (rst_n && beat_in_window_reg != 12'd0) assume (z_send);

    // The counters never wrap inside the proof
    assume (in_count_reg != {COUNT_W{1'b1}});
  end

  // PROPERTIES
  wire out_beat = m_axis_tvalid && m_axis_tready;
  wire watched_out = out_count_reg == watch_index;

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
`ifdef CHECK_WATCH
      // The watched beat leaves exactly once, at its own place in the stream,
      // with its data, pilot flag and last mark
      if (out_beat) begin
        a_watch_place : assert (m_axis_tdata[0] == watched_out);
        if (watched_out) begin
          a_watch_data : assert (m_axis_tdata == watch_data);
          a_watch_flag : assert (m_axis_tuser == {8{watch_pilot}});
          a_watch_last : assert (m_axis_tlast == watch_last_reg);
        end
      end
`endif

`ifdef CHECK_DRAIN
      // Nothing leaves before it arrived, and the stream drains with the sink ready
      a_no_invention : assert (out_count_reg <= in_count_reg);
      if (drain_reg >= DRAIN_CYCLES) begin
        a_drained : assert (out_count_reg == in_count_reg);
      end
`endif

`ifdef CHECK_CREDIT
      // Credits stay within the FIFO and the FIFO never overflows
      a_credit_bound : assert (out_credit <= DEPTH_BEATS);
      a_fifo_room : assert (!(dut.push_reg && fifo_full));

      // Every reserved beat is owed, in the pipeline, or in the FIFO
      a_credit_sum :
      assert (13'(out_credit) + owed_beats + 13'(dut.in_valid_reg) + 13'(dut.push_reg) +
              fifo_count_reg == 13'(DEPTH_BEATS));
      a_fifo_split :
      assert (fifo_count_reg == 13'(dut.u_fifo.unfetched_reg) +
              13'(dut.u_fifo.arrive_count_reg) + 13'(dut.u_fifo.head_count_reg));
      a_fifo_bound : assert (fifo_count_reg <= 13'(DEPTH_BEATS));
      a_unrotated : assert (!started_reg || !dut.rotated_reg);
      a_not_started : assert (started_reg || !dut.in_valid_reg);
      a_windows : assert (windows_reg <= 2'd2);
      if (windows_reg == 2'd0) begin
        a_idle_window : assert (beat_in_window_reg == 12'd0);
      end else begin
        a_window_len0 : assert (window_len_reg[0] != 12'd0 && window_len_reg[0] <= DEPTH_BEATS);
        a_window_pos : assert (beat_in_window_reg < window_len_reg[0]);
      end
      if (windows_reg == 2'd2) begin
        a_window_len1 : assert (window_len_reg[1] != 12'd0 && window_len_reg[1] <= DEPTH_BEATS);
      end
`endif
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_watch_out : cover (out_beat && watched_out && m_axis_tlast && watch_index > 4);
      c_full : cover (fifo_full && out_credit == 12'd0);
    end
  end

endmodule
