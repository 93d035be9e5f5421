// Latency of a window's first beat through bcpr_out while the sink is ready
`timescale 1ns / 1ps
module bcpr_out_latency_checker #(
    parameter integer LANES   = 4,
    parameter integer OUT_LAT = 7   // z beat to m_axis beat, proved at both LANES
) (
    input logic clk,
    input logic rst_n,
    input logic z_valid,
    input logic z_first,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // FIRST-BEAT TIMER
  // A window is timed when the earlier windows have left, and its timer is
  // dropped if the sink stalls, since the bound holds only with the sink
  // ready and nothing queued ahead of the window.
  logic [15:0] in_windows_reg;
  logic [15:0] out_windows_reg;
  logic [15:0] timed_window_reg;
  logic        timing_reg;
  logic [ 7:0] age_reg;

  wire         out_beat = m_axis_tvalid && m_axis_tready;
  wire         timed_out = out_beat && out_windows_reg == timed_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_windows_reg  <= 16'd0;
      out_windows_reg <= 16'd0;
      timing_reg      <= 1'b0;
      age_reg         <= 8'd0;
    end else begin
      if (z_valid && z_first) in_windows_reg <= in_windows_reg + 16'd1;
      if (out_beat && m_axis_tlast) out_windows_reg <= out_windows_reg + 16'd1;
      if (timing_reg && (timed_out || !m_axis_tready)) begin
        timing_reg <= 1'b0;
      end else if (!timing_reg && z_valid && z_first && m_axis_tready &&
                   out_windows_reg == in_windows_reg) begin
        timing_reg       <= 1'b1;
        timed_window_reg <= in_windows_reg;
        age_reg          <= 8'd1;
      end else if (timing_reg && age_reg != 8'hff) begin
        age_reg <= age_reg + 8'd1;
      end
    end
  end

  a_first_beat_latency :
  assert property (!(timing_reg && !timed_out && age_reg >= OUT_LAT + (LANES > 1)))
  else $error("window's first beat not on m_axis within the latency bound");

endmodule

bind bcpr_out bcpr_out_latency_checker #(
    .LANES(LANES)
) u_out_latency_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .z_valid      (z_valid),
    .z_first      (z_first),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
