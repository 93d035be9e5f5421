// Formal harness for the fixed fft_in to bin latency of bcpr_int_fft at LANES 4
`include "bcpr_defines.vh"

module bcpr_int_fft_formal (
    input logic clk,
    input logic rst_n,

    // SEGMENT BEATS, FREE
    input logic                             fft_in_valid,
    input logic [4*8*`BCPR_IN_SAMPLE_W-1:0] fft_in_data,
    input logic [         `BCPR_DESC_W-1:0] fft_in_desc
);

  localparam integer LANES = 4;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam [8:0] LAST_BEAT = BEATS - 1;

  // Input, square and intensity registers, the FFT core and the bin register.
  // A stage takes 5 cycles after the block's last beat where it carries a W8,
  // W16 or twiddle factor (phases 1 to 3 of its radix-2^4 group, phase 2 only
  // in a group that spans 16 points or more) and 2 elsewhere, inside the beat
  // or not. This is 558 cycles at 2,048 points.
  function automatic integer core_latency();
    integer stage;
    integer phase;
    integer total;
    total = BEATS - 1;
    for (stage = 0; stage < `BCPR_LOG2_NFFT; stage = stage + 1) begin
      phase = stage % 4;
      if (phase == 1 || phase == 3 || (phase == 2 && `BCPR_LOG2_NFFT - stage + 2 >= 4)) begin
        total = total + 5;
      end else begin
        total = total + 2;
      end
    end
    return total;
  endfunction

  localparam integer CORE_LATENCY = core_latency();
  localparam [10:0] LATENCY = 11'(3 + CORE_LATENCY + 1);

  logic [8:0] beat_reg;
  wire        fft_in_first = fft_in_valid && (beat_reg == 9'd0);
  wire        fft_in_last = fft_in_valid && (beat_reg == LAST_BEAT);

  logic bin_valid, bin_first, bin_last, int_valid, int_first, int_last, evt_int_sat;
  logic [LANES*2*`BCPR_FFT_W-1:0] bin_data0, bin_data1;
  logic [`BCPR_DESC_W-1:0] bin_desc, int_desc;
  logic [LANES*4*`BCPR_INT_W-1:0] int_data;

  bcpr_int_fft #(
      .LANES(LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_data (fft_in_data),
      .fft_in_first(fft_in_first),
      .fft_in_last (fft_in_last),
      .fft_in_desc (fft_in_desc),
      .bin_valid   (bin_valid),
      .bin_data0   (bin_data0),
      .bin_data1   (bin_data1),
      .bin_first   (bin_first),
      .bin_last    (bin_last),
      .bin_desc    (bin_desc),
      .int_valid   (int_valid),
      .int_data    (int_data),
      .int_first   (int_first),
      .int_last    (int_last),
      .int_desc    (int_desc),
      .evt_int_sat (evt_int_sat)
  );

  // SEGMENT TIMERS
  // Cycles since the last beat of each block still in the core, oldest
  // first. Last beats are at least a block apart, so this many cover every
  // block in flight.
  localparam integer TIMERS = LATENCY / BEATS + 2;
  localparam integer COUNT_W = $clog2(TIMERS + 1);

  logic                 past_valid_reg = 1'b0;
  logic   [       10:0] age_reg                                       [0:TIMERS-1];
  logic   [COUNT_W-1:0] count_reg;

  wire                  due = count_reg != 0 && age_reg[0] == LATENCY;

  integer               timer;
  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      beat_reg  <= 9'd0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (fft_in_valid) beat_reg <= fft_in_last ? 9'd0 : beat_reg + 9'd1;
      for (timer = 0; timer < TIMERS; timer = timer + 1) begin
        if (due && timer < TIMERS - 1) age_reg[timer] <= age_reg[timer+1] + 11'd1;
        else age_reg[timer] <= age_reg[timer] + 11'd1;
      end
      if (fft_in_last) age_reg[count_reg-COUNT_W'(due)] <= 11'd1;
      count_reg <= count_reg + fft_in_last - due;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    // One reset at the start
    assume (rst_n == past_valid_reg);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // The last bin leaves exactly LATENCY cycles after the last beat
      a_last_bin_latency : assert (bin_last == due);
      if (count_reg != 0) a_oldest : assert (age_reg[0] <= LATENCY);
    end
  end

  // INDUCTION HELPERS
  // Block positions agree along the chain: each delay-feedback stage counts
  // its input beats and its output operands, the stage control holds the
  // differences of a group until its drain, and a stage's output count leads
  // the next stage's input count by the operands in its pipeline.
  localparam integer SDF_STAGES = `BCPR_LOG2_NFFT - 2;
  localparam integer BEAT_W = `BCPR_LOG2_NFFT - 2;

  wire [BEAT_W-1:0] core_in_beat = BEAT_W'(beat_reg) - BEAT_W'(dut.in_valid_reg) -
      BEAT_W'(dut.square_valid_reg) - BEAT_W'(dut.int_valid);
  wire [BEAT_W-1:0] stage_in_beat[0:SDF_STAGES-1];
  wire [BEAT_W-1:0] stage_out_beat[0:SDF_STAGES-1];
  wire [BEAT_W-1:0] stage_drain[0:SDF_STAGES-1];
  wire [BEAT_W-1:0] stage_in_flight[0:SDF_STAGES-1];

  genvar stage;
  generate
    for (stage = 0; stage < SDF_STAGES; stage = stage + 1) begin : g_stage_view
      assign stage_in_beat[stage] = dut.u_fft0.g_stage[stage].g_sdf.u_stage.u_ctrl.beat_reg;
      assign stage_out_beat[stage] = dut.u_fft0.g_stage[stage].g_sdf.u_stage.u_ctrl.out_beat_reg;
      assign stage_drain[stage] =
          BEAT_W'(dut.u_fft0.g_stage[stage].g_sdf.u_stage.u_ctrl.drain_count_reg);
      assign stage_in_flight[stage] = BEAT_W'($countones(
          dut.u_fft0.g_stage[stage].g_sdf.u_stage.valid_pipe_reg
      ));
    end
  endgenerate

  integer view;
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      assert (beat_reg < BEATS);
      assert (stage_in_beat[0] == core_in_beat);
      for (view = 0; view < SDF_STAGES; view = view + 1) begin
        // In the first half of a group the previous group's differences
        // drain, and in the second half every beat sends out a sum.
        if ((stage_in_beat[view] & BEAT_W'(BEATS >> view >> 1)) == 0) begin
          assert (stage_out_beat[view] == (stage_in_beat[view] & ~BEAT_W'((BEATS >> view) - 1)) -
                  stage_drain[view]);
          assert (stage_drain[view] + (stage_in_beat[view] & BEAT_W'((BEATS >> view >> 1) - 1)) <=
                  BEAT_W'(BEATS >> view >> 1));
        end else begin
          assert (stage_drain[view] == 0);
          assert (stage_out_beat[view] == stage_in_beat[view] - BEAT_W'(BEATS >> view >> 1));
        end
        if (view < SDF_STAGES - 1) begin
          assert (stage_in_beat[view+1] == stage_out_beat[view] - stage_in_flight[view]);
        end
      end
      assert (count_reg < TIMERS);
      for (view = 0; view < TIMERS - 1; view = view + 1) begin
        if (view + 1 < count_reg) assert (age_reg[view] >= age_reg[view+1] + BEATS);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_last_bin : cover (bin_last);
    end
  end

endmodule
