// Stream, FIFO and credit assertions for bceq_out
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_out_checker #(
    parameter integer LANES = 4,
    parameter integer CREDIT_W = 11,
    parameter integer BEAT_W = 160,
    parameter integer FIFO_DEPTH = 1024
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [   CREDIT_W-1:0] credit_avail,
    input logic                   credit_take,
    input logic [`BCEQ_LEN_W-1:0] credit_beats,
    input logic                   seg_out,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [     BEAT_W-1:0] m_axis_tdata,
    input logic                   m_axis_tlast,
    // internal state
    input logic                   push_reg,
    input logic                   fifo_pop,
    input logic                   skid_valid
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  wire leave = m_axis_tvalid && m_axis_tready;

  // FIFO OCCUPANCY
  // The FIFO keeps no count of its own, so the checker follows push and pop.
  int  fifo_count;

  always @(posedge clk) begin
    if (!rst_n) fifo_count <= 0;
    else fifo_count <= fifo_count + int'(push_reg) - int'(fifo_pop);
  end

  // RESET
  a_tvalid_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_axis_tvalid)
  else $error("m_axis_tvalid high during reset or in the first cycle after it");

  // AXI4-STREAM MASTER
  a_hold_beat :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("output beat dropped or changed while stalled");
  a_seg_out :
  assert property (seg_out == $past(rst_n && leave && m_axis_tlast))
  else $error("seg_out apart from a window's last beat leaving");

  // CREDITS AND FIFO
  // Beats reserved at admission and not yet written, the FIFO, the output
  // registers and the credits together make up exactly the FIFO depth.
  int outstanding;  // beats reserved and not yet pushed
  int held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + (credit_take ? int'(credit_beats) : 0) - int'(push_reg);
    end
  end

  assign held = int'(m_axis_tvalid) + int'(skid_valid);

  a_credit_bound :
  assert property (int'(credit_avail) <= FIFO_DEPTH)
  else $error("credit above the FIFO depth");
  a_credit_not_negative :
  assert property (credit_take |-> int'(credit_beats) <= int'(credit_avail))
  else $error("window of %0d beats charged with %0d credits", credit_beats, credit_avail);
  a_outstanding :
  assert property (outstanding >= 0)
  else $error("beat written to the FIFO without a reservation");
  a_conservation :
  assert property (int'(credit_avail) + outstanding + fifo_count + held == FIFO_DEPTH)
  else
    $error(
        "credits %0d, reserved %0d, FIFO %0d and output %0d do not add up",
        credit_avail,
        outstanding,
        fifo_count,
        held
    );
  a_no_overflow :
  assert property (push_reg |-> fifo_count < FIFO_DEPTH)
  else $error("push into a full output FIFO");
  a_fifo_room :
  assert property (fifo_count + held <= FIFO_DEPTH)
  else $error("output FIFO and registers above the FIFO depth");

endmodule

bind bceq_out bceq_out_checker #(
    .LANES     (LANES),
    .CREDIT_W  (CREDIT_W),
    .BEAT_W    (BEAT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_out_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .credit_avail (credit_avail),
    .credit_take  (credit_take),
    .credit_beats (credit_beats),
    .seg_out      (seg_out),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .push_reg     (push_reg),
    .fifo_pop     (pop),
    .skid_valid   (u_skid.skid_valid_reg)
);

// PROVED PROPERTIES
// Order, TLAST and drain, as proved by the out tasks of the formal proofs

module bceq_out_order_checker #(
    parameter integer BEAT_W = 160,
    parameter integer FIFO_DEPTH = 1024
) (
    input logic              clk,
    input logic              rst_n,
    input logic              out_in_valid,
    input logic [BEAT_W-1:0] out_in_data,
    input logic              out_in_last,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [BEAT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast
);

  localparam int DRAIN_CYCLES = FIFO_DEPTH + 6;

  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  wire             leave = m_axis_tvalid && m_axis_tready;

  // Beats written and not yet left, oldest first
  logic [BEAT_W:0] written                                [$];
  logic            front_valid;
  logic [BEAT_W:0] front_entry;
  int              drain_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written.delete();
      drain_cycles <= 0;
    end else begin
      if (leave && written.size() != 0) void'(written.pop_front());
      if (out_in_valid) written.push_back({out_in_last, out_in_data});
      drain_cycles <= (out_in_valid || !m_axis_tready) ? 0 : drain_cycles + 1;
    end
  end

  always_comb begin
    front_valid = written.size() != 0;
    front_entry = front_valid ? written[0] : '0;
  end

  a_not_invented :
  assert property (leave |-> front_valid)
  else $error("output beat with none written");
  a_order :
  assert property (leave |-> {m_axis_tlast, m_axis_tdata} == front_entry)
  else $error("output beat lost, repeated, reordered or parted from its TLAST");
  a_tlast_valid :
  assert property (m_axis_tlast |-> m_axis_tvalid)
  else $error("m_axis_tlast without m_axis_tvalid");
  a_drained :
  assert property (drain_cycles >= DRAIN_CYCLES |-> !front_valid && !m_axis_tvalid)
  else $error("beats left inside after %0d cycles with the sink ready", drain_cycles);

endmodule

bind bceq_out bceq_out_order_checker #(
    .BEAT_W    (BEAT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_out_order_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_in_valid (out_in_valid),
    .out_in_data  (out_in_data),
    .out_in_last  (out_in_last),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast)
);
