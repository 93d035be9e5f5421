// Latency of bcpr_fd_mimo at LANES 4: a segment's last bin to its spectrum slot complete
`include "bcpr_defines.vh"

module bcpr_fd_mimo_latency_formal #(
    parameter integer ISSUE_LAT = 11,  // last bin to the issue of the segment's last pair, at most
    parameter integer DONE_LAT  = 15   // last pair issued to spec_done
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
  localparam integer AGE_W = 6;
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

endmodule
