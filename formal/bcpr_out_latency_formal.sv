// Latency of bcpr_out at LANES 1 with the sink ready: every z beat leaves within OUT_LAT cycles
`include "bcpr_defines.vh"

module bcpr_out_latency_formal #(
    parameter integer OUT_LAT = 7  // cycles from a z beat to its m_axis beat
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
    input logic                            watch_now   // tag this z beat
);

  localparam integer LANES = 1;
  localparam integer BEAT_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam [11:0] DEPTH_BEATS = 12'(`BCPR_MAX_WINDOW / LANES);

  // PRODUCER MODEL
  // Windows are reserved by s2_start ahead of their beats, which follow
  // without gaps. Only the watched beat carries bit 0.
  logic [      11:0] window_len_reg                                           [0:1];
  logic [       1:0] windows_reg;
  logic [      11:0] beat_in_window_reg;

  wire               z_valid = z_send;
  wire               z_first = beat_in_window_reg == 12'd0;
  wire               z_last = beat_in_window_reg == window_len_reg[0] - 12'd1;
  wire               window_done = z_valid && z_last;
  wire  [BEAT_W-1:0] z_data = {z_payload[BEAT_W-1:1], watch_now};

  logic              m_axis_tvalid;
  logic [BEAT_W-1:0] m_axis_tdata;
  logic [       7:0] m_axis_tuser;
  logic              m_axis_tlast;
  logic [      11:0] out_credit;
  logic              seg_done;
  logic              seg_done_bank;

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

  // WATCHED BEAT TIMER
  logic       past_valid_reg = 1'b0;
  logic       watch_taken_reg;
  logic       watch_pending_reg;
  logic [3:0] age_reg;  // cycles since the watched beat arrived

  wire        watch_out = m_axis_tvalid && m_axis_tdata[0];

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      windows_reg        <= 2'd0;
      beat_in_window_reg <= 12'd0;
      watch_taken_reg    <= 1'b0;
      watch_pending_reg  <= 1'b0;
      age_reg            <= 4'd0;
    end else begin
      if (z_valid) beat_in_window_reg <= z_last ? 12'd0 : beat_in_window_reg + 12'd1;
      if (window_done) window_len_reg[0] <= window_len_reg[1];
      if (s2_start) window_len_reg[windows_reg-(window_done?2'd1 : 2'd0)] <= s2_beats;
      windows_reg <= windows_reg + s2_start - window_done;
      if (watch_now) begin
        watch_taken_reg   <= 1'b1;
        watch_pending_reg <= 1'b1;
        age_reg           <= 4'd1;
      end else if (watch_out) begin
        watch_pending_reg <= 1'b0;
      end else if (watch_pending_reg && age_reg != 4'd15) begin
        age_reg <= age_reg + 4'd1;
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

    // One watched beat
    if (watch_now) assume (z_valid && !watch_taken_reg);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // The watched beat is on m_axis within OUT_LAT cycles of its z beat
      if (watch_pending_reg) begin
        a_out_latency : assert (age_reg <= OUT_LAT);
      end
      if (watch_out) begin
        a_out_once : assert (watch_pending_reg);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_first_late : cover (watch_out && age_reg == OUT_LAT);
    end
  end

endmodule
