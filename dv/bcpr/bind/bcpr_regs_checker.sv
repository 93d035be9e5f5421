// Mode, table handshake, counter and capture assertions for bcpr_regs
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module bcpr_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        access_start,
    input logic        reg_hit,
    input logic        access_error,
    input logic        s_apb_pready,
    input logic        commit_pending_reg,
    input logic        swap_pending_reg,
    input logic [ 2:0] table_req_reg,
    input logic        c_req,
    input logic        c_we,
    input logic [13:0] c_addr,
    input logic [31:0] c_wdata,
    input logic        c_ack,
    input logic        d_req,
    input logic        d_we,
    input logic [13:0] d_addr,
    input logic [31:0] d_wdata,
    input logic        d_ack,
    input logic        p_req,
    input logic        p_we,
    input logic [ 7:0] p_addr,
    input logic [15:0] p_wdata,
    input logic        p_ack,
    input logic        tbl_bank,
    input logic        bank0_admit,
    input logic        bank1_admit,
    input logic        bank0_done,
    input logic        bank1_done,
    input logic [ 3:0] bank0_count_reg,
    input logic [ 3:0] bank1_count_reg,
    input logic        cap_rd_reg,
    input logic        capture_armed,
    input logic        capture_busy,
    input logic        capture_done,
    input logic [ 3:0] int_seq,
    input logic        int_end,
    input logic        int_aborted,
    input logic        admit,
    input logic [ 3:0] capture_seq,
    input logic [ 3:0] capture_in_flight,
    input logic [ 3:0] capture_wait,
    input logic        capture_next_valid,
    input logic [ 3:0] capture_next_wait
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // REGISTER TIMING
  a_no_wait_states :
  assert property (access_start && (reg_hit || access_error) |=> s_apb_pready)
  else $error("register access with a wait state");

  // MODES
  a_swap_needs_commit :
  assert property (swap_pending_reg |-> commit_pending_reg)
  else $error("swap pending without a commit");

  // TABLE HANDSHAKES
  a_one_table :
  assert property ($onehot0(table_req_reg))
  else $error("more than one table requested");
  a_table_not_swapping :
  assert property (table_req_reg != 0 |-> !swap_pending_reg)
  else $error("table access while a swap is pending");
  a_table_bank_stable :
  assert property (table_req_reg != 0 |=> $stable(tbl_bank))
  else $error("shadow bank changed under a table access");
  a_c_hold :
  assert property (c_req && !c_ack |=> c_req && $stable(
      c_we
  ) && $stable(
      c_addr
  ) && $stable(
      c_wdata
  ))
  else $error("C request changed before its acknowledge");
  a_d_hold :
  assert property (d_req && !d_ack |=> d_req && $stable(
      d_we
  ) && $stable(
      d_addr
  ) && $stable(
      d_wdata
  ))
  else $error("D request changed before its acknowledge");
  a_p_hold :
  assert property (p_req && !p_ack |=> p_req && $stable(
      p_we
  ) && $stable(
      p_addr
  ) && $stable(
      p_wdata
  ))
  else $error("pilot request changed before its acknowledge");
  a_c_release :
  assert property (c_req && c_ack |=> !c_req)
  else $error("C request held after its acknowledge");
  a_d_release :
  assert property (d_req && d_ack |=> !d_req)
  else $error("D request held after its acknowledge");
  a_p_release :
  assert property (p_req && p_ack |=> !p_req)
  else $error("pilot request held after its acknowledge");

  // SEGMENTS IN FLIGHT
  a_bank0_no_overflow :
  assert property (bank0_admit && !bank0_done |-> bank0_count_reg != 4'hF)
  else $error("bank 0 segment count overflow");
  a_bank1_no_overflow :
  assert property (bank1_admit && !bank1_done |-> bank1_count_reg != 4'hF)
  else $error("bank 1 segment count overflow");
  a_bank0_no_underflow :
  assert property (bank0_done && !bank0_admit |-> bank0_count_reg != 0)
  else $error("seg_done for bank 0 with no segment in flight");
  a_bank1_no_underflow :
  assert property (bank1_done && !bank1_admit |-> bank1_count_reg != 0)
  else $error("seg_done for bank 1 with no segment in flight");

  // CAPTURE
  a_busy_armed :
  assert property (capture_busy |-> capture_armed)
  else $error("capture busy without being armed");
  a_read_idle :
  assert property (cap_rd_reg |-> !capture_armed && !capture_busy)
  else $error("capture memory read during a capture");
  a_done_clears :
  assert property (capture_done |-> !capture_armed && !capture_busy)
  else $error("capture done with the capture still armed");
  a_int_sequence :
  assert property (int_end |-> int_seq == capture_seq)
  else $error("intensities recorded from another segment");

  // CAPTURE_BUSY rises only at an admission while armed, and falls only when
  // the capture is done or an aborted segment's intensities have ended.
  a_busy_rise :
  assert property (!capture_busy ##1 capture_busy |-> $past(admit && capture_armed))
  else $error("CAPTURE_BUSY set without an admission");
  a_busy_fall :
  assert property (capture_busy ##1 !capture_busy |-> capture_done || $past(
      int_end && int_aborted && !admit
  ))
  else $error("CAPTURE_BUSY cleared before the capture ended");
  a_abort_rearms :
  assert property (capture_busy && int_end && int_aborted |=> capture_armed)
  else $error("capture disarmed by an aborted segment");

  // CAPTURE COUNTERS
  // Admission needs one of the five store slots, and at most two segments are
  // past the store without having reached the output FIFO, so fewer than
  // eight are ever in flight. A wait count covers the seg_done pulses up to
  // its own segment's, so it stays between one and the count in flight.
  a_in_flight_bound :
  assert property (capture_in_flight < 4'd8)
  else $error("capture counts %0d segments in flight", $sampled(capture_in_flight));

  int in_flight_peak = 0;  // kept across resets
  always_ff @(posedge clk) begin
    if (rst_n && int'(capture_in_flight) > in_flight_peak)
      in_flight_peak <= int'(capture_in_flight);
  end

  final $display("%m: at most %0d segments in flight", in_flight_peak);

  a_wait_counting :
  assert property (capture_busy |-> capture_wait != 4'd0 && capture_wait <= capture_in_flight)
  else $error("capture wait count outside one to the count in flight");
  a_next_wait_counting :
  assert property (capture_next_valid |->
      capture_next_wait != 4'd0 && capture_next_wait <= capture_in_flight)
  else $error("next capture wait count outside one to the count in flight");

endmodule

bind bcpr_regs bcpr_regs_checker u_regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .access_start      (access_start),
    .reg_hit           (reg_hit),
    .access_error      (access_error),
    .s_apb_pready      (s_apb_pready),
    .commit_pending_reg(commit_pending_reg),
    .swap_pending_reg  (swap_pending_reg),
    .table_req_reg     (table_req_reg),
    .c_req             (c_req),
    .c_we              (c_we),
    .c_addr            (c_addr),
    .c_wdata           (c_wdata),
    .c_ack             (c_ack),
    .d_req             (d_req),
    .d_we              (d_we),
    .d_addr            (d_addr),
    .d_wdata           (d_wdata),
    .d_ack             (d_ack),
    .p_req             (p_req),
    .p_we              (p_we),
    .p_addr            (p_addr),
    .p_wdata           (p_wdata),
    .p_ack             (p_ack),
    .tbl_bank          (tbl_bank),
    .bank0_admit       (bank0_admit),
    .bank1_admit       (bank1_admit),
    .bank0_done        (bank0_done),
    .bank1_done        (bank1_done),
    .bank0_count_reg   (bank0_count_reg),
    .bank1_count_reg   (bank1_count_reg),
    .cap_rd_reg        (cap_rd_reg),
    .capture_armed     (capture_armed),
    .capture_busy      (capture_busy),
    .capture_done      (capture_done),
    .int_seq           (int_desc[`BCPR_D_SEQ]),
    .int_end           (u_capture.int_end),
    .int_aborted       (int_desc[`BCPR_D_ABORTED]),
    .admit             (admit),
    .capture_seq       (u_capture.seq_reg),
    .capture_in_flight (u_capture.in_flight_reg),
    .capture_wait      (u_capture.wait_reg),
    .capture_next_valid(u_capture.next_valid_reg),
    .capture_next_wait (u_capture.next_wait_reg)
);
