// Latency of bcpr_theta_ctrl for one segment at LANES 4 and a reduced FFT length, inverse FFTs by their latency contract
`include "bcpr_defines.vh"

module bcpr_theta_latency_formal #(
    parameter integer IFFT_LAT       = 4,  // inverse FFT input beat to output beat
    parameter integer READ_LAT       = 5,  // slot complete to first spectrum read
    parameter integer START_LAT      = 6,  // first theta to stage-2 start
    parameter integer Y_LAT          = 9,  // stage-2 start to first y beat
    parameter integer SPEC_BEATS_LAT = 7   // first spectrum read to first inverse FFT output
) (
    input logic clk,
    input logic rst_n,

    // SPECTRUM SLOT, FREE
    input logic                    spec_done,
    input logic [`BCPR_DESC_W-1:0] spec_desc
);

  localparam integer LANES = 4;
  localparam integer LANE_BITS = 2;
  localparam integer BEAT_ADDR_W = `BCPR_LOG2_NFFT - LANE_BITS;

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
  logic                    s2_start;
  logic [            11:0] s2_beats;
  logic                    y_valid;
  logic                    y_first;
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
      .out_credit    (12'(`BCPR_MAX_WINDOW / LANES)),
      .s2_start      (s2_start),
      .s2_beats      (s2_beats),
      .s2_idle       (1'b1),
      .y_valid       (y_valid),
      .y_first       (y_first),
      .y_index       (y_index),
      .y_desc        (y_desc)
  );

  // STEP TIMERS
  // One segment passes through. Each timer runs from the start of its step
  // to the first event of the next.
  logic       past_valid_reg = 1'b0;
  logic       done_seen_reg;
  logic [2:0] step_reg;  // 1 wait for the read, 2 for theta, 3 for the start, 4 for y
  logic [5:0] age_reg;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      done_seen_reg <= 1'b0;
      step_reg      <= 3'd0;
      age_reg       <= 6'd0;
    end else begin
      if (spec_done) done_seen_reg <= 1'b1;
      if (spec_done) begin
        step_reg <= 3'd1;
        age_reg  <= 6'd1;
      end else if (step_reg == 3'd1 && spec_rd_en) begin
        step_reg <= 3'd2;
        age_reg  <= 6'd1;
      end else if (step_reg == 3'd2 && ifft_out_valid && ifft_out_first) begin
        step_reg <= 3'd3;
        age_reg  <= 6'd1;
      end else if (step_reg == 3'd3 && s2_start) begin
        step_reg <= 3'd4;
        age_reg  <= 6'd1;
      end else if (step_reg == 3'd4 && y_valid) begin
        step_reg <= 3'd5;
      end else if (step_reg != 3'd0 && age_reg != 6'd63) begin
        age_reg <= age_reg + 6'd1;
      end
    end
  end

  // ENVIRONMENT
  wire [`BCPR_LOG2_NFFT-1:0] desc_first = spec_desc[`BCPR_D_FIRST];
  wire [`BCPR_LOG2_NFFT-1:0] desc_last = spec_desc[`BCPR_D_LAST];
  wire [`BCPR_LOG2_NFFT-1:0] desc_len = spec_desc[`BCPR_D_LEN];

  always @(*) begin
    assume (rst_n == past_valid_reg);

    // One segment, with samples m to e inside the block, m a multiple of
    // LANES and a window of whole beats
    if (spec_done) begin
      assume (!done_seen_reg);
      assume (desc_first[LANE_BITS-1:0] == 0);
      assume (desc_last >= desc_first);
      assume (desc_len != 0 && desc_len[LANE_BITS-1:0] == 0);
      assume (spec_desc[`BCPR_D_FIRST] < `BCPR_NFFT && spec_desc[`BCPR_D_LAST] < `BCPR_NFFT);
      assume (spec_desc[`BCPR_D_LEN] <= `BCPR_NFFT);
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      if (step_reg == 3'd1) a_read_latency : assert (age_reg <= READ_LAT);
      if (step_reg == 3'd2) a_ifft_latency : assert (age_reg <= SPEC_BEATS_LAT);
      if (step_reg == 3'd3) a_start_latency : assert (age_reg <= START_LAT);
      if (step_reg == 3'd4) a_y_latency : assert (age_reg <= Y_LAT);
      if (y_valid) a_y_first : assert (step_reg != 3'd4 || y_first);
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_y : cover (step_reg == 3'd4 && y_valid);
    end
  end

endmodule
