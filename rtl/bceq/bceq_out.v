// Output FIFO with window credits and the m_axis port
`include "bceq_defines.vh"

module bceq_out #(
    parameter integer LANES = 4,
    parameter integer CREDIT_W = 11
) (
    input wire clk,
    input wire rst_n,

    // EQUALIZER OUTPUT
    input wire                                  out_in_valid,
    input wire [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] out_in_data,
    input wire                                  out_in_last,

    // CREDITS
    output wire [   CREDIT_W-1:0] credit_avail,
    input  wire                   credit_take,
    input  wire [`BCEQ_LEN_W-1:0] credit_beats,

    // WINDOW LEFT
    output wire seg_out,

    // OUTPUT STREAM
    output wire                                  m_axis_tvalid,
    input  wire                                  m_axis_tready,
    output wire [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] m_axis_tdata,
    output wire                                  m_axis_tlast
);

  localparam integer BEAT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam integer ENTRY_W = BEAT_W + 1;  // data, window last
  localparam integer ENTRY_LAST = ENTRY_W - 1;
  localparam integer FIFO_DEPTH = `BCEQ_OUT_SYMBOLS / LANES;
  localparam [CREDIT_W-1:0] CREDIT_RESET = FIFO_DEPTH[CREDIT_W-1:0];

  // FIFO WRITE REGISTER
  reg               push_reg;
  reg [ENTRY_W-1:0] push_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= out_in_valid;
    end
  end

  always @(posedge clk) begin
    if (out_in_valid) begin
      push_entry_reg <= {out_in_last, out_in_data};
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

  wire leave = m_axis_tvalid && m_axis_tready;

  // CREDITS
  // A window's beats are charged at its admission and each returns as it
  // leaves m_axis, so the beats reserved, in flight, in the FIFO and in the
  // skid never exceed the FIFO depth.
  reg [CREDIT_W-1:0] credit_reg;
  wire [CREDIT_W-1:0] charge;
  wire [CREDIT_W-1:0] take_beats = credit_take ? charge : {CREDIT_W{1'b0}};

  generate
    if (CREDIT_W > `BCEQ_LEN_W) begin : g_charge_wide
      assign charge = {{(CREDIT_W - `BCEQ_LEN_W) {1'b0}}, credit_beats};
    end else begin : g_charge_narrow
      assign charge = credit_beats[CREDIT_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CREDIT_RESET;
    end else begin
      credit_reg <= credit_reg - take_beats + {{(CREDIT_W - 1) {1'b0}}, leave};
    end
  end

  // WINDOW LEFT
  reg seg_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_out_reg <= 1'b0;
    end else begin
      seg_out_reg <= leave && out_entry[ENTRY_LAST];
    end
  end

  assign credit_avail = credit_reg;
  assign seg_out      = seg_out_reg;
  assign m_axis_tdata = out_entry[BEAT_W-1:0];
  // The skid data registers have no reset, so TLAST is gated to be known after reset
  assign m_axis_tlast = m_axis_tvalid && out_entry[ENTRY_LAST];

endmodule
