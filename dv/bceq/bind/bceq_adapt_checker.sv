// Loop delay, tap state and event assertions for bceq_adapt
`include "bceq_defines.vh"

module bceq_adapt_checker #(
    parameter integer LANES = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   err_valid,
    input logic                                   err_first,
    input logic                                   err_last,
    input logic [               `BCEQ_DESC_W-1:0] err_desc,
    input logic                                   err_open,
    input logic [               `BCEQ_DESC_W-1:0] err_open_desc,
    input logic                                   err_close,
    input logic [`BCEQ_TAP_WORDS*`BCEQ_TAP_W-1:0] state,
    input logic                                   load,
    input logic                                   update,
    input logic                                   snap_req,
    input logic                                   snap_done,
    input logic                                   load_done,
    input logic                                   seg_done,
    input logic [                `BCEQ_SEQ_W-1:0] event_seq
);

  localparam integer LOG2_LANES = $clog2(LANES);
  localparam integer DELAY = `BCEQ_LMS_DELAY;
  localparam integer FILTER_LATENCY = 6;  // taps taken to err beat, checked in bceq_mimo
  localparam integer BEAT_TO_WRITE = DELAY - 1 - FILTER_LATENCY;  // err register to state, edges

  // last reset cycle
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_seen);

  // LOOP DELAY
  // The beat whose taps were taken at edge t lands its update at edge
  // t + D - 1, so beat b + D is the first to use it. Only beats with
  // b + D <= W / LANES - 1 of an adapting window land. update shows in the
  // cycle that ends with the state write.
  logic [`BCEQ_LEN_W-1:0] beat;

  always @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else if (err_valid) beat <= err_first ? '0 : beat + 1'b1;
  end

  wire [`BCEQ_LEN_W-1:0] this_beat = err_first ? '0 : beat + 1'b1;
  wire adapting = err_desc[`BCEQ_D_EQ_EN] && !err_desc[`BCEQ_D_FREEZE] &&
      err_desc[`BCEQ_D_BANK_VALID] && !err_desc[`BCEQ_D_ILLEGAL] && !err_desc[`BCEQ_D_ABORTED];
  wire lands = err_valid && adapting &&
      (this_beat + DELAY <= (err_desc[`BCEQ_D_LEN] >> LOG2_LANES) - 1);

  a_landing :
  assert property (lands |-> ##(BEAT_TO_WRITE-1) update)
  else $error("update of a beat missing D - 1 cycles after its taps were taken");
  a_landing_source :
  assert property (update |-> $past(lands, BEAT_TO_WRITE - 1))
  else $error("update landing without its beat");
  // A reset edge writes the centre spike, which shows as a change at the next edge.
  a_state_writes :
  assert property ($changed(state) && $past(rst_n) |-> $past(update || load))
  else $error("tap state changed without an update or a load");
  a_load_alone :
  assert property (!(load && update))
  else $error("load and update in one cycle");

  // TAPS UNCHANGED ACROSS A WINDOW THAT DOES NOT ADAPT
  logic [`BCEQ_TAP_WORDS*`BCEQ_TAP_W-1:0] opening_state;
  logic                                   window_adapts;
  logic [                            1:0] open_delay;

  always @(posedge clk) begin
    if (!rst_n) open_delay <= '0;
    else open_delay <= {open_delay[0], err_open};
    if (err_open) begin
      window_adapts <= err_open_desc[`BCEQ_D_EQ_EN] && !err_open_desc[`BCEQ_D_FREEZE] &&
          err_open_desc[`BCEQ_D_BANK_VALID] && !err_open_desc[`BCEQ_D_ILLEGAL] &&
          !err_open_desc[`BCEQ_D_ABORTED];
    end
    if (open_delay[1]) opening_state <= state;
  end

  a_frozen_window :
  assert property (err_close && !window_adapts |-> state == opening_state)
  else $error("taps changed across a window that does not adapt");
  a_no_update_frozen :
  assert property (update |-> window_adapts);

  // EVENTS
  a_one_event :
  assert property ($onehot0({snap_done, load_done, seg_done}))
  else $error("two events share event_seq in one cycle");

  logic [`BCEQ_SEQ_W-1:0] load_queue    [$];
  logic [`BCEQ_SEQ_W-1:0] window_queue  [$];
  logic [`BCEQ_SEQ_W-1:0] open_seq;
  int                     snap_requests;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_queue.delete();
      window_queue.delete();
      snap_requests = 0;
    end else begin
      if (err_open) open_seq <= err_open_desc[`BCEQ_D_SEQ];
      if (load) load_queue.push_back(err_open_desc[`BCEQ_D_SEQ]);
      if (err_valid && err_last) window_queue.push_back(err_desc[`BCEQ_D_SEQ]);
      if (snap_req) snap_requests++;
      if (load_done) begin
        if (load_queue.size() == 0) $error("load_done without a load");
        else if (load_queue.pop_front() != event_seq) $error("load_done out of order");
      end
      if (seg_done) begin
        if (window_queue.size() == 0) $error("seg_done without a window");
        else if (window_queue.pop_front() != event_seq) $error("seg_done out of order");
      end
      if (snap_done) begin
        if (snap_requests == 0) $error("snap_done without a request");
        else snap_requests--;
      end
    end
  end

  a_load_once :
  assert property (load |=> ##[0:4] load_done)
  else $error("load_done missing after a load");
  a_window_done :
  assert property (err_valid && err_last |-> ##[1:32] seg_done)
  else $error("seg_done missing after a window");

endmodule

bind bceq_adapt bceq_adapt_checker #(
    .LANES(LANES)
) u_adapt_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .err_valid    (err_valid),
    .err_first    (err_first),
    .err_last     (err_last),
    .err_desc     (err_desc),
    .err_open     (err_open),
    .err_open_desc(err_open_desc),
    .err_close    (err_close),
    .state        (state),
    .load         (load),
    .update       (update),
    .snap_req     (snap_req),
    .snap_done    (snap_done),
    .load_done    (load_done),
    .seg_done     (seg_done),
    .event_seq    (event_seq)
);
