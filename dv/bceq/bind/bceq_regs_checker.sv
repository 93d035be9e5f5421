// APB, commit, bank, tap request and interrupt assertions for bceq_regs
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_regs_checker #(
    parameter integer BUSY_W = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [`BCEQ_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic [                31:0] s_apb_prdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        irq,
    input logic                        admit,
    input logic [     `BCEQ_LEN_W-1:0] adm_len,
    input logic [     `BCEQ_LEN_W-1:0] adm_len_max,
    input logic                        adm_load,
    input logic                        cd_tbl_req,
    input logic                        cd_tbl_we,
    input logic                        cd_tbl_bank,
    input logic [ `BCEQ_LOG2_NFFT-1:0] cd_tbl_addr,
    input logic [                31:0] cd_tbl_wdata,
    input logic                        cd_tbl_ack,
    input logic                        stg_we,
    input logic                        snap_req,
    input logic                        snap_done,
    input logic                        load_done,
    input logic                        seg_done,
    input logic                        seg_done_bank,
    // internal state
    input logic                        commit_pending_reg,
    input logic                        swap_pending_reg,
    input logic                        active_bank_reg,
    input logic                        bank_valid_reg,
    input logic                        load_pending_reg,
    input logic                        snapshot_pending_reg,
    input logic                        snapshot_valid_reg,
    input logic [          BUSY_W-1:0] bank0_busy_reg,
    input logic [          BUSY_W-1:0] bank1_busy_reg,
    input logic                        next_bank,
    input logic [                 7:0] events_reg,
    input logic [                 7:0] irq_en_reg
);

  localparam int CD_WAIT_MAX = 4;

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;

  // APB REQUESTER RULES
  a_setup_then_access :
  assert property (setup |=> access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ))
  else $error("APB setup phase not followed by its access phase");
  a_access_held :
  assert property (access && !s_apb_pready |=> access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ))
  else $error("APB access dropped or changed before PREADY");

  // APB COMPLETER RULES
  a_pready_reset :
  assert property (disable iff (1'b0) !rst_n |=> !s_apb_pready)
  else $error("PREADY high during reset or in the first cycle after it");
  a_pready_in_access :
  assert property (s_apb_pready |-> access)
  else $error("PREADY outside an access phase");
  a_pslverr_with_pready :
  assert property (s_apb_pslverr |-> s_apb_pready);
  a_error_reads_zero :
  assert property (s_apb_pready && s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == 32'd0)
  else $error("refused read returned data");
  a_register_no_wait :
  assert property (setup && !s_apb_paddr[13] |=> s_apb_pready)
  else $error("register access with wait states");
  a_cd_wait_bound :
  assert property (setup |-> ##[1:CD_WAIT_MAX+1] s_apb_pready)
  else $error("access longer than %0d wait states", CD_WAIT_MAX);

  // CD TABLE HANDSHAKE
  a_cd_req_held :
  assert property (cd_tbl_req && !cd_tbl_ack |=> cd_tbl_req && $stable(
      cd_tbl_we
  ) && $stable(
      cd_tbl_bank
  ) && $stable(
      cd_tbl_addr
  ) && $stable(
      cd_tbl_wdata
  ))
  else $error("CD table request dropped or changed before its acknowledge");
  a_cd_ack_with_req :
  assert property (cd_tbl_ack |-> cd_tbl_req)
  else $error("CD table acknowledge without a request");
  a_cd_ack_once :
  assert property (cd_tbl_ack |=> !cd_tbl_req)
  else $error("CD table request held after its acknowledge");
  a_cd_shadow_bank :
  assert property (cd_tbl_req |-> cd_tbl_bank == !active_bank_reg)
  else $error("CD table access outside the shadow bank");
  a_cd_not_busy :
  assert property ($rose(cd_tbl_req) |-> !swap_pending_reg)
  else $error("CD table access while a swap is pending");

  // COMMIT AND BANKS
  a_swap_with_commit :
  assert property (swap_pending_reg |-> commit_pending_reg)
  else $error("SWAP_PENDING without COMMIT_PENDING");
  a_pending_clear_together :
  assert property (admit && commit_pending_reg |=> !commit_pending_reg && !swap_pending_reg)
  else $error("pending bits not cleared together at the admission");
  a_swap_applied :
  assert property (admit && swap_pending_reg |=> active_bank_reg != $past(
      active_bank_reg
  ) && bank_valid_reg)
  else $error("bank swap not applied at the admission");
  a_bank_steady :
  assert property (!(admit && swap_pending_reg) |=> $stable(active_bank_reg))
  else $error("active bank changed apart from an admission with a swap");
  a_len_bound :
  assert property (adm_len <= adm_len_max)
  else $error("credit check shorter than the next window");

  // SEGMENTS IN FLIGHT
  a_bank0_no_underflow :
  assert property (seg_done && !seg_done_bank |-> bank0_busy_reg != 0 || (admit && !next_bank))
  else $error("bank 0 segment finished with none in flight");
  a_bank1_no_underflow :
  assert property (seg_done && seg_done_bank |-> bank1_busy_reg != 0 || (admit && next_bank))
  else $error("bank 1 segment finished with none in flight");
  a_bank0_no_overflow :
  assert property (admit && !next_bank |-> !(&bank0_busy_reg))
  else $error("bank 0 in-flight count overflows");
  a_bank1_no_overflow :
  assert property (admit && next_bank |-> !(&bank1_busy_reg))
  else $error("bank 1 in-flight count overflows");

  // TAP LOAD AND SNAPSHOT
  a_carry_pending :
  assert property (adm_load |-> load_pending_reg)
  else $error("load carried without LOAD_PENDING");
  a_staged_not_pending :
  assert property (stg_we |-> !load_pending_reg)
  else $error("staged tap written while a load is pending");
  a_load_done_pending :
  assert property (load_done |-> load_pending_reg)
  else $error("load made with none pending");
  a_snap_req_once :
  assert property (snap_req |-> !snapshot_pending_reg)
  else $error("snapshot requested while one is pending");
  a_snap_done_pending :
  assert property (snap_done |-> snapshot_pending_reg)
  else $error("snapshot taken with none pending");
  a_snapshot_flags :
  assert property (!(snapshot_valid_reg && snapshot_pending_reg))
  else $error("SNAPSHOT_VALID and SNAPSHOT_PENDING both set");

  // INTERRUPT
  a_irq_level :
  assert property (irq == |(events_reg & irq_en_reg))
  else $error("irq does not follow EVENTS and IRQ_EN");

endmodule

bind bceq_regs bceq_regs_checker #(
    .BUSY_W(BUSY_W)
) u_regs_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_apb_psel          (s_apb_psel),
    .s_apb_penable       (s_apb_penable),
    .s_apb_pwrite        (s_apb_pwrite),
    .s_apb_paddr         (s_apb_paddr),
    .s_apb_pwdata        (s_apb_pwdata),
    .s_apb_prdata        (s_apb_prdata),
    .s_apb_pready        (s_apb_pready),
    .s_apb_pslverr       (s_apb_pslverr),
    .irq                 (irq),
    .admit               (admit),
    .adm_len             (adm_len),
    .adm_len_max         (adm_len_max),
    .adm_load            (adm_load),
    .cd_tbl_req          (cd_tbl_req),
    .cd_tbl_we           (cd_tbl_we),
    .cd_tbl_bank         (cd_tbl_bank),
    .cd_tbl_addr         (cd_tbl_addr),
    .cd_tbl_wdata        (cd_tbl_wdata),
    .cd_tbl_ack          (cd_tbl_ack),
    .stg_we              (stg_we),
    .snap_req            (snap_req),
    .snap_done           (snap_done),
    .load_done           (load_done),
    .seg_done            (seg_done),
    .seg_done_bank       (seg_done_bank),
    .commit_pending_reg  (commit_pending_reg),
    .swap_pending_reg    (swap_pending_reg),
    .active_bank_reg     (active_bank_reg),
    .bank_valid_reg      (bank_valid_reg),
    .load_pending_reg    (load_pending_reg),
    .snapshot_pending_reg(snapshot_pending_reg),
    .snapshot_valid_reg  (snapshot_valid_reg),
    .bank0_busy_reg      (bank0_busy_reg),
    .bank1_busy_reg      (bank1_busy_reg),
    .next_bank           (next_bank),
    .events_reg          (events_reg),
    .irq_en_reg          (irq_en_reg)
);
