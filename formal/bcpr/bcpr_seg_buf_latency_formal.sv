// Latency of bcpr_seg_buf at LANES 4 and a reduced FFT length: input beats to fft_in and admit
`include "bcpr_defines.vh"

module bcpr_seg_buf_latency_formal (
    input logic clk,
    input logic rst_n,

    // SOURCE, FREE
    input logic                             s_axis_tvalid,
    input logic [4*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [        `BCPR_TUSER_W-1:0] s_axis_tuser,
    input logic [          `BCPR_CFG_W-1:0] cfg_next,

    // DOWNSTREAM, FREE
    input logic                                 spec_release,
    input logic                                 store_rd_en,
    input logic [                          2:0] store_rd_slot,
    input logic [`BCPR_LOG2_NFFT-$clog2(4)-1:0] store_rd_addr,
    input logic                                 store_release
);

  localparam integer LANES = 4;
  localparam integer BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer COUNT_W = `BCPR_LOG2_NFFT;
  localparam [COUNT_W-1:0] LAST_BEAT = COUNT_W'(BEATS - 1);
  localparam integer STORE_LAT = 2;  // last input beat to last fft_in beat
  localparam integer PAD_LAT = BEATS + 1;  // cut to the cut segment's last fft_in beat
  localparam [2:0] SLOTS = `BCPR_STORE_SLOTS;
  localparam [1:0] CREDITS = `BCPR_SPEC_SLOTS;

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

  wire                accept = s_axis_tvalid && s_axis_tready;
  wire                sos = s_axis_tuser[`BCPR_TU_SOS];

  // SEGMENT MODEL FROM THE PORTS
  // A start beat opens a segment and its BEATS-th beat ends it. A start beat
  // taken while a segment is open cuts it, is held while the rest of the cut
  // segment is padded, one beat a cycle from the next cycle, and opens the
  // next segment, whose beats follow its admission.
  logic               past_valid_reg = 1'b0;
  logic               open_reg;
  logic [COUNT_W-1:0] count_reg;  // beats of the open segment taken so far
  logic [COUNT_W-1:0] pad_left_reg;  // padding beats still to come
  logic               held_reg;  // a start beat is held
  logic               start_reg;  // a start beat was taken between segments
  logic               release_reg;  // the held start beat left the hold
  logic [        1:0] last_due_reg;  // a segment's last beat, delayed
  logic               pad_wait_reg;  // a cut segment's last fft_in beat is due
  logic [COUNT_W+1:0] pad_age_reg;  // cycles since the cut
  logic               admit_past_reg;
  logic               held_blocked_reg;  // the held beat waited for a slot or a credit
  logic [        2:0] store_owned_reg;
  logic [        1:0] spec_owned_reg;

  wire                in_last = accept && !sos && open_reg && count_reg == LAST_BEAT;
  wire                cut = accept && sos && open_reg;
  wire                start = accept && sos && !open_reg;
  wire                pad_last = pad_left_reg == COUNT_W'(1);
  wire                resources_free = store_owned_reg != SLOTS && spec_owned_reg != CREDITS;
  wire                held_release = held_reg && pad_left_reg == 0 && resources_free;

  always @(posedge clk) begin
    past_valid_reg   <= 1'b1;
    admit_past_reg   <= rst_n && admit;
    held_blocked_reg <= held_reg && pad_left_reg == 0 && !resources_free;
    if (!rst_n) begin
      open_reg        <= 1'b0;
      count_reg       <= {COUNT_W{1'b0}};
      pad_left_reg    <= {COUNT_W{1'b0}};
      held_reg        <= 1'b0;
      start_reg       <= 1'b0;
      release_reg     <= 1'b0;
      last_due_reg    <= 2'b00;
      pad_wait_reg    <= 1'b0;
      pad_age_reg     <= {(COUNT_W + 2) {1'b0}};
      store_owned_reg <= 3'd0;
      spec_owned_reg  <= 2'd0;
    end else begin
      if (in_last) begin
        open_reg <= 1'b0;
      end
      if (accept && sos) begin
        open_reg  <= 1'b1;
        count_reg <= COUNT_W'(1);
      end else if (accept && open_reg) begin
        count_reg <= count_reg + 1'b1;
      end

      if (cut) begin
        pad_left_reg <= COUNT_W'(BEATS) - count_reg;
      end else if (pad_left_reg != 0) begin
        pad_left_reg <= pad_left_reg - 1'b1;
      end
      if (cut) begin
        held_reg <= 1'b1;
      end else if (held_release) begin
        held_reg <= 1'b0;
      end
      start_reg    <= start;
      release_reg  <= held_release;
      last_due_reg <= {last_due_reg[0], in_last || pad_last};

      if (cut) begin
        pad_wait_reg <= 1'b1;
        pad_age_reg  <= {{(COUNT_W + 1) {1'b0}}, 1'b1};
      end else if (pad_wait_reg && fft_in_valid && fft_in_last) begin
        pad_wait_reg <= 1'b0;
      end else if (pad_wait_reg) begin
        pad_age_reg <= pad_age_reg + 1'b1;
      end

      store_owned_reg <= store_owned_reg + admit - store_release;
      spec_owned_reg  <= spec_owned_reg + admit - spec_release;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);

    // Releases only for admitted segments
    if (store_release) assume (store_owned_reg != 3'd0);
    if (spec_release) assume (spec_owned_reg != 2'd0);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // Every last fft_in beat comes STORE_LAT cycles after a segment's last
      // input beat or its last padding beat, and no other
      a_last_due : assert ((fft_in_valid && fft_in_last) == last_due_reg[STORE_LAT-1]);

      // A cut segment's last fft_in beat follows the cut within PAD_LAT cycles
      if (pad_wait_reg) begin
        a_pad_latency : assert (pad_age_reg <= PAD_LAT);
      end

      // admit follows a start beat taken between segments by one cycle, and
      // the held start beat's release from the hold, which comes in the first
      // cycle after its padding with a slot and a credit free, by one cycle
      a_admit : assert (admit == (start_reg || release_reg));

      // The first beat is on fft_in in the cycle after admit
      a_first_due : assert ((fft_in_valid && fft_in_first) == admit_past_reg);

      // Ready stays low while a start beat is held
      if (held_reg) begin
        a_held_not_ready : assert (!s_axis_tready);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_pad_longest : cover (pad_wait_reg && fft_in_last && pad_age_reg == PAD_LAT);
      c_two_segments : cover (last_due_reg[1] && !pad_wait_reg && dut.store_next_reg == 3'd2);
      c_held_at_once : cover (admit && release_reg && fft_in_valid && fft_in_last);
      c_held_waits : cover (held_release && held_blocked_reg);
    end
  end

endmodule
