// Pilot estimates, estimate ring and y delay ahead of the Wiener bank
`include "bcpr_defines.vh"

module bcpr_pilot #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // STAGE-1 OUTPUT
    input wire                                  y_valid,
    input wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] y_data,
    input wire                                  y_first,
    input wire [                          10:0] y_index,
    input wire [              `BCPR_DESC_W-1:0] y_desc,

    // PILOT TABLE PORT
    input  wire        tbl_bank,
    input  wire        p_req,
    input  wire        p_we,
    input  wire [ 7:0] p_addr,
    input  wire [15:0] p_wdata,
    output wire        p_ack,
    output wire [15:0] p_rdata,

    output wire s2_idle,

    // ESTIMATES TO THE WIENER BANK
    output wire                                  w_valid,
    output wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] w_y,
    output wire [   LANES*8*5*2*`BCPR_EST_W-1:0] w_est,
    output wire [                   LANES*5-1:0] w_row,
    output wire [                     LANES-1:0] w_lane_en,
    output wire [                     LANES-1:0] w_pilot,
    output wire                                  w_first,
    output wire                                  w_last,
    output wire [              `BCPR_DESC_W-1:0] w_desc,

    // CAPTURE TAP
    output wire                       cap_valid,
    output wire [8*2*`BCPR_EST_W-1:0] cap_est,
    output wire [                6:0] cap_index,
    output wire [                3:0] cap_seq
);

  localparam integer COMPONENTS = `BCPR_COMPONENTS;
  localparam integer SAMPLE_W = `BCPR_OUT_SAMPLE_W;
  localparam integer PART_W = `BCPR_OUT_W;
  localparam integer SYMBOL_W = COMPONENTS * SAMPLE_W;
  localparam integer BEAT_W = LANES * SYMBOL_W;
  localparam integer EST_W = `BCPR_EST_W;
  localparam integer EST_C_W = 2 * EST_W;
  localparam integer PILOT_W = COMPONENTS * EST_C_W;
  localparam integer SLOTS = 5;
  localparam integer RING = 6;  // N_d + 1 at N_d = 5
  localparam integer ROW_W = 5;
  localparam integer FLAG_W = ROW_W + 2;  // row, pilot, in window
  localparam integer LINE_W = BEAT_W + LANES * FLAG_W;
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer LANE_W = (LANES > 1) ? LANE_SHIFT : 1;
  localparam integer MAX_DELAY = 80 / LANES;  // P = 32, N_d = 5
  localparam integer LINE_DEPTH = 1 << $clog2(MAX_DELAY + 4);
  localparam integer LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam integer LANE_MASK = LANES - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_SEND = 2'd2;

  integer                    lane;
  integer                    comp;

  // SEGMENT REGISTERS
  // Loaded with the first y beat. The next segment's y stream starts only
  // after this one's last w beat, so one set serves both ends.
  reg     [`BCPR_DESC_W-1:0] desc_reg;
  reg     [             4:0] phase_reg;
  reg                        p32_reg;
  reg                        nd5_reg;
  reg     [             7:0] pindex_reg;
  reg                        bank_reg;
  reg     [            10:0] start_reg;
  reg     [            10:0] win_last_reg;  // s + W - 1
  reg     [            10:0] last_reg;  // e
  reg     [ LINE_ADDR_W-1:0] line_delay_reg;  // y delay in beats plus 3
  reg     [ LINE_ADDR_W-1:0] line_delay;
  wire                       segment_start;

  assign segment_start = y_valid && y_first;

  // Y delay in beats plus 3, by P and N_d: (N'_d + 1) P - P/2 symbols
  localparam integer DELAY_P16_ND3_INT = 24 / LANES + 3;
  localparam integer DELAY_P16_ND5_INT = 40 / LANES + 3;
  localparam integer DELAY_P32_ND3_INT = 48 / LANES + 3;
  localparam integer DELAY_P32_ND5_INT = MAX_DELAY + 3;
  localparam [LINE_ADDR_W-1:0] DELAY_P16_ND3 = DELAY_P16_ND3_INT[LINE_ADDR_W-1:0];
  localparam [LINE_ADDR_W-1:0] DELAY_P16_ND5 = DELAY_P16_ND5_INT[LINE_ADDR_W-1:0];
  localparam [LINE_ADDR_W-1:0] DELAY_P32_ND3 = DELAY_P32_ND3_INT[LINE_ADDR_W-1:0];
  localparam [LINE_ADDR_W-1:0] DELAY_P32_ND5 = DELAY_P32_ND5_INT[LINE_ADDR_W-1:0];

  always @* begin
    case ({
      y_desc[`BCPR_D_P32], y_desc[`BCPR_D_ND5]
    })
      2'b00:   line_delay = DELAY_P16_ND3;
      2'b01:   line_delay = DELAY_P16_ND5;
      2'b10:   line_delay = DELAY_P32_ND3;
      default: line_delay = DELAY_P32_ND5;
    endcase
  end

  always @(posedge clk) begin
    if (segment_start) begin
      desc_reg       <= y_desc;
      phase_reg      <= y_desc[`BCPR_D_PHASE];
      p32_reg        <= y_desc[`BCPR_D_P32];
      nd5_reg        <= y_desc[`BCPR_D_ND5];
      pindex_reg     <= y_desc[`BCPR_D_PINDEX];
      bank_reg       <= y_desc[`BCPR_D_BANK];
      start_reg      <= y_desc[`BCPR_D_START];
      win_last_reg   <= y_desc[`BCPR_D_START] + y_desc[`BCPR_D_LEN] - 11'd1;
      last_reg       <= y_desc[`BCPR_D_LAST];
      line_delay_reg <= line_delay;
    end
  end

  // STAGE 1: INPUT REGISTERS
  reg              valid_s1_reg;
  reg [      10:0] index_s1_reg;
  reg [BEAT_W-1:0] data_s1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_s1_reg <= 1'b0;
    end else begin
      valid_s1_reg <= y_valid;
    end
  end

  always @(posedge clk) begin
    index_s1_reg <= y_index;
    data_s1_reg  <= y_data;
  end

  // STAGE 2: SYMBOL POSITIONS
  // y_index is a multiple of LANES, so OR with the lane number is the sum.
  reg                valid_s2_reg;
  reg                start_beat_s2_reg;
  reg [LANES*12-1:0] diff_s2_reg;  // k - phi per lane
  reg [   LANES-1:0] window_s2_reg;
  reg [   LANES-1:0] in_range_s2_reg;  // k <= e
  reg [  BEAT_W-1:0] data_s2_reg;
  reg [        10:0] beats_reg;
  reg [        10:0] symbol;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_s2_reg <= 1'b0;
    end else begin
      valid_s2_reg <= valid_s1_reg;
    end
  end

  reg [LANES*12-1:0] diff;
  reg [   LANES-1:0] window;
  reg [   LANES-1:0] in_range;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      symbol = index_s1_reg | lane[10:0];
      diff[12*lane+:12] = {1'b0, symbol} - {7'd0, phase_reg};
      window[lane] = (symbol >= start_reg) && (symbol <= win_last_reg);
      in_range[lane] = symbol <= last_reg;
    end
  end

  always @(posedge clk) begin
    start_beat_s2_reg <= (start_reg & ~LANE_MASK[10:0]) == index_s1_reg;
    data_s2_reg       <= data_s1_reg;
    beats_reg         <= (win_last_reg >> LANE_SHIFT) - (start_reg >> LANE_SHIFT) + 11'd1;
    diff_s2_reg       <= diff;
    window_s2_reg     <= window;
    in_range_s2_reg   <= in_range;
  end

  // STAGE 3: PILOT DETECTION AND ROWS
  reg [       LANES-1:0] pilot_pos;
  reg [       LANES-1:0] push_lane;
  reg [LANES*FLAG_W-1:0] flags;
  reg [             6:0] pilot_number;
  reg [            11:0] lane_diff;

  always @* begin
    pilot_number = 7'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_diff = diff_s2_reg[12*lane+:12];
      pilot_pos[lane] = !lane_diff[11] && (lane_diff[3:0] == 4'd0) && (!p32_reg || !lane_diff[4]);
      push_lane[lane] = pilot_pos[lane] && in_range_s2_reg[lane] && valid_s2_reg;
      flags[FLAG_W*lane+:FLAG_W] = {
        window_s2_reg[lane],
        pilot_pos[lane],
        p32_reg ? {~lane_diff[4], lane_diff[3:0]} : {1'b0, ~lane_diff[3], lane_diff[2:0]}
      };
      if (push_lane[lane]) begin
        pilot_number = p32_reg ? lane_diff[11:5] : lane_diff[10:4];
      end
    end
  end

  reg              has_pilot_s3_reg;
  reg [       6:0] number_s3_reg;
  reg [LINE_W-1:0] line_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      has_pilot_s3_reg <= 1'b0;
    end else begin
      has_pilot_s3_reg <= |push_lane;
    end
  end

  always @(posedge clk) begin
    number_s3_reg <= pilot_number;
    line_in_reg   <= {flags, data_s2_reg};
  end

  // Y DELAY
  wire [LINE_W-1:0] line_out;

  bcpr_pilot_delay #(
      .WIDTH(LINE_W),
      .DEPTH(LINE_DEPTH)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .delay   (line_delay_reg),
      .in_data (line_in_reg),
      .out_data(line_out)
  );

  // STAGES 4 AND 5: TABLE READ AND PILOT SAMPLE
  wire [        15:0] symbols;
  reg                 has_pilot_s4_reg;
  reg                 has_pilot_s5_reg;
  reg  [         6:0] number_s4_reg;
  reg  [         6:0] number_s5_reg;
  reg  [SYMBOL_W-1:0] sample_s4_reg;
  reg  [SYMBOL_W-1:0] sample_s5_reg;

  bcpr_pilot_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_bank   (bank_reg),
      .rd_entry  (pindex_reg + {1'b0, number_s3_reg}),
      .rd_symbols(symbols),
      .tbl_bank  (tbl_bank),
      .p_req     (p_req),
      .p_we      (p_we),
      .p_addr    (p_addr),
      .p_wdata   (p_wdata),
      .p_ack     (p_ack),
      .p_rdata   (p_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      has_pilot_s4_reg <= 1'b0;
      has_pilot_s5_reg <= 1'b0;
    end else begin
      has_pilot_s4_reg <= has_pilot_s3_reg;
      has_pilot_s5_reg <= has_pilot_s4_reg;
    end
  end

  wire [SYMBOL_W-1:0] pilot_sample;
  wire [   LANES-1:0] older_lanes;

  // PILOT LANE
  // The lane of a beat's pilot picks the pilot sample at stage 3 and, at
  // stage 6, the lanes before the pilot that still need the older estimates.
  // The stage-6 flag only steers the estimate select of a w beat, which never
  // comes within the pipeline depth of a reset, so it needs no reset. LANES 1
  // has a single lane and no lane before the pilot.
  generate
    if (LANES > 1) begin : g_pilot_lane
      reg     [LANE_W-1:0] pilot_lane;
      reg     [LANE_W-1:0] pilot_lane_s3_reg;
      reg     [LANE_W-1:0] pilot_lane_s4_reg;
      reg     [LANE_W-1:0] pilot_lane_s5_reg;
      reg     [LANE_W-1:0] pilot_lane_s6_reg;
      reg                  has_pilot_s6_reg;
      integer              scan;
      genvar lane_older;

      always @* begin
        pilot_lane = {LANE_W{1'b0}};
        for (scan = 0; scan < LANES; scan = scan + 1) begin
          if (push_lane[scan]) begin
            pilot_lane = scan[LANE_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        pilot_lane_s3_reg <= pilot_lane;
        pilot_lane_s4_reg <= pilot_lane_s3_reg;
        pilot_lane_s5_reg <= pilot_lane_s4_reg;
        pilot_lane_s6_reg <= pilot_lane_s5_reg;
        has_pilot_s6_reg  <= has_pilot_s5_reg;
      end

      assign pilot_sample = line_in_reg[SYMBOL_W*pilot_lane_s3_reg+:SYMBOL_W];

      for (lane_older = 0; lane_older < LANES; lane_older = lane_older + 1) begin : g_older
        if (lane_older == LANES - 1) begin : g_last
          assign older_lanes[lane_older] = 1'b0;  // no pilot after the last lane
        end else begin : g_before
          assign older_lanes[lane_older] = has_pilot_s6_reg && (lane_older < pilot_lane_s6_reg);
        end
      end
    end else begin : g_one_lane
      assign pilot_sample = line_in_reg[SYMBOL_W-1:0];
      assign older_lanes  = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    number_s4_reg <= number_s3_reg;
    number_s5_reg <= number_s4_reg;
    sample_s4_reg <= pilot_sample;
    sample_s5_reg <= sample_s4_reg;
  end

  // PRELIMINARY ESTIMATES
  // v = y conj(q) with q = (1 - 2 bI, 1 - 2 bQ). The one sum outside 13 bits,
  // 4,096 from y = (-2048, -2048), is limited to 4,095.
  reg [PILOT_W-1:0] estimate;
  reg signed [EST_W:0] y_real;
  reg signed [EST_W:0] y_imag;
  reg [EST_W:0] flip_in_phase;  // ones where bI is set
  reg [EST_W:0] flip_quadrature;  // ones where bQ is set
  reg [1:0] real_ones;
  reg [1:0] imag_ones;
  reg signed [EST_W:0] v_real;
  reg signed [EST_W:0] v_imag;

  function [EST_W-1:0] limit_est;
    input signed [EST_W:0] value;
    begin
      limit_est = (value > $signed({2'b00, {(EST_W - 1) {1'b1}}})) ? {1'b0, {(EST_W - 1) {1'b1}}} :
          value[EST_W-1:0];
    end
  endfunction

  always @* begin
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin
      y_real = {{2{sample_s5_reg[SAMPLE_W*comp+PART_W-1]}}, sample_s5_reg[SAMPLE_W*comp+:PART_W]};
      y_imag = {
        {2{sample_s5_reg[SAMPLE_W*comp+SAMPLE_W-1]}}, sample_s5_reg[SAMPLE_W*comp+PART_W+:PART_W]
      };

      // Each negation is a complement plus one. Both ones of a sum enter as a
      // two-bit third operand, which keeps the sum to a single carry chain.
      flip_in_phase = {(EST_W + 1) {symbols[2*comp]}};
      flip_quadrature = {(EST_W + 1) {symbols[2*comp+1]}};
      real_ones = {1'b0, symbols[2*comp]} + {1'b0, symbols[2*comp+1]};
      imag_ones = {1'b0, symbols[2*comp]} + {1'b0, !symbols[2*comp+1]};
      v_real = (y_real ^ flip_in_phase) + (y_imag ^ flip_quadrature) +
          {{(EST_W - 1) {1'b0}}, real_ones};
      v_imag = (y_imag ^ flip_in_phase) + (y_real ^ ~flip_quadrature) +
          {{(EST_W - 1) {1'b0}}, imag_ones};

      estimate[EST_C_W*comp+:EST_C_W] = {limit_est(v_imag), limit_est(v_real)};
    end
  end

  // ESTIMATE RING
  // Entry 0 is the latest pilot, and a push shifts the older ones down.
  reg [PILOT_W-1:0] ring_reg[0:RING-1];
  integer entry;

  always @(posedge clk) begin
    if (has_pilot_s5_reg) begin
      ring_reg[0] <= estimate;
      for (entry = 1; entry < RING; entry = entry + 1) begin
        ring_reg[entry] <= ring_reg[entry-1];
      end
    end
  end

  // CAPTURE TAP
  reg               cap_valid_reg;
  reg [PILOT_W-1:0] cap_est_reg;
  reg [        6:0] cap_index_reg;
  reg [        3:0] cap_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= has_pilot_s5_reg;
    end
  end

  always @(posedge clk) begin
    if (has_pilot_s5_reg) begin
      cap_est_reg   <= estimate;
      cap_index_reg <= number_s5_reg;
      cap_seq_reg   <= desc_reg[`BCPR_D_SEQ];
    end
  end

  assign cap_valid = cap_valid_reg;
  assign cap_est   = cap_est_reg;
  assign cap_index = cap_index_reg;
  assign cap_seq   = cap_seq_reg;

  // LANE SELECTION
  // The ring holds the pilots up to the beat now at stage 6. A lane before
  // that beat's pilot still needs the previous set, one entry further down.
  // Slot j takes entry 4 - j at N_d = 5 and 3 - j at N_d = 3.
  wire [LANES*SLOTS*PILOT_W-1:0] lane_est;
  genvar lane_index;
  genvar slot_index;
  genvar comp_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      wire older = older_lanes[lane_index];

      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
        wire [PILOT_W-1:0] wide = older ? ring_reg[5-slot_index] : ring_reg[4-slot_index];
        wire [PILOT_W-1:0] narrow;
        wire [PILOT_W-1:0] chosen = nd5_reg ? wide : narrow;

        if (slot_index == 0 || slot_index == SLOTS - 1) begin : g_outer
          assign narrow = {PILOT_W{1'b0}};
        end else begin : g_inner
          assign narrow = older ? ring_reg[4-slot_index] : ring_reg[3-slot_index];
        end

        for (comp_index = 0; comp_index < COMPONENTS; comp_index = comp_index + 1) begin : g_comp
          assign lane_est[EST_C_W*(40*lane_index+5*comp_index+slot_index)+:EST_C_W] =
              chosen[EST_C_W*comp_index+:EST_C_W];
        end
      end
    end
  endgenerate

  // W BEAT SCHEDULE
  // The beat holding s reaches stage 6 y delay plus 4 cycles after stage 2.
  reg [            1:0] state_reg;
  reg [LINE_ADDR_W-1:0] lead_reg;
  reg [           10:0] left_reg;
  reg                   emit;
  reg                   emit_first;
  reg                   emit_last;

  always @* begin
    emit       = 1'b0;
    emit_first = 1'b0;
    emit_last  = 1'b0;
    case (state_reg)
      ST_WAIT: begin
        emit       = lead_reg == {LINE_ADDR_W{1'b0}};
        emit_first = emit;
        emit_last  = emit && (beats_reg == 11'd1);
      end
      ST_SEND: begin
        emit      = 1'b1;
        emit_last = left_reg == 11'd1;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      lead_reg  <= {LINE_ADDR_W{1'b0}};
      left_reg  <= 11'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (valid_s2_reg && start_beat_s2_reg) begin
            state_reg <= ST_WAIT;
            lead_reg  <= line_delay_reg;
          end
        end
        ST_WAIT: begin
          lead_reg <= lead_reg - 1'b1;
          if (emit) begin
            state_reg <= emit_last ? ST_IDLE : ST_SEND;
            left_reg  <= beats_reg - 11'd1;
          end
        end
        ST_SEND: begin
          left_reg <= left_reg - 11'd1;
          if (emit_last) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // W OUTPUT REGISTERS
  reg                           w_valid_reg;
  reg                           w_first_reg;
  reg                           w_last_reg;
  reg [             BEAT_W-1:0] w_y_reg;
  reg [LANES*SLOTS*PILOT_W-1:0] w_est_reg;
  reg [        LANES*ROW_W-1:0] w_row_reg;
  reg [              LANES-1:0] w_lane_en_reg;
  reg [              LANES-1:0] w_pilot_reg;
  reg [       `BCPR_DESC_W-1:0] w_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_first_reg <= 1'b0;
      w_last_reg  <= 1'b0;
    end else begin
      w_valid_reg <= emit;
      w_first_reg <= emit_first;
      w_last_reg  <= emit_last;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      w_y_reg   <= line_out[BEAT_W-1:0];
      w_est_reg <= lane_est;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        w_row_reg[ROW_W*lane+:ROW_W] <= line_out[BEAT_W+FLAG_W*lane+:ROW_W];
        w_pilot_reg[lane]            <= line_out[BEAT_W+FLAG_W*lane+ROW_W];
        w_lane_en_reg[lane]          <= line_out[BEAT_W+FLAG_W*lane+ROW_W+1];
      end
    end
    if (emit_first) begin
      w_desc_reg <= desc_reg;
    end
  end

  assign w_valid   = w_valid_reg;
  assign w_first   = w_first_reg;
  assign w_last    = w_last_reg;
  assign w_y       = w_y_reg;
  assign w_est     = w_est_reg;
  assign w_row     = w_row_reg;
  assign w_lane_en = w_lane_en_reg;
  assign w_pilot   = w_pilot_reg;
  assign w_desc    = w_desc_reg;

  // STAGE-2 IDLE
  reg s2_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_idle_reg <= 1'b1;
    end else if (y_valid) begin
      s2_idle_reg <= 1'b0;
    end else if (w_valid_reg && w_last_reg) begin
      s2_idle_reg <= 1'b1;
    end
  end

  assign s2_idle = s2_idle_reg;

endmodule
