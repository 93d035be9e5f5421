// Latency of bcpr_pilot at LANES 4: first y beat to the w beats and back to s2_idle
`include "bcpr_defines.vh"

module bcpr_pilot_latency_formal (
    input logic clk,
    input logic rst_n,

    // STAGE-1 OUTPUT, FREE
    input logic                              y_valid,
    input logic [4*8*`BCPR_OUT_SAMPLE_W-1:0] y_data,
    input logic                              y_first,
    input logic [                      10:0] y_index,
    input logic [          `BCPR_DESC_W-1:0] y_desc,

    // PILOT TABLE PORT, FREE
    input logic        tbl_bank,
    input logic        p_req,
    input logic        p_we,
    input logic [ 7:0] p_addr,
    input logic [15:0] p_wdata
);

  localparam integer LANES = 4;
  localparam integer LANE_BITS = 2;
  localparam integer BEAT_W = 9;
  localparam integer FIXED_LAT = 7;  // beat holding s to the first w beat, less the y delay

  logic                                  p_ack;
  logic [                          15:0] p_rdata;
  logic                                  s2_idle;
  logic                                  w_valid;
  logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] w_y;
  logic [   LANES*8*5*2*`BCPR_EST_W-1:0] w_est;
  logic [                   LANES*5-1:0] w_row;
  logic [                     LANES-1:0] w_lane_en;
  logic [                     LANES-1:0] w_pilot;
  logic                                  w_first;
  logic                                  w_last;
  logic [              `BCPR_DESC_W-1:0] w_desc;
  logic                                  cap_valid;
  logic [           8*2*`BCPR_EST_W-1:0] cap_est;
  logic [                           6:0] cap_index;
  logic [                           3:0] cap_seq;

  bcpr_pilot #(
      .LANES(LANES)
  ) dut (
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

  // SEGMENT FIELDS AT THE FIRST Y BEAT
  wire  [10:0] desc_start = y_desc[`BCPR_D_START];
  wire  [10:0] desc_length = y_desc[`BCPR_D_LEN];
  wire  [10:0] desc_last = y_desc[`BCPR_D_LAST];
  wire  [11:0] window_end = {1'b0, desc_start} + {1'b0, desc_length} - 12'd1;  // s + W - 1

  // Y delay in beats: (N'_d + 1) P - P/2 symbols over LANES
  logic [ 4:0] delay_beats;

  always @(*) begin
    case ({
      y_desc[`BCPR_D_P32], y_desc[`BCPR_D_ND5]
    })
      2'b00:   delay_beats = 5'd6;
      2'b01:   delay_beats = 5'd10;
      2'b10:   delay_beats = 5'd12;
      default: delay_beats = 5'd20;
    endcase
  end

  // SEGMENT MODEL
  // One segment at a time, from its first y beat until s2_idle returns. The
  // countdown runs from the y beat holding s to the first w beat, then the
  // window beats are counted down.
  logic past_valid_reg = 1'b0;
  logic open_reg;  // y beats still to come
  logic [BEAT_W-1:0] next_beat_reg;
  logic [BEAT_W-1:0] last_beat_reg;
  logic [1:0] quiet_reg;  // cycles since the last y beat, up to 2
  logic busy_reg;  // from the cycle after the first y beat to the last w beat
  logic [BEAT_W-1:0] start_beat_reg;
  logic [BEAT_W-1:0] end_beat_reg;
  logic [4:0] delay_reg;
  logic lead_on_reg;
  logic [5:0] lead_reg;  // cycles to the first w beat
  logic send_on_reg;
  logic [BEAT_W-1:0] left_reg;  // w beats after the current one
  logic start_seen_reg;  // first y beat in the cycle before

  wire segment_start = y_valid && y_first;
  wire [BEAT_W-1:0] y_beat = y_index[10:LANE_BITS];
  wire y_last = open_reg ? (next_beat_reg == last_beat_reg) : (y_beat == desc_last[10:LANE_BITS]);
  wire               start_passes = y_valid && (y_beat == (segment_start ?
      desc_start[10:LANE_BITS] : start_beat_reg));
  wire w_expected = lead_on_reg && lead_reg == 6'd0;
  wire [BEAT_W-1:0] window_beats = end_beat_reg - start_beat_reg;  // less one

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    start_seen_reg <= segment_start;
    if (!rst_n) begin
      open_reg    <= 1'b0;
      quiet_reg   <= 2'd2;
      busy_reg    <= 1'b0;
      lead_on_reg <= 1'b0;
      send_on_reg <= 1'b0;
    end else begin
      quiet_reg <= y_valid ? 2'd0 : (quiet_reg == 2'd2 ? 2'd2 : quiet_reg + 2'd1);
      if (y_valid) begin
        open_reg      <= !y_last;
        next_beat_reg <= y_beat + 1'b1;
      end
      if (segment_start) begin
        last_beat_reg  <= desc_last[10:LANE_BITS];
        start_beat_reg <= desc_start[10:LANE_BITS];
        end_beat_reg   <= window_end[10:LANE_BITS];
        delay_reg      <= delay_beats;
        busy_reg       <= 1'b1;
      end

      if (start_passes) begin
        lead_on_reg <= 1'b1;
        lead_reg    <= 6'(FIXED_LAT - 1) + (segment_start ? delay_beats : delay_reg);
      end else if (w_expected) begin
        lead_on_reg <= 1'b0;
      end else if (lead_on_reg) begin
        lead_reg <= lead_reg - 6'd1;
      end

      if (w_expected) begin
        send_on_reg <= window_beats != 0;
        left_reg    <= window_beats - 1'b1;
        busy_reg    <= window_beats != 0;
      end else if (send_on_reg) begin
        send_on_reg <= left_reg != 0;
        left_reg    <= left_reg - 1'b1;
        busy_reg    <= left_reg != 0;
      end
    end
  end

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);

    // Gapless y beats from m to e, then the stage-2 start rule of the theta
    // control: s2_idle high and two cycles without a y beat
    if (open_reg) begin
      assume (y_valid && !y_first);
      assume (y_beat == next_beat_reg);
    end else if (y_valid) begin
      assume (y_first);
      assume (s2_idle && quiet_reg == 2'd2);
    end
    assume (y_index[LANE_BITS-1:0] == 0);

    // Window s to s + W - 1 inside m to e, W a nonzero multiple of LANES.
    // Sample e is at most N'_d P + P/2 after s + W - 1, which is
    // delay_beats beats, as the window rule of the specification gives.
    if (segment_start) begin
      assume (desc_length != 0 && desc_length[LANE_BITS-1:0] == 0);
      assume (desc_start >= y_index);
      assume (window_end <= {1'b0, desc_last});
      assume (desc_last[10:LANE_BITS] - window_end[10:LANE_BITS] <= BEAT_W'(delay_beats));
    end
  end

  // PROPERTIES
  // The first w beat comes FIXED_LAT plus the y delay after the y beat
  // holding s, the window beats follow without gaps, and s2_idle returns the
  // cycle after the last w beat.
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      a_w_valid : assert (w_valid == (w_expected || send_on_reg));
      a_w_first : assert (!w_valid || w_first == w_expected);
      a_w_last : assert (!w_valid || w_last == (w_expected ? window_beats == 0 : left_reg == 0));
      a_idle : assert (s2_idle == !busy_reg);
    end
  end

  // INDUCTION HELPERS
  // The unit's segment registers and schedule follow the model.
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      if (busy_reg || open_reg) begin
        assert (dut.start_reg[10:LANE_BITS] == start_beat_reg);
        assert (dut.win_last_reg[10:LANE_BITS] == end_beat_reg);
        assert (dut.line_delay_reg == 5'(delay_reg + 5'd3));
        assert (delay_reg == 5'd6 || delay_reg == 5'd10 || delay_reg == 5'd12 || delay_reg == 5'd20);
      end
      if ((busy_reg || open_reg) && !start_seen_reg) begin
        assert (dut.beats_reg == 11'(window_beats) + 11'd1);
      end
      assert ((dut.state_reg == 2'd1) == (lead_on_reg && lead_reg != 6'd0 &&
                                          lead_reg <= 6'(delay_reg + 5'd4)));
      if (dut.state_reg == 2'd1) assert (6'(dut.lead_reg) == lead_reg - 6'd1);
      assert ((dut.state_reg == 2'd2) == (w_valid && !w_last));
      if (dut.state_reg == 2'd2) assert (dut.left_reg == 11'(w_expected ? window_beats : left_reg));
      assert (dut.state_reg != 2'd3);
      if (lead_on_reg) assert (lead_reg <= 6'(delay_reg + 5'(FIXED_LAT - 1)));
      if (send_on_reg) assert (!lead_on_reg && left_reg < window_beats);
      if (lead_on_reg || send_on_reg) assert (busy_reg);
      if (!busy_reg) assert (!open_reg);
      if (open_reg) begin
        assert (next_beat_reg <= last_beat_reg);
        assert (10'(last_beat_reg) <= 10'(end_beat_reg) + 10'(delay_reg));
        if (lead_on_reg) begin
          assert (10'(next_beat_reg) + 10'(lead_reg) == 10'(start_beat_reg) + 10'(delay_reg) + 10'(FIXED_LAT));
        end else if (send_on_reg) begin
          assert (10'(next_beat_reg) + 10'(left_reg) == 10'(end_beat_reg) + 10'(delay_reg) + 10'(FIXED_LAT));
        end else begin
          assert (next_beat_reg <= start_beat_reg);
        end
      end
    end
  end

  // REACHABILITY
  // The slowest first w beat, 47 cycles after the first y beat at P = 32 and
  // N_d = 5 (s is 20 beats after m), and a second segment after the first
  logic [1:0] segments_reg;
  logic [5:0] since_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      segments_reg    <= 2'd0;
      since_first_reg <= 6'd0;
    end else if (segment_start) begin
      segments_reg    <= (segments_reg == 2'd3) ? 2'd3 : segments_reg + 2'd1;
      since_first_reg <= 6'd1;
    end else if (since_first_reg != 6'd63) begin
      since_first_reg <= since_first_reg + 6'd1;
    end
  end

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_slowest_first : cover (w_valid && w_first && since_first_reg == 6'd47);
      c_second_segment : cover (segment_start && segments_reg == 2'd1);
    end
  end

endmodule
