// Stream, FIFO and credit assertions for bcpr_out
`timescale 1ns / 1ps
module bcpr_out_checker #(
    parameter integer LANES = 4,
    parameter integer BEAT_W = 768,
    parameter integer ENTRY_W = 773,
    parameter integer FIFO_DEPTH = 387
) (
    input logic               clk,
    input logic               rst_n,
    input logic               z_valid,
    input logic               z_first,
    input logic               z_last,
    input logic               s2_start,
    input logic [       11:0] s2_beats,
    input logic [       11:0] out_credit,
    input logic               push_reg,
    input logic [ENTRY_W-1:0] push_entry_reg,
    input logic               seg_done,
    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic [ BEAT_W-1:0] m_axis_tdata,
    input logic [LANES*8-1:0] m_axis_tuser,
    input logic               m_axis_tlast
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // RESET
  a_tvalid_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_axis_tvalid)
  else $error("m_axis_tvalid high during reset");

  // AXI4-STREAM MASTER
  a_hold_beat :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("output beat dropped or changed while stalled");

  // Z STREAM RULES
  a_z_gapless :
  assert property (z_valid && !z_last |=> z_valid)
  else $error("gap inside a window's z beats");

  // CREDITS AND FIFO
  logic [12:0] outstanding_reg;  // beats reserved and not yet pushed

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
    end else begin
      outstanding_reg <= outstanding_reg + (s2_start ? {1'b0, s2_beats} : 13'd0) - push_reg;
    end
  end

  a_reserve_in_credit :
  assert property (s2_start |-> s2_beats <= out_credit)
  else $error("stage 2 started without the output credit");
  a_credit_bound :
  assert property (32'(out_credit) <= FIFO_DEPTH)
  else $error("credit above the FIFO depth");
  a_push_reserved :
  assert property (push_reg |-> outstanding_reg != 0 || s2_start)
  else $error("beat written without a reservation");
  a_seg_done_last :
  assert property (seg_done |-> push_reg && push_entry_reg[ENTRY_W-1])
  else $error("seg_done without the window's last beat");

endmodule

bind bcpr_out bcpr_out_checker #(
    .LANES     (LANES),
    .BEAT_W    (BEAT_W),
    .ENTRY_W   (ENTRY_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_out_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .z_valid       (z_valid),
    .z_first       (z_first),
    .z_last        (z_last),
    .s2_start      (s2_start),
    .s2_beats      (s2_beats),
    .out_credit    (out_credit),
    .push_reg      (push_reg),
    .push_entry_reg(push_entry_reg),
    .seg_done      (seg_done),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast)
);
