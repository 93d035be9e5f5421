// Waits of bcpr_theta_ctrl over a stream of segments at LANES 4 and a reduced FFT length
`include "bcpr_defines.vh"

module bcpr_theta_waits_formal #(
    parameter integer GAP = 8,  // spec_done to the next spec_done, at least
    parameter integer MAX_SPAN = `BCPR_NFFT,  // e - m + 1, at most
    parameter integer IFFT_LAT = 4,  // inverse FFT input beat to output beat
    parameter integer IDLE_TAIL = 28,  // last y beat to s2_idle high, at most
    parameter integer CREDIT_TAIL = 59,  // last y beat to the window's credit returned, at most
    parameter integer READ_LAT = 5,  // spec_done to the first spectrum read
    parameter integer START_LAT = 6,  // first theta to stage-2 start
    parameter integer CHECK_START = 1  // check the stage-2 start as well as the read
) (
    input logic clk,
    input logic rst_n,

    // SPECTRUM SLOTS AND STAGE-2 RETURNS, FREE
    input logic                    spec_done,
    input logic [`BCPR_DESC_W-1:0] spec_desc,
    input logic                    idle_early,    // s2_idle returns before its deadline
    input logic                    credit_early,  // the oldest window returns before its deadline
    input logic                    ifft_body      // an inverse FFT output beat other than a first
);

  localparam integer LANES = 4;
  localparam integer LANE_BITS = 2;
  localparam integer BEAT_ADDR_W = `BCPR_LOG2_NFFT - LANE_BITS;
  localparam integer OUT_DEPTH = `BCPR_MAX_WINDOW / LANES;  // output FIFO beats
  localparam integer TIME_W = 12;

  logic spec_rd_en;
  logic [1:0] spec_rd_slot;
  logic [BEAT_ADDR_W-1:0] spec_rd_addr;
  logic spec_release;
  logic ifft_in_valid;
  logic ifft_in_last;
  logic theta_keep;
  logic theta_pop;
  logic rotate_enable;
  logic store_rd_en;
  logic [2:0] store_rd_slot;
  logic [BEAT_ADDR_W-1:0] store_rd_addr;
  logic store_release;
  logic [11:0] out_credit;
  logic s2_start;
  logic [11:0] s2_beats;
  logic s2_idle;
  logic y_valid;
  logic y_first;
  wire y_last = dut.y_last;  // internal to the control
  logic [10:0] y_index;
  logic [`BCPR_DESC_W-1:0] y_desc;

  // INVERSE FFT CONTRACT
  // The first beat of a block without gaps leaves exactly IFFT_LAT cycles
  // after the block's first input beat. Only first beats reach the control
  // (the other output beats only mark theta_keep), so they are left free.
  // Two timers cover IFFT_LAT up to two blocks.
  logic ifft_block_open_reg;
  logic ifft_new_busy_reg;  // the latest block's first beat is owed
  logic [TIME_W-1:0] ifft_new_time_reg;
  logic ifft_old_busy_reg;  // the block before it
  logic [TIME_W-1:0] ifft_old_time_reg;
  wire ifft_in_first = ifft_in_valid && !ifft_block_open_reg;
  wire ifft_new_due = ifft_new_busy_reg && ifft_new_time_reg == TIME_W'(IFFT_LAT);
  wire ifft_old_due = ifft_old_busy_reg && ifft_old_time_reg == TIME_W'(IFFT_LAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      ifft_block_open_reg <= 1'b0;
      ifft_new_busy_reg   <= 1'b0;
      ifft_new_time_reg   <= {TIME_W{1'b0}};
      ifft_old_busy_reg   <= 1'b0;
      ifft_old_time_reg   <= {TIME_W{1'b0}};
    end else begin
      if (ifft_in_valid) ifft_block_open_reg <= !ifft_in_last;
      if (ifft_in_first) begin
        ifft_old_busy_reg <= ifft_new_busy_reg && !ifft_new_due;
        ifft_old_time_reg <= ifft_new_time_reg + 1'b1;
        ifft_new_busy_reg <= 1'b1;
        ifft_new_time_reg <= TIME_W'(1);
      end else begin
        ifft_old_busy_reg <= ifft_old_busy_reg && !ifft_old_due;
        ifft_old_time_reg <= ifft_old_time_reg + 1'b1;
        ifft_new_busy_reg <= ifft_new_busy_reg && !ifft_new_due;
        ifft_new_time_reg <= ifft_new_time_reg + 1'b1;
      end
    end
  end

  wire ifft_out_first = ifft_new_due || ifft_old_due;
  wire ifft_out_valid = ifft_out_first || ifft_body;

  bcpr_theta_ctrl #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .spec_done     (spec_done),
      .spec_desc     (spec_desc),
      .spec_rd_en    (spec_rd_en),
      .spec_rd_slot  (spec_rd_slot),
      .spec_rd_addr  (spec_rd_addr),
      .spec_release  (spec_release),
      .ifft_in_valid (ifft_in_valid),
      .ifft_in_last  (ifft_in_last),
      .ifft_out_valid(ifft_out_valid),
      .ifft_out_first(ifft_out_first),
      .theta_keep    (theta_keep),
      .theta_pop     (theta_pop),
      .rotate_enable (rotate_enable),
      .store_rd_en   (store_rd_en),
      .store_rd_slot (store_rd_slot),
      .store_rd_addr (store_rd_addr),
      .store_release (store_release),
      .out_credit    (out_credit),
      .s2_start      (s2_start),
      .s2_beats      (s2_beats),
      .s2_idle       (s2_idle),
      .y_valid       (y_valid),
      .y_first       (y_first),
      .y_index       (y_index),
      .y_desc        (y_desc)
  );

  logic past_valid_reg = 1'b0;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
  end

  // STAGE-2 IDLE CONTRACT
  // The pilot unit holds s2_idle low from the cycle after a y beat until the
  // cycle after its last w beat, which comes at most IDLE_TAIL - 1 cycles
  // after the last y beat.
  logic       idle_reg;
  logic       tail_on_reg;
  logic [5:0] tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg    <= 1'b1;
      tail_on_reg <= 1'b0;
      tail_reg    <= 6'd0;
    end else if (y_valid) begin
      idle_reg    <= 1'b0;
      tail_on_reg <= y_last;
      tail_reg    <= 6'd1;
    end else if (tail_on_reg) begin
      tail_reg <= tail_reg + 6'd1;
      if (idle_early || tail_reg == 6'(IDLE_TAIL - 1)) begin
        idle_reg    <= 1'b1;
        tail_on_reg <= 1'b0;
      end
    end
  end

  assign s2_idle = idle_reg;

  // OUTPUT CREDIT CONTRACT
  // A window's beats are charged at s2_start and come back all at once, no
  // later than CREDIT_TAIL cycles after its last y beat. The output unit
  // with the sink ready returns them one by one and earlier, and more credit
  // never delays a start, so this is the pessimistic case.
  logic [11:0] credit_reg;
  logic [11:0] window_beats_reg[0:1];  // oldest first
  logic [1:0] windows_reg;
  logic [1:0] closed_reg;  // windows whose last y beat has passed
  logic [6:0] drain_reg;  // cycles since the oldest window's last y beat

  wire oldest_closed = closed_reg != 2'd0;
  wire credit_return = oldest_closed && (credit_early || drain_reg == 7'(CREDIT_TAIL - 1));

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg  <= 12'(OUT_DEPTH);
      windows_reg <= 2'd0;
      closed_reg  <= 2'd0;
      drain_reg   <= 7'd0;
    end else begin
      credit_reg <= credit_reg - (s2_start ? s2_beats : 12'd0) +
          (credit_return ? window_beats_reg[0] : 12'd0);
      if (credit_return) window_beats_reg[0] <= window_beats_reg[1];
      if (s2_start) window_beats_reg[windows_reg-(credit_return?2'd1 : 2'd0)] <= s2_beats;
      windows_reg <= windows_reg + s2_start - credit_return;
      closed_reg  <= closed_reg + (y_valid && y_last) - credit_return;
      if (credit_return || !oldest_closed) drain_reg <= 7'd0;
      else drain_reg <= drain_reg + 7'd1;
    end
  end

  assign out_credit = credit_reg;

  // SEGMENT SOURCE
  logic [TIME_W-1:0] since_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_done_reg <= TIME_W'(GAP);
    end else if (spec_done) begin
      since_done_reg <= TIME_W'(1);
    end else if (since_done_reg != TIME_W'(GAP)) begin
      since_done_reg <= since_done_reg + 1'b1;
    end
  end

  wire [`BCPR_LOG2_NFFT-1:0] desc_first = spec_desc[`BCPR_D_FIRST];
  wire [`BCPR_LOG2_NFFT-1:0] desc_last = spec_desc[`BCPR_D_LAST];
  wire [`BCPR_LOG2_NFFT-1:0] desc_len = spec_desc[`BCPR_D_LEN];

  always @(*) begin
    assume (rst_n == past_valid_reg);

    // Slots complete no closer than GAP cycles. Samples m to e lie inside
    // the block with m a multiple of LANES, and the window is whole beats
    // inside m to e.
    if (spec_done) begin
      assume (since_done_reg == TIME_W'(GAP));
      assume (desc_first[LANE_BITS-1:0] == 0);
      assume (desc_last >= desc_first);
      assume ({1'b0, desc_last} - {1'b0, desc_first} < MAX_SPAN);
      assume (spec_desc[`BCPR_D_FIRST] < `BCPR_NFFT && spec_desc[`BCPR_D_LAST] < `BCPR_NFFT);
      assume (desc_len != 0 && desc_len[LANE_BITS-1:0] == 0);
      assume (spec_desc[`BCPR_D_LEN] <= `BCPR_MAX_WINDOW);
      assume ({1'b0, desc_len} <= {1'b0, desc_last} - {1'b0, desc_first} + 1'b1);
    end
  end

  // WAIT TIMERS
  // Slots complete at least GAP cycles apart and inverse FFT blocks start at
  // least a block apart, both more than either bound here, so one timer each
  // is enough and a second event while one is owed is a failure.
  logic       read_owed_reg;
  logic [3:0] read_wait_reg;
  logic       start_owed_reg;
  logic [3:0] start_wait_reg;

  wire        read_begin = spec_release;
  wire        theta_begin = ifft_out_valid && ifft_out_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_owed_reg  <= 1'b0;
      read_wait_reg  <= 4'd0;
      start_owed_reg <= 1'b0;
      start_wait_reg <= 4'd0;
    end else begin
      if (spec_done) begin
        read_owed_reg <= 1'b1;
        read_wait_reg <= 4'd1;
      end else if (read_begin) begin
        read_owed_reg <= 1'b0;
      end else if (read_wait_reg != 4'd15) begin
        read_wait_reg <= read_wait_reg + 4'd1;
      end
      if (theta_begin) begin
        start_owed_reg <= 1'b1;
        start_wait_reg <= 4'd1;
      end else if (s2_start) begin
        start_owed_reg <= 1'b0;
      end else if (start_wait_reg != 4'd15) begin
        start_wait_reg <= start_wait_reg + 4'd1;
      end
    end
  end

  // PROPERTIES
  // The read of every slot starts within READ_LAT cycles of spec_done, and
  // stage 2 of every segment within START_LAT cycles of its first theta, as
  // for a segment alone: neither waits for room in the theta FIFO nor for
  // the previous segment to leave stage 2. The inverse FFT contract holds
  // only for blocks without gaps and at most two blocks in the core.
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      a_read_owed : assert (!read_begin || read_owed_reg);
      a_read_once : assert (!(spec_done && read_owed_reg && !read_begin));
      if (read_owed_reg) a_read_wait : assert (read_wait_reg <= 4'(READ_LAT));
      if (CHECK_START != 0) begin
        a_start_owed : assert (!s2_start || start_owed_reg);
        a_start_once : assert (!(theta_begin && start_owed_reg && !s2_start));
        if (start_owed_reg) a_start_wait : assert (start_wait_reg <= 4'(START_LAT));
      end
      a_credit : assert (credit_reg <= 12'(OUT_DEPTH) && windows_reg <= 2'd2);
      a_ifft_blocks : assert (!(ifft_in_first && ifft_old_busy_reg && !ifft_old_due));
      a_ifft_gapless : assert (!ifft_block_open_reg || ifft_in_valid);
    end
  end

`ifdef CHECK_PHASE
  // SEGMENT RECORDS
  // The last three segments with their age in cycles since spec_done, last
  // beat and window beats. When slots complete at least GAP cycles apart and
  // neither the read nor stage 2 waits, every register of the control that
  // decides a start is a function of these ages. The invariants below state
  // those functions, so that the waits are proved by induction.
  localparam integer RECORDS = 3;
  localparam integer AGE_W = 12;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer THETA_BEATS = 2 * BEATS;
  localparam integer FREE_W = $clog2(THETA_BEATS + 1);
  localparam integer SPEC_DELAY = `BCPR_SPEC_RD_LAT + 1;
  localparam integer Y_STAGE = 9;

  // Ages of the steps of a segment
  localparam integer READ_AGE = 5;  // first spectrum read
  localparam integer IN_AGE = READ_AGE + SPEC_DELAY;  // first inverse FFT input beat
  localparam integer OUT_AGE = IN_AGE + IFFT_LAT;  // first theta
  localparam integer GO_AGE = OUT_AGE + 5;  // stage 2 granted
  localparam integer POP_AGE = GO_AGE + 1;  // s2_start and the first theta pop
  localparam integer Y_AGE = POP_AGE + Y_STAGE;  // first y beat

  logic [RECORDS-1:0] rec_valid_reg;
  logic [RECORDS-1:0][AGE_W-1:0] rec_age_reg;
  logic [RECORDS-1:0][BEAT_ADDR_W-1:0] rec_last_beat_reg;
  logic [RECORDS-1:0][11:0] rec_beats_reg;

  wire  [BEAT_ADDR_W-1:0] done_last_beat = desc_last[`BCPR_LOG2_NFFT-1:LANE_BITS] -
      desc_first[`BCPR_LOG2_NFFT-1:LANE_BITS];
  wire [11:0] done_beats = 12'(desc_len >> LANE_BITS);
  integer record;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= {RECORDS{1'b0}};
    end else if (spec_done) begin
      rec_valid_reg <= {rec_valid_reg[RECORDS-2:0], 1'b1};
    end
    for (record = 0; record < RECORDS; record = record + 1) begin
      if (rec_age_reg[record] != AGE_MAX) rec_age_reg[record] <= rec_age_reg[record] + 1'b1;
    end
    if (spec_done) begin
      for (record = RECORDS - 1; record > 0; record = record - 1) begin
        rec_age_reg[record] <= (rec_age_reg[record-1] != AGE_MAX) ? rec_age_reg[record-1] + 1'b1 :
            AGE_MAX;
        rec_last_beat_reg[record] <= rec_last_beat_reg[record-1];
        rec_beats_reg[record] <= rec_beats_reg[record-1];
      end
      rec_age_reg[0] <= AGE_W'(1);
      rec_last_beat_reg[0] <= done_last_beat;
      rec_beats_reg[0] <= done_beats;
    end
  end

  // EXPECTED STATE BY RECORD
  wire [RECORDS-1:0] in_queue;  // written, read not started
  wire [RECORDS-1:0] reading;
  wire [RECORDS-1:0] in_ifft;  // read started, first theta not out
  wire [RECORDS-1:0] in_guard;  // first theta out, stage 2 not granted
  wire [RECORDS-1:0] granting;
  wire [RECORDS-1:0] popping;
  wire [RECORDS-1:0] busy;
  wire [RECORDS-1:0] y_after;  // the cycle after a y beat
  wire [RECORDS-1:0] started;  // s2_start seen
  wire [RECORDS-1:0] y_started;  // s2_idle has dropped for it
  wire [RECORDS-1:0] start_owed;
  wire [RECORDS-1:0] head_ready;  // the stage-2 head registers hold it
  wire [RECORDS-1:0][AGE_W-1:0] theta_held;
  wire [RECORDS-1:0][AGE_W-1:0] y_last_age;

  genvar index;
  generate
    for (index = 0; index < RECORDS; index = index + 1) begin : g_record
      wire [AGE_W-1:0] age = rec_age_reg[index];
      wire [AGE_W-1:0] last_beat = AGE_W'(rec_last_beat_reg[index]);
      wire on = rec_valid_reg[index];
      wire older_gone;

      if (index == RECORDS - 1) begin : g_oldest
        assign older_gone = 1'b1;
      end else begin : g_younger
        assign older_gone = !rec_valid_reg[index+1] || rec_age_reg[index+1] >= AGE_W'(GO_AGE + 2);
      end

      assign y_last_age[index] = AGE_W'(Y_AGE) + last_beat;
      assign in_queue[index] = on && age >= 2 && age <= AGE_W'(READ_AGE - 1);
      assign reading[index] = on && age >= AGE_W'(READ_AGE) && age <= AGE_W'(READ_AGE + BEATS - 1);
      assign in_ifft[index] = on && age >= AGE_W'(READ_AGE) && age <= AGE_W'(OUT_AGE);
      assign in_guard[index] = on && age > AGE_W'(OUT_AGE) && age < AGE_W'(GO_AGE);
      assign granting[index] = on && age == AGE_W'(GO_AGE);
      assign popping[index] = on && age >= AGE_W'(POP_AGE) && age <= AGE_W'(POP_AGE) + last_beat;
      assign busy[index] = on && age >= AGE_W'(POP_AGE) && age <= y_last_age[index];
      assign y_after[index] = on && age > AGE_W'(Y_AGE) && age <= y_last_age[index] + 1'b1;
      assign started[index] = on && age > AGE_W'(POP_AGE);
      assign y_started[index] = on && age > AGE_W'(Y_AGE);
      assign start_owed[index] = on && age > AGE_W'(OUT_AGE) && age <= AGE_W'(POP_AGE);
      assign head_ready[index] = on && age >= 3 && age <= AGE_W'(GO_AGE) && older_gone;
      assign theta_held[index] = (!on || age < AGE_W'(READ_AGE)) ? {AGE_W{1'b0}} :
          (age <= AGE_W'(POP_AGE)) ? last_beat + 1'b1 :
          (age <= AGE_W'(POP_AGE + 1) + last_beat) ? last_beat + 1'b1 - (age - AGE_W'(POP_AGE)) :
          {AGE_W{1'b0}};
    end
  endgenerate

  function automatic [3:0] count3(input [RECORDS-1:0] flags);
    count3 = 4'(flags[0]) + 4'(flags[1]) + 4'(flags[2]);
  endfunction

  wire [3:0] ptr_queue = 4'(dut.write_ptr_reg - dut.ifft_ptr_reg);
  wire [3:0] ptr_ifft = 4'(dut.ifft_ptr_reg - dut.out_ptr_reg);
  wire [3:0] ptr_guard = 4'(dut.out_ptr_reg - dut.started_ptr_reg);
  wire [3:0] ptr_grant = 4'(dut.started_ptr_reg - dut.s2_ptr_reg);
  wire [3:0] queue_offset = (rec_valid_reg[0] && rec_age_reg[0] < 2) ? 4'd0 : 4'd1;

  // Output credit windows: the charged records, of which the youngest
  // windows_reg are still held
  wire [RECORDS-1:0] charged = started;
  wire [1:0] first_charged = charged[0] ? 2'd0 : charged[1] ? 2'd1 : 2'd2;
  wire [RECORDS-1:0] held;
  wire [1:0] oldest_held = first_charged + windows_reg - 2'd1;

  generate
    for (index = 0; index < RECORDS; index = index + 1) begin : g_held
      assign held[index] = charged[index] && 2'(index) >= first_charged &&
          3'(index) < {1'b0, first_charged} + {1'b0, windows_reg};
    end
  endgenerate

  wire [RECORDS-1:0] y_latest;  // the youngest record whose y stream has begun

  assign y_latest[0] = y_started[0];
  assign y_latest[1] = y_started[1] && !y_started[0];
  assign y_latest[2] = y_started[2] && !y_started[1] && !y_started[0];

  // PHASE INVARIANTS
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      a_since :
      assert (since_done_reg == (rec_valid_reg[0] ?
          ((rec_age_reg[0] < AGE_W'(GAP)) ? TIME_W'(rec_age_reg[0]) : TIME_W'(GAP)) : TIME_W'(GAP)));
      a_order : assert (rec_valid_reg[0] || !rec_valid_reg[1]);
      a_order_old : assert (rec_valid_reg[1] || !rec_valid_reg[2]);
      if (rec_valid_reg[1]) begin
        a_gap1 :
        assert ({1'b0, rec_age_reg[1]} >= {1'b0, rec_age_reg[0]} + (AGE_W + 1)'(GAP) ||
                         rec_age_reg[1] == AGE_MAX);
      end
      if (rec_valid_reg[2]) begin
        a_gap2 :
        assert ({1'b0, rec_age_reg[2]} >= {1'b0, rec_age_reg[1]} + (AGE_W + 1)'(GAP) ||
                         rec_age_reg[2] == AGE_MAX);
      end

      // Slot read
      a_done : assert (dut.spec_done_reg == (rec_valid_reg[0] && rec_age_reg[0] == 1));
      a_ptr_queue : assert (ptr_queue == count3(in_queue));
      a_head_valid :
      assert (dut.head_valid_reg == (rec_valid_reg[0] && rec_age_reg[0] >= 3 &&
          rec_age_reg[0] <= AGE_W'(READ_AGE)));
      if (rec_valid_reg[0] && rec_age_reg[0] >= 4 && rec_age_reg[0] < AGE_W'(READ_AGE)) begin
        a_room_ok : assert (dut.room_ok_reg);
      end
      if (dut.room_ok_reg) begin
        a_room_when :
        assert (rec_valid_reg[0] && rec_age_reg[0] >= 4 && rec_age_reg[0] <= AGE_W'(READ_AGE + 1));
      end
      if (rec_valid_reg[0] && rec_age_reg[0] >= 3 && rec_age_reg[0] <= AGE_W'(READ_AGE)) begin
        a_head_last : assert (dut.head_last_beat_reg == rec_last_beat_reg[0]);
      end
      a_rd_en : assert (dut.spec_rd_en_reg == (reading != 0));
      if (reading[0])
        a_rd_addr0 :
        assert (dut.spec_rd_addr_reg == BEAT_ADDR_W'(rec_age_reg[0] - AGE_W'(READ_AGE)));
      if (reading[1])
        a_rd_addr1 :
        assert (dut.spec_rd_addr_reg == BEAT_ADDR_W'(rec_age_reg[1] - AGE_W'(READ_AGE)));
      if (reading == 0) a_rd_idle : assert (dut.spec_rd_addr_reg == 0);
      a_reading_one : assert (!reading[2] && !(reading[0] && reading[1]));
      a_release :
      assert (dut.spec_release_reg == (rec_valid_reg[0] && rec_age_reg[0] == AGE_W'(READ_AGE)));
      a_read_owed_age :
      assert (read_owed_reg == (rec_valid_reg[0] && rec_age_reg[0] <= AGE_W'(READ_AGE)));
      if (read_owed_reg) a_read_wait_age : assert (read_wait_reg == 4'(rec_age_reg[0]));
      a_free :
      assert (dut.free_reg == FREE_W'(THETA_BEATS - theta_held[0] - theta_held[1] - theta_held[2]));

      // Inverse FFT input and output
      a_ptr_ifft : assert (ptr_ifft == count3(in_ifft));
      a_ptr_guard : assert (ptr_guard == count3(in_guard));
      a_ptr_grant : assert (ptr_grant == count3(granting));
      a_start_owed_age : assert (start_owed_reg == (start_owed != 0));

      // Stage 2
      a_busy : assert (dut.s2_busy_reg == (busy != 0));
      a_y_recent : assert (dut.y_recent_reg == (y_after != 0));
      a_read_active : assert (dut.read_active_reg == (popping != 0));
    end
  end

  generate
    for (index = 0; index < RECORDS; index = index + 1) begin : g_record_checks
      wire [AGE_W-1:0] age = rec_age_reg[index];
      wire on = rec_valid_reg[index];
      wire [AGE_W-1:0] last_beat = AGE_W'(rec_last_beat_reg[index]);
      wire [2:0] slot = 3'(dut.write_ptr_reg - queue_offset - 4'(index));
      wire [`BCPR_LOG2_NFFT-1:0] head_length = dut.s2_head_desc_reg[`BCPR_D_LEN];

      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          if (on) begin
            a_record :
            assert (rec_beats_reg[index] != 0 && rec_beats_reg[index] <= 12'(OUT_DEPTH) &&
                               rec_beats_reg[index] <= 12'(rec_last_beat_reg[index]) + 1'b1 &&
                               last_beat <= AGE_W'((MAX_SPAN - 1) / LANES));
          end
          if (on && age >= 2 && age <= AGE_W'(GO_AGE)) begin
            a_queue_last : assert (dut.queue_last_beat_reg[slot] == rec_last_beat_reg[index]);
            a_queue_beats :
            assert (12'(dut.queue_desc_reg[slot][`BCPR_D_LEN] >> LANE_BITS) == rec_beats_reg[index]);
          end
          if (head_ready[index]) begin
            a_s2_head_last : assert (dut.s2_head_last_beat_reg == rec_last_beat_reg[index]);
            a_s2_head_beats : assert (12'(head_length >> LANE_BITS) == rec_beats_reg[index]);
          end
          if (start_owed[index]) begin
            a_start_wait_age : assert (start_wait_reg == 4'(age - AGE_W'(OUT_AGE)));
          end
          if (popping[index]) begin
            a_read_count :
            assert (AGE_W'(dut.read_count_reg) == last_beat - (age - AGE_W'(POP_AGE)));
          end
          if (on && age == AGE_W'(POP_AGE)) begin
            a_s2_beats : assert (s2_beats == rec_beats_reg[index]);
          end
          if (held[index]) begin
            a_credit_held : assert (age <= y_last_age[index] + AGE_W'(CREDIT_TAIL));
          end
          if (charged[index] && !held[index]) begin
            a_credit_back : assert (age >= y_last_age[index] + 2);
          end
          if (y_latest[index]) begin
            if (age <= y_last_age[index]) begin
              a_idle_low : assert (!idle_reg && !tail_on_reg);
            end else if (age < y_last_age[index] + AGE_W'(IDLE_TAIL)) begin
              a_idle_tail :
              assert ((tail_on_reg && !idle_reg &&
                  AGE_W'(tail_reg) == age - y_last_age[index]) || (!tail_on_reg && idle_reg));
            end else begin
              a_idle_back : assert (idle_reg && !tail_on_reg);
            end
          end
        end
      end
    end
  endgenerate

  // Pipelines, by stage
  generate
    for (index = 0; index < SPEC_DELAY; index = index + 1) begin : g_spec_pipe
      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          a_in_valid :
          assert (dut.in_valid_pipe_reg[index] == (reading_at(
              rec_valid_reg[0], rec_age_reg[0], index + 1
          ) || reading_at(
              rec_valid_reg[1], rec_age_reg[1], index + 1
          ) || reading_at(
              rec_valid_reg[2], rec_age_reg[2], index + 1
          )));
          a_in_last :
          assert (dut.in_last_pipe_reg[index] == (age_is(
              rec_valid_reg[0], rec_age_reg[0], READ_AGE + BEATS + index
          ) || age_is(
              rec_valid_reg[1], rec_age_reg[1], READ_AGE + BEATS + index
          ) || age_is(
              rec_valid_reg[2], rec_age_reg[2], READ_AGE + BEATS + index
          )));
        end
      end
    end

    for (index = 0; index < 4; index = index + 1) begin : g_begin_pipe
      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          a_begin :
          assert (dut.begin_pipe_reg[index] == (age_is(
              rec_valid_reg[0], rec_age_reg[0], OUT_AGE + 1 + index
          ) || age_is(
              rec_valid_reg[1], rec_age_reg[1], OUT_AGE + 1 + index
          ) || age_is(
              rec_valid_reg[2], rec_age_reg[2], OUT_AGE + 1 + index
          )));
        end
      end
    end

    for (index = 1; index <= Y_STAGE; index = index + 1) begin : g_y_pipe
      always @(posedge clk) begin
        if (past_valid_reg && rst_n) begin
          a_valid :
          assert (dut.valid_pipe_reg[index] == (popping_at(
              0, index
          ) || popping_at(
              1, index
          ) || popping_at(
              2, index
          )));
          a_first :
          assert (dut.first_pipe_reg[index] == (age_is(
              rec_valid_reg[0], rec_age_reg[0], POP_AGE + index
          ) || age_is(
              rec_valid_reg[1], rec_age_reg[1], POP_AGE + index
          ) || age_is(
              rec_valid_reg[2], rec_age_reg[2], POP_AGE + index
          )));
          a_last :
          assert (dut.last_pipe_reg[index] == (last_at(
              0, index
          ) || last_at(
              1, index
          ) || last_at(
              2, index
          )));
        end
      end
    end
  endgenerate

  function automatic logic age_is(input logic on, input [AGE_W-1:0] age, input integer value);
    age_is = on && age == AGE_W'(value);
  endfunction

  function automatic logic reading_at(input logic on, input [AGE_W-1:0] age, input integer delay);
    reading_at = on && age >= AGE_W'(READ_AGE + delay) && age <= AGE_W'(READ_AGE + BEATS - 1 + delay);
  endfunction

  function automatic logic popping_at(input integer which, input integer delay);
    popping_at = rec_valid_reg[which] && rec_age_reg[which] >= AGE_W'(POP_AGE + delay) &&
        rec_age_reg[which] <= AGE_W'(POP_AGE + delay) + AGE_W'(rec_last_beat_reg[which]);
  endfunction

  function automatic logic last_at(input integer which, input integer delay);
    last_at = rec_valid_reg[which] &&
        rec_age_reg[which] == AGE_W'(POP_AGE + delay) + AGE_W'(rec_last_beat_reg[which]);
  endfunction

  // Inverse FFT timers: the latest block's first beat belongs to the
  // youngest record past IN_AGE
  wire             new_is_first = rec_valid_reg[0] && rec_age_reg[0] > AGE_W'(IN_AGE);
  wire [AGE_W-1:0] new_age = new_is_first ? rec_age_reg[0] : rec_age_reg[1];
  wire             new_on = new_is_first ? 1'b1 : rec_valid_reg[1];
  wire [AGE_W-1:0] old_age = new_is_first ? rec_age_reg[1] : rec_age_reg[2];
  wire             old_on = new_is_first ? rec_valid_reg[1] : rec_valid_reg[2];

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      a_ifft_open :
      assert (ifft_block_open_reg == (open_at(
          rec_valid_reg[0], rec_age_reg[0]
      ) || open_at(
          rec_valid_reg[1], rec_age_reg[1]
      ) || open_at(
          rec_valid_reg[2], rec_age_reg[2]
      )));
      a_ifft_new : assert (ifft_new_busy_reg == (new_on && new_age <= AGE_W'(OUT_AGE)));
      if (ifft_new_busy_reg)
        a_ifft_new_time : assert (AGE_W'(ifft_new_time_reg) == new_age - AGE_W'(IN_AGE));
      a_ifft_old : assert (ifft_old_busy_reg == (old_on && old_age <= AGE_W'(OUT_AGE)));
      if (ifft_old_busy_reg)
        a_ifft_old_time : assert (AGE_W'(ifft_old_time_reg) == old_age - AGE_W'(IN_AGE));

      // Output credit
      a_windows : assert (windows_reg <= 2'(count3(charged)));
      a_credit_sum :
      assert (credit_reg == 12'(OUT_DEPTH) -
          (held[0] ? rec_beats_reg[0] : 12'd0) - (held[1] ? rec_beats_reg[1] : 12'd0) -
          (held[2] ? rec_beats_reg[2] : 12'd0));
      if (windows_reg != 0)
        a_window_oldest : assert (window_beats_reg[0] == rec_beats_reg[oldest_held]);
      if (windows_reg == 2)
        a_window_newest : assert (window_beats_reg[1] == rec_beats_reg[first_charged]);
      a_closed_one : assert (closed_reg <= 2'd1);
      a_closed :
      assert (closed_reg == 2'(windows_reg != 0 &&
          rec_age_reg[oldest_held] > y_last_age[oldest_held]));
      if (closed_reg != 0)
        a_drain :
        assert (AGE_W'(drain_reg) == rec_age_reg[oldest_held] - y_last_age[oldest_held] - 1'b1);
        else a_drain_idle : assert (drain_reg == 0);
      if (y_started == 0) a_idle_rest : assert (idle_reg && !tail_on_reg);

      // A record leaves the ring only once nothing of it is left
      if (spec_done && rec_valid_reg[RECORDS-1]) begin
        a_retired :
        assert (rec_age_reg[RECORDS-1] > y_last_age[RECORDS-1] +
            AGE_W'(IDLE_TAIL + CREDIT_TAIL + 2));
      end
    end
  end

  function automatic logic open_at(input logic on, input [AGE_W-1:0] age);
    open_at = on && age > AGE_W'(IN_AGE) && age < AGE_W'(IN_AGE + BEATS);
  endfunction
`endif

  // REACHABILITY
  logic [1:0] started_reg;

  always @(posedge clk) begin
    if (!rst_n) started_reg <= 2'd0;
    else if (s2_start && started_reg != 2'd3) started_reg <= started_reg + 2'd1;
  end

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_third_start : cover (s2_start && started_reg == 2'd2);
      c_read_bound : cover (read_begin && read_wait_reg == 4'(READ_LAT));
      c_start_bound : cover (s2_start && start_wait_reg == 4'(START_LAT));
    end
  end

endmodule
