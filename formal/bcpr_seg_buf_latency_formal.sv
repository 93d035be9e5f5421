// Latency of bcpr_seg_buf at LANES 4 and a reduced FFT length: last input beat to last fft_in beat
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
  localparam integer STORE_LAT = 1;  // last input beat to last fft_in beat
  localparam integer PAD_LAT = BEATS;  // cut segment to last fft_in beat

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
  // A segment opens with an admitted start beat and ends with its BEATS-th
  // beat. A start beat offered while it is open cuts it.
  logic               past_valid_reg = 1'b0;
  logic               open_reg;
  logic               cut_reg;
  logic [COUNT_W-1:0] count_reg;  // beats of the open segment taken so far
  logic [  COUNT_W:0] age_reg;  // cycles since the last input beat or the cut
  logic               waiting_reg;
  logic [        2:0] store_owned_reg;
  logic [        1:0] spec_owned_reg;

  wire                in_last = accept && !sos && open_reg && !cut_reg && count_reg == LAST_BEAT;
  wire                cut = s_axis_tvalid && sos && open_reg && !cut_reg;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      open_reg        <= 1'b0;
      cut_reg         <= 1'b0;
      count_reg       <= {COUNT_W{1'b0}};
      waiting_reg     <= 1'b0;
      age_reg         <= {(COUNT_W + 1) {1'b0}};
      store_owned_reg <= 3'd0;
      spec_owned_reg  <= 2'd0;
    end else begin
      if (in_last || (fft_in_valid && fft_in_last && cut_reg)) begin
        open_reg <= 1'b0;
        cut_reg  <= 1'b0;
      end else if (cut) begin
        cut_reg <= 1'b1;
      end
      if (accept && sos) begin
        open_reg  <= 1'b1;
        count_reg <= COUNT_W'(1);
      end else if (accept && open_reg && !cut_reg) begin
        count_reg <= count_reg + 1'b1;
      end
      if (in_last || cut) begin
        waiting_reg <= 1'b1;
        age_reg     <= {{COUNT_W{1'b0}}, 1'b1};
      end else if (fft_in_valid && fft_in_last) begin
        waiting_reg <= 1'b0;
      end else if (waiting_reg && !age_reg[COUNT_W]) begin
        age_reg <= age_reg + 1'b1;
      end
      store_owned_reg <= store_owned_reg + admit - store_release;
      spec_owned_reg  <= spec_owned_reg + admit - spec_release;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);

    // Releases only for admitted segments, and a store slot only after its
    // segment is written
    if (store_release) assume (store_owned_reg != 3'd0 && !(store_owned_reg == 3'd1 && open_reg));
    if (spec_release) assume (spec_owned_reg != 2'd0);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // A complete segment's last beat is on fft_in STORE_LAT cycles after
      // its last input beat, and a cut segment's within PAD_LAT cycles
      if (waiting_reg && !cut_reg) begin
        a_store_latency : assert (age_reg == STORE_LAT && fft_in_valid && fft_in_last);
      end
      if (waiting_reg && cut_reg) begin
        a_pad_latency : assert (age_reg <= PAD_LAT);
      end
      if (fft_in_valid && fft_in_last) begin
        a_last_expected : assert (waiting_reg);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_pad_longest : cover (waiting_reg && cut_reg && fft_in_last && age_reg == PAD_LAT);
      c_two_segments : cover (waiting_reg && !cut_reg && fft_in_last && dut.store_next_reg == 3'd2);
    end
  end

endmodule
