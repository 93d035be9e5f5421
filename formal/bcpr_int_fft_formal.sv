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
  // A delay-feedback stage takes 2, 4 or 5 cycles by its phase in its
  // radix-2^3 group (2 in a group too short for W8 factors) after the block's
  // last beat, and a stage inside the beat takes 2. This is 552 cycles at
  // 2,048 points.
  function automatic integer core_latency();
    integer stage;
    integer total;
    total = BEATS - 1 + 2 * 2;
    for (stage = 0; stage < `BCPR_LOG2_NFFT - 2; stage = stage + 1) begin
      if (stage % 3 == 2) total = total + 5;
      else if (stage % 3 == 1 && (`BCPR_NFFT >> (stage - 1)) >= 8) total = total + 4;
      else total = total + 2;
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
  // Last beats are at least one block apart, so this many timers cover
  // every segment in flight.
  localparam integer TIMERS = LATENCY / BEATS + 2;
  localparam integer TIMER_SEL_W = $clog2(TIMERS);

  logic                     past_valid_reg = 1'b0;
  logic   [           10:0] timer_reg             [0:TIMERS-1];
  logic   [     TIMERS-1:0] timer_on_reg;
  logic   [TIMER_SEL_W-1:0] timer_next_reg;
  logic   [     TIMERS-1:0] due;

  integer                   timer;
  always @(*) begin
    for (timer = 0; timer < TIMERS; timer = timer + 1) begin
      due[timer] = timer_on_reg[timer] && (timer_reg[timer] == LATENCY);
    end
  end

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      beat_reg       <= 9'd0;
      timer_on_reg   <= {TIMERS{1'b0}};
      timer_next_reg <= {TIMER_SEL_W{1'b0}};
    end else begin
      if (fft_in_valid) beat_reg <= fft_in_last ? 9'd0 : beat_reg + 9'd1;
      for (timer = 0; timer < TIMERS; timer = timer + 1) begin
        if (timer_on_reg[timer]) timer_reg[timer] <= timer_reg[timer] + 11'd1;
        if (due[timer]) timer_on_reg[timer] <= 1'b0;
      end
      if (fft_in_last) begin
        timer_reg[timer_next_reg] <= 11'd1;
        timer_on_reg[timer_next_reg] <= 1'b1;
        timer_next_reg <= (timer_next_reg == TIMERS - 1) ? {TIMER_SEL_W{1'b0}} :
            timer_next_reg + 1'b1;
      end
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
      a_last_bin_latency : assert (bin_last == (|due));
      a_timer_free : assert (!(fft_in_last && timer_on_reg[timer_next_reg]));
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_last_bin : cover (bin_last);
    end
  end

endmodule
