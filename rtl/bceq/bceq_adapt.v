// Equalizer error, delayed block LMS tap update, tap load and snapshot
`include "bceq_defines.vh"

module bceq_adapt #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // FROM THE FILTER
    input wire                                            err_valid,
    input wire [          LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] err_y,
    input wire [2*(2*LANES+`BCEQ_TAPS-2)*2*`BCEQ_X_W-1:0] err_x,
    input wire                                            err_first,
    input wire                                            err_last,
    input wire [                        `BCEQ_DESC_W-1:0] err_desc,
    input wire                                            err_open,
    // the opening segment's LOAD_TAPS and sequence number are the fields read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                        `BCEQ_DESC_W-1:0] err_open_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                                            err_close,

    output wire [`BCEQ_TAPF_BUS_W-1:0] taps_filter,

    // BANKED RING TABLES
    input wire [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_radius,
    input wire [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_threshold,
    input wire [    2*`BCEQ_RING_COUNT_W-1:0] ring_count,
    input wire [            2*`BCEQ_R2_W-1:0] cma_radius,

    // STAGED TAPS, SNAPSHOT AND EVENTS
    input  wire                        stg_we,
    input  wire [`BCEQ_TAP_WORD_W-1:0] stg_addr,
    input  wire [     `BCEQ_TAP_W-1:0] stg_wdata,
    input  wire                        tap_rd_snapshot,
    input  wire [`BCEQ_TAP_WORD_W-1:0] tap_rd_addr,
    output wire [     `BCEQ_TAP_W-1:0] tap_rd_data,
    input  wire                        snap_req,
    output wire                        snap_done,
    output wire                        load_done,
    output wire                        seg_done,
    output wire                        seg_done_bank,
    output wire [    `BCEQ_EPOW_W-1:0] seg_epow,
    output wire                        tap_saturated,
    output wire [     `BCEQ_SEQ_W-1:0] event_seq
);

  localparam integer LOG2_LANES = $clog2(LANES);
  localparam integer DELAY = `BCEQ_LMS_DELAY;
  localparam integer XW = `BCEQ_X_W;
  localparam integer SW = 2 * XW;
  localparam integer WIN_N = 2 * LANES + `BCEQ_TAPS - 2;
  localparam integer WIN_W = 2 * WIN_N * SW;
  localparam integer YS_W = `BCEQ_OUT_SAMPLE_W;
  localparam integer Y_BEAT_W = LANES * 2 * YS_W;
  localparam integer EW = `BCEQ_ERR_W;
  localparam integer E_BEAT_W = LANES * 2 * 2 * EW;
  localparam integer ENTRY_W = (XW + 1) + 2 * (XW + 2);
  localparam integer TW = `BCEQ_TAP_W;
  localparam integer WORDS = `BCEQ_TAP_WORDS;
  localparam integer R2_W = `BCEQ_R2_W;
  localparam integer RINGS = `BCEQ_RINGS;
  localparam integer TABLE_W = RINGS * R2_W;
  localparam integer COUNT_W = `BCEQ_RING_COUNT_W;
  localparam integer DW = `BCEQ_DESC_W;
  localparam [`BCEQ_RING_COUNT_W-1:0] ONE_RING = 1;
  localparam [`BCEQ_LEN_W+1:0] DELAY_BEATS = `BCEQ_LMS_DELAY;
  localparam [`BCEQ_TAP_WORD_W-1:0] WORD_COUNT = `BCEQ_TAP_WORDS;

  // LOOP LATENCY
  // Edges from the filter taking its taps for a beat to that beat's update
  // landing in the state. The beat D later must be the first to see it, so
  // the whole loop is D - 1 edges and the input is padded to make it so.
  localparam integer FILTER_LATENCY = 6;  // taps taken to err beat, in bceq_mimo
  localparam integer ERROR_LATENCY = 6;  // err beat to e
  localparam integer TAP_LATENCY = 5 + LOG2_LANES;  // e to state
  localparam integer PAD = DELAY - 1 - FILTER_LATENCY - ERROR_LATENCY - TAP_LATENCY;
  localparam integer GRADIENT_STAGE = ERROR_LATENCY + 3 + LOG2_LANES;  // after the input pad
  localparam integer UPDATE_STAGE = GRADIENT_STAGE + 1;
  localparam integer POWER_STAGE = ERROR_LATENCY + 4;
  localparam integer STAGES = UPDATE_STAGE + 1;

  // INPUT PAD
  wire                pad_valid;
  wire                pad_first;
  wire                pad_last;
  wire [      DW-1:0] pad_desc;
  wire [Y_BEAT_W-1:0] pad_y;
  wire [   WIN_W-1:0] pad_x;

  generate
    if (PAD > 0) begin : g_pad
      reg                    valid_reg[0:PAD-1];
      reg                    first_reg[0:PAD-1];
      reg                    last_reg [0:PAD-1];
      reg     [      DW-1:0] desc_reg [0:PAD-1];
      reg     [Y_BEAT_W-1:0] y_reg    [0:PAD-1];
      reg     [   WIN_W-1:0] x_reg    [0:PAD-1];
      integer                stage;

      always @(posedge clk) begin
        for (stage = 0; stage < PAD; stage = stage + 1) begin
          if (!rst_n) begin
            valid_reg[stage] <= 1'b0;
          end else begin
            valid_reg[stage] <= stage == 0 ? err_valid : valid_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin
        first_reg[0] <= err_first;
        last_reg[0]  <= err_last;
        desc_reg[0]  <= err_desc;
        y_reg[0]     <= err_y;
        x_reg[0]     <= err_x;
        for (stage = 1; stage < PAD; stage = stage + 1) begin
          first_reg[stage] <= first_reg[stage-1];
          last_reg[stage]  <= last_reg[stage-1];
          desc_reg[stage]  <= desc_reg[stage-1];
          y_reg[stage]    <= y_reg[stage-1];
          x_reg[stage]    <= x_reg[stage-1];
        end
      end

      assign pad_valid = valid_reg[PAD-1];
      assign pad_first = first_reg[PAD-1];
      assign pad_last  = last_reg[PAD-1];
      assign pad_desc  = desc_reg[PAD-1];
      assign pad_y     = y_reg[PAD-1];
      assign pad_x     = x_reg[PAD-1];
    end else begin : g_no_pad
      assign pad_valid = err_valid;
      assign pad_first = err_first;
      assign pad_last  = err_last;
      assign pad_desc  = err_desc;
      assign pad_y     = err_y;
      assign pad_x     = err_x;
    end
  endgenerate

  // BEAT CONTROL
  // A beat's update lands only when the segment adapts and the beat D later
  // is still inside the window.
  reg [`BCEQ_LEN_W-1:0] beat_index_reg;
  wire [`BCEQ_LEN_W-1:0] beat_index = pad_first ? {`BCEQ_LEN_W{1'b0}} : beat_index_reg + 1'b1;
  wire [`BCEQ_LEN_W-1:0] window_beats = pad_desc[`BCEQ_D_LEN] >> LOG2_LANES;
  wire adapting = pad_desc[`BCEQ_D_EQ_EN] && !pad_desc[`BCEQ_D_FREEZE] &&
      pad_desc[`BCEQ_D_BANK_VALID] && !pad_desc[`BCEQ_D_ILLEGAL] && !pad_desc[`BCEQ_D_ABORTED];
  wire [`BCEQ_LEN_W+1:0] landing_beat = {2'b00, beat_index} + DELAY_BEATS;
  wire kept = landing_beat < {2'b00, window_beats};

  reg [STAGES:1] ctl_valid_reg;
  reg [STAGES:1] ctl_first_reg;
  reg [STAGES:1] ctl_last_reg;
  reg [STAGES:1] ctl_update_reg;
  reg [DW-1:0] ctl_desc_reg[1:STAGES];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_valid_reg  <= {STAGES{1'b0}};
      ctl_update_reg <= {STAGES{1'b0}};
      beat_index_reg <= {`BCEQ_LEN_W{1'b0}};
    end else begin
      ctl_valid_reg  <= {ctl_valid_reg[STAGES-1:1], pad_valid};
      ctl_update_reg <= {ctl_update_reg[STAGES-1:1], pad_valid && adapting && kept};
      if (pad_valid) begin
        beat_index_reg <= beat_index;
      end
    end
  end

  integer stage;
  always @(posedge clk) begin
    ctl_first_reg   <= {ctl_first_reg[STAGES-1:1], pad_first};
    ctl_last_reg    <= {ctl_last_reg[STAGES-1:1], pad_last};
    ctl_desc_reg[1] <= pad_desc;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      ctl_desc_reg[stage] <= ctl_desc_reg[stage-1];
    end
  end

  // RING TABLES OF EACH STAGE'S BANK
  // The bank a segment is tagged with is never written while the segment is
  // in flight, so the tables are read straight from the register file.
  wire bank_1 = ctl_desc_reg[1][`BCEQ_D_BANK];
  wire bank_2 = ctl_desc_reg[2][`BCEQ_D_BANK];
  wire [TABLE_W-1:0] thresholds = ring_threshold[TABLE_W*bank_1+:TABLE_W];
  wire [TABLE_W-1:0] radii = ring_radius[TABLE_W*bank_2+:TABLE_W];
  wire [COUNT_W-1:0] count_1 = ring_count[COUNT_W*bank_1+:COUNT_W];
  wire [COUNT_W-1:0] count_2 = ring_count[COUNT_W*bank_2+:COUNT_W];
  wire [COUNT_W-1:0] rings_1 = count_1 == {COUNT_W{1'b0}} ? ONE_RING : count_1;
  wire [COUNT_W-1:0] rings_2 = count_2 == {COUNT_W{1'b0}} ? ONE_RING : count_2;
  wire [COUNT_W-1:0] last_index = rings_2 - ONE_RING;
  wire [RINGS-1:0] ring_enable = ~({RINGS{1'b1}} << rings_1);
  wire [RINGS-1:0] last_ring = {{(RINGS - 1) {1'b0}}, 1'b1} << last_index;

  // ERRORS
  wire [E_BEAT_W-1:0] errors;

  genvar symbol;
  generate
    for (symbol = 0; symbol < 2 * LANES; symbol = symbol + 1) begin : g_error
      bceq_adapt_error u_error (
          .clk        (clk),
          .symbol     (pad_y[YS_W*symbol+:YS_W]),
          .thresholds (thresholds),
          .ring_enable(ring_enable),
          .radii      (radii),
          .last_ring  (last_ring),
          .cma_radius (cma_radius[R2_W*bank_2+:R2_W]),
          .rde        (ctl_desc_reg[2][`BCEQ_D_RDE]),
          .error      (errors[2*EW*symbol+:2*EW])
      );
    end
  endgenerate

  // SAMPLES FOR THE GRADIENT
  // Held until the errors of the same beat are out, then turned into the
  // operands of a product by conj(x).
  reg [WIN_W-1:0] x_delay_reg[1:ERROR_LATENCY-1];

  always @(posedge clk) begin
    x_delay_reg[1] <= pad_x;
    for (stage = 2; stage < ERROR_LATENCY; stage = stage + 1) begin
      x_delay_reg[stage] <= x_delay_reg[stage-1];
    end
  end

  reg [2*WIN_N*ENTRY_W-1:0] conj_reg;

  genvar sample;
  generate
    for (sample = 0; sample < 2 * WIN_N; sample = sample + 1) begin : g_conj
      wire signed [XW-1:0] x_re = x_delay_reg[ERROR_LATENCY-1][SW*sample+:XW];
      wire signed [XW-1:0] x_im = x_delay_reg[ERROR_LATENCY-1][SW*sample+XW+:XW];
      wire signed [XW+1:0] x_re_wide = {{2{x_re[XW-1]}}, x_re};
      wire signed [XW+1:0] x_im_wide = {{2{x_im[XW-1]}}, x_im};

      always @(posedge clk) begin
        conj_reg[ENTRY_W*sample+:ENTRY_W] <= {
          -x_re_wide - x_im_wide, x_re_wide - x_im_wide, x_re_wide[XW:0]
        };
      end
    end
  endgenerate

  // UPDATE ROUNDING CONTROL
  wire step_rde = ctl_desc_reg[GRADIENT_STAGE-1][`BCEQ_D_RDE];
  wire [`BCEQ_STEP_W-1:0] step = step_rde ? ctl_desc_reg[GRADIENT_STAGE-1][`BCEQ_D_STEP_RDE] :
      ctl_desc_reg[GRADIENT_STAGE-1][`BCEQ_D_STEP_CMA];
  reg [`BCEQ_STEP_W-1:0] step_reg;
  reg [32:0] half_bit_reg;
  reg [32:0] below_half_reg;

  always @(posedge clk) begin
    step_reg <= step;
    if (step == {`BCEQ_STEP_W{1'b0}}) begin
      half_bit_reg   <= 33'd0;
      below_half_reg <= 33'd0;
    end else begin
      half_bit_reg   <= 33'd1 << (step - 1'b1);
      below_half_reg <= (33'd1 << (step - 1'b1)) - 1'b1;
    end
  end

  // TAPS
  wire [WORDS*TW-1:0] state;
  reg  [WORDS*TW-1:0] staged;
  wire [ WORDS/2-1:0] saturated;
  wire                load = err_open && err_open_desc[`BCEQ_D_LOAD_TAPS];
  wire                update = ctl_update_reg[UPDATE_STAGE];

  genvar filter;
  genvar tap;
  genvar lane;
  generate
    for (filter = 0; filter < `BCEQ_FILTERS; filter = filter + 1) begin : g_filter
      for (tap = 0; tap < `BCEQ_TAPS; tap = tap + 1) begin : g_tap
        localparam integer WORD = 2 * (`BCEQ_TAPS * filter + tap);
        localparam integer OUT_POL = filter / 2;
        localparam integer IN_POL = filter % 2;
        localparam integer RESET_RE =
            (filter == 0 || filter == 3) && tap == `BCEQ_CENTRE ? `BCEQ_TAP_ONE : 0;
        wire [LANES*ENTRY_W-1:0] samples;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          assign samples[ENTRY_W*lane+:ENTRY_W] =
              conj_reg[ENTRY_W*(IN_POL*WIN_N+2*lane+`BCEQ_TAPS-1-tap)+:ENTRY_W];
        end

        bceq_adapt_tap #(
            .LANES   (LANES),
            .RESET_RE(RESET_RE)
        ) u_tap (
            .clk       (clk),
            .rst_n     (rst_n),
            .error     (errors[2*EW*LANES*OUT_POL+:2*EW*LANES]),
            .samples   (samples),
            .step      (step_reg),
            .half_bit  (half_bit_reg),
            .below_half(below_half_reg),
            .update    (update),
            .load      (load),
            .load_value(staged[TW*WORD+:2*TW]),
            .state     (state[TW*WORD+:2*TW]),
            .saturated (saturated[WORD/2])
        );
      end
    end
  endgenerate

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_filter_tap
      assign taps_filter[`BCEQ_TAPF_W*word+:`BCEQ_TAPF_W] =
          state[TW*word+`BCEQ_TAPF_SHIFT+:`BCEQ_TAPF_W];
    end
  endgenerate

  reg tap_saturated_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_saturated_reg <= 1'b0;
    end else begin
      tap_saturated_reg <= |saturated;
    end
  end

  // ERROR POWER
  wire                    power_done;
  wire [`BCEQ_EPOW_W-1:0] power;

  bceq_adapt_power #(
      .LANES(LANES)
  ) u_power (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (ctl_valid_reg[ERROR_LATENCY]),
      .first (ctl_first_reg[ERROR_LATENCY]),
      .last  (ctl_last_reg[ERROR_LATENCY]),
      .errors(errors),
      .done  (power_done),
      .power (power)
  );

  // STAGED SET AND SNAPSHOT
  reg [WORDS*TW-1:0] snapshot;
  reg [      TW-1:0] tap_rd_data_reg;

  always @(posedge clk) begin
    if (stg_we && stg_addr < WORD_COUNT) begin
      staged[TW*stg_addr+:TW] <= stg_wdata;
    end
    if (tap_rd_addr >= WORD_COUNT) begin
      tap_rd_data_reg <= {TW{1'b0}};
    end else if (tap_rd_snapshot) begin
      tap_rd_data_reg <= snapshot[TW*tap_rd_addr+:TW];
    end else begin
      tap_rd_data_reg <= staged[TW*tap_rd_addr+:TW];
    end
  end

  // WINDOW BOUNDARIES
  // A load lands in the edge after the span opens, at least two beats before
  // the window's first beat takes its taps. The closing window's last update
  // landed before its last beat, and no load of the next segment can land
  // before the edge that takes the snapshot.
  reg                    snap_pending_reg;
  reg  [`BCEQ_SEQ_W-1:0] window_seq_reg;
  wire                   take_snapshot = err_close && snap_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_pending_reg <= 1'b0;
    end else if (snap_req) begin
      snap_pending_reg <= 1'b1;
    end else if (take_snapshot) begin
      snap_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_open) begin
      window_seq_reg <= err_open_desc[`BCEQ_D_SEQ];
    end
    if (take_snapshot) begin
      snapshot <= state;
    end
  end

  // EVENTS
  // Snapshot, load and window end can fall in one cycle, and they share
  // event_seq, so they leave one a cycle in that order of priority.
  reg                     snap_event_reg;
  reg  [ `BCEQ_SEQ_W-1:0] snap_seq_reg;
  reg                     load_event_reg;
  reg  [ `BCEQ_SEQ_W-1:0] load_seq_reg;
  reg                     seg_event_reg;
  reg  [ `BCEQ_SEQ_W-1:0] seg_seq_reg;
  reg                     seg_bank_reg;
  reg  [`BCEQ_EPOW_W-1:0] seg_power_reg;
  wire                    emit_snap = snap_event_reg;
  wire                    emit_load = load_event_reg && !snap_event_reg;
  wire                    emit_seg = seg_event_reg && !snap_event_reg && !load_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_event_reg <= 1'b0;
      load_event_reg <= 1'b0;
      seg_event_reg  <= 1'b0;
    end else begin
      snap_event_reg <= take_snapshot || (snap_event_reg && !emit_snap);
      load_event_reg <= load || (load_event_reg && !emit_load);
      seg_event_reg  <= power_done || (seg_event_reg && !emit_seg);
    end
  end

  always @(posedge clk) begin
    if (take_snapshot) begin
      snap_seq_reg <= window_seq_reg;
    end
    if (load) begin
      load_seq_reg <= err_open_desc[`BCEQ_D_SEQ];
    end
    if (power_done) begin
      seg_seq_reg   <= ctl_desc_reg[POWER_STAGE][`BCEQ_D_SEQ];
      seg_bank_reg  <= ctl_desc_reg[POWER_STAGE][`BCEQ_D_BANK];
      seg_power_reg <= power;
    end
  end

  reg                    snap_done_reg;
  reg                    load_done_reg;
  reg                    seg_done_reg;
  reg [ `BCEQ_SEQ_W-1:0] event_seq_reg;
  reg                    seg_done_bank_reg;
  reg [`BCEQ_EPOW_W-1:0] seg_epow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_done_reg <= 1'b0;
      load_done_reg <= 1'b0;
      seg_done_reg  <= 1'b0;
    end else begin
      snap_done_reg <= emit_snap;
      load_done_reg <= emit_load;
      seg_done_reg  <= emit_seg;
    end
  end

  always @(posedge clk) begin
    event_seq_reg     <= emit_snap ? snap_seq_reg : emit_load ? load_seq_reg : seg_seq_reg;
    seg_done_bank_reg <= seg_bank_reg;
    seg_epow_reg      <= seg_power_reg;
  end

  // OUTPUTS
  assign tap_rd_data   = tap_rd_data_reg;
  assign snap_done     = snap_done_reg;
  assign load_done     = load_done_reg;
  assign seg_done      = seg_done_reg;
  assign seg_done_bank = seg_done_bank_reg;
  assign seg_epow      = seg_epow_reg;
  assign tap_saturated = tap_saturated_reg;
  assign event_seq     = event_seq_reg;

endmodule
