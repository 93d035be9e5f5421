// Register timing and capture reset assertions for bcpr_regs and bcpr_capture
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module bcpr_regs_timing_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        admit,
    input logic        commit_pending_reg,
    input logic        swap_pending_reg,
    input logic [ 5:0] pending_ctrl_reg,
    input logic [10:0] pending_start_reg,
    input logic [10:0] pending_len_reg,
    input logic [ 5:0] active_ctrl_reg,
    input logic [10:0] active_start_reg,
    input logic [10:0] active_len_reg,
    input logic [31:0] seg_in_reg,
    input logic        capture_armed,
    input logic        capture_busy,
    input logic        capture_done_event
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // A read is decided in its setup cycle and returns the register as sampled
  // at the end of that cycle, so the cycle in which a read first shows a new
  // value is the cycle in which the register is first sampled with it.
  // Checks that compare with an earlier cycle skip the first cycle after
  // reset, whose change is the reset's own.

  // ADMISSION AND SEG_IN
  a_active_at_admission :
  assert property (admit && commit_pending_reg |=> !commit_pending_reg && !swap_pending_reg &&
      active_ctrl_reg === $past(
      pending_ctrl_reg
  ) && active_start_reg === $past(
      pending_start_reg
  ) && active_len_reg === $past(
      pending_len_reg
  ))
  else $error("pending modes and bits not applied in the cycle after the admission");
  a_active_steady :
  assert property (!(admit && commit_pending_reg) |=> $stable(
      active_ctrl_reg
  ) && $stable(
      active_start_reg
  ) && $stable(
      active_len_reg
  ))
  else $error("ACTIVE_CTRL or ACTIVE_WINDOW changed apart from an admission with a commit");
  a_seg_in_at_admission :
  assert property (admit |-> ##1 $stable(seg_in_reg) ##1 seg_in_reg == $past(seg_in_reg) + 32'd1)
  else $error("SEG_IN not counted in the second cycle after the admission");
  a_seg_in_steady :
  assert property (!reset_cycle_reg && $changed(seg_in_reg) |-> $past(admit, 2))
  else $error("SEG_IN changed without an admission two cycles earlier");

  // CAPTURE_DONE
  a_done_after_clear :
  assert property (!reset_cycle_reg && $fell(
      capture_armed
  ) |-> !capture_busy ##1 capture_done_event)
  else $error("CAPTURE_DONE not set in the cycle after CAPTURE_ARMED and CAPTURE_BUSY cleared");
  a_done_only_after_clear :
  assert property (!reset_cycle_reg && $rose(
      capture_done_event
  ) |-> $past(
      capture_armed, 2
  ) && !$past(
      capture_armed
  ) && !$past(
      capture_busy
  ))
  else $error("CAPTURE_DONE set other than in the cycle after CAPTURE_ARMED cleared");

  // COVER POINTS
  // Each is counted as well, so that the simulator's log shows the hits.
  int seg_in_commit_hits;
  int capture_done_hits;

  c_seg_in_with_commit :
  cover property (admit && commit_pending_reg) seg_in_commit_hits++;
  c_capture_done :
  cover property (!reset_cycle_reg && $fell(capture_armed)) capture_done_hits++;

  final begin
    $display("cover c_seg_in_with_commit %0d", seg_in_commit_hits);
    $display("cover c_capture_done %0d", capture_done_hits);
  end

endmodule

bind bcpr_regs bcpr_regs_timing_checker u_regs_timing_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .admit             (admit),
    .commit_pending_reg(commit_pending_reg),
    .swap_pending_reg  (swap_pending_reg),
    .pending_ctrl_reg  (pending_ctrl_reg),
    .pending_start_reg (pending_start_reg),
    .pending_len_reg   (pending_len_reg),
    .active_ctrl_reg   (active_ctrl_reg),
    .active_start_reg  (active_start_reg),
    .active_len_reg    (active_len_reg),
    .seg_in_reg        (seg_in_reg),
    .capture_armed     (capture_armed),
    .capture_busy      (capture_busy),
    .capture_done_event(events_reg[`BCPR_EV_CAPTURE_DONE])
);

module bcpr_capture_timing_checker #(
    parameter integer LANES = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                arm,
    input logic                                admit,
    input logic [                         3:0] admit_seq,
    input logic                                armed,
    input logic                                busy,
    input logic [                         3:0] seq_reg,
    input logic                                int_beat,
    input logic                                int_first,
    input logic [     LANES*4*`BCPR_INT_W-1:0] int_data,
    input logic                                est_write,
    input logic [         8*2*`BCPR_EST_W-1:0] cap_est,
    input logic [                         6:0] cap_index,
    input logic                                int_ram_en,
    input logic                                int_ram_we,
    input logic [$clog2(`BCPR_NFFT/LANES)-1:0] int_ram_addr,
    input logic [     LANES*4*`BCPR_INT_W-1:0] int_ram_wdata,
    input logic                                est_ram_en,
    input logic                                est_ram_we,
    input logic [                         6:0] est_ram_addr,
    input logic [                    8*32-1:0] est_ram_wdata
);

  localparam integer INT_ADDR_W = $clog2(`BCPR_NFFT / LANES);
  localparam integer EST_W = `BCPR_EST_W;

  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // EXPECTED WRITES
  logic [INT_ADDR_W-1:0] int_row_reg;  // row of the last intensity beat taken
  wire  [INT_ADDR_W-1:0] int_row = int_first ? '0 : int_row_reg + 1'b1;
  logic [      8*32-1:0] est_words;

  always @(posedge clk) if (rst_n && int_beat) int_row_reg <= int_row;

  always_comb begin
    for (int component = 0; component < 8; component++) begin
      est_words[32*component+:16] = {
        {(16 - EST_W) {cap_est[2*EST_W*component+EST_W-1]}}, cap_est[2*EST_W*component+:EST_W]
      };
      est_words[32*component+16+:16] = {
        {(16 - EST_W) {cap_est[2*EST_W*component+2*EST_W-1]}},
        cap_est[2*EST_W*component+EST_W+:EST_W]
      };
    end
  end

  wire int_ram_write = int_ram_en && int_ram_we;
  wire est_ram_write = est_ram_en && est_ram_we;

  // RESET DURING A CAPTURE
  // These stay enabled through reset, because a word taken in the cycle
  // before the first reset cycle is written to the memory in that cycle.
  a_reset_ends_capture :
  assert property (disable iff (1'b0) !rst_n |=> !armed && !busy)
  else $error("capture armed or busy after a reset cycle");
  a_record_in_capture :
  assert property (disable iff (1'b0) rst_n && (int_beat || est_write) |-> busy)
  else $error("capture word taken outside a capture");
  a_int_write_lands :
  assert property (disable iff (1'b0) rst_n && int_beat |=> int_ram_write && int_ram_addr === $past(
      int_row
  ) && int_ram_wdata === $past(
      int_data
  ))
  else $error("intensity row taken in the cycle before not written");
  a_int_write_only_taken :
  assert property (disable iff (1'b0) !(rst_n && int_beat) |=> !int_ram_write)
  else $error("intensity memory written without a row taken in the cycle before");
  a_est_write_lands :
  assert property (disable iff (1'b0) rst_n && est_write |=> est_ram_write && est_ram_addr === $past(
      cap_index
  ) && est_ram_wdata === $past(
      est_words
  ))
  else $error("estimate row taken in the cycle before not written");
  a_est_write_only_taken :
  assert property (disable iff (1'b0) !(rst_n && est_write) |=> !est_ram_write)
  else $error("estimate memory written without a row taken in the cycle before");

  // ARM AND ADMISSION
  // An ARM write is decided in its setup cycle, the cycle in which arm is high.
  a_arm_at_admission :
  assert property (arm && admit && !armed |=> armed && !busy)
  else $error("ARM written in an admission cycle recorded that segment");
  a_armed_takes_admission :
  assert property (armed && !busy && admit |=> busy && seq_reg === $past(admit_seq))
  else $error("armed capture did not take the next admitted segment");

  // COVER POINTS
  // Each is counted as well, so that the simulator's log shows the hits.
  int int_at_reset_hits;
  int est_at_reset_hits;
  int arm_at_admission_hits;

  c_capture_int_at_reset :
  cover property (disable iff (1'b0) rst_n && int_beat ##1 !rst_n) int_at_reset_hits++;
  c_capture_est_at_reset :
  cover property (disable iff (1'b0) rst_n && est_write ##1 !rst_n) est_at_reset_hits++;
  c_arm_at_admission :
  cover property (arm && admit && !armed) arm_at_admission_hits++;

  final begin
    $display("cover c_capture_int_at_reset %0d", int_at_reset_hits);
    $display("cover c_capture_est_at_reset %0d", est_at_reset_hits);
    $display("cover c_arm_at_admission %0d", arm_at_admission_hits);
  end

endmodule

bind bcpr_capture bcpr_capture_timing_checker #(
    .LANES(LANES)
) u_capture_timing_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .arm          (arm),
    .admit        (admit),
    .admit_seq    (admit_seq),
    .armed        (armed),
    .busy         (busy),
    .seq_reg      (seq_reg),
    .int_beat     (int_beat),
    .int_first    (int_first),
    .int_data     (int_data),
    .est_write    (est_write),
    .cap_est      (cap_est),
    .cap_index    (cap_index),
    .int_ram_en   (u_int_ram.en),
    .int_ram_we   (u_int_ram.we),
    .int_ram_addr (u_int_ram.addr),
    .int_ram_wdata(u_int_ram.wdata),
    .est_ram_en   (u_est_ram.en),
    .est_ram_we   (u_est_ram.we),
    .est_ram_addr (u_est_ram.addr),
    .est_ram_wdata(u_est_ram.wdata)
);
