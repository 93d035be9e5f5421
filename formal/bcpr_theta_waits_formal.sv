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
    input logic                    idle_early,   // s2_idle returns before its deadline
    input logic                    credit_early  // the oldest window returns before its deadline
);

  localparam integer LANES = 4;
  localparam integer LANE_BITS = 2;
  localparam integer BEAT_ADDR_W = `BCPR_LOG2_NFFT - LANE_BITS;
  localparam integer OUT_DEPTH = `BCPR_MAX_WINDOW / LANES;  // output FIFO beats
  localparam integer TIME_W = 8;

  logic                    spec_rd_en;
  logic [             1:0] spec_rd_slot;
  logic [ BEAT_ADDR_W-1:0] spec_rd_addr;
  logic                    spec_release;
  logic                    ifft_in_valid;
  logic                    ifft_in_last;
  logic                    theta_keep;
  logic                    theta_pop;
  logic                    rotate_enable;
  logic                    store_rd_en;
  logic [             2:0] store_rd_slot;
  logic [ BEAT_ADDR_W-1:0] store_rd_addr;
  logic                    store_release;
  logic [            11:0] out_credit;
  logic                    s2_start;
  logic [            11:0] s2_beats;
  logic                    s2_idle;
  logic                    y_valid;
  logic                    y_first;
  logic                    y_last;
  logic [            10:0] y_index;
  logic [`BCPR_DESC_W-1:0] y_desc;

  // INVERSE FFT CONTRACT
  // Every input beat leaves IFFT_LAT cycles later, and the first beat of a
  // block keeps its mark.
  logic [    IFFT_LAT-1:0] ifft_valid_pipe;
  logic [    IFFT_LAT-1:0] ifft_first_pipe;
  logic                    ifft_block_open_reg;
  wire                     ifft_in_first = ifft_in_valid && !ifft_block_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ifft_valid_pipe     <= {IFFT_LAT{1'b0}};
      ifft_first_pipe     <= {IFFT_LAT{1'b0}};
      ifft_block_open_reg <= 1'b0;
    end else begin
      ifft_valid_pipe <= {ifft_valid_pipe[IFFT_LAT-2:0], ifft_in_valid};
      ifft_first_pipe <= {ifft_first_pipe[IFFT_LAT-2:0], ifft_in_first};
      if (ifft_in_valid) ifft_block_open_reg <= !ifft_in_last;
    end
  end

  wire ifft_out_valid = ifft_valid_pipe[IFFT_LAT-1];
  wire ifft_out_first = ifft_first_pipe[IFFT_LAT-1];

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
      .y_last        (y_last),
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
  // the previous segment to leave stage 2.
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
    end
  end

  // REACHABILITY
  logic [1:0] started_reg;

  always @(posedge clk) begin
    if (!rst_n) started_reg <= 2'd0;
    else if (s2_start && started_reg != 2'd3) started_reg <= started_reg + 2'd1;
  end

  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_third_start : cover (s2_start && started_reg == 2'd2);
    end
  end

endmodule
