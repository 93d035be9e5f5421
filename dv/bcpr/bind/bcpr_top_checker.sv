// Protocol assertions and cover points on the ports of bcpr_top
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module bcpr_top_checker #(
    parameter integer LANES = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_axis_tvalid,
    input logic                                  s_axis_tready,
    input logic [ LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [             `BCPR_TUSER_W-1:0] s_axis_tuser,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] m_axis_tdata,
    input logic [                   LANES*8-1:0] m_axis_tuser,
    input logic                                  m_axis_tlast,
    input logic                                  s_apb_psel,
    input logic                                  s_apb_penable,
    input logic                                  s_apb_pwrite,
    input logic [          `BCPR_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                          31:0] s_apb_pwdata,
    input logic [                           3:0] s_apb_pstrb,
    input logic [                           2:0] s_apb_pprot,
    input logic [                          31:0] s_apb_prdata,
    input logic                                  s_apb_pready,
    input logic                                  s_apb_pslverr,
    input logic                                  irq
);

  localparam integer SEG_BEATS = `BCPR_NFFT / LANES;

  // APB WAIT BOUNDS
  // At LANES 1 the D table has one port, and an access waits while a window
  // reads it: one cycle per beat of the longest window, one for its last read
  // and the four wait states of a free port.
  localparam integer REGISTER_WAIT_LIMIT = 0;
  localparam integer TABLE_WAIT_LIMIT = 4;  // tables and capture memory
  localparam integer D_FREE_WAITS = 4;
  localparam integer D_WAIT_LIMIT =
      (LANES == 1) ? `BCPR_MAX_WINDOW + 1 + D_FREE_WAITS : TABLE_WAIT_LIMIT;

  int   failures = 0;

  // INPUT FRAMING TRACKER FOR COVER POINTS
  logic s_handshake;
  logic m_handshake;
  logic s_sos;
  logic apb_access;
  logic apb_done;
  logic apb_register;
  logic apb_d_table;
  int   apb_limit;
  int   open_beats;
  int   apb_waits;
  int   longest_d_waits = 0;
  int   longest_table_waits = 0;
  logic first_after_reset;

  assign s_handshake = s_axis_tvalid && s_axis_tready;
  assign m_handshake = m_axis_tvalid && m_axis_tready;
  assign s_sos = s_axis_tuser[`BCPR_TU_SOS];
  assign apb_access = s_apb_psel && s_apb_penable;
  assign apb_done = apb_access && s_apb_pready;
  assign apb_register = s_apb_paddr < `BCPR_C_TABLE_BASE;
  assign apb_d_table = s_apb_paddr >= `BCPR_D_TABLE_BASE && s_apb_paddr < `BCPR_P_TABLE_BASE;

  // An unmapped address is held to the bound of the space it lies in, the
  // register page or the table and capture space above it, because the
  // specification gives no separate figure for it.
  assign apb_limit = apb_register ? REGISTER_WAIT_LIMIT :
      apb_d_table ? D_WAIT_LIMIT : TABLE_WAIT_LIMIT;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_beats <= 0;
    end else if (s_handshake) begin
      if (s_sos) open_beats <= (SEG_BEATS == 1) ? 0 : 1;
      else if (open_beats != 0) open_beats <= (open_beats + 1 == SEG_BEATS) ? 0 : open_beats + 1;
    end
    first_after_reset <= !rst_n;
  end

  // APB COMPLETION BOUND
  always @(posedge clk) begin
    if (!rst_n || !apb_access || s_apb_pready) begin
      apb_waits <= 0;
    end else begin
      apb_waits <= apb_waits + 1;
      if (apb_waits == apb_limit) begin
        failures++;
        $error("APB access to %05h has waited %0d cycles", s_apb_paddr, apb_limit);
      end
    end
    if (rst_n && apb_done && apb_d_table && apb_waits > longest_d_waits) begin
      longest_d_waits <= apb_waits;
    end
    if (rst_n && apb_done && !apb_register && !apb_d_table && apb_waits > longest_table_waits) begin
      longest_table_waits <= apb_waits;
    end
  end

  final begin
    $display("longest D table access: %0d wait states, bound %0d", longest_d_waits, D_WAIT_LIMIT);
    $display("longest other table or capture access: %0d wait states, bound %0d",
             longest_table_waits, TABLE_WAIT_LIMIT);
  end

  // RESET
  // At power-up the outputs may hold any value until the first reset edge, so the
  // check starts once a reset has been released.
  logic released = 1'b0;
  always @(posedge clk) if (rst_n) released <= 1'b1;

  // The three are registers with a synchronous reset. At the first edge that
  // samples rst_n low they still hold their earlier values, so the check starts
  // at the next edge and runs through the first edge with rst_n high. The
  // message prints the sampled values that the check saw.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && released |=> !s_axis_tready && !m_axis_tvalid && !s_apb_pready)
  else begin
    failures++;
    $error(
        "port active in reset or in the first cycle after it: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b",
        $sampled(s_axis_tready), $sampled(m_axis_tvalid), $sampled(s_apb_pready));
  end

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid, s_apb_pready, irq}
  ))
  else begin
    failures++;
    $error("control output unknown");
  end

  // The reset below is the sampled rst_n rather than a disable condition, because
  // a one-cycle reset is already released when the assertions of its edge run.

  // INPUT STREAM, DRIVEN BY THE SOURCE
  a_s_hold :
  assert property (@(posedge clk)
      rst_n && s_axis_tvalid && !s_axis_tready |=> !rst_n ||
      (s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  )))
  else begin
    failures++;
    $error("input beat changed or withdrawn before it was accepted");
  end

  // OUTPUT STREAM
  a_m_hold :
  assert property (@(posedge clk)
      rst_n && m_axis_tvalid && !m_axis_tready |=> !rst_n ||
      (m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  )))
  else begin
    failures++;
    $error("output beat changed or withdrawn before it was accepted");
  end

  a_m_known :
  assert property (@(posedge clk) rst_n && m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else begin
    failures++;
    $error("output beat carries unknown bits");
  end

  // A symbol is a pilot on all eight components or on none
  for (genvar lane = 0; lane < LANES; lane++) begin : g_flags
    a_flags_whole :
    assert property (@(posedge clk)
        rst_n && m_axis_tvalid |-> m_axis_tuser[lane*8+:8] == 8'h00 ||
        m_axis_tuser[lane*8+:8] == 8'hff)
    else begin
      failures++;
      $error("lane %0d pilot flags %02h", lane, m_axis_tuser[lane*8+:8]);
    end
  end

  // APB, DRIVEN BY THE MASTER
  a_apb_setup :
  assert property (@(posedge clk)
      rst_n && s_apb_psel && !s_apb_penable |=> !rst_n || (s_apb_psel && s_apb_penable))
  else begin
    failures++;
    $error("APB setup phase not followed by an access phase");
  end

  a_apb_hold :
  assert property (@(posedge clk)
      rst_n && apb_access && !s_apb_pready |=> !rst_n || (apb_access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  )))
  else begin
    failures++;
    $error("APB access changed before PREADY");
  end

  // APB, ANSWERED BY THE SLICE
  a_apb_register_no_wait :
  assert property (@(posedge clk)
      rst_n && s_apb_psel && !s_apb_penable && apb_register ##1 rst_n && apb_access |->
      s_apb_pready)
  else begin
    failures++;
    $error("register access at %05h inserted a wait state", s_apb_paddr);
  end

  // Table and capture words never written since power-up may read as unknown,
  // so read data is required to be known for registers only.
  a_apb_result_known :
  assert property (@(posedge clk) rst_n && apb_done |-> !$isunknown(
      s_apb_pslverr
  ) && (s_apb_pwrite || s_apb_pslverr || !apb_register || !$isunknown(
      s_apb_prdata
  )))
  else begin
    failures++;
    $error("APB completion with unknown PSLVERR or register read data");
  end

  // COVER POINTS
  c_input_stall :
  cover property (@(posedge clk) rst_n && s_axis_tvalid && !s_axis_tready);
  c_input_stall_mid_segment :
  cover property (@(posedge clk) rst_n && s_axis_tvalid && !s_axis_tready && open_beats != 0);
  c_output_stall :
  cover property (@(posedge clk) rst_n && m_axis_tvalid && !m_axis_tready);
  c_window_end :
  cover property (@(posedge clk) rst_n && m_handshake && m_axis_tlast);
  c_back_to_back_start :
  cover property (@(posedge clk) rst_n && s_handshake && !s_sos && open_beats == SEG_BEATS - 1 ##1 rst_n && s_handshake && s_sos);
  c_segment_cut_short :
  cover property (@(posedge clk) rst_n && s_handshake && s_sos && open_beats != 0);
  c_orphan_beat :
  cover property (@(posedge clk) rst_n && s_handshake && !s_sos && open_beats == 0);
  c_pilot_symbol :
  cover property (@(posedge clk) rst_n && m_handshake && m_axis_tuser[7:0] == 8'hff);
  c_apb_error :
  cover property (@(posedge clk) rst_n && apb_done && s_apb_pslverr);
  c_apb_wait_state :
  cover property (@(posedge clk) rst_n && apb_access && !s_apb_pready);
  c_apb_table_read :
  cover property (@(posedge clk) rst_n && apb_done && !s_apb_pwrite && !apb_register && !s_apb_pslverr);
  if (LANES == 1) begin : g_d_wait
    c_apb_d_wait_bound :
    cover property (@(posedge clk) rst_n && apb_done && apb_d_table && apb_waits == D_WAIT_LIMIT);
  end
  c_irq_rise :
  cover property (@(posedge clk) rst_n && !irq ##1 rst_n && irq);
  c_irq_fall :
  cover property (@(posedge clk) rst_n && irq ##1 rst_n && !irq);
  c_reset_under_traffic :
  cover property (@(posedge clk) rst_n && (s_axis_tvalid || m_axis_tvalid) ##1 !rst_n);
  c_apb_first_cycle :
  cover property (@(posedge clk) first_after_reset && rst_n && s_apb_psel && !s_apb_penable);
  c_sos_first_cycle :
  cover property (@(posedge clk) first_after_reset && rst_n && s_axis_tvalid && s_sos);

endmodule

bind bcpr_top bcpr_top_checker #(.LANES(LANES)) u_checker (.*);
