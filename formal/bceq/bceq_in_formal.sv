// Formal harness for bceq_in with a free source, a credit pool and resets at any time
`include "bceq_defines.vh"

module bceq_in_formal #(
    parameter integer LANES = 1,
    parameter integer CREDIT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // SOURCE, FREE
    input logic                                 s_axis_tvalid,
    input logic [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [            `BCEQ_TUSER_W-1:0] s_axis_tuser,

    // ADMISSION CONTEXT, FREE
    input logic [ `BCEQ_CTRL_W-1:0] adm_ctrl,
    input logic [`BCEQ_START_W-1:0] adm_start,
    input logic [  `BCEQ_LEN_W-1:0] adm_len,
    input logic [  `BCEQ_LEN_W-1:0] adm_len_max,
    input logic                     adm_bank,
    input logic                     adm_bank_valid,
    input logic [`BCEQ_GUARD_W-1:0] adm_guard,
    input logic                     adm_load,

    // CREDIT RETURN, FREE
    input logic credit_return
);

  localparam integer BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam integer BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer POOL = (1 << CREDIT_W) - 1;
  localparam [CREDIT_W-1:0] POOL_BEATS = POOL[CREDIT_W-1:0];
  localparam integer COUNT_W = 8;
  localparam [COUNT_W-1:0] WAIT_LIMIT = COUNT_W'(BEATS + 3);

  logic                     s_axis_tready;
  logic                     admit;
  logic                     ev_aborted;
  logic                     ev_orphan;
  logic                     ev_illegal;
  logic                     ev_bank_invalid;
  logic [     CREDIT_W-1:0] credit_avail;
  logic                     credit_take;
  logic [  `BCEQ_LEN_W-1:0] credit_beats;
  logic                     fft_in_valid;
  logic [       BEAT_W-1:0] fft_in_data;
  logic                     fft_in_last;
  logic [ `BCEQ_DESC_W-1:0] fft_in_desc;

  bceq_in #(
      .LANES   (LANES),
      .CREDIT_W(CREDIT_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .admit          (admit),
      .adm_ctrl       (adm_ctrl),
      .adm_start      (adm_start),
      .adm_len        (adm_len),
      .adm_len_max    (adm_len_max),
      .adm_bank       (adm_bank),
      .adm_bank_valid (adm_bank_valid),
      .adm_guard      (adm_guard),
      .adm_load       (adm_load),
      .ev_aborted     (ev_aborted),
      .ev_orphan      (ev_orphan),
      .ev_illegal     (ev_illegal),
      .ev_bank_invalid(ev_bank_invalid),
      .credit_avail   (credit_avail),
      .credit_take    (credit_take),
      .credit_beats   (credit_beats),
      .fft_in_valid   (fft_in_valid),
      .fft_in_data    (fft_in_data),
      .fft_in_last    (fft_in_last),
      .fft_in_desc    (fft_in_desc)
  );

  wire sos = s_axis_tuser[`BCEQ_TU_SOS];
  wire accept = rst_n && s_axis_tvalid && s_axis_tready;

  // CREDIT POOL
  // Windows are charged at admission and their beats come back one at a time.
  logic [CREDIT_W-1:0] credit_reg;
  wire [CREDIT_W-1:0] charge = credit_take ? CREDIT_W'(credit_beats) : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= POOL_BEATS;
    end else begin
      credit_reg <= credit_reg - charge + CREDIT_W'(credit_return);
    end
  end

`ifdef CHECK_RELEASE
  // Credits always free, so every start beat should be admitted at once
  assign credit_avail = POOL_BEATS;
`else
  assign credit_avail = credit_reg;
`endif

  // SEGMENT BOOKKEEPING
  logic [        1:0] starts_reg;  // start beats taken and not yet admitted
  logic [        1:0] segments_reg;  // admitted and not yet past their last fft_in beat
  logic [COUNT_W-1:0] beat_count_reg;  // fft_in beats of the current segment
  logic [COUNT_W-1:0] wait_reg;  // cycles a taken start beat has waited
  logic               past_valid_reg = 1'b0;
  logic               past_rst_n_reg;
  logic               past_hold_reg;
  logic               past_last_reg;
  logic [`BCEQ_LEN_W-1:0] len_max_1_reg;
  logic [`BCEQ_LEN_W-1:0] len_max_2_reg;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_rst_n_reg <= rst_n;
    past_hold_reg  <= dut.hold_valid_reg;
    past_last_reg  <= fft_in_last;
    len_max_1_reg  <= adm_len_max;
    len_max_2_reg  <= len_max_1_reg;
    if (!rst_n) begin
      starts_reg     <= 2'd0;
      segments_reg   <= 2'd0;
      beat_count_reg <= {COUNT_W{1'b0}};
      wait_reg       <= {COUNT_W{1'b0}};
    end else begin
      starts_reg <= starts_reg + 2'(accept && sos) - 2'(admit);
      segments_reg <= segments_reg + 2'(admit) - 2'(fft_in_last);
      if (fft_in_valid) begin
        beat_count_reg <= fft_in_last ? {COUNT_W{1'b0}} : beat_count_reg + 1'b1;
      end
      if (starts_reg == 2'd0 || admit) begin
        wait_reg <= {COUNT_W{1'b0}};
      end else if (wait_reg != {COUNT_W{1'b1}}) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);

    // The pool never returns more than was charged
    if (!rst_n || credit_reg == POOL_BEATS) assume (!credit_return);

    // Windows fit the pool, and the one admitted is no longer than the one
    // checked two cycles before, as bceq_regs promises
    assume (adm_len_max >> LANE_SHIFT <= `BCEQ_LEN_W'(POOL));
    if (admit) assume (adm_len <= len_max_2_reg);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg) begin
      // Not ready in any reset cycle after the first, nor in the first after reset
      if (!past_rst_n_reg) begin
        a_reset_ready : assert (!s_axis_tready);
      end
    end
    if (past_valid_reg && rst_n) begin
      // One admission per start beat taken, never two waiting
      a_starts_bound : assert (starts_reg <= 2'd1);
      if (admit) begin
        a_admit_owed : assert (starts_reg == 2'd1);
      end

      // Every admitted segment gives exactly BEATS fft_in beats, the next
      // starting only after the last
      a_segments_bound : assert (segments_reg <= 2'd2);
      if (fft_in_valid) begin
        a_beat_owned : assert (segments_reg != 2'd0);
        a_last_place : assert (fft_in_last == (beat_count_reg == COUNT_W'(BEATS - 1)));
      end
      a_count_bound : assert (beat_count_reg < COUNT_W'(BEATS));
      a_last_valid : assert (fft_in_valid || !fft_in_last);

      // Credits never go negative
`ifndef CHECK_RELEASE
      if (credit_take) begin
        a_credit_charge : assert (CREDIT_W'(credit_beats) <= credit_reg);
      end
`endif

`ifdef CHECK_RELEASE
      // A taken start beat is admitted within a segment's beats and the pad
      a_release : assert (wait_reg <= WAIT_LIMIT);
`endif
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_held_admit : cover (admit && past_hold_reg);
      c_back_to_back : cover (admit && segments_reg == 2'd1 && beat_count_reg == COUNT_W'(BEATS - 2));
    end
  end

endmodule
