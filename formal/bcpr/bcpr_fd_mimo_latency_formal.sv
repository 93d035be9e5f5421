// Latency of bcpr_fd_mimo at LANES 4: a segment's last bin to its spectrum slot complete
`include "bcpr_defines.vh"
`ifdef CHECK_SLOT
`define SLOT_MODEL
`endif

module bcpr_fd_mimo_latency_formal #(
    // last bin to the issue of the segment's last pair, at most
    parameter integer ISSUE_LAT = `BCPR_NFFT / 16 + 9,
    parameter integer DONE_LAT  = 15,                   // last pair issued to spec_done
    parameter integer SLOT_LAT  = ISSUE_LAT + DONE_LAT  // last bin to spec_done, at most
) (
    input logic clk,
    input logic rst_n,

    // BIN STREAM, FREE
    input logic                       bin_valid,
    input logic [4*2*`BCPR_FFT_W-1:0] bin_data0,
    input logic [4*2*`BCPR_FFT_W-1:0] bin_data1,
    input logic [   `BCPR_DESC_W-1:0] bin_desc,

    // C TABLE PORT AND SPECTRUM READS, FREE
    input logic                         tbl_bank,
    input logic                         c_req,
    input logic                         c_we,
    input logic [                 13:0] c_addr,
    input logic [                 31:0] c_wdata,
    input logic                         spec_rd_en,
    input logic [                  1:0] spec_rd_slot,
    input logic [`BCPR_LOG2_NFFT-2-1:0] spec_rd_addr
);

  localparam integer LANES = 4;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer BEAT_W = `BCPR_LOG2_NFFT - 2;
  localparam [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);
  localparam integer AGE_W = $clog2(SLOT_LAT + 2) + 1;
  localparam integer TIMERS = ISSUE_LAT / BEATS + 2;
  localparam integer TIMERS_W = $clog2(TIMERS + 1);

  logic                            c_ack;
  logic [                    31:0] c_rdata;
  logic                            spec_done;
  logic [        `BCPR_DESC_W-1:0] spec_desc;
  logic [LANES*2*`BCPR_IFFT_W-1:0] spec_rd_data0;
  logic [LANES*2*`BCPR_IFFT_W-1:0] spec_rd_data1;

  // BIN MARKS
  logic [              BEAT_W-1:0] beat_reg;
  wire                             bin_first = bin_valid && beat_reg == {BEAT_W{1'b0}};
  wire                             bin_last = bin_valid && beat_reg == LAST_BEAT;

  bcpr_fd_mimo #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bin_valid    (bin_valid),
      .bin_data0    (bin_data0),
      .bin_data1    (bin_data1),
      .bin_first    (bin_first),
      .bin_last     (bin_last),
      .bin_desc     (bin_desc),
      .tbl_bank     (tbl_bank),
      .c_req        (c_req),
      .c_we         (c_we),
      .c_addr       (c_addr),
      .c_wdata      (c_wdata),
      .c_ack        (c_ack),
      .c_rdata      (c_rdata),
      .spec_done    (spec_done),
      .spec_desc    (spec_desc),
      .spec_rd_en   (spec_rd_en),
      .spec_rd_slot (spec_rd_slot),
      .spec_rd_addr (spec_rd_addr),
      .spec_rd_data0(spec_rd_data0),
      .spec_rd_data1(spec_rd_data1)
  );

  // SEGMENT TIMERS
  // Cycles since each waiting segment's last bin, oldest first. Pairs are
  // issued in order, so the oldest segment is the one the next last pair
  // belongs to.
  wire                   issue_last = dut.pair_valid && dut.u_pair.pair_last;
  logic                  past_valid_reg = 1'b0;
  logic   [   AGE_W-1:0] age_reg                                             [0:TIMERS-1];
  logic   [TIMERS_W-1:0] owed_reg;

  integer                timer;
  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
      owed_reg <= {TIMERS_W{1'b0}};
    end else begin
      if (bin_valid) beat_reg <= beat_reg + 1'b1;
      for (timer = 0; timer < TIMERS; timer = timer + 1) begin
        if (issue_last && timer < TIMERS - 1)
          age_reg[timer] <= age_reg[timer+1] + (age_reg[timer+1] != {AGE_W{1'b1}});
        else age_reg[timer] <= age_reg[timer] + (age_reg[timer] != {AGE_W{1'b1}});
      end
      if (bin_last) age_reg[owed_reg-TIMERS_W'(issue_last)] <= AGE_W'(1);
      owed_reg <= owed_reg + bin_last - issue_last;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);
`ifdef GAPLESS
    assume (bin_valid);
`endif
  end

  // ISSUE TO SLOT COMPLETE
  logic [DONE_LAT-1:0] issue_history_reg;

  always @(posedge clk) begin
    if (!rst_n) issue_history_reg <= {DONE_LAT{1'b0}};
    else issue_history_reg <= {issue_history_reg[DONE_LAT-2:0], issue_last};
  end

  // PROPERTIES
  // The last pair of a segment is issued within ISSUE_LAT cycles of its last
  // bin, and spec_done follows it exactly DONE_LAT cycles later.
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
`ifdef CHECK_ISSUE
      a_issue_owed : assert (!issue_last || owed_reg != 0);
      if (owed_reg != 0) a_issue_latency : assert (age_reg[0] <= AGE_W'(ISSUE_LAT));
      a_owed_bound : assert (owed_reg < TIMERS);
`endif
`ifdef CHECK_DONE
      a_done_latency : assert (spec_done == issue_history_reg[DONE_LAT-1]);
`endif
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_slowest : cover (issue_last && age_reg[0] == AGE_W'(ISSUE_LAT));
      c_done : cover (spec_done);
    end
  end

`ifdef SLOT_MODEL
  // SLOT TIMER
  // One segment at a time waits for its slot, because SLOT_LAT is shorter
  // than a segment.
  logic             slot_owed_reg;
  logic [AGE_W-1:0] slot_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_owed_reg <= 1'b0;
      slot_age_reg  <= {AGE_W{1'b0}};
    end else begin
      if (bin_last) slot_owed_reg <= 1'b1;
      else if (spec_done) slot_owed_reg <= 1'b0;
      if (bin_last) slot_age_reg <= AGE_W'(1);
      else if (slot_age_reg != {AGE_W{1'b1}}) slot_age_reg <= slot_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_slot_slowest : cover (spec_done && slot_age_reg == AGE_W'(SLOT_LAT));
`ifdef CHECK_SLOT_BOUND
      a_slot_bound : assert (!slot_owed_reg || slot_age_reg <= AGE_W'(SLOT_LAT));
`endif
    end
  end
`endif

`ifdef CHECK_SLOT
  // PAIRING ORDER
  // Beat b of a segment holds key reverse(b), and its partner holds key
  // -reverse(b). For 2^j <= b < 2^(j+1) that partner is beat b with its j
  // low bits inverted, so the second beat of every pair is a beat whose bit
  // j - 1 is set. Beats 0 and 1 are their own partners. Each pair is one
  // queue item, issued in two cycles, or one for a beat that is its own
  // partner.
  localparam integer ITEMS = BEATS / 2 + 1;
  localparam integer NUM_W = BEAT_W + 3;  // wide enough for every sum below
  localparam integer FIFO_DEPTH = 72;
  localparam integer FIFO_ROWS = FIFO_DEPTH / 2;
  localparam integer HEAD_SLOTS = 6;
  localparam integer DATA_W = LANES * 4 * `BCPR_FFT_W;
  localparam integer ITEM_SELF = 2 * DATA_W + 2 * BEAT_W;
  localparam integer ITEM_LAST = ITEM_SELF + 1 + 11 + (11 - BEAT_W);  // after the index and wrap
  localparam integer ITEM_W = ITEM_LAST + 2;
  localparam integer CTL_LAST = 2 * 10 + 2 * 11 + 11 + 2;
  localparam integer DUT_STAGES = 13;
  localparam [NUM_W-1:0] DELAY = NUM_W'(2);  // reference queue, push to first issue
  localparam [NUM_W-1:0] PUSH_BOUND = NUM_W'(2 + 5 * BEATS / 4);
  localparam [NUM_W-1:0] ITEMS_N = NUM_W'(ITEMS);
  localparam [NUM_W-1:0] BEATS_N = NUM_W'(BEATS);
  localparam [AGE_W-1:0] PUSH_AGE = AGE_W'(6);  // last bin to its item counted in the queue

  function automatic [BEAT_W-1:0] partner_of(input [BEAT_W-1:0] beat);
    integer high;
    begin
      partner_of = beat;
      for (high = 1; high < BEAT_W; high = high + 1) begin
        if (beat >> high == 1) partner_of = beat ^ BEAT_W'((1 << high) - 1);
      end
    end
  endfunction

  function automatic [BEAT_W-1:0] reverse_bits(input [BEAT_W-1:0] value);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < BEAT_W; bit_index = bit_index + 1) begin
        reverse_bits[bit_index] = value[BEAT_W-1-bit_index];
      end
    end
  endfunction

  function automatic is_second(input [BEAT_W-1:0] beat);
    is_second = beat >= partner_of(beat);
  endfunction

  function automatic is_self(input [BEAT_W-1:0] beat);
    is_self = beat == partner_of(beat);
  endfunction

  function automatic [NUM_W-1:0] beat_work(input [BEAT_W-1:0] beat);
    beat_work = !is_second(beat) ? NUM_W'(0) : is_self(beat) ? NUM_W'(1) : NUM_W'(2);
  endfunction

  // Items of the beats before beat count, for count up to BEATS
  function automatic [NUM_W-1:0] items_before(input [NUM_W-1:0] count);
    integer high;
    begin
      items_before = count;
      for (high = 1; high <= BEAT_W; high = high + 1) begin
        if (count >> high == 1) begin
          items_before = (count > NUM_W'(3 << (high - 1))) ? count - NUM_W'((1 << high) - 1) :
              NUM_W'((1 << (high - 1)) + 1);
        end
      end
    end
  endfunction

  // Issue cycles of the first count items of a segment
  function automatic [NUM_W-1:0] item_work(input [NUM_W-1:0] count);
    item_work = (count <= NUM_W'(2)) ? count : {count[NUM_W-2:0], 1'b0} - NUM_W'(2);
  endfunction

  // Issue cycles of items before a position that may run into the next segment
  function automatic [NUM_W-1:0] run_work(input [NUM_W-1:0] position);
    run_work = (position < ITEMS_N) ? item_work(position) : BEATS_N + item_work(position - ITEMS_N);
  endfunction

  function automatic [NUM_W-1:0] beats_work(input [NUM_W-1:0] count);
    beats_work = item_work(items_before(count));
  endfunction

  function automatic [1:0] item_flags(input [NUM_W-1:0] position);
    reg [NUM_W-1:0] index;
    begin
      index = (position >= ITEMS_N) ? position - ITEMS_N : position;
      item_flags = {index == ITEMS_N - 1, index < NUM_W'(2)};
    end
  endfunction

  // GHOST PIPELINE
  // Beat numbers follow the pairing pipeline past the stages that drop them.
  // finish_reg is a reference queue that takes each pushed item two cycles
  // after its push and issues without gaps. The unit is never later than it
  // (a_queue_finish), and the pairing order bounds its backlog
  // (a_push_potential), so the issue bound holds for any gaps in the bins.
  logic [BEAT_W-1:0] hold_beat_reg;
  logic [BEAT_W-1:0] match_beat_reg;
  logic [BEAT_W-1:0] push_beat_reg;
  logic              match_any_reg;
  logic              push_any_reg;
  logic [BEAT_W-1:0] pushed_beats_reg;  // beats past the push stage in the segment
  logic [ NUM_W-1:0] head_item_reg;  // queue head, item of its segment
  logic              head_seg_reg;
  logic              popped_last_reg;
  logic [ NUM_W-1:0] finish_reg;  // cycles to issue every pushed item

  wire               in_valid = dut.u_pair.in_valid_reg;
  wire               key_valid = dut.u_pair.key_valid_reg;
  wire               hold_valid = dut.u_pair.hold_valid_reg;
  wire               queue_pop = dut.u_pair.queue_pop;
  wire               ghost_push = push_any_reg && is_second(push_beat_reg);
  wire  [ NUM_W-1:0] push_work = beat_work(push_beat_reg);

  always @(posedge clk) begin
    hold_beat_reg  <= dut.u_pair.key_beat_reg;
    match_beat_reg <= hold_beat_reg;
    push_beat_reg  <= match_beat_reg;
    if (!rst_n) begin
      match_any_reg    <= 1'b0;
      push_any_reg     <= 1'b0;
      pushed_beats_reg <= {BEAT_W{1'b0}};
      head_item_reg    <= {NUM_W{1'b0}};
      head_seg_reg     <= 1'b0;
      popped_last_reg  <= 1'b0;
      finish_reg       <= {NUM_W{1'b0}};
    end else begin
      match_any_reg   <= hold_valid;
      push_any_reg    <= match_any_reg;
      popped_last_reg <= queue_pop && head_item_reg == ITEMS_N - 1;
      if (push_any_reg) pushed_beats_reg <= pushed_beats_reg + 1'b1;
      if (queue_pop) begin
        head_item_reg <= (head_item_reg == ITEMS_N - 1) ? {NUM_W{1'b0}} : head_item_reg + 1'b1;
        if (head_item_reg == ITEMS_N - 1) head_seg_reg <= !head_seg_reg;
      end
      if (ghost_push) finish_reg <= ((finish_reg > DELAY) ? finish_reg : DELAY) + push_work - 1'b1;
      else if (finish_reg != {NUM_W{1'b0}}) finish_reg <= finish_reg - 1'b1;
    end
  end

  // ISSUE TIMER
  logic             issue_owed_reg;
  logic [AGE_W-1:0] issue_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_owed_reg <= 1'b0;
      issue_age_reg  <= {AGE_W{1'b0}};
    end else begin
      if (bin_last) issue_owed_reg <= 1'b1;
      else if (issue_last) issue_owed_reg <= 1'b0;
      if (bin_last) issue_age_reg <= AGE_W'(1);
      else if (issue_age_reg != {AGE_W{1'b1}}) issue_age_reg <= issue_age_reg + 1'b1;
    end
  end

  // QUEUE STATE
  wire [2:0] head_count = dut.u_pair.u_queue.head_count_reg;
  wire [1:0] arrive_count = dut.u_pair.u_queue.arrive_count_reg;
  wire arrive_odd = dut.u_pair.u_queue.arrive_odd_reg;
  wire fetch_odd = dut.u_pair.u_queue.fetch_odd_reg;
  wire write_odd = dut.u_pair.u_queue.write_odd_reg;
  wire [6:0] unfetched = dut.u_pair.u_queue.unfetched_reg;
  wire [6:0] queue_count = unfetched + 7'(arrive_count) + 7'(head_count);  // entries held
  wire [5:0] fetch_row = dut.u_pair.u_queue.fetch_row_reg;
  wire [5:0] write_row = dut.u_pair.u_queue.write_row_reg;
  wire [2:0] head_rd = dut.u_pair.u_queue.head_rd_reg;
  wire [2:0] head_wr = dut.u_pair.u_queue.head_wr_reg;
  wire phase = dut.u_pair.phase_reg;

  wire [NUM_W-1:0] fetch_entry = {NUM_W'(fetch_row), fetch_odd};
  wire [NUM_W-1:0] write_entry = {NUM_W'(write_row), write_odd};
  wire [NUM_W-1:0] fetch_end = fetch_entry + NUM_W'(unfetched);
  wire [NUM_W-1:0] head_end = NUM_W'(head_rd) + NUM_W'(head_count);
  wire [NUM_W-1:0] waiting_entry = NUM_W'(head_count) + NUM_W'(arrive_count);

  // Items in the pairing stages, by their beats
  wire in_item = in_valid && is_second(dut.u_pair.in_beat_reg);
  wire key_item = key_valid && is_second(dut.u_pair.key_beat_reg);
  wire hold_item = hold_valid && is_second(hold_beat_reg);
  wire match_item = match_any_reg && is_second(match_beat_reg);
  wire [NUM_W-1:0] pipe_beats = NUM_W'(in_valid) + NUM_W'(key_valid) + NUM_W'(hold_valid) +
      NUM_W'(match_any_reg) + NUM_W'(push_any_reg);
  wire [NUM_W-1:0] pipe_items = NUM_W'(in_item) + NUM_W'(key_item) + NUM_W'(hold_item) +
      NUM_W'(match_item) + NUM_W'(ghost_push);

  // Items between the queue head and the last bin, over two segments
  wire [NUM_W-1:0] bin_items = items_before(NUM_W'(beat_reg));
  wire [NUM_W-1:0] tail_position = (dut.u_pair.in_seg_reg ? ITEMS_N : {NUM_W{1'b0}}) + bin_items;
  wire [NUM_W-1:0] head_position = (head_seg_reg ? ITEMS_N : {NUM_W{1'b0}}) + head_item_reg;
  wire [NUM_W-1:0] items_in_flight = (tail_position >= head_position) ?
      tail_position - head_position : tail_position + NUM_W'(2 * ITEMS) - head_position;

  // Issue cycles left in the queue, and the wait before an empty head fills
  wire [NUM_W-1:0] queue_end = head_item_reg + NUM_W'(queue_count);
  wire [NUM_W-1:0] head_done = item_work(head_item_reg) + NUM_W'(phase);
  wire [NUM_W-1:0] queue_work = run_work(queue_end) - head_done;
  // A head entry that leaves this cycle while its successor still waits for
  // a row read leaves the head empty for one cycle.
  wire head_leaving = phase || head_item_reg < NUM_W'(2);
  wire next_in_row = fetch_odd ? unfetched != 7'd0 : unfetched >= 7'd2;
  wire head_gap = head_count == 3'd1 && arrive_count == 2'd0 && next_in_row && head_leaving;
  wire [NUM_W-1:0] head_wait = (queue_count == 7'd0) ? NUM_W'(0) :
      (head_count != 3'd0) ? NUM_W'(head_gap) :
      (arrive_count != 2'd0 || !fetch_odd) ? NUM_W'(1) : NUM_W'(2);
  wire [NUM_W-1:0] segment_work = BEATS_N - head_done;
  wire [NUM_W-1:0] segment_wait = (head_item_reg == ITEMS_N - 1 && head_count != 3'd0) ?
      NUM_W'(0) : head_wait;

  wire [NUM_W-1:0] pushed_work = beats_work(NUM_W'(pushed_beats_reg));
  wire [NUM_W-1:0] push_potential = finish_reg + BEATS_N - pushed_work + NUM_W'(pushed_beats_reg);

  // Flags of the pushed item and of a row arriving from the queue RAM
  wire [1:0] push_flags = {
    dut.u_pair.push_item_reg[ITEM_LAST], dut.u_pair.push_item_reg[ITEM_SELF]
  };
  wire [1:0] push_expect = {push_beat_reg == LAST_BEAT, is_self(push_beat_reg)};
  wire [1:0] arrive_low_flags = {
    dut.u_pair.u_queue.u_ram.g_flop.rdata_reg[ITEM_LAST],
    dut.u_pair.u_queue.u_ram.g_flop.rdata_reg[ITEM_SELF]
  };
  wire [1:0] arrive_high_flags = {
    dut.u_pair.u_queue.u_ram.g_flop.rdata_reg[ITEM_W+ITEM_LAST],
    dut.u_pair.u_queue.u_ram.g_flop.rdata_reg[ITEM_W+ITEM_SELF]
  };
  wire [1:0] arrive_low_expect = item_flags(head_item_reg + NUM_W'(head_count));
  wire [1:0] arrive_high_expect = item_flags(head_item_reg + waiting_entry - 1'b1);

  // INVARIANTS
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      // bin count and pairing stages
      a_beat_count : assert (dut.u_pair.beat_count_reg == beat_reg);
      if (in_valid) begin
        a_in_beat : assert (dut.u_pair.in_beat_reg == beat_reg - 1'b1);
        a_in_last : assert (dut.u_pair.in_last_reg == (dut.u_pair.in_beat_reg == LAST_BEAT));
      end
      if (key_valid) begin
        a_key_beat : assert (dut.u_pair.key_beat_reg == beat_reg - 1'b1 - in_valid);
        a_key_last : assert (dut.u_pair.key_last_reg == (dut.u_pair.key_beat_reg == LAST_BEAT));
        a_key_partner :
        assert (reverse_bits(dut.u_pair.key_partner_reg) == partner_of(dut.u_pair.key_beat_reg));
      end
      if (hold_valid) begin
        a_hold_beat : assert (hold_beat_reg == beat_reg - 1'b1 - in_valid - key_valid);
        a_hold_first : assert (dut.u_pair.hold_first_reg == !is_second(hold_beat_reg));
        a_hold_self : assert (dut.u_pair.hold_self_reg == is_self(hold_beat_reg));
        a_hold_last : assert (dut.u_pair.hold_last_reg == (hold_beat_reg == LAST_BEAT));
      end
      if (match_any_reg) begin
        a_match_beat :
        assert (match_beat_reg == beat_reg - 1'b1 - in_valid - key_valid - hold_valid);
      end
      a_match_valid :
      assert (dut.u_pair.match_valid_reg == (match_any_reg && is_second(match_beat_reg)));
      if (dut.u_pair.match_valid_reg) begin
        a_match_self : assert (dut.u_pair.match_self_reg == is_self(match_beat_reg));
        a_match_last : assert (dut.u_pair.match_last_reg == (match_beat_reg == LAST_BEAT));
      end
      if (push_any_reg) begin
        a_push_beat : assert (push_beat_reg == pushed_beats_reg);
      end
      a_pushed_beats : assert (pushed_beats_reg == beat_reg - BEAT_W'(pipe_beats));
      a_push_valid : assert (dut.u_pair.push_reg == ghost_push);
      if (ghost_push) begin
        a_push_flags : assert (push_flags == push_expect);
      end

      // queue bookkeeping
      a_queue_count : assert (NUM_W'(queue_count) == waiting_entry + NUM_W'(unfetched));
      a_queue_room : assert (queue_count < 7'(FIFO_DEPTH));
      a_items_in_flight : assert (items_in_flight == NUM_W'(queue_count) + pipe_items);
      a_head_item : assert (head_item_reg < ITEMS_N);
      a_flight_bound : assert (items_in_flight < ITEMS_N);
      a_head_rd : assert (head_rd < 3'(HEAD_SLOTS));
      a_head_wr :
      assert (NUM_W'(head_wr) == ((head_end >= HEAD_SLOTS) ? head_end - HEAD_SLOTS : head_end));
      a_rows : assert (fetch_row < 6'(FIFO_ROWS) && write_row < 6'(FIFO_ROWS));
      a_entries :
      assert (write_entry == ((fetch_end >= FIFO_DEPTH) ? fetch_end - FIFO_DEPTH : fetch_end));

      // queue control states, closed under any push and pop
      a_head_reserved : assert (waiting_entry <= NUM_W'(HEAD_SLOTS) && arrive_count != 2'd3);
      if (arrive_count != 2'd0) begin
        a_arrive_row : assert (!fetch_odd && arrive_odd == (arrive_count == 2'd1));
      end
      if (arrive_count == 2'd0 && arrive_odd) a_arrive_odd : assert (fetch_odd);
      if (head_count == 3'd0) begin
        a_dry_head : assert (unfetched <= 7'd1);
        if (arrive_count == 2'd0 && !arrive_odd) a_dry_fetch : assert (!fetch_odd);
      end
      if (fetch_odd && !(arrive_odd && head_count >= 3'd4)) begin
        a_odd_fetch : assert (unfetched <= 7'd1);
      end
      if (!fetch_odd && head_count <= 3'd2 && arrive_count <= 2'd1) begin
        a_short_head :
        assert (unfetched <= ((arrive_count == 2'd0 && head_count != 3'd0) ? 7'd2 : 7'd1));
      end
      if (!fetch_odd && head_count <= 3'd1 && arrive_count == 2'd2) begin
        a_short_row : assert (unfetched <= 7'd1);
      end
      if (head_count == 3'd3 && arrive_count == 2'd0 && !fetch_odd && unfetched >= 7'd3) begin
        a_three_even : assert (!unfetched[0]);
      end
      if (head_count == 3'd4 && arrive_count == 2'd0 && arrive_odd && unfetched >= 7'd2) begin
        a_four_odd : assert (unfetched[0]);
      end

      // queue contents
      if (arrive_count == 2'd2) begin
        a_arrive_low : assert (arrive_low_flags == arrive_low_expect);
      end
      if (arrive_count != 2'd0) begin
        a_arrive_high : assert (arrive_high_flags == arrive_high_expect);
      end
      if (phase) begin
        a_phase_head : assert (head_count != 3'd0 && head_item_reg >= NUM_W'(2));
      end

      // issue and the reference queue
      a_popped_last : assert (issue_last == popped_last_reg);
      a_head_segment :
      assert ((head_seg_reg != dut.u_pair.in_seg_reg) == (issue_owed_reg && !popped_last_reg));
      a_finish_bound : assert (finish_reg <= PUSH_BOUND);
      a_push_potential : assert (push_potential <= PUSH_BOUND);
      a_queue_finish : assert (queue_work + head_wait <= finish_reg + 1'b1);

      // issue latency
      a_issue_owed : assert (!issue_last || issue_owed_reg);
      if (issue_owed_reg) begin
        a_issue_age : assert (issue_age_reg <= AGE_W'(ISSUE_LAT));
        a_issue_beats : assert (AGE_W'(beat_reg) < issue_age_reg);
        case (issue_age_reg)
          AGE_W'(1): a_last_in : assert (in_valid && dut.u_pair.in_beat_reg == LAST_BEAT);
          AGE_W'(2): a_last_key : assert (key_valid && dut.u_pair.key_beat_reg == LAST_BEAT);
          AGE_W'(3): a_last_hold : assert (hold_valid && hold_beat_reg == LAST_BEAT);
          AGE_W'(4): a_last_match : assert (match_any_reg && match_beat_reg == LAST_BEAT);
          AGE_W'(5): a_last_push : assert (push_any_reg && push_beat_reg == LAST_BEAT);
          default:   ;
        endcase
        a_issue_started : assert (issue_age_reg != {AGE_W{1'b0}});
        if (issue_age_reg >= PUSH_AGE && !issue_last) begin
          a_issue_head : assert (ITEMS_N - head_item_reg <= NUM_W'(queue_count));
          a_issue_work :
          assert (NUM_W'(issue_age_reg) + segment_work + segment_wait <= NUM_W'(ISSUE_LAT));
        end
      end

      // slot complete
      a_done_pending : assert (dut.done_pending_reg == issue_history_reg[DUT_STAGES]);
      a_done_latency : assert (spec_done == issue_history_reg[DONE_LAT-1]);
      a_history_single :
      assert ((issue_history_reg & (issue_history_reg - 1'b1)) == {DONE_LAT{1'b0}});
      if (issue_owed_reg) begin
        a_slot_issue : assert (slot_owed_reg && slot_age_reg == issue_age_reg);
        a_issue_history : assert (issue_history_reg == {DONE_LAT{1'b0}});
      end
      if (slot_owed_reg) begin
        a_slot_pending : assert (issue_owed_reg || issue_history_reg != {DONE_LAT{1'b0}});
        a_slot_beats : assert (AGE_W'(beat_reg) < slot_age_reg);
        a_slot_latency : assert (slot_age_reg <= AGE_W'(SLOT_LAT));
      end
      a_slot_done : assert (!spec_done || slot_owed_reg);
    end
  end

  // QUEUE CONTENTS
  // Every entry holds the flags of its item, counted from the head.
  genvar slot;
  genvar entry;
  genvar stage;
  generate
    for (slot = 0; slot < HEAD_SLOTS; slot = slot + 1) begin : g_head
      wire [NUM_W-1:0] offset = (NUM_W'(slot) >= NUM_W'(head_rd)) ? NUM_W'(slot) - head_rd :
          NUM_W'(slot + HEAD_SLOTS) - head_rd;
      wire [1:0] flags = {
        dut.u_pair.u_queue.head_data_reg[slot][ITEM_LAST],
        dut.u_pair.u_queue.head_data_reg[slot][ITEM_SELF]
      };
      wire [1:0] expect_flags = item_flags(head_item_reg + offset);
      always @(posedge clk) begin
        if (past_valid_reg && rst_n && offset < NUM_W'(head_count)) begin
          a_head_flags : assert (flags == expect_flags);
        end
      end
    end

    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_entry
      wire [NUM_W-1:0] offset = (NUM_W'(entry) >= fetch_entry) ? NUM_W'(entry) - fetch_entry :
          NUM_W'(entry + FIFO_DEPTH) - fetch_entry;
      wire in_half = write_odd && NUM_W'(entry) == {NUM_W'(write_row), 1'b0};
      wire [1:0] flags = in_half ?
          {dut.u_pair.u_queue.half_reg[ITEM_LAST], dut.u_pair.u_queue.half_reg[ITEM_SELF]} :
          {dut.u_pair.u_queue.u_ram.g_flop.mem_reg[entry/2][(entry%2)*ITEM_W+ITEM_LAST],
           dut.u_pair.u_queue.u_ram.g_flop.mem_reg[entry/2][(entry%2)*ITEM_W+ITEM_SELF]};
      wire [1:0] expect_flags = item_flags(head_item_reg + waiting_entry + offset);
      always @(posedge clk) begin
        if (past_valid_reg && rst_n && offset < NUM_W'(unfetched)) begin
          a_entry_flags : assert (flags == expect_flags);
        end
      end
    end

    // WRITE PIPELINE
    for (stage = 1; stage <= DUT_STAGES; stage = stage + 1) begin : g_write
      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          a_write_pipe :
          assert ((dut.valid_pipe_reg[stage] && dut.control_pipe_reg[stage][CTL_LAST]) ==
                  issue_history_reg[stage-1]);
        end
      end
    end

    for (stage = 0; stage < DONE_LAT; stage = stage + 1) begin : g_history
      always @(posedge clk) begin
        if (past_valid_reg && rst_n && issue_history_reg[stage]) begin
          a_slot_history : assert (slot_owed_reg && slot_age_reg <= AGE_W'(ISSUE_LAT + stage + 1));
        end
      end
    end
  endgenerate
`endif

endmodule
