// Formal harness for bceq_adapt with the gradient products cut free
`include "bceq_defines.vh"

module bceq_adapt_formal #(
    parameter integer LANES = 1
) (
    input logic clk,
    input logic rst_n,

    // FILTER OUTPUT, FREE
    input logic                                            err_valid,
    input logic [          LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] err_y,
    input logic [2*(2*LANES+`BCEQ_TAPS-2)*2*`BCEQ_X_W-1:0] err_x,
    input logic                                            err_first,
    input logic                                            err_last,
    input logic [                        `BCEQ_DESC_W-1:0] err_desc,
    input logic                                            err_open,
    input logic [                        `BCEQ_DESC_W-1:0] err_open_desc,
    input logic                                            err_close,

    // TABLES AND TAP ACCESS, FREE
    input logic [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_radius,
    input logic [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_threshold,
    input logic [    2*`BCEQ_RING_COUNT_W-1:0] ring_count,
    input logic [            2*`BCEQ_R2_W-1:0] cma_radius,
    input logic                                stg_we,
    input logic [      `BCEQ_TAP_WORD_W-1:0]   stg_addr,
    input logic [           `BCEQ_TAP_W-1:0]   stg_wdata,
    input logic                                tap_rd_snapshot,
    input logic [      `BCEQ_TAP_WORD_W-1:0]   tap_rd_addr,
    input logic                                snap_req
);

  localparam integer LOG2_LANES = $clog2(LANES);
  localparam integer DELAY = `BCEQ_LMS_DELAY;
  localparam integer FILTER_LATENCY = 6;  // taps taken to err beat, in bceq_mimo
  // An update of beat b must land in the edge that ends the cycle before
  // beat b + D takes its taps, D - 1 edges after beat b took them.
  localparam integer LAND = DELAY - 2 - FILTER_LATENCY;  // err beat to the update cycle
  localparam integer PAD = DELAY - 1 - FILTER_LATENCY - 6 - (5 + LOG2_LANES);
  localparam integer LEN_W = `BCEQ_LEN_W;
  localparam integer STATE_W = `BCEQ_TAP_WORDS * `BCEQ_TAP_W;

  logic [`BCEQ_TAPF_BUS_W-1:0] taps_filter;
  logic [     `BCEQ_TAP_W-1:0] tap_rd_data;
  logic                        snap_done;
  logic                        load_done;
  logic                        seg_done;
  logic                        seg_done_bank;
  logic [    `BCEQ_EPOW_W-1:0] seg_epow;
  logic                        tap_saturated;
  logic [     `BCEQ_SEQ_W-1:0] event_seq;

  bceq_adapt #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_valid      (err_valid),
      .err_y          (err_y),
      .err_x          (err_x),
      .err_first      (err_first),
      .err_last       (err_last),
      .err_desc       (err_desc),
      .err_open       (err_open),
      .err_open_desc  (err_open_desc),
      .err_close      (err_close),
      .taps_filter    (taps_filter),
      .ring_radius    (ring_radius),
      .ring_threshold (ring_threshold),
      .ring_count     (ring_count),
      .cma_radius     (cma_radius),
      .stg_we         (stg_we),
      .stg_addr       (stg_addr),
      .stg_wdata      (stg_wdata),
      .tap_rd_snapshot(tap_rd_snapshot),
      .tap_rd_addr    (tap_rd_addr),
      .tap_rd_data    (tap_rd_data),
      .snap_req       (snap_req),
      .snap_done      (snap_done),
      .load_done      (load_done),
      .seg_done       (seg_done),
      .seg_done_bank  (seg_done_bank),
      .seg_epow       (seg_epow),
      .tap_saturated  (tap_saturated),
      .event_seq      (event_seq)
  );

  // SEGMENT MODEL
  // A beat adapts when its segment adapts and the beat D later is still in
  // the window.
  wire segment_adapts = err_desc[`BCEQ_D_EQ_EN] && !err_desc[`BCEQ_D_FREEZE] &&
      err_desc[`BCEQ_D_BANK_VALID] && !err_desc[`BCEQ_D_ILLEGAL] && !err_desc[`BCEQ_D_ABORTED];
  wire [LEN_W-1:0] window_beats = err_desc[`BCEQ_D_LEN] >> LOG2_LANES;

  logic [LEN_W-1:0] index_reg;
  wire  [LEN_W-1:0] index = err_first ? {LEN_W{1'b0}} : index_reg + 1'b1;
  wire              beat_adapts = err_valid && segment_adapts &&
      (32'(index) + DELAY <= 32'(window_beats) - 1) && window_beats != 0;

  logic [LAND:1] adapt_pipe_reg;
  logic [LEN_W-1:0] index_pipe_reg[1:PAD];
  logic load_reg;
  logic update_reg;
  logic [STATE_W-1:0] state_reg;
  logic past_valid_reg = 1'b0;
  logic past_run_reg;
  integer stage;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_run_reg   <= rst_n;
    load_reg       <= err_open && err_open_desc[`BCEQ_D_LOAD_TAPS];
    update_reg     <= dut.update;
    if (!rst_n) begin
      index_reg      <= {LEN_W{1'b0}};
      adapt_pipe_reg <= {LAND{1'b0}};
      for (stage = 1; stage <= PAD; stage = stage + 1) begin
        index_pipe_reg[stage] <= {LEN_W{1'b0}};
      end
    end else begin
      adapt_pipe_reg <= {adapt_pipe_reg[LAND-1:1], beat_adapts};
      index_pipe_reg[1] <= index_reg;
      for (stage = 2; stage <= PAD; stage = stage + 1) begin
        index_pipe_reg[stage] <= index_pipe_reg[stage-1];
      end
      if (err_valid) begin
        index_reg <= index;
      end
    end
  end

  // The tap state is kept out of the update proof, which runs far faster
  // without the tap units.
`ifndef CHECK_UPDATE
  always @(posedge clk) begin
    state_reg <= dut.state;
  end
`endif

  // ENVIRONMENT
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
`ifdef CHECK_UPDATE
      // Exactly the kept beats of adapting segments update the taps, each in
      // the cycle that lands it D - 1 edges after its beat took its taps
      a_update_beat : assert (dut.update == adapt_pipe_reg[LAND]);

      // The beat count kept through the input pad
      a_index : assert (dut.beat_index_reg == index_pipe_reg[PAD]);
`endif

`ifdef CHECK_HELD
      // The tap state changes only by an update or a load
      if (past_run_reg && !update_reg && !load_reg) begin
        a_state_held : assert (dut.state == state_reg);
      end
`endif
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
`ifndef CHECK_UPDATE
      c_update : cover (past_run_reg && update_reg && dut.state != state_reg);
`endif
      c_dropped : cover (err_valid && segment_adapts && !beat_adapts && index != 0);
    end
  end

endmodule
