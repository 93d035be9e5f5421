// Input framing, admission, segment descriptor and the five-slot segment store
`include "bcpr_defines.vh"

module bcpr_seg_buf #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // INPUT STREAM
    input  wire                                 s_axis_tvalid,
    output wire                                 s_axis_tready,
    input  wire [LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input  wire [            `BCPR_TUSER_W-1:0] s_axis_tuser,

    // ADMISSION
    input  wire [`BCPR_CFG_W-1:0] cfg_next,
    output wire                   admit,
    output wire [            3:0] admit_seq,

    // BEATS TO THE INTENSITY FFT
    output wire                                 fft_in_valid,
    output wire [LANES*8*`BCPR_IN_SAMPLE_W-1:0] fft_in_data,
    output wire                                 fft_in_first,
    output wire                                 fft_in_last,
    output wire [             `BCPR_DESC_W-1:0] fft_in_desc,

    // CREDITS AND THE ROTATION READ PORT
    input  wire                                     spec_release,
    input  wire                                     store_rd_en,
    input  wire [                              2:0] store_rd_slot,
    input  wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] store_rd_addr,
    output wire [    LANES*8*`BCPR_IN_SAMPLE_W-1:0] store_rd_data,
    input  wire                                     store_release,

    // EVENTS
    output wire evt_frame_short,
    output wire evt_frame_orphan,
    output wire evt_window_illegal
);

  localparam integer BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam [ADDR_W-1:0] LAST_BEAT = LAST_BEAT_INT[ADDR_W-1:0];
  localparam [2:0] STORE_SLOTS = `BCPR_STORE_SLOTS;
  localparam [2:0] LAST_STORE_SLOT = `BCPR_STORE_SLOTS - 1;
  localparam [1:0] SPEC_SLOTS = `BCPR_SPEC_SLOTS;
  localparam [1:0] LAST_SPEC_SLOT = `BCPR_SPEC_SLOTS - 1;

  // FRAMING STATE
  wire sos = s_axis_tuser[`BCPR_TU_SOS];

  reg open_reg;  // a segment has beats still to come
  reg pad_reg;  // zero beats replace the rest of a cut segment
  reg ready_reg;
  reg admit_ok_reg;  // a store slot is free and a spectrum credit is left
  reg [ADDR_W-1:0] beat_reg;  // index of the segment's next beat

  // START BEAT HOLD
  // A start beat that cuts a segment is taken here while the cut segment is
  // padded, and leaves once the padding is over and a slot and credit are free.
  reg hold_valid_reg;
  reg [BEAT_W-1:0] hold_data_reg;
  reg [7:0] hold_pindex_reg;
  reg [4:0] hold_phase_reg;

  wire accept = s_axis_tvalid && ready_reg;
  wire cut_beat = accept && sos && open_reg;
  wire direct_admit = accept && sos && !open_reg;
  wire held_admit = hold_valid_reg && !open_reg && admit_ok_reg;
  wire admit_beat = direct_admit || held_admit;
  wire body_beat = accept && !sos && open_reg;
  wire orphan_beat = accept && !sos && !open_reg;

  wire seg_beat = admit_beat || body_beat || pad_reg;
  wire [ADDR_W-1:0] seg_beat_index = open_reg ? beat_reg : {ADDR_W{1'b0}};
  wire seg_last = seg_beat && (seg_beat_index == LAST_BEAT);

  wire start_from_hold = hold_valid_reg;
  wire [BEAT_W-1:0] start_data = start_from_hold ? hold_data_reg : s_axis_tdata;
  wire [7:0] start_pindex = start_from_hold ? hold_pindex_reg : s_axis_tuser[`BCPR_TU_PINDEX];
  wire [4:0] start_phase = start_from_hold ? hold_phase_reg : s_axis_tuser[`BCPR_TU_PHASE];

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
      beat_reg       <= {ADDR_W{1'b0}};
    end else begin
      open_reg       <= open_next;
      pad_reg        <= pad_next;
      hold_valid_reg <= hold_next;
      ready_reg      <= ready_next;
      if (seg_beat) begin
        beat_reg <= seg_beat_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cut_beat) begin
      hold_data_reg   <= s_axis_tdata;
      hold_pindex_reg <= s_axis_tuser[`BCPR_TU_PINDEX];
      hold_phase_reg  <= s_axis_tuser[`BCPR_TU_PHASE];
    end
  end

  assign s_axis_tready = ready_reg;

  // SLOTS AND CREDITS
  reg  [2:0] store_used_reg;  // slots owned by the writer or the reader
  reg  [2:0] store_next_reg;  // slot of the next admission
  reg  [1:0] credit_reg;
  reg  [1:0] spec_next_reg;
  reg  [3:0] seq_reg;

  wire [2:0] store_used_next = store_used_reg + {2'd0, admit_beat} - {2'd0, store_release};
  wire [1:0] credit_next = credit_reg - {1'b0, admit_beat} + {1'b0, spec_release};

  assign admit_ok_next = (store_used_next != STORE_SLOTS) && (credit_next != 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      store_used_reg <= 3'd0;
      store_next_reg <= 3'd0;
      credit_reg <= SPEC_SLOTS;
      spec_next_reg <= 2'd0;
      seq_reg <= 4'd0;
      admit_ok_reg <= 1'b1;
    end else begin
      store_used_reg <= store_used_next;
      credit_reg <= credit_next;
      admit_ok_reg <= admit_ok_next;
      if (admit_beat) begin
        store_next_reg <= (store_next_reg == LAST_STORE_SLOT) ? 3'd0 : store_next_reg + 1'b1;
        spec_next_reg <= (spec_next_reg == LAST_SPEC_SLOT) ? 2'd0 : spec_next_reg + 1'b1;
        seq_reg <= seq_reg + 1'b1;
      end
    end
  end

  // ADMISSION HANDSHAKE
  // admit leaves from a register, one cycle after the start beat is taken, so
  // no input port reaches bcpr_regs through logic. The modes are sampled from
  // cfg_next in that same cycle, the one in which bcpr_regs applies its pending
  // set and bank swap, so a commit can never fall between the two.
  reg admit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_reg <= 1'b0;
    end else begin
      admit_reg <= admit_beat;
    end
  end

  assign admit = admit_reg;

  // SEGMENT CONTEXT
  reg [`BCPR_CFG_W-1:0] seg_cfg_reg;
  reg [            7:0] seg_pindex_reg;
  reg [            4:0] seg_phase_reg;
  reg [            3:0] seg_seq_reg;
  reg [            2:0] seg_store_reg;
  reg [            1:0] seg_spec_reg;
  reg [     BEAT_W-1:0] seg_mask_reg;

  // Inactive subcarriers are zeroed by a mask taken from NSUB at admission.
  function [BEAT_W-1:0] active_mask;
    input [1:0] nsub;
    integer lane;
    integer component;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (component = 0; component < 8; component = component + 1) begin
          active_mask[(8*lane+component)*`BCPR_IN_SAMPLE_W+:`BCPR_IN_SAMPLE_W] =
              {`BCPR_IN_SAMPLE_W{(component / 2) <= nsub}};
        end
      end
    end
  endfunction

  wire [BEAT_W-1:0] admit_mask = active_mask(cfg_next[`BCPR_C_NSUB]);

  // While no segment is open the context follows the next start beat, and its
  // start freezes it. This keeps the wide enables off the path through the
  // start beat's SOS bit.
  always @(posedge clk) begin
    if (!open_reg) begin
      seg_pindex_reg <= start_pindex;
      seg_phase_reg <= start_phase;
      seg_seq_reg <= seq_reg;
      seg_store_reg <= store_next_reg;
      seg_spec_reg <= spec_next_reg;
    end
  end

  always @(posedge clk) begin
    if (admit_reg) begin
      seg_cfg_reg  <= cfg_next;
      seg_mask_reg <= admit_mask;
    end
  end

  assign admit_seq = seg_seq_reg;

  // WINDOW LEGALITY
  reg         check_start_reg;
  wire        check_done;
  wire        legal;
  wire [10:0] first_s2;
  wire [10:0] last_s2;
  wire [10:0] first_plain;
  wire [10:0] last_plain;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_start_reg <= 1'b0;
    end else begin
      check_start_reg <= admit_reg;
    end
  end

  bcpr_window_check #(
      .LANES(LANES)
  ) u_window_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .check_start (check_start_reg),
      .s1_en       (seg_cfg_reg[`BCPR_C_S1]),
      .s2_en       (seg_cfg_reg[`BCPR_C_S2]),
      .p32         (seg_cfg_reg[`BCPR_C_P32]),
      .nd5         (seg_cfg_reg[`BCPR_C_ND5]),
      .window_start(seg_cfg_reg[`BCPR_C_START]),
      .window_len  (seg_cfg_reg[`BCPR_C_LEN]),
      .phase       (seg_phase_reg),
      .check_done  (check_done),
      .legal       (legal),
      .first_s2    (first_s2),
      .last_s2     (last_s2),
      .first_plain (first_plain),
      .last_plain  (last_plain)
  );

  // DESCRIPTOR
  // The register follows the open segment and freezes with its last beat, when
  // it is known whether the segment was cut. It changes again no earlier than
  // the cycle after the segment's last fft_in beat.
  wire aborted = pad_reg;
  wire usable = !aborted && legal && seg_cfg_reg[`BCPR_C_BANK_VALID];
  wire s1_run = seg_cfg_reg[`BCPR_C_S1] && usable;
  wire s2_run = seg_cfg_reg[`BCPR_C_S2] && usable;

  reg [`BCPR_DESC_W-1:0] desc_reg;

  always @(posedge clk) begin
    if (open_reg) begin
      desc_reg[`BCPR_D_SEQ] <= seg_seq_reg;
      desc_reg[`BCPR_D_BANK] <= seg_cfg_reg[`BCPR_C_BANK];
      desc_reg[`BCPR_D_S1] <= s1_run;
      desc_reg[`BCPR_D_S2] <= s2_run;
      desc_reg[`BCPR_D_NSUB] <= seg_cfg_reg[`BCPR_C_NSUB];
      desc_reg[`BCPR_D_P32] <= seg_cfg_reg[`BCPR_C_P32];
      desc_reg[`BCPR_D_ND5] <= seg_cfg_reg[`BCPR_C_ND5];
      desc_reg[`BCPR_D_START] <= seg_cfg_reg[`BCPR_C_START];
      desc_reg[`BCPR_D_LEN] <= seg_cfg_reg[`BCPR_C_LEN];
      desc_reg[`BCPR_D_PINDEX] <= seg_pindex_reg;
      desc_reg[`BCPR_D_PHASE] <= seg_phase_reg;
      desc_reg[`BCPR_D_ABORTED] <= aborted;
      desc_reg[`BCPR_D_ILLEGAL] <= !legal;
      desc_reg[`BCPR_D_FIRST] <= s2_run ? first_s2 : first_plain;
      desc_reg[`BCPR_D_LAST] <= s2_run ? last_s2 : last_plain;
      desc_reg[`BCPR_D_STORE_SLOT] <= seg_store_reg;
      desc_reg[`BCPR_D_SPEC_SLOT] <= seg_spec_reg;
    end
  end

  // INPUT BEAT REGISTER
  // Beats are masked one stage after they are taken. The first beat of a
  // segment is masked in the cycle of admit, with the NSUB sampled there.
  reg              in_valid_reg;
  reg              in_last_reg;
  reg [ADDR_W-1:0] in_index_reg;
  reg [       2:0] in_slot_reg;
  reg [BEAT_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= seg_beat;
      in_last_reg  <= seg_last;
    end
  end

  // A beat taken while no segment is open is either a start beat or an orphan
  // that is dropped, so the slot is chosen by the open state alone.
  wire beat_load = s_axis_tvalid || hold_valid_reg;

  always @(posedge clk) begin
    if (beat_load || pad_reg) begin
      in_index_reg <= seg_beat_index;
      in_slot_reg  <= open_reg ? seg_store_reg : store_next_reg;
      in_data_reg  <= pad_reg ? {BEAT_W{1'b0}} : start_data;
    end
  end

  // BEAT REGISTER
  reg               beat_valid_reg;
  reg               beat_first_reg;
  reg               beat_last_reg;
  reg  [ADDR_W-1:0] beat_index_reg;
  reg  [       2:0] beat_slot_reg;
  reg  [BEAT_W-1:0] beat_data_reg;

  wire [BEAT_W-1:0] beat_mask = admit_reg ? admit_mask : seg_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_first_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end else begin
      beat_valid_reg <= in_valid_reg;
      beat_first_reg <= admit_reg;
      beat_last_reg  <= in_last_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      beat_index_reg <= in_index_reg;
      beat_slot_reg  <= in_slot_reg;
      beat_data_reg  <= in_data_reg & beat_mask;
    end
  end

  assign fft_in_valid = beat_valid_reg;
  assign fft_in_data  = beat_data_reg;
  assign fft_in_first = beat_first_reg;
  assign fft_in_last  = beat_last_reg;
  assign fft_in_desc  = desc_reg;

  // STORE
  bcpr_seg_store #(
      .LANES(LANES)
  ) u_store (
      .clk    (clk),
      .wr_en  (beat_valid_reg),
      .wr_slot(beat_slot_reg),
      .wr_addr(beat_index_reg),
      .wr_data(beat_data_reg),
      .rd_en  (store_rd_en),
      .rd_slot(store_rd_slot),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data)
  );

  // EVENTS
  reg short_reg;
  reg orphan_reg;
  reg illegal_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      short_reg   <= 1'b0;
      orphan_reg  <= 1'b0;
      illegal_reg <= 1'b0;
    end else begin
      short_reg   <= cut_beat;
      orphan_reg  <= orphan_beat;
      illegal_reg <= check_done && !legal;
    end
  end

  assign evt_frame_short = short_reg;
  assign evt_frame_orphan = orphan_reg;
  assign evt_window_illegal = illegal_reg;

endmodule
