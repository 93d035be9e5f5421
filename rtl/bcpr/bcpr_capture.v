// Training capture of one segment's intensities and pilot estimates
`include "bcpr_defines.vh"

module bcpr_capture #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input wire arm,
    input wire admit,
    input wire [3:0] admit_seq,
    input wire seg_done,
    output wire armed,
    output wire busy,
    output wire done,

    // INTENSITY STREAM
    input wire                           int_valid,
    input wire [LANES*4*`BCPR_INT_W-1:0] int_data,
    input wire                           int_first,
    input wire                           int_last,
    input wire [       `BCPR_DESC_W-1:0] int_desc,

    // ESTIMATE STREAM
    input wire                       cap_valid,
    input wire [8*2*`BCPR_EST_W-1:0] cap_est,
    input wire [                6:0] cap_index,
    input wire [                3:0] cap_seq,

    // APB READ
    input  wire        rd_en,
    input  wire        rd_est,
    input  wire [11:0] rd_addr,
    output wire        rd_valid,
    output wire [31:0] rd_data
);

  localparam integer INT_ROW_W = LANES * 4 * `BCPR_INT_W;
  localparam integer INT_DEPTH = `BCPR_NFFT / LANES;
  localparam integer INT_ADDR_W = $clog2(INT_DEPTH);
  localparam integer INT_WORD_W = $clog2(2 * LANES);  // word within an intensity row
  localparam integer EST_ROW_W = 8 * 32;
  localparam integer EST_DEPTH = 128;
  localparam integer EST_ADDR_W = 7;
  localparam integer EST_WORD_W = 3;
  localparam integer EST_W = `BCPR_EST_W;
  localparam integer COUNT_W = 4;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT_INT = 2'd1;
  localparam [1:0] ST_INT = 2'd2;
  localparam [1:0] ST_EST = 2'd3;

  // SEGMENTS IN FLIGHT
  // Windows complete in admission order, so the captured segment is done at
  // the seg_done pulse that empties the count taken at its admission.
  reg  [COUNT_W-1:0] in_flight_reg;
  wire [COUNT_W-1:0] in_flight_left = in_flight_reg - {{(COUNT_W - 1) {1'b0}}, seg_done};
  wire [COUNT_W-1:0] admit_wait = in_flight_left + 1'b1;  // pulses up to its own

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {COUNT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_left + {{(COUNT_W - 1) {1'b0}}, admit};
    end
  end

  // SEQUENCING
  reg [1:0] state_reg;
  reg armed_reg;
  reg busy_reg;
  reg done_reg;
  reg [3:0] seq_reg;
  reg [COUNT_W-1:0] wait_reg;
  reg next_valid_reg;  // segment admitted while an earlier one records
  reg [3:0] next_seq_reg;
  reg [COUNT_W-1:0] next_wait_reg;
  reg [INT_ADDR_W-1:0] int_row_reg;

  wire [COUNT_W-1:0] wait_after = wait_reg - {{(COUNT_W - 1) {1'b0}}, seg_done};
  wire [COUNT_W-1:0] next_wait_after = next_wait_reg - {{(COUNT_W - 1) {1'b0}}, seg_done};
  wire recording = (state_reg == ST_WAIT_INT) || (state_reg == ST_INT);
  wire int_beat = int_valid && ((state_reg == ST_INT) || (state_reg == ST_WAIT_INT && int_first));
  wire int_end = int_beat && int_last;
  wire aborted = int_desc[`BCPR_D_ABORTED];
  wire next_take = recording && admit && !next_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      armed_reg      <= 1'b0;
      busy_reg       <= 1'b0;
      done_reg       <= 1'b0;
      seq_reg        <= 4'd0;
      wait_reg       <= {COUNT_W{1'b0}};
      next_valid_reg <= 1'b0;
      int_row_reg    <= {INT_ADDR_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      wait_reg <= wait_after;

      if (int_beat) begin
        int_row_reg <= int_first ? {{(INT_ADDR_W - 1) {1'b0}}, 1'b1} : int_row_reg + 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (arm && !armed_reg) begin
            armed_reg <= 1'b1;
          end
          if (admit && armed_reg) begin
            busy_reg  <= 1'b1;
            seq_reg   <= admit_seq;
            wait_reg  <= admit_wait;
            state_reg <= ST_WAIT_INT;
          end
        end

        ST_WAIT_INT, ST_INT: begin
          if (next_take) begin
            next_valid_reg <= 1'b1;
          end
          if (int_beat && !int_last) begin
            state_reg <= ST_INT;
          end

          // An aborted segment hands the capture to the next admission, which
          // may already have happened while its intensities were in flight.
          if (int_end && !aborted) begin
            next_valid_reg <= 1'b0;
            state_reg      <= ST_EST;
          end else if (int_end && next_valid_reg) begin
            next_valid_reg <= 1'b0;
            seq_reg        <= next_seq_reg;
            wait_reg       <= next_wait_after;
            state_reg      <= ST_WAIT_INT;
          end else if (int_end && admit) begin
            next_valid_reg <= 1'b0;
            seq_reg        <= admit_seq;
            wait_reg       <= admit_wait;
            state_reg      <= ST_WAIT_INT;
          end else if (int_end) begin
            busy_reg  <= 1'b0;
            state_reg <= ST_IDLE;
          end
        end

        default: begin
          if (seg_done && wait_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
            armed_reg <= 1'b0;
            busy_reg  <= 1'b0;
            done_reg  <= 1'b1;
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // The next segment's sequence number and wait count only mean something
  // while next_valid_reg is set, which reset clears.
  always @(posedge clk) begin
    if (next_take) begin
      next_seq_reg  <= admit_seq;
      next_wait_reg <= admit_wait;
    end else begin
      next_wait_reg <= next_wait_after;
    end
  end

  // INTENSITY WRITE
  reg                  int_we_reg;
  reg [INT_ADDR_W-1:0] int_wr_row_reg;
  reg [ INT_ROW_W-1:0] int_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_we_reg <= 1'b0;
    end else begin
      int_we_reg <= int_beat;
    end
  end

  always @(posedge clk) begin
    if (int_beat) begin
      int_wr_row_reg  <= int_first ? {INT_ADDR_W{1'b0}} : int_row_reg;
      int_wr_data_reg <= int_data;
    end
  end

  // ESTIMATE WRITE
  reg                      est_we_reg;
  reg     [EST_ADDR_W-1:0] est_wr_row_reg;
  reg     [ EST_ROW_W-1:0] est_wr_data_reg;
  reg     [ EST_ROW_W-1:0] est_words;
  integer                  component;

  wire                     est_write = busy_reg && cap_valid && (cap_seq == seq_reg);

  always @* begin
    for (component = 0; component < 8; component = component + 1) begin
      est_words[component*32+:32] = {
        {(16 - EST_W) {cap_est[component*2*EST_W+2*EST_W-1]}},
        cap_est[component*2*EST_W+EST_W+:EST_W],
        {(16 - EST_W) {cap_est[component*2*EST_W+EST_W-1]}},
        cap_est[component*2*EST_W+:EST_W]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      est_we_reg <= 1'b0;
    end else begin
      est_we_reg <= est_write;
    end
  end

  always @(posedge clk) begin
    if (est_write) begin
      est_wr_row_reg  <= cap_index;
      est_wr_data_reg <= est_words;
    end
  end

  // MEMORIES
  // Reads are refused while armed or busy, and writes happen only while busy,
  // so the write side simply takes priority on each port.
  wire [ INT_ROW_W-1:0] int_rdata;
  wire [ EST_ROW_W-1:0] est_rdata;
  wire                  int_rd = rd_en && !rd_est;
  wire                  est_rd = rd_en && rd_est;
  wire [INT_ADDR_W-1:0] int_rd_row = rd_addr[INT_WORD_W+:INT_ADDR_W];
  wire [EST_ADDR_W-1:0] est_rd_row = rd_addr[EST_WORD_W+:EST_ADDR_W];

  bcpr_ram_sp #(
      .WIDTH(INT_ROW_W),
      .DEPTH(INT_DEPTH)
  ) u_int_ram (
      .clk  (clk),
      .en   (int_we_reg || int_rd),
      .we   (int_we_reg),
      .addr (int_we_reg ? int_wr_row_reg : int_rd_row),
      .wdata(int_wr_data_reg),
      .rdata(int_rdata)
  );

  bcpr_ram_sp #(
      .WIDTH(EST_ROW_W),
      .DEPTH(EST_DEPTH)
  ) u_est_ram (
      .clk  (clk),
      .en   (est_we_reg || est_rd),
      .we   (est_we_reg),
      .addr (est_we_reg ? est_wr_row_reg : est_rd_row),
      .wdata(est_wr_data_reg),
      .rdata(est_rdata)
  );

  // READ WORD SELECT
  reg                  rd_valid_reg;
  reg                  rd_est_reg;
  reg [INT_WORD_W-1:0] rd_int_word_reg;
  reg [EST_WORD_W-1:0] rd_est_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_est_reg      <= rd_est;
      rd_int_word_reg <= rd_addr[INT_WORD_W-1:0];
      rd_est_word_reg <= rd_addr[EST_WORD_W-1:0];
    end
  end

  assign rd_valid = rd_valid_reg;
  assign rd_data  = rd_est_reg ? est_rdata[rd_est_word_reg*32+:32] :
      int_rdata[rd_int_word_reg*32+:32];
  assign armed = armed_reg;
  assign busy = busy_reg;
  assign done = done_reg;

endmodule
