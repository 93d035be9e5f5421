// Formal harness for the block latency of bcpr_fft_inv at LANES 4 and full size
`include "bcpr_defines.vh"

module bcpr_fft_inv_latency_formal (
    input logic clk,
    input logic rst_n,

    // INPUT BEATS, FREE
    input logic                          in_valid,
    input logic [2*4*2*`BCPR_IFFT_W-1:0] in_data
);

  localparam integer LANES = 4;
  localparam integer TRANSFORMS = 2;  // as the theta unit runs the core
  localparam integer STAGES = `BCPR_LOG2_NFFT;
  localparam integer UNITS = STAGES + 2;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer BLOCK_W = STAGES - 2;
  localparam [BLOCK_W-1:0] LAST_BEAT = BEATS - 1;
  localparam integer PIPE_W = 6;
  localparam integer HELD_W = 11;

  // UNIT TABLE
  // Units in chain order: 0 lanes, 1 twiddle, 2 delay-feedback stage, 3 W8 or
  // W16 stage. Stage s takes link s + s / 4, and the twiddles before stages 4
  // and 8 the links before them. A delay-feedback unit holds a group's
  // differences for its half-span after the group's last beat, then they
  // cross its output pipeline.
  function automatic integer unit_kind(input integer link);
    integer stage;
    unit_kind = 0;
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (stage % 4 == 0 && stage > 0 && link == stage + stage / 4 - 1) unit_kind = 1;
      if (link == stage + stage / 4) begin
        if (stage < 2) unit_kind = 0;
        else if (stage % 4 >= 2) unit_kind = 3;
        else unit_kind = 2;
      end
    end
  endfunction

  function automatic integer unit_half(input integer link);
    integer stage;
    unit_half = 0;
    for (stage = 2; stage < STAGES; stage = stage + 1) begin
      if (link == stage + stage / 4) unit_half = (1 << stage) / LANES;
    end
  endfunction

  function automatic integer unit_pipe_len(input integer link);
    integer kind;
    kind = unit_kind(link);
    case (kind)
      0: unit_pipe_len = 2;
      1: unit_pipe_len = 5;
      2: unit_pipe_len = 2;
      default: unit_pipe_len = 5;
    endcase
  endfunction

  function automatic integer unit_start(input integer link);
    integer earlier;
    unit_start = 0;
    for (earlier = 0; earlier < link; earlier = earlier + 1) begin
      unit_start = unit_start + unit_half(earlier) + unit_pipe_len(earlier);
    end
  endfunction

  localparam integer LATENCY_INT = unit_start(UNITS);
  localparam [10:0] LATENCY = LATENCY_INT;

  // CORE
  logic [BLOCK_W-1:0] beat_reg;
  wire                in_last = in_valid && (beat_reg == LAST_BEAT);
  logic out_valid, out_first, out_last;
  logic [TRANSFORMS*LANES*2*`BCPR_IFFT_W-1:0] out_data;

  bcpr_fft_inv #(
      .LANES     (LANES),
      .TRANSFORMS(TRANSFORMS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_last  (in_last),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_first(out_first),
      .out_last (out_last)
  );

  // BLOCK TIMERS
  // Cycles since the last beat of each block still in the core, oldest
  // first. Last beats are a block apart at least, so this many cover every
  // block in flight.
  localparam integer TIMERS = LATENCY_INT / BEATS + 2;
  localparam integer COUNT_W = $clog2(TIMERS + 1);

  logic                 past_valid_reg = 1'b0;
  logic   [       10:0] age_reg                                       [0:TIMERS-1];
  logic   [COUNT_W-1:0] count_reg;

  wire                  due = count_reg != 0 && age_reg[0] == LATENCY;

  integer               timer;
  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      beat_reg  <= {BLOCK_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (in_valid) beat_reg <= beat_reg + 1'b1;
      for (timer = 0; timer < TIMERS; timer = timer + 1) begin
        if (due && timer < TIMERS - 1) age_reg[timer] <= age_reg[timer+1] + 11'd1;
        else age_reg[timer] <= age_reg[timer] + 11'd1;
      end
      if (in_last) age_reg[count_reg-COUNT_W'(due)] <= 11'd1;
      count_reg <= count_reg + in_last - due;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    // One reset at the start
    assume (rst_n == past_valid_reg);
  end

`ifdef STEADY_STREAM
  always @(*) begin
    // The cover starts from a steady stream of beats
    if (past_valid_reg && rst_n) assume (in_valid);
  end
`endif

  // The gapless task proves the first-beat latency only, because the
  // last-beat latency is proved for any gaps in the prove task.
`ifdef GAPLESS_BLOCKS
  localparam integer LAST_CHECKS = 0;
`else
  localparam integer LAST_CHECKS = 1;
`endif

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n && LAST_CHECKS != 0) begin
      // The last output beat of a block leaves exactly LATENCY cycles after
      // its last input beat
      a_last_out_latency : assert (out_last == due);
      if (count_reg != 0) a_oldest : assert (age_reg[0] <= LATENCY);
    end
  end

  // UNIT VIEWS
  // Per link, the unit's valid pipeline (first register in bit 0), and for a
  // delay-feedback unit its beat in the group and its pending differences.
  logic [PIPE_W-1:0] unit_pipe [0:UNITS-1];
  logic [HELD_W-1:0] unit_beat [0:UNITS-1];
  logic [HELD_W-1:0] unit_drain[0:UNITS-1];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_view
      localparam integer LINK = stage + stage / 4;

      if (stage % 4 == 0 && stage > 0) begin : g_twiddle
        assign unit_pipe[LINK-1] = PIPE_W'({
          dut.g_stage[stage].g_twiddle.u_twiddle.m_valid,
          dut.g_stage[stage].g_twiddle.u_twiddle.valid_pipe_reg
        });
        assign unit_beat[LINK-1] = {HELD_W{1'b0}};
        assign unit_drain[LINK-1] = {HELD_W{1'b0}};
      end

      if (stage < 2) begin : g_lanes
        assign unit_pipe[LINK] = PIPE_W'(dut.g_stage[stage].g_lanes.u_stage.valid_pipe_reg);
        assign unit_beat[LINK] = {HELD_W{1'b0}};
        assign unit_drain[LINK] = {HELD_W{1'b0}};
      end else if (stage % 4 >= 2) begin : g_rotate
        assign unit_pipe[LINK] = PIPE_W'({
          dut.g_stage[stage].g_rotate.u_stage.m_valid,
          dut.g_stage[stage].g_rotate.u_stage.op_valid_reg,
          dut.g_stage[stage].g_rotate.u_stage.take_pipe_reg[2],
          dut.g_stage[stage].g_rotate.u_stage.take_pipe_reg[1],
          dut.g_stage[stage].g_rotate.u_stage.take_pipe_reg[0]
        });
        assign unit_beat[LINK] = HELD_W'(dut.g_stage[stage].g_rotate.u_stage.u_ctrl.beat_reg);
        assign unit_drain[LINK] = HELD_W'(
            dut.g_stage[stage].g_rotate.u_stage.u_ctrl.drain_count_reg);
      end else begin : g_sdf
        assign unit_pipe[LINK] = PIPE_W'({
          dut.g_stage[stage].g_sdf.u_stage.m_valid, dut.g_stage[stage].g_sdf.u_stage.op_valid_reg
        });
        assign unit_beat[LINK] = HELD_W'(dut.g_stage[stage].g_sdf.u_stage.u_ctrl.beat_reg);
        assign unit_drain[LINK] = HELD_W'(dut.g_stage[stage].g_sdf.u_stage.u_ctrl.drain_count_reg);
      end
    end
  endgenerate

  // LINK COUNTS
  // Beats that have crossed each link, modulo the block
  logic [BLOCK_W-1:0] link_count_reg[0:UNITS];

  integer link;
  always @(posedge clk) begin
    for (link = 0; link <= UNITS; link = link + 1) begin
      if (!rst_n) link_count_reg[link] <= {BLOCK_W{1'b0}};
      else if (dut.chain_valid[link]) link_count_reg[link] <= link_count_reg[link] + 1'b1;
    end
  end

  // INDUCTION HELPERS
  // Beats held in a unit: first operands of the current group and the
  // previous group's differences in its first half, a half-span in its
  // second half, then the output pipeline. A beat in a unit is the last of
  // its block when the beats at or ahead of it bring the next link's count
  // to a block boundary, and then a timer of the matching age exists.
  generate
    genvar unit;
    genvar slot;
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      localparam integer HALF = unit_half(unit);
      localparam integer PIPE_LEN = unit_pipe_len(unit);
      localparam integer START = unit_start(unit);
      localparam [HELD_W-1:0] HALF_HELD = HALF;

      wire [HELD_W-1:0] held = (HALF == 0) ? {HELD_W{1'b0}} :
          (unit_beat[unit] < HALF_HELD) ? unit_beat[unit] + unit_drain[unit] : HALF_HELD;
      wire [HELD_W-1:0] in_flight = held + HELD_W'($countones(unit_pipe[unit]));
      wire [BLOCK_W-1:0] next_count = link_count_reg[unit+1];
      wire [BLOCK_W-1:0] pipe_beats = BLOCK_W'($countones(unit_pipe[unit]));
      wire [BLOCK_W-1:0] drain_end = next_count + pipe_beats + BLOCK_W'(unit_drain[unit]);
      wire draining_last = unit_drain[unit] != 0 && drain_end == {BLOCK_W{1'b0}};

      integer view;
      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          assert (link_count_reg[unit+1] == link_count_reg[unit] - BLOCK_W'(in_flight));
          for (view = PIPE_LEN; view < PIPE_W; view = view + 1) begin
            assert (!unit_pipe[unit][view]);
          end
          if (HALF == 0) begin
            assert (unit_drain[unit] == 0);
          end else begin
            assert (unit_beat[unit] == HELD_W'(link_count_reg[unit] & BLOCK_W'(2 * HALF - 1)));
            if (unit_beat[unit] < HALF_HELD) begin
              assert (unit_drain[unit] + unit_beat[unit] <= HALF_HELD);
            end else begin
              assert (unit_drain[unit] == 0);
            end
          end

          // timers to positions
          for (view = 0; view < TIMERS * LAST_CHECKS; view = view + 1) begin
            if (view < count_reg && age_reg[view] > START && age_reg[view] <= START + HALF) begin
              assert (draining_last);
              assert (unit_drain[unit] == HELD_W'(START + HALF + 1) - HELD_W'(age_reg[view]));
            end
          end

          // positions to timers
          if (draining_last && LAST_CHECKS != 0) begin
            assert ((count_reg > 0 && age_reg[0] == 11'(START + HALF + 1) - 11'(unit_drain[unit])) ||
                    (count_reg > 1 && age_reg[1] == 11'(START + HALF + 1) - 11'(unit_drain[unit])));
          end
        end
      end

      for (slot = 0; slot < PIPE_LEN; slot = slot + 1) begin : g_slot
        localparam [10:0] AGE = START + HALF + slot + 1;
        wire [PIPE_W-1:0] ahead = unit_pipe[unit] >> slot;
        wire [BLOCK_W-1:0] slot_end = next_count + BLOCK_W'($countones(ahead));
        wire slot_last = unit_pipe[unit][slot] && slot_end == {BLOCK_W{1'b0}};

        integer view;
        always @(posedge clk) begin
          if (past_valid_reg && rst_n) begin
            for (view = 0; view < TIMERS * LAST_CHECKS; view = view + 1) begin
              if (view < count_reg && age_reg[view] == AGE) assert (slot_last);
            end
            if (slot_last && LAST_CHECKS != 0) begin
              assert ((count_reg > 0 && age_reg[0] == AGE) || (count_reg > 1 && age_reg[1] == AGE));
            end
          end
        end
      end
    end
  endgenerate

  integer order;
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      assert (link_count_reg[0] == beat_reg);
      assert (link_count_reg[UNITS] == dut.out_beat_reg);
      if (LAST_CHECKS != 0) assert (count_reg < TIMERS);
      for (order = 0; order < TIMERS * LAST_CHECKS; order = order + 1) begin
        if (order < count_reg) assert (age_reg[order] >= 1);
        if (order + 1 < count_reg) assert (age_reg[order] >= age_reg[order+1] + BEATS);
      end
    end
  end

`ifdef GAPLESS_BLOCKS
  // FIRST-BEAT TIMERS
  // Cycles since the first beat of each block whose first output beat has
  // not left yet, oldest first
  wire                in_first = in_valid && (beat_reg == {BLOCK_W{1'b0}});

  logic [       10:0] first_age_reg                                                   [0:TIMERS-1];
  logic [COUNT_W-1:0] first_count_reg;

  wire                first_due = first_count_reg != 0 && first_age_reg[0] == LATENCY;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_count_reg <= {COUNT_W{1'b0}};
    end else begin
      for (timer = 0; timer < TIMERS; timer = timer + 1) begin
        if (first_due && timer < TIMERS - 1) first_age_reg[timer] <= first_age_reg[timer+1] + 11'd1;
        else first_age_reg[timer] <= first_age_reg[timer] + 11'd1;
      end
      if (in_first) first_age_reg[first_count_reg-COUNT_W'(first_due)] <= 11'd1;
      first_count_reg <= first_count_reg + in_first - first_due;
    end
  end

  // GAPLESS ENVIRONMENT
  always @(*) begin
    // The beats of a block follow one another, as the theta control reads them
    if (past_valid_reg && rst_n && beat_reg != {BLOCK_W{1'b0}}) assume (in_valid);
  end

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // The first output beat of a block leaves exactly LATENCY cycles after
      // its first input beat
      a_first_out_latency : assert (out_first == first_due);
      if (first_count_reg != 0) a_first_oldest : assert (first_age_reg[0] <= LATENCY);
      assert (first_count_reg < TIMERS);
      for (order = 0; order < TIMERS; order = order + 1) begin
        if (order < first_count_reg) assert (first_age_reg[order] >= 1);
        if (order + 1 < first_count_reg) begin
          assert (first_age_reg[order] >= first_age_reg[order+1] + BEATS);
        end
      end
      for (order = 0; order <= UNITS; order = order + 1) begin
        if (link_count_reg[order] != 0) assert (dut.chain_valid[order]);
      end
    end
  end

  // GAPLESS INDUCTION HELPERS
  // Every unit passes a gapless block on as a gapless block. A free pipeline
  // slot waits for a block's first beat, and inside a block the first
  // operands and pending differences of a delay-feedback unit fill its
  // half-span.
  generate
    genvar first_unit;
    genvar first_slot;
    for (first_unit = 0; first_unit < UNITS; first_unit = first_unit + 1) begin : g_first_unit
      localparam integer HALF = unit_half(first_unit);
      localparam integer PIPE_LEN = unit_pipe_len(first_unit);
      localparam integer START = unit_start(first_unit);
      localparam [HELD_W-1:0] HALF_HELD = HALF;

      wire [HELD_W-1:0] beat = unit_beat[first_unit];
      wire block_first_group = BLOCK_W'(link_count_reg[first_unit] - BLOCK_W'(beat)) == 0;
      wire filling_first = HALF != 0 && beat >= 1 && beat <= HALF_HELD && block_first_group;

      integer view;
      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          if (HALF != 0 && beat < HALF_HELD && !block_first_group) begin
            assert (unit_drain[first_unit] + beat == HALF_HELD);
          end

          // timers to positions
          for (view = 0; view < TIMERS; view = view + 1) begin
            if (view < first_count_reg && first_age_reg[view] > START &&
                first_age_reg[view] <= START + HALF) begin
              assert (filling_first);
              assert (beat == HELD_W'(first_age_reg[view]) - HELD_W'(START));
            end
          end

          // positions to timers
          if (filling_first) begin
            assert ((first_count_reg > 0 && first_age_reg[0] == 11'(START) + 11'(beat)) ||
                    (first_count_reg > 1 && first_age_reg[1] == 11'(START) + 11'(beat)));
          end
        end
      end

      for (first_slot = 0; first_slot < PIPE_LEN; first_slot = first_slot + 1) begin : g_slot
        localparam [10:0] AGE = START + HALF + first_slot + 1;
        wire [PIPE_W-1:0] ahead = unit_pipe[first_unit] >> (first_slot + 1);
        wire [BLOCK_W-1:0] slot_index = link_count_reg[first_unit+1] + BLOCK_W'($countones(ahead));
        wire slot_first = unit_pipe[first_unit][first_slot] && slot_index == 0;

        integer view;
        always @(posedge clk) begin
          if (past_valid_reg && rst_n) begin
            if (!unit_pipe[first_unit][first_slot]) assert (slot_index == 0);
            for (view = 0; view < TIMERS; view = view + 1) begin
              if (view < first_count_reg && first_age_reg[view] == AGE) assert (slot_first);
            end
            if (slot_first) begin
              assert ((first_count_reg > 0 && first_age_reg[0] == AGE) ||
                      (first_count_reg > 1 && first_age_reg[1] == AGE));
            end
          end
        end
      end
    end
  endgenerate
`endif

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_last_out : cover (out_last);
    end
  end

endmodule
