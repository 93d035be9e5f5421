// Counter, orphan and shadow bank timing assertions for bceq_regs
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_regs_timing_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    admit,
    input logic                    adm_bank,
    input logic                    commit_pending_reg,
    input logic                    swap_pending_reg,
    input logic                    active_bank_reg,
    input logic                    shadow_busy,
    input logic [            31:0] seg_in_reg,
    input logic                    ev_orphan,
    input logic                    frame_orphan_event,
    input logic [            31:0] orphans_reg,
    input logic                    seg_done,
    input logic                    seg_done_bank,
    input logic [`BCEQ_EPOW_W-1:0] seg_epow,
    input logic [            31:0] epow_reg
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

  // SEGMENTS IN FLIGHT PER BANK
  int bank0_flight;
  int bank1_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank0_flight <= 0;
      bank1_flight <= 0;
    end else begin
      bank0_flight <= bank0_flight + int'(admit && !adm_bank) - int'(seg_done && !seg_done_bank);
      bank1_flight <= bank1_flight + int'(admit && adm_bank) - int'(seg_done && seg_done_bank);
    end
  end

  // The last segment of the shadow bank completes, and no swap makes that
  // bank active in the same cycle.
  wire shadow_last = seg_done && seg_done_bank != active_bank_reg &&
      (seg_done_bank ? bank1_flight : bank0_flight) == 1 && !(admit && swap_pending_reg);

  // SEG_IN
  a_seg_in_at_admission :
  assert property (admit |-> ##1 $stable(seg_in_reg) ##1 seg_in_reg == $past(seg_in_reg) + 32'd1)
  else $error("SEG_IN not counted in the second cycle after the admission");
  a_seg_in_steady :
  assert property (!reset_cycle_reg && $changed(seg_in_reg) |-> $past(admit, 2))
  else $error("SEG_IN changed without an admission two cycles earlier");

  // ORPHANS
  // Orphans can arrive on consecutive beats, so unlike SEG_IN the count is
  // not required to hold in the cycle between.
  a_orphan_counted :
  assert property (ev_orphan |=> frame_orphan_event ##1 orphans_reg == $past(orphans_reg) + 32'd1)
  else $error("ORPHANS not counted in the cycle after FRAME_ORPHAN was set");
  a_orphans_steady :
  assert property (!reset_cycle_reg && $changed(orphans_reg) |-> $past(ev_orphan, 2))
  else $error("ORPHANS changed without an orphan two cycles earlier");

  // SHADOW_BUSY AND ERROR_POWER
  a_shadow_free_at_epow :
  assert property (shadow_last |-> shadow_busy ##1 !shadow_busy && epow_reg === $past(seg_epow))
  else $error("SHADOW_BUSY and ERROR_POWER not updated together by the last shadow segment");
  a_shadow_busy_until_epow :
  assert property (!reset_cycle_reg && $fell(
      shadow_busy
  ) && $stable(
      active_bank_reg
  ) |-> $past(
      seg_done
  ) && $past(
      seg_done_bank
  ) != active_bank_reg && epow_reg === $past(
      seg_epow
  ))
  else $error("SHADOW_BUSY cleared without ERROR_POWER taking a shadow segment's EPOW");

  // COVER POINTS
  // Each is counted as well, so that the simulator's log shows the hits.
  int seg_in_commit_hits;
  int orphan_counted_hits;
  int shadow_free_hits;

  c_seg_in_with_commit :
  cover property (admit && commit_pending_reg) seg_in_commit_hits++;
  c_orphan_counted :
  cover property (ev_orphan) orphan_counted_hits++;
  c_shadow_free :
  cover property (shadow_last) shadow_free_hits++;

  final begin
    $display("cover seg_in_with_commit %0d", seg_in_commit_hits);
    $display("cover orphan_counted %0d", orphan_counted_hits);
    $display("cover shadow_free %0d", shadow_free_hits);
  end

endmodule

bind bceq_regs bceq_regs_timing_checker u_regs_timing_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .admit             (admit),
    .adm_bank          (adm_bank),
    .commit_pending_reg(commit_pending_reg),
    .swap_pending_reg  (swap_pending_reg),
    .active_bank_reg   (active_bank_reg),
    .shadow_busy       (shadow_busy),
    .seg_in_reg        (seg_in_reg),
    .ev_orphan         (ev_orphan),
    .frame_orphan_event(events_reg[`BCEQ_EV_FRAME_ORPHAN]),
    .orphans_reg       (orphans_reg),
    .seg_done          (seg_done),
    .seg_done_bank     (seg_done_bank),
    .seg_epow          (seg_epow),
    .epow_reg          (epow_reg)
);
