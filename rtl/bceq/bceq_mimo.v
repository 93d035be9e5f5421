// 2x2 butterfly equalizer over the window's sample span
`include "bceq_defines.vh"

module bceq_mimo #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // SAMPLE SPAN
    input wire                           eq_in_valid,
    input wire [LANES*4*2*`BCEQ_X_W-1:0] eq_in_data,
    input wire                           eq_in_first,
    input wire                           eq_in_last,
    input wire [       `BCEQ_DESC_W-1:0] eq_in_desc,

    // TAPS
    input wire [`BCEQ_TAPF_BUS_W-1:0] taps_filter,

    // TO ADAPTATION
    output wire err_valid,
    output wire [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] err_y,
    output wire [2*(2*LANES+`BCEQ_TAPS-2)*2*`BCEQ_X_W-1:0] err_x,
    output wire err_first,
    output wire err_last,
    output wire [`BCEQ_DESC_W-1:0] err_desc,
    output wire err_open,  // span start
    output wire [`BCEQ_DESC_W-1:0] err_open_desc,
    output wire err_close,  // last beat took its taps

    // TO OUTPUT FIFO
    output wire                                  out_in_valid,
    output wire [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] out_in_data,
    output wire                                  out_in_last
);

  localparam integer XW = `BCEQ_X_W;
  localparam integer SW = 2 * XW;  // complex sample
  localparam integer BEAT_SAMPLES = 2 * LANES;  // per polarization
  localparam integer WIN_N = 2 * LANES + `BCEQ_TAPS - 2;  // samples one beat of symbols reads
  localparam integer WIN_W = 2 * WIN_N * SW;
  localparam integer SPAN_BEATS = (2 * LANES + 9) / (2 * LANES);  // beats before the first window beat
  localparam integer SPAN_N = (SPAN_BEATS + 1) * BEAT_SAMPLES;
  localparam integer HIST_W = SPAN_BEATS * BEAT_SAMPLES * SW;
  localparam integer INDEX_W = $clog2(SPAN_BEATS + 2);
  localparam [INDEX_W-1:0] FIRST_INDEX = SPAN_BEATS[INDEX_W-1:0];  // span beat of the window's first beat
  localparam [INDEX_W-1:0] LAST_INDEX = FIRST_INDEX + 1'b1;
  localparam integer ENTRY_W = XW + 2 * (XW + 1);
  localparam integer PRODUCTS = 2 * `BCEQ_TAPS;
  localparam integer FIR_LATENCY = 7;  // taps and samples to symbol
  localparam integer TAPF_W = `BCEQ_TAPF_W;
  localparam integer YS_W = `BCEQ_OUT_SAMPLE_W;

  // INPUT REGISTER
  reg                     in_valid_reg;
  reg                     in_first_reg;
  reg                     in_last_reg;
  reg  [`BCEQ_DESC_W-1:0] in_desc_reg;
  reg  [  LANES*4*SW-1:0] in_data_reg;
  reg  [     INDEX_W-1:0] in_index_reg;  // span beat, saturating at SPAN_BEATS + 1
  wire [     INDEX_W-1:0] in_index_next;

  assign in_index_next = eq_in_first ? {INDEX_W{1'b0}} :
      (in_index_reg == LAST_INDEX) ? in_index_reg : in_index_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_index_reg <= {INDEX_W{1'b0}};
    end else begin
      in_valid_reg <= eq_in_valid;
      if (eq_in_valid) begin
        in_index_reg <= in_index_next;
      end
    end
  end

  always @(posedge clk) begin
    in_first_reg <= eq_in_first;
    in_last_reg  <= eq_in_last;
    in_desc_reg  <= eq_in_desc;
    in_data_reg  <= eq_in_data;
  end

  // SPAN HISTORY AND WINDOW SELECT
  // Window sample 0 is sample 2(s + n0) - 5 of the beat's first symbol n0. Its
  // place in the oldest held beat is (2s - 5) mod 2 LANES for every beat.
  wire [               31:0] twice_start = {21'd0, in_desc_reg[`BCEQ_D_START], 1'b0};
  wire [               31:0] offset = (twice_start - 32'd5) & (2 * LANES - 1);
  wire [          WIN_W-1:0] window;
  wire [2*WIN_N*ENTRY_W-1:0] operands;

  genvar pol;
  genvar sample;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      reg  [   HIST_W-1:0] hist_reg;  // oldest sample lowest
      wire [SPAN_N*SW-1:0] span = {in_data_reg[pol*BEAT_SAMPLES*SW+:BEAT_SAMPLES*SW], hist_reg};

      always @(posedge clk) begin
        if (in_valid_reg) begin
          hist_reg <= span[SPAN_N*SW-1:BEAT_SAMPLES*SW];
        end
      end

      for (sample = 0; sample < WIN_N; sample = sample + 1) begin : g_sample
        wire [SW-1:0] chosen = span[SW*(offset+sample)+:SW];
        wire signed [XW-1:0] x_re = chosen[0+:XW];
        wire signed [XW-1:0] x_im = chosen[XW+:XW];
        wire signed [XW:0] x_sum = {x_re[XW-1], x_re} + {x_im[XW-1], x_im};
        wire signed [XW:0] x_dif = {x_im[XW-1], x_im} - {x_re[XW-1], x_re};

        assign window[SW*(pol*WIN_N+sample)+:SW] = chosen;
        assign operands[ENTRY_W*(pol*WIN_N+sample)+:ENTRY_W] = {x_dif, x_sum, x_re};
      end
    end
  endgenerate

  // WINDOW STAGE
  reg                       win_valid_reg;
  reg                       win_first_reg;
  reg                       win_last_reg;
  reg [   `BCEQ_DESC_W-1:0] win_desc_reg;
  reg [          WIN_W-1:0] win_x_reg;
  reg [2*WIN_N*ENTRY_W-1:0] win_operands_reg;
  reg                       spike_reg;  // EQ_EN clear, filter with the centre spike
  reg                       open_reg;
  reg [   `BCEQ_DESC_W-1:0] open_desc_reg;
  reg                       close_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid_reg <= 1'b0;
      open_reg      <= 1'b0;
      close_reg     <= 1'b0;
    end else begin
      win_valid_reg <= in_valid_reg && (in_index_reg >= FIRST_INDEX);
      open_reg      <= in_valid_reg && in_first_reg;
      close_reg     <= win_valid_reg && win_last_reg;
    end
  end

  always @(posedge clk) begin
    win_first_reg    <= in_index_reg == FIRST_INDEX;
    win_last_reg     <= in_last_reg;
    win_desc_reg     <= in_desc_reg;
    win_x_reg        <= window;
    win_operands_reg <= operands;
    spike_reg        <= !in_desc_reg[`BCEQ_D_EQ_EN];
    open_desc_reg    <= in_desc_reg;
  end

  // TAP SELECT
  // With EQ_EN clear the filter runs on the centre spike, which gives
  // sat_10(x) at the centre sample exactly.
  localparam integer ONE_BIT = `BCEQ_ACC_SHIFT;  // 1.0 in a filter tap
  localparam integer XX_CENTRE = 2 * `BCEQ_CENTRE;  // word of h_XX centre I
  localparam integer YY_CENTRE = 3 * 2 * `BCEQ_TAPS + 2 * `BCEQ_CENTRE;
  localparam [`BCEQ_TAPF_BUS_W-1:0] SPIKE =
      ({{(`BCEQ_TAPF_BUS_W - 1) {1'b0}}, 1'b1} << (TAPF_W * XX_CENTRE + ONE_BIT)) |
      ({{(`BCEQ_TAPF_BUS_W - 1) {1'b0}}, 1'b1} << (TAPF_W * YY_CENTRE + ONE_BIT));
  wire [`BCEQ_TAPF_BUS_W-1:0] taps = spike_reg ? SPIKE : taps_filter;

  // FILTERS
  wire [LANES*2*YS_W-1:0] symbols;

  genvar lane;
  genvar out_pol;
  genvar in_pol;
  genvar tap;
  generate
    for (out_pol = 0; out_pol < 2; out_pol = out_pol + 1) begin : g_out_pol
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [PRODUCTS*ENTRY_W-1:0] samples;

        for (in_pol = 0; in_pol < 2; in_pol = in_pol + 1) begin : g_in_pol
          for (tap = 0; tap < `BCEQ_TAPS; tap = tap + 1) begin : g_tap
            assign samples[ENTRY_W*(in_pol*`BCEQ_TAPS+tap)+:ENTRY_W] =
                win_operands_reg[ENTRY_W*(in_pol*WIN_N+2*lane+`BCEQ_TAPS-1-tap)+:ENTRY_W];
          end
        end

        bceq_mimo_fir #(
            .PRODUCTS(PRODUCTS)
        ) u_fir (
            .clk    (clk),
            .taps   (taps[2*TAPF_W*PRODUCTS*out_pol+:2*TAPF_W*PRODUCTS]),
            .samples(samples),
            .symbol (symbols[YS_W*(out_pol*LANES+lane)+:YS_W])
        );
      end
    end
  endgenerate

  // BEAT CONTROL AND SAMPLES ALONG THE FILTER
  reg [ FIR_LATENCY-1:0] pipe_valid_reg;
  reg [ FIR_LATENCY-1:0] pipe_first_reg;
  reg [ FIR_LATENCY-1:0] pipe_last_reg;
  reg [`BCEQ_DESC_W-1:0] pipe_desc_reg  [0:FIR_LATENCY-1];
  reg [       WIN_W-1:0] pipe_x_reg     [0:FIR_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {FIR_LATENCY{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[FIR_LATENCY-2:0], win_valid_reg};
    end
  end

  integer stage;
  always @(posedge clk) begin
    pipe_first_reg   <= {pipe_first_reg[FIR_LATENCY-2:0], win_first_reg};
    pipe_last_reg    <= {pipe_last_reg[FIR_LATENCY-2:0], win_last_reg};
    pipe_desc_reg[0] <= win_desc_reg;
    pipe_x_reg[0]    <= win_x_reg;
    for (stage = 1; stage < FIR_LATENCY; stage = stage + 1) begin
      pipe_desc_reg[stage] <= pipe_desc_reg[stage-1];
      pipe_x_reg[stage]    <= pipe_x_reg[stage-1];
    end
  end

  // OUTPUTS
  assign err_valid     = pipe_valid_reg[FIR_LATENCY-1];
  assign err_y         = symbols;
  assign err_x         = pipe_x_reg[FIR_LATENCY-1];
  assign err_first     = pipe_first_reg[FIR_LATENCY-1];
  assign err_last      = pipe_last_reg[FIR_LATENCY-1];
  assign err_desc      = pipe_desc_reg[FIR_LATENCY-1];
  assign err_open      = open_reg;
  assign err_open_desc = open_desc_reg;
  assign err_close     = close_reg;

  assign out_in_valid  = pipe_valid_reg[FIR_LATENCY-1];
  assign out_in_data   = symbols;
  assign out_in_last   = pipe_last_reg[FIR_LATENCY-1];

endmodule
