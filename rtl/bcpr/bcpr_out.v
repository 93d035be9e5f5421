// Window realignment, output FIFO with credits and the m_axis port
`include "bcpr_defines.vh"

module bcpr_out #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // STAGE-2 OUTPUT
    input wire                                  z_valid,
    input wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] z_data,
    input wire [                     LANES-1:0] z_pilot,
    input wire                                  z_first,
    input wire                                  z_last,
    input wire [              `BCPR_DESC_W-1:0] z_desc,

    // CREDITS
    input  wire        s2_start,
    input  wire [11:0] s2_beats,
    output wire [11:0] out_credit,

    // OUTPUT STREAM
    output wire                                  m_axis_tvalid,
    input  wire                                  m_axis_tready,
    output wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] m_axis_tdata,
    output wire [                   LANES*8-1:0] m_axis_tuser,
    output wire                                  m_axis_tlast,

    // WINDOW WRITTEN
    output wire seg_done,
    output wire seg_done_bank
);

  localparam integer LANE_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer BEAT_W = LANES * LANE_W;
  localparam integer LANE_SEL_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer ENTRY_W = BEAT_W + LANES + 1;  // data, pilot flags, last
  localparam integer ENTRY_LAST = ENTRY_W - 1;
  localparam integer FIFO_DEPTH = `BCPR_MAX_WINDOW / LANES;
  localparam integer CREDIT_W = 12;
  localparam [CREDIT_W-1:0] CREDIT_RESET = FIFO_DEPTH[CREDIT_W-1:0];
  localparam integer POS_W = 11;

  // LANE ROTATION SELECTS
  // Output lane t takes input lane (s + t) mod LANES, from the held beat when
  // s mod LANES + t < LANES. The selects are registered at z_first so that
  // the wide muxes see only flops.
  wire [LANES*LANE_SEL_W-1:0] source_lane_next;
  wire [           LANES-1:0] from_held_next;
  reg  [LANES*LANE_SEL_W-1:0] source_lane_reg;
  reg  [           LANES-1:0] from_held_reg;
  reg                         rotated_reg;
  reg                         bank_reg;

  wire [           POS_W-1:0] desc_start = z_desc[`BCPR_D_START];
  wire [      LANE_SEL_W-1:0] start_lane;

  genvar lane_index;
  generate
    if (LANES > 1) begin : g_start_lane
      assign start_lane = desc_start[LANE_SEL_W-1:0];
    end else begin : g_start_single
      assign start_lane = 1'b0;
    end

    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_select
      localparam [LANE_SEL_W:0] OFFSET = lane_index;
      wire [LANE_SEL_W:0] symbol = {1'b0, start_lane} + OFFSET;
      assign source_lane_next[lane_index*LANE_SEL_W+:LANE_SEL_W] = symbol[LANE_SEL_W-1:0];
      assign from_held_next[lane_index] = (start_lane != 0) && !symbol[LANE_SEL_W];
    end
  endgenerate

  // These are the window's own settings, loaded with its first beat before
  // any beat of it is used, so they carry no reset.
  always @(posedge clk) begin
    if (z_valid && z_first) begin
      source_lane_reg <= source_lane_next;
      from_held_reg   <= from_held_next;
      rotated_reg     <= start_lane != 0;
      bank_reg        <= z_desc[`BCPR_D_BANK];
    end
  end

  // INPUT REGISTER AND HELD BEAT
  reg              in_valid_reg;
  reg              in_first_reg;
  reg              in_last_reg;
  reg [BEAT_W-1:0] in_data_reg;
  reg [ LANES-1:0] in_pilot_reg;
  reg [BEAT_W-1:0] held_data_reg;
  reg [ LANES-1:0] held_pilot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= z_valid;
    end
  end

  // The first and last flags are read only with in_valid_reg, like the data.
  always @(posedge clk) begin
    if (z_valid) begin
      in_first_reg <= z_first;
      in_last_reg  <= z_last;
      in_data_reg  <= z_data;
      in_pilot_reg <= z_pilot;
    end
    if (in_valid_reg) begin
      held_data_reg  <= in_data_reg;
      held_pilot_reg <= in_pilot_reg;
    end
  end

  // REALIGNED BEAT
  // A rotated window spans one more input beat than output beats, so its
  // first input beat only fills the held register.
  wire                     emit = in_valid_reg && !(in_first_reg && rotated_reg);
  integer                  lane;
  reg     [    BEAT_W-1:0] aligned_data;
  reg     [     LANES-1:0] aligned_pilot;
  reg     [LANE_SEL_W-1:0] source;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      source = source_lane_reg[lane*LANE_SEL_W+:LANE_SEL_W];
      if (from_held_reg[lane]) begin
        aligned_data[lane*LANE_W+:LANE_W] = held_data_reg[source*LANE_W+:LANE_W];
        aligned_pilot[lane] = held_pilot_reg[source];
      end else begin
        aligned_data[lane*LANE_W+:LANE_W] = in_data_reg[source*LANE_W+:LANE_W];
        aligned_pilot[lane] = in_pilot_reg[source];
      end
    end
  end

  // FIFO WRITE REGISTER
  reg               push_reg;
  reg [ENTRY_W-1:0] push_entry_reg;
  reg               seg_done_reg;
  reg               seg_done_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg          <= 1'b0;
      seg_done_reg      <= 1'b0;
      seg_done_bank_reg <= 1'b0;
    end else begin
      push_reg     <= emit;
      seg_done_reg <= emit && in_last_reg;
      if (emit && in_last_reg) begin
        seg_done_bank_reg <= bank_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      push_entry_reg <= {in_last_reg, aligned_pilot, aligned_data};
    end
  end

  // OUTPUT FIFO
  wire               fifo_valid;
  wire [ENTRY_W-1:0] fifo_data;
  wire               skid_ready;
  wire               pop = fifo_valid && skid_ready;

  bcpr_fifo_pr #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_reg),
      .push_data(push_entry_reg),
      .pop      (pop),
      .out_valid(fifo_valid),
      .out_data (fifo_data)
  );

  // CREDITS
  // A beat is charged at s2_start and returned when it leaves the FIFO, so
  // the credit already excludes beats reserved but not yet written.
  reg  [CREDIT_W-1:0] credit_reg;
  wire [CREDIT_W-1:0] reserve_beats = s2_start ? s2_beats : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CREDIT_RESET;
    end else begin
      credit_reg <= credit_reg - reserve_beats + {{(CREDIT_W - 1) {1'b0}}, pop};
    end
  end

  // OUTPUT REGISTER
  wire [ENTRY_W-1:0] out_entry;

  bcpr_skid #(
      .WIDTH(ENTRY_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_valid),
      .s_ready(skid_ready),
      .s_data (fifo_data),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (out_entry)
  );

  genvar flag_lane;
  generate
    for (flag_lane = 0; flag_lane < LANES; flag_lane = flag_lane + 1) begin : g_tuser
      assign m_axis_tuser[flag_lane*8+:8] = {8{out_entry[BEAT_W+flag_lane]}};
    end
  endgenerate

  assign m_axis_tdata  = out_entry[BEAT_W-1:0];
  // The skid data registers have no reset, so TLAST is gated to be known after reset
  assign m_axis_tlast  = m_axis_tvalid && out_entry[ENTRY_LAST];
  assign out_credit    = credit_reg;
  assign seg_done      = seg_done_reg;
  assign seg_done_bank = seg_done_bank_reg;

endmodule
