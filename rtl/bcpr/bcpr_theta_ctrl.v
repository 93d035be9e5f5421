// Stage-1 sequencing from the spectrum slots to the rotation read
`include "bcpr_defines.vh"

module bcpr_theta_ctrl #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // SPECTRUM SLOTS
    input  wire                                     spec_done,
    input  wire [                 `BCPR_DESC_W-1:0] spec_desc,
    output wire                                     spec_rd_en,
    output wire [                              1:0] spec_rd_slot,
    output wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] spec_rd_addr,
    output wire                                     spec_release,

    // INVERSE FFTS
    output wire ifft_in_valid,
    output wire ifft_in_last,
    input  wire ifft_out_valid,
    input  wire ifft_out_first,
    output wire theta_keep,

    // THETA FIFO READ
    output wire theta_pop,
    output wire rotate_enable,

    // ROTATION READ OF THE STORE
    output wire                                     store_rd_en,
    output wire [                              2:0] store_rd_slot,
    output wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] store_rd_addr,
    output wire                                     store_release,

    // STAGE-2 START
    input  wire [11:0] out_credit,
    output wire        s2_start,
    output wire [11:0] s2_beats,
    input  wire        s2_idle,

    // STAGE-1 OUTPUT CONTROL
    output wire                    y_valid,
    output wire                    y_first,
    output wire [            10:0] y_index,
    output wire [`BCPR_DESC_W-1:0] y_desc
);

  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer BEAT_ADDR_W = `BCPR_LOG2_NFFT - LANE_BITS;
  localparam integer THETA_DEPTH = 2 * `BCPR_NFFT / LANES;  // beats
  localparam integer FREE_W = $clog2(THETA_DEPTH + 1);
  localparam [FREE_W-1:0] FREE_RESET = THETA_DEPTH[FREE_W-1:0];
  localparam integer CREDIT_W = 12;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_ADDR_W = 3;
  localparam integer PTR_W = QUEUE_ADDR_W + 1;
  localparam integer SPEC_DELAY = `BCPR_SPEC_RD_LAT + 1;  // read data is registered once
  localparam integer START_GUARD = 4;  // first theta push to stage-2 eligibility
  localparam integer X_STAGE = 4;  // store data on the port, counted from the theta pop
  localparam integer Y_STAGE = 9;  // y beat, counted from the theta pop
  localparam integer STORE_STAGE = X_STAGE - `BCPR_STORE_RD_LAT;

  // INPUT REGISTER
  reg                    spec_done_reg;
  reg [`BCPR_DESC_W-1:0] spec_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spec_done_reg <= 1'b0;
    end else begin
      spec_done_reg <= spec_done;
    end
  end

  always @(posedge clk) begin
    spec_desc_reg <= spec_desc;
  end

  // Samples m to e cover beats m / LANES to floor(e / LANES)
  // m is a multiple of LANES, so the lane bits of both ends are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BCPR_LOG2_NFFT-1:0] desc_last = spec_desc_reg[`BCPR_D_LAST];
  wire [`BCPR_LOG2_NFFT-1:0] desc_first = spec_desc_reg[`BCPR_D_FIRST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_ADDR_W-1:0] span_beats = desc_last[`BCPR_LOG2_NFFT-1:LANE_BITS] -
      desc_first[`BCPR_LOG2_NFFT-1:LANE_BITS];

  // DESCRIPTOR QUEUE
  // A segment holds its entry from spec_done to its stage-2 start, and the
  // five store slots bound the segments in flight, so eight entries never
  // overflow.
  reg [`BCPR_DESC_W-1:0] queue_desc_reg[0:QUEUE_DEPTH-1];
  reg [BEAT_ADDR_W-1:0] queue_last_beat_reg[0:QUEUE_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] ifft_ptr_reg;
  reg [PTR_W-1:0] out_ptr_reg;
  reg [PTR_W-1:0] started_ptr_reg;
  reg [PTR_W-1:0] s2_ptr_reg;

  always @(posedge clk) begin
    if (spec_done_reg) begin
      queue_desc_reg[write_ptr_reg[QUEUE_ADDR_W-1:0]]      <= spec_desc_reg;
      queue_last_beat_reg[write_ptr_reg[QUEUE_ADDR_W-1:0]] <= span_beats;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
    end else if (spec_done_reg) begin
      write_ptr_reg <= write_ptr_reg + 1'b1;
    end
  end

  // INVERSE-FFT START
  // The head and room flags are registered from registered state. Their
  // values lag one start, which the read that follows every start covers.
  reg head_valid_reg;
  reg [BEAT_ADDR_W-1:0] head_last_beat_reg;
  reg [1:0] head_slot_reg;
  reg room_ok_reg;
  reg [FREE_W-1:0] free_reg;
  reg spec_rd_en_reg;
  reg [1:0] spec_rd_slot_reg;
  reg [BEAT_ADDR_W-1:0] spec_rd_addr_reg;
  reg spec_release_reg;

  // A read may start in the cycle of the previous read's last address, so
  // back-to-back slots are read one every N / LANES cycles, the admission
  // interval.
  wire spec_read_last = spec_rd_en_reg && (spec_rd_addr_reg == {BEAT_ADDR_W{1'b1}});
  wire ifft_start = room_ok_reg && (!spec_rd_en_reg || spec_read_last);

  always @(posedge clk) begin
    head_last_beat_reg <= queue_last_beat_reg[ifft_ptr_reg[QUEUE_ADDR_W-1:0]];
    head_slot_reg      <= queue_desc_reg[ifft_ptr_reg[QUEUE_ADDR_W-1:0]][`BCPR_D_SPEC_SLOT];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      room_ok_reg    <= 1'b0;
    end else begin
      head_valid_reg <= (ifft_ptr_reg != write_ptr_reg);
      room_ok_reg    <= head_valid_reg &&
          (free_reg > {{(FREE_W - BEAT_ADDR_W) {1'b0}}, head_last_beat_reg});
    end
  end

  // Free beats of the theta FIFO, reserved at the start, returned at the read.
  // Reserving last_beat + 1 beats adds ~last_beat.
  wire [FREE_W-1:0] reserve = ifft_start ?
      ~{{(FREE_W - BEAT_ADDR_W) {1'b0}}, head_last_beat_reg} : {FREE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= FREE_RESET;
    end else begin
      free_reg <= free_reg + reserve + {{(FREE_W - 1) {1'b0}}, theta_pop};
    end
  end

  // SPECTRUM READ
  always @(posedge clk) begin
    if (!rst_n) begin
      spec_rd_en_reg   <= 1'b0;
      spec_rd_addr_reg <= {BEAT_ADDR_W{1'b0}};
      spec_rd_slot_reg <= 2'd0;
      spec_release_reg <= 1'b0;
      ifft_ptr_reg     <= {PTR_W{1'b0}};
    end else begin
      spec_release_reg <= ifft_start;
      if (ifft_start) begin
        spec_rd_en_reg   <= 1'b1;
        spec_rd_addr_reg <= {BEAT_ADDR_W{1'b0}};
        spec_rd_slot_reg <= head_slot_reg;
        ifft_ptr_reg     <= ifft_ptr_reg + 1'b1;
      end else if (spec_rd_en_reg) begin
        spec_rd_en_reg   <= !spec_read_last;
        spec_rd_addr_reg <= spec_rd_addr_reg + 1'b1;
      end
    end
  end

  assign spec_rd_en   = spec_rd_en_reg;
  assign spec_rd_slot = spec_rd_slot_reg;
  assign spec_rd_addr = spec_rd_addr_reg;
  assign spec_release = spec_release_reg;

  // Read data comes SPEC_RD_LAT cycles after the address and is registered
  // once more before the inverse FFTs.
  reg [SPEC_DELAY-1:0] in_valid_pipe_reg;
  reg [SPEC_DELAY-1:0] in_last_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_pipe_reg <= {SPEC_DELAY{1'b0}};
      in_last_pipe_reg  <= {SPEC_DELAY{1'b0}};
    end else begin
      in_valid_pipe_reg <= {in_valid_pipe_reg[SPEC_DELAY-2:0], spec_rd_en_reg};
      in_last_pipe_reg  <= {in_last_pipe_reg[SPEC_DELAY-2:0], spec_read_last};
    end
  end

  assign ifft_in_valid = in_valid_pipe_reg[SPEC_DELAY-1];
  assign ifft_in_last  = in_last_pipe_reg[SPEC_DELAY-1];

  // THETA WRITE WINDOW
  // Inverse-FFT beats 0 to last_beat of each block are kept, the rest of the
  // block is the overlap-save discard.
  reg  [BEAT_ADDR_W-1:0] out_last_beat_reg;
  reg  [BEAT_ADDR_W-1:0] keep_count_reg;
  reg  [START_GUARD-1:0] begin_pipe_reg;
  wire                   out_begin = ifft_out_valid && ifft_out_first;
  wire                   keep_more = (keep_count_reg != {BEAT_ADDR_W{1'b0}});

  assign theta_keep = ifft_out_valid && (ifft_out_first || keep_more);

  always @(posedge clk) begin
    out_last_beat_reg <= queue_last_beat_reg[out_ptr_reg[QUEUE_ADDR_W-1:0]];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      keep_count_reg <= {BEAT_ADDR_W{1'b0}};
      out_ptr_reg    <= {PTR_W{1'b0}};
    end else if (out_begin) begin
      keep_count_reg <= out_last_beat_reg;
      out_ptr_reg    <= out_ptr_reg + 1'b1;
    end else if (ifft_out_valid && keep_more) begin
      keep_count_reg <= keep_count_reg - 1'b1;
    end
  end

  // A segment becomes eligible for stage 2 a few cycles after its first
  // theta push, so the FIFO head is valid by the first pop. Both sides then
  // move one beat per cycle, and the read never overtakes the write.
  always @(posedge clk) begin
    if (!rst_n) begin
      begin_pipe_reg  <= {START_GUARD{1'b0}};
      started_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      begin_pipe_reg <= {begin_pipe_reg[START_GUARD-2:0], out_begin};
      if (begin_pipe_reg[START_GUARD-1]) begin
        started_ptr_reg <= started_ptr_reg + 1'b1;
      end
    end
  end

  // STAGE-2 START
  reg [`BCPR_DESC_W-1:0] s2_head_desc_reg;
  reg [BEAT_ADDR_W-1:0] s2_head_last_beat_reg;
  reg credit_ok_reg;
  reg s2_busy_reg;
  reg y_recent_reg;
  wire y_last;
  reg [`BCPR_DESC_W-1:0] active_desc_reg;
  reg s2_start_reg;
  reg [CREDIT_W-1:0] s2_beats_reg;

  // W and m are multiples of LANES
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BCPR_LOG2_NFFT-1:0] head_length = s2_head_desc_reg[`BCPR_D_LEN];
  wire [`BCPR_LOG2_NFFT-1:0] head_first = s2_head_desc_reg[`BCPR_D_FIRST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CREDIT_W-1:0] head_beats = {
    {(CREDIT_W - BEAT_ADDR_W) {1'b0}}, head_length[`BCPR_LOG2_NFFT-1:LANE_BITS]
  };
  wire s2_go = (s2_ptr_reg != started_ptr_reg) && !s2_busy_reg && !y_recent_reg &&
      s2_idle && credit_ok_reg;

  always @(posedge clk) begin
    s2_head_desc_reg      <= queue_desc_reg[s2_ptr_reg[QUEUE_ADDR_W-1:0]];
    s2_head_last_beat_reg <= queue_last_beat_reg[s2_ptr_reg[QUEUE_ADDR_W-1:0]];
  end

  always @(posedge clk) begin
    if (s2_go) begin
      active_desc_reg <= s2_head_desc_reg;
      s2_beats_reg    <= head_beats;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_ok_reg <= 1'b0;
      s2_start_reg  <= 1'b0;
      s2_ptr_reg    <= {PTR_W{1'b0}};
      s2_busy_reg   <= 1'b0;
      y_recent_reg  <= 1'b0;
    end else begin
      credit_ok_reg <= (out_credit >= head_beats);
      s2_start_reg  <= s2_go;
      y_recent_reg  <= y_valid;
      if (s2_go) begin
        s2_ptr_reg  <= s2_ptr_reg + 1'b1;
        s2_busy_reg <= 1'b1;
      end else if (y_valid && y_last) begin
        s2_busy_reg <= 1'b0;
      end
    end
  end

  assign s2_start = s2_start_reg;
  assign s2_beats = s2_beats_reg;

  // ROTATION READ
  reg                    read_active_reg;
  reg                    read_first_reg;
  reg  [BEAT_ADDR_W-1:0] read_beat_reg;
  reg  [BEAT_ADDR_W-1:0] read_count_reg;
  wire                   read_last = (read_count_reg == {BEAT_ADDR_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      read_active_reg <= 1'b0;
      read_first_reg  <= 1'b0;
    end else if (s2_go) begin
      read_active_reg <= 1'b1;
      read_first_reg  <= 1'b1;
    end else if (read_active_reg) begin
      read_active_reg <= !read_last;
      read_first_reg  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_beat_reg  <= {BEAT_ADDR_W{1'b0}};
      read_count_reg <= {BEAT_ADDR_W{1'b0}};
    end else if (s2_go) begin
      read_beat_reg  <= head_first[`BCPR_LOG2_NFFT-1:LANE_BITS];
      read_count_reg <= s2_head_last_beat_reg;
    end else if (read_active_reg) begin
      read_beat_reg  <= read_beat_reg + 1'b1;
      read_count_reg <= read_count_reg - 1'b1;
    end
  end

  assign theta_pop = read_active_reg;
  assign rotate_enable = active_desc_reg[`BCPR_D_S1];

  // ROTATION PIPELINE CONTROL
  // Stage k of these chains belongs to the beat popped k cycles earlier.
  reg  [                  Y_STAGE:1] valid_pipe_reg;
  reg  [                  Y_STAGE:1] first_pipe_reg;
  reg  [                  Y_STAGE:1] last_pipe_reg;
  reg  [    Y_STAGE*BEAT_ADDR_W-1:0] beat_pipe_reg;
  wire [                  Y_STAGE:0] valid_chain = {valid_pipe_reg, read_active_reg};
  wire [                  Y_STAGE:0] first_chain = {first_pipe_reg, read_first_reg};
  wire [                  Y_STAGE:0] last_chain = {last_pipe_reg, read_last};
  wire [(Y_STAGE+1)*BEAT_ADDR_W-1:0] beat_chain = {beat_pipe_reg, read_beat_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {Y_STAGE{1'b0}};
      first_pipe_reg <= {Y_STAGE{1'b0}};
      last_pipe_reg  <= {Y_STAGE{1'b0}};
    end else begin
      valid_pipe_reg <= valid_chain[Y_STAGE-1:0];
      first_pipe_reg <= first_chain[Y_STAGE-1:0] & valid_chain[Y_STAGE-1:0];
      last_pipe_reg  <= last_chain[Y_STAGE-1:0] & valid_chain[Y_STAGE-1:0];
    end
  end

  always @(posedge clk) begin
    beat_pipe_reg <= beat_chain[Y_STAGE*BEAT_ADDR_W-1:0];
  end

  assign store_rd_en   = valid_chain[STORE_STAGE];
  assign store_rd_slot = active_desc_reg[`BCPR_D_STORE_SLOT];
  assign store_rd_addr = beat_chain[STORE_STAGE*BEAT_ADDR_W+:BEAT_ADDR_W];

  reg store_release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_release_reg <= 1'b0;
    end else begin
      store_release_reg <= valid_chain[X_STAGE] && last_chain[X_STAGE];
    end
  end

  assign store_release = store_release_reg;

  // STAGE-1 OUTPUT CONTROL
  wire [BEAT_ADDR_W-1:0] y_beat = beat_chain[Y_STAGE*BEAT_ADDR_W+:BEAT_ADDR_W];

  assign y_valid = valid_chain[Y_STAGE];
  assign y_first = first_chain[Y_STAGE];
  assign y_last  = last_chain[Y_STAGE];

  generate
    if (LANE_BITS == 0) begin : g_index_single
      assign y_index = y_beat;
    end else begin : g_index_lanes
      assign y_index = {y_beat, {LANE_BITS{1'b0}}};
    end
  endgenerate

  reg [`BCPR_DESC_W-1:0] y_desc_reg;

  always @(posedge clk) begin
    if (valid_chain[Y_STAGE-1] && first_chain[Y_STAGE-1]) begin
      y_desc_reg <= active_desc_reg;
    end
  end

  assign y_desc = y_desc_reg;

endmodule
