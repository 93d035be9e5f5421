// Input framing, admission against the output credits and the segment descriptor
`include "bceq_defines.vh"

module bceq_in #(
    parameter integer LANES = 4,
    parameter integer CREDIT_W = 11
) (
    input wire clk,
    input wire rst_n,

    // INPUT STREAM
    input  wire                                 s_axis_tvalid,
    output wire                                 s_axis_tready,
    input  wire [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] s_axis_tdata,
    input  wire [            `BCEQ_TUSER_W-1:0] s_axis_tuser,

    // ADMISSION
    output wire                     admit,
    input  wire [ `BCEQ_CTRL_W-1:0] adm_ctrl,
    input  wire [`BCEQ_START_W-1:0] adm_start,
    input  wire [  `BCEQ_LEN_W-1:0] adm_len,
    input  wire [  `BCEQ_LEN_W-1:0] adm_len_max,
    input  wire                     adm_bank,
    input  wire                     adm_bank_valid,
    input  wire [`BCEQ_GUARD_W-1:0] adm_guard,
    input  wire                     adm_load,

    // EVENTS
    output wire ev_aborted,
    output wire ev_orphan,
    output wire ev_illegal,
    output wire ev_bank_invalid,

    // OUTPUT CREDITS
    input  wire [   CREDIT_W-1:0] credit_avail,
    output wire                   credit_take,
    output wire [`BCEQ_LEN_W-1:0] credit_beats,

    // BEATS TO THE FORWARD FFTS
    output wire                                 fft_in_valid,
    output wire [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] fft_in_data,
    output wire                                 fft_in_last,
    output wire [             `BCEQ_DESC_W-1:0] fft_in_desc
);

  localparam integer BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam integer BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer INDEX_W = $clog2(BEATS);
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam [INDEX_W-1:0] LAST_BEAT = LAST_BEAT_INT[INDEX_W-1:0];
  localparam integer SUM_W = 13;  // 2 (s + W) + G + 5, up to 7,168
  localparam [SUM_W-1:0] EDGE_TAPS = (`BCEQ_TAPS - 1) / 2;
  localparam [SUM_W-1:0] TAIL_TAPS = (`BCEQ_TAPS - 1) / 2 - 2;  // 2 (W - 1) + 5 = 2 W + 3
  localparam [SUM_W-1:0] LAST_SAMPLE = `BCEQ_NFFT - 1;

  // FRAMING STATE
  wire sos = s_axis_tuser[`BCEQ_TU_SOS];

  reg open_reg;  // a segment has beats still to come
  reg pad_reg;  // zero beats replace the rest of a cut segment
  reg ready_reg;
  reg admit_ok_reg;  // credits cover the window of an admission next cycle
  reg [INDEX_W-1:0] beat_reg;  // index of the segment's next beat
  reg admit_reg;

  // START BEAT HOLD
  reg hold_valid_reg;
  reg [BEAT_W-1:0] hold_data_reg;

  wire accept = s_axis_tvalid && ready_reg;
  wire cut_beat = accept && sos && open_reg;
  wire direct_admit = accept && sos && !open_reg;
  wire held_admit = hold_valid_reg && !open_reg && admit_ok_reg;
  wire admit_beat = direct_admit || held_admit;
  wire body_beat = accept && !sos && open_reg;
  wire orphan_beat = accept && !sos && !open_reg;

  wire seg_beat = admit_beat || body_beat || pad_reg;
  wire [INDEX_W-1:0] seg_beat_index = open_reg ? beat_reg : {INDEX_W{1'b0}};
  wire seg_last = seg_beat && (seg_beat_index == LAST_BEAT);

  // FRAMING
  wire open_next = seg_last ? 1'b0 : (admit_beat ? 1'b1 : open_reg);
  wire pad_next = seg_last ? 1'b0 : (cut_beat ? 1'b1 : pad_reg);
  wire hold_next = cut_beat || (hold_valid_reg && !held_admit);
  wire admit_ok_next;

  // Ready is decided a cycle ahead. It is high inside an open segment, and
  // between segments only when the next start beat can be admitted at once.
  wire ready_next = !pad_next && !hold_next && (open_next || admit_ok_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      pad_reg        <= 1'b0;
      hold_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
      beat_reg       <= {INDEX_W{1'b0}};
      admit_reg      <= 1'b0;
    end else begin
      open_reg       <= open_next;
      pad_reg        <= pad_next;
      hold_valid_reg <= hold_next;
      ready_reg      <= ready_next;
      admit_reg      <= admit_beat;
      if (seg_beat) begin
        beat_reg <= seg_beat_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cut_beat) begin
      hold_data_reg <= s_axis_tdata;
    end
  end

  assign s_axis_tready = ready_reg;
  assign admit = admit_reg;

  // CREDIT CHECK
  // admit_ok_reg is read in the cycle before an admission, so the check made
  // here covers an admission two cycles on. adm_len_max bounds the window of
  // any admission that close, including one that takes a commit written in
  // between. An admission in this cycle is not yet charged in credit_avail,
  // and no other can follow it within a segment, so it simply clears the flag.
  wire [`BCEQ_LEN_W-1:0] need_beats = adm_len_max >> LANE_SHIFT;
  wire [   CREDIT_W-1:0] credit_need;

  generate
    if (CREDIT_W > `BCEQ_LEN_W) begin : g_need_wide
      assign credit_need = {{(CREDIT_W - `BCEQ_LEN_W) {1'b0}}, need_beats};
    end else begin : g_need_narrow
      assign credit_need = need_beats[CREDIT_W-1:0];
    end
  endgenerate

  assign admit_ok_next = !admit_reg && (credit_avail >= credit_need);

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_ok_reg <= 1'b0;
    end else begin
      admit_ok_reg <= admit_ok_next;
    end
  end

  assign credit_take  = admit_reg;
  assign credit_beats = adm_len >> LANE_SHIFT;

  // SEGMENT CONTEXT
  // Taken in the admission cycle, the one in which bceq_regs applies its
  // pending set and bank swap.
  reg [ `BCEQ_CTRL_W-1:0] seg_ctrl_reg;
  reg [`BCEQ_START_W-1:0] seg_start_reg;
  reg [  `BCEQ_LEN_W-1:0] seg_len_reg;
  reg                     seg_bank_reg;
  reg                     seg_bank_valid_reg;
  reg [`BCEQ_GUARD_W-1:0] seg_guard_reg;
  reg                     seg_load_reg;
  reg [  `BCEQ_SEQ_W-1:0] seg_seq_reg;
  reg [  `BCEQ_SEQ_W-1:0] seq_reg;
  reg                     desc_load_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg       <= {`BCEQ_SEQ_W{1'b0}};
      desc_load_reg <= 1'b0;
    end else begin
      desc_load_reg <= admit_reg;
      if (admit_reg) begin
        seq_reg <= seq_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (admit_reg) begin
      seg_ctrl_reg       <= adm_ctrl;
      seg_start_reg      <= adm_start;
      seg_len_reg        <= adm_len;
      seg_bank_reg       <= adm_bank;
      seg_bank_valid_reg <= adm_bank_valid;
      seg_guard_reg      <= adm_guard;
      seg_load_reg       <= adm_load;
      seg_seq_reg        <= seq_reg;
    end
  end

  // WINDOW LEGALITY
  // 2s - 5 >= G and 2 (s + W - 1) + 5 <= 2,047 - G, against the guard of the
  // segment's own bank
  wire [ SUM_W-1:0] start2 = {{(SUM_W - `BCEQ_START_W - 1) {1'b0}}, seg_start_reg, 1'b0};
  wire [ SUM_W-1:0] len2 = {{(SUM_W - `BCEQ_LEN_W - 1) {1'b0}}, seg_len_reg, 1'b0};
  wire [ SUM_W-1:0] guard = {{(SUM_W - `BCEQ_GUARD_W) {1'b0}}, seg_guard_reg};
  wire [ SUM_W-1:0] head_need = guard + EDGE_TAPS;
  wire [ SUM_W-1:0] tail_used = start2 + len2 + guard + TAIL_TAPS;
  wire              legal = (start2 >= head_need) && (tail_used <= LAST_SAMPLE);

  // INPUT BEAT PIPELINE
  // Three stages, so that the descriptor, loaded from the context one cycle
  // after the admission, is in place for the segment's first beat.
  reg               in_valid_reg;
  reg               in_last_reg;
  reg               in_pad_reg;
  reg  [BEAT_W-1:0] in_data_reg;
  reg               mid_valid_reg;
  reg               mid_last_reg;
  reg               mid_pad_reg;
  reg  [BEAT_W-1:0] mid_data_reg;
  reg               beat_valid_reg;
  reg               beat_last_reg;
  reg  [BEAT_W-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      mid_valid_reg  <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      in_valid_reg   <= seg_beat;
      mid_valid_reg  <= in_valid_reg;
      beat_valid_reg <= mid_valid_reg;
    end
  end

  // A pad beat is zero, a released start beat comes from the hold, and every
  // other beat from the port.
  always @(posedge clk) begin
    if (seg_beat) begin
      in_last_reg <= seg_last;
      in_pad_reg  <= pad_reg;
      in_data_reg <= pad_reg ? {BEAT_W{1'b0}} : (hold_valid_reg ? hold_data_reg : s_axis_tdata);
    end
    if (in_valid_reg) begin
      mid_last_reg <= in_last_reg;
      mid_pad_reg  <= in_pad_reg;
      mid_data_reg <= in_data_reg;
    end
    if (mid_valid_reg) begin
      beat_last_reg <= mid_last_reg;
      beat_data_reg <= mid_data_reg;
    end
  end

  // DESCRIPTOR
  // Loaded once per segment, one cycle after its admission, which is after
  // the previous segment's last beat has left. ABORTED is set by the first
  // pad beat, so it is final on the last beat of a cut segment.
  reg [`BCEQ_DESC_W-1:0] desc_reg;

  always @(posedge clk) begin
    if (desc_load_reg) begin
      desc_reg[`BCEQ_D_SEQ]        <= seg_seq_reg;
      desc_reg[`BCEQ_D_BANK]       <= seg_bank_reg;
      desc_reg[`BCEQ_D_BANK_VALID] <= seg_bank_valid_reg;
      desc_reg[`BCEQ_D_CD_EN]      <= seg_ctrl_reg[`BCEQ_CTRL_CD_EN];
      desc_reg[`BCEQ_D_EQ_EN]      <= seg_ctrl_reg[`BCEQ_CTRL_EQ_EN];
      desc_reg[`BCEQ_D_RDE]        <= seg_ctrl_reg[`BCEQ_CTRL_RDE];
      desc_reg[`BCEQ_D_FREEZE]     <= seg_ctrl_reg[`BCEQ_CTRL_FREEZE];
      desc_reg[`BCEQ_D_STEP_CMA]   <= seg_ctrl_reg[`BCEQ_CTRL_STEP_CMA];
      desc_reg[`BCEQ_D_STEP_RDE]   <= seg_ctrl_reg[`BCEQ_CTRL_STEP_RDE];
      desc_reg[`BCEQ_D_START]      <= seg_start_reg;
      desc_reg[`BCEQ_D_LEN]        <= seg_len_reg;
      desc_reg[`BCEQ_D_LOAD_TAPS]  <= seg_load_reg;
      desc_reg[`BCEQ_D_ILLEGAL]    <= !legal;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_reg[`BCEQ_D_ABORTED] <= 1'b0;
    end else if (desc_load_reg) begin
      desc_reg[`BCEQ_D_ABORTED] <= 1'b0;
    end else if (mid_valid_reg && mid_pad_reg) begin
      desc_reg[`BCEQ_D_ABORTED] <= 1'b1;
    end
  end

  assign fft_in_valid = beat_valid_reg;
  assign fft_in_data  = beat_data_reg;
  assign fft_in_last  = beat_valid_reg && beat_last_reg;
  assign fft_in_desc  = desc_reg;

  // EVENTS
  reg aborted_reg;
  reg orphan_reg;
  reg illegal_reg;
  reg bank_invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg      <= 1'b0;
      orphan_reg       <= 1'b0;
      illegal_reg      <= 1'b0;
      bank_invalid_reg <= 1'b0;
    end else begin
      aborted_reg      <= cut_beat;
      orphan_reg       <= orphan_beat;
      illegal_reg      <= desc_load_reg && !legal;
      bank_invalid_reg <= admit_reg && !adm_bank_valid;
    end
  end

  assign ev_aborted      = aborted_reg;
  assign ev_orphan       = orphan_reg;
  assign ev_illegal      = illegal_reg;
  assign ev_bank_invalid = bank_invalid_reg;

endmodule
