// Inverse FFTs of both polarizations and the overlap-save discard
`include "bceq_defines.vh"

module bceq_ifft #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // FILTERED BINS
    input wire                              ifft_in_valid,
    input wire [LANES*4*2*`BCEQ_IFFT_W-1:0] ifft_in_data,
    input wire                              ifft_in_last,
    input wire [          `BCEQ_DESC_W-1:0] ifft_in_desc,

    // WINDOW SPAN
    output wire                           eq_in_valid,
    output wire [LANES*4*2*`BCEQ_X_W-1:0] eq_in_data,
    output wire                           eq_in_first,
    output wire                           eq_in_last,
    output wire [       `BCEQ_DESC_W-1:0] eq_in_desc
);

  localparam integer POINTS = 2 * LANES;  // points per beat of each transform
  localparam integer SAMPLES = 2 * POINTS;  // both polarizations
  localparam integer IFFT_W = `BCEQ_IFFT_W;
  localparam integer X_W = `BCEQ_X_W;
  localparam integer SHIFT = `BCEQ_X_SHIFT;
  localparam integer ROUND_W = IFFT_W - SHIFT + 1;
  localparam integer BEATS = `BCEQ_NFFT / POINTS;
  localparam integer BEAT_W = $clog2(BEATS);
  localparam integer POINT_BITS = $clog2(POINTS);
  localparam integer DESC_W = `BCEQ_DESC_W;
  localparam integer SPAN_W = `BCEQ_LOG2_NFFT + 2;  // sample indices with room for the sums
  localparam integer HALF_TAPS = (`BCEQ_TAPS - 1) / 2;

  // INVERSE FFTS
  wire                        core_valid;
  wire                        core_first;
  wire [SAMPLES*2*IFFT_W-1:0] core_data;
  // read by the bound checker only, the span follows the beat count
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        core_last;
  /* verilator lint_on UNUSEDSIGNAL */

  bcpr_fft_inv #(
      .LANES     (POINTS),
      .W         (IFFT_W),
      .TRANSFORMS(2)
  ) u_ifft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ifft_in_valid),
      .in_data  (ifft_in_data),
      .in_last  (ifft_in_last),
      .out_valid(core_valid),
      .out_data (core_data),
      .out_first(core_first),
      .out_last (core_last)
  );

  // DESCRIPTOR QUEUE
  // Two entries, as the core's latency is shorter than a block
  reg  [DESC_W-1:0] queue_reg                                  [0:1];
  reg  [       1:0] write_ptr_reg;
  reg  [       1:0] read_ptr_reg;

  wire              queue_push = ifft_in_valid && ifft_in_last;
  wire              queue_pop = core_valid && core_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= 2'd0;
      read_ptr_reg  <= 2'd0;
    end else begin
      if (queue_push) begin
        write_ptr_reg <= write_ptr_reg + 2'd1;
      end
      if (queue_pop) begin
        read_ptr_reg <= read_ptr_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_reg[write_ptr_reg[0]] <= ifft_in_desc;
    end
  end

  // SPAN BEATS
  // Samples 2s - 5 through 2(s + W - 1) + 5, in beats of the natural-order
  // output. Possible windows keep both inside the block, and the clamps only
  // keep the framing whole for a descriptor that is not.
  localparam integer HIGH_TAPS = HALF_TAPS - 2;  // 2(s + W - 1) + 5 = 2s + 2W + 3
  localparam [SPAN_W-1:0] LOW_OFFSET = HALF_TAPS[SPAN_W-1:0];
  localparam [SPAN_W-1:0] HIGH_OFFSET = HIGH_TAPS[SPAN_W-1:0];

  wire [DESC_W-1:0] head_desc = queue_reg[read_ptr_reg[0]];
  wire [SPAN_W-1:0] twice_start = {
    {(SPAN_W - `BCEQ_START_W - 1) {1'b0}}, head_desc[`BCEQ_D_START], 1'b0
  };
  wire [SPAN_W-1:0] twice_len = {{(SPAN_W - `BCEQ_LEN_W - 1) {1'b0}}, head_desc[`BCEQ_D_LEN], 1'b0};
  // the sample bits inside a beat do not select it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] span_low = twice_start - LOW_OFFSET;
  wire [SPAN_W-1:0] span_high = twice_start + twice_len + HIGH_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */
  wire low_before = span_low[SPAN_W-1];
  wire high_beyond = |span_high[SPAN_W-1:`BCEQ_LOG2_NFFT];
  wire [BEAT_W-1:0] first_beat = low_before ? {BEAT_W{1'b0}} : span_low[POINT_BITS+:BEAT_W];
  wire [BEAT_W-1:0] last_beat = high_beyond ? {BEAT_W{1'b1}} : span_high[POINT_BITS+:BEAT_W];

  // ROUNDING
  reg round_valid_reg;
  reg [BEAT_W-1:0] round_beat_reg;
  reg [SAMPLES*2*ROUND_W-1:0] round_data_reg;
  reg [BEAT_W-1:0] block_first_reg;
  reg [BEAT_W-1:0] block_last_reg;
  reg [DESC_W-1:0] block_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      round_beat_reg  <= {BEAT_W{1'b0}};
    end else begin
      round_valid_reg <= core_valid;
      if (core_valid) begin
        round_beat_reg <= core_first ? {BEAT_W{1'b0}} : round_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      block_first_reg <= first_beat;
      block_last_reg  <= last_beat;
      block_desc_reg  <= head_desc;
    end
  end

  genvar part;
  generate
    for (part = 0; part < 2 * SAMPLES; part = part + 1) begin : g_round
      wire [IFFT_W-1:0] value = core_data[IFFT_W*part+:IFFT_W];
      wire [IFFT_W-SHIFT-1:0] floor_part = value[IFFT_W-1:SHIFT];
      wire round_up = value[SHIFT-1] && ((|value[SHIFT-2:0]) || floor_part[0]);

      always @(posedge clk) begin
        round_data_reg[ROUND_W*part+:ROUND_W] <= {floor_part[IFFT_W-SHIFT-1], floor_part} +
            {{(ROUND_W - 1) {1'b0}}, round_up};
      end
    end
  endgenerate

  // SATURATION AND DISCARD
  wire in_span = (round_beat_reg >= block_first_reg) && (round_beat_reg <= block_last_reg);
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [SAMPLES*2*X_W-1:0] out_data_reg;
  reg [DESC_W-1:0] out_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= round_valid_reg && in_span;
      out_first_reg <= round_valid_reg && (round_beat_reg == block_first_reg);
      out_last_reg  <= round_valid_reg && (round_beat_reg == block_last_reg);
    end
  end

  always @(posedge clk) begin
    if (round_valid_reg) begin
      out_desc_reg <= block_desc_reg;
    end
  end

  generate
    for (part = 0; part < 2 * SAMPLES; part = part + 1) begin : g_saturate
      wire [ROUND_W-1:0] rounded = round_data_reg[ROUND_W*part+:ROUND_W];
      wire [ROUND_W-X_W:0] top_bits = rounded[ROUND_W-1:X_W-1];
      wire in_range = (&top_bits) || !(|top_bits);
      wire negative = rounded[ROUND_W-1];

      always @(posedge clk) begin
        out_data_reg[X_W*part+:X_W] <= in_range ? rounded[X_W-1:0] :
            {negative, {(X_W - 1) {!negative}}};
      end
    end
  endgenerate

  assign eq_in_valid = out_valid_reg;
  assign eq_in_data  = out_data_reg;
  assign eq_in_first = out_first_reg;
  assign eq_in_last  = out_last_reg;
  assign eq_in_desc  = out_desc_reg;

endmodule
