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

// PROVED PROPERTIES
// Modes, commit refusal, loads and in-flight counts, as proved by the regs
// tasks of the formal proofs

module bceq_regs_commit_checker #(
    parameter integer BUSY_W = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [`BCEQ_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        admit,
    input logic                        adm_load,
    input logic                        seg_done,
    input logic                        seg_done_bank,
    input logic                        next_bank,
    input logic                        access_start,
    input logic [    `BCEQ_CTRL_W-1:0] active_ctrl_reg,
    input logic [   `BCEQ_START_W-1:0] active_start_reg,
    input logic [     `BCEQ_LEN_W-1:0] active_len_reg,
    input logic [    `BCEQ_CTRL_W-1:0] pending_ctrl_reg,
    input logic [   `BCEQ_START_W-1:0] pending_start_reg,
    input logic [     `BCEQ_LEN_W-1:0] pending_len_reg,
    input logic                        commit_pending_reg,
    input logic                        swap_pending_reg,
    input logic                        bank_valid_reg,
    input logic [          BUSY_W-1:0] bank0_busy_reg,
    input logic [          BUSY_W-1:0] bank1_busy_reg
);

  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  wire commit_request = access_start && s_apb_pwrite && s_apb_paddr == `BCEQ_REG_COMMIT &&
      s_apb_pwdata[`BCEQ_COMMIT_MODES];
  wire load_request = access_start && s_apb_pwrite && s_apb_paddr == `BCEQ_REG_TAP_CTRL &&
      s_apb_pwdata[`BCEQ_TAP_LOAD];

  // A LOAD request counts once its response comes back without PSLVERR
  logic load_request_reg;
  int loads_owed_reg;
  int bank0_flight;
  int bank1_flight;
  wire load_accepted = load_request_reg && s_apb_pready && !s_apb_pslverr;
  wire [31:0] loads_owed = loads_owed_reg + int'(load_accepted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_request_reg <= 1'b0;
      loads_owed_reg <= 0;
      bank0_flight <= 0;
      bank1_flight <= 0;
    end else begin
      if (access_start) load_request_reg <= load_request;
      else if (s_apb_pready) load_request_reg <= 1'b0;
      loads_owed_reg <= loads_owed - int'(admit && adm_load);
      bank0_flight   <= bank0_flight + int'(admit && !next_bank) - int'(seg_done && !seg_done_bank);
      bank1_flight   <= bank1_flight + int'(admit && next_bank) - int'(seg_done && seg_done_bank);
    end
  end

  a_modes_at_admit :
  assert property (!admit |=> $stable(
      active_ctrl_reg
  ) && $stable(
      active_start_reg
  ) && $stable(
      active_len_reg
  ) && $stable(
      bank_valid_reg
  ))
  else $error("committed modes changed apart from an admission");
  a_commit_applied :
  assert property (admit && commit_pending_reg |=> active_ctrl_reg == $past(
      pending_ctrl_reg
  ) && active_start_reg == $past(
      pending_start_reg
  ) && active_len_reg == $past(
      pending_len_reg
  ))
  else $error("pending modes not applied at the admission");
  a_commit_refused :
  assert property (commit_request && commit_pending_reg |=> s_apb_pslverr && $stable(
      pending_ctrl_reg
  ) && $stable(
      pending_start_reg
  ) && $stable(
      pending_len_reg
  ) && swap_pending_reg == $past(
      swap_pending_reg && !admit
  ))
  else $error("commit request accepted while one is pending");
  a_load_owed :
  assert property (loads_owed <= 1)
  else $error("accepted LOAD request not carried by the next admission");
  a_load_once :
  assert property (admit |-> adm_load == (loads_owed != 0))
  else $error("admission carries a load with %0d accepted requests owed", loads_owed);
  a_busy_counts :
  assert property (int'(bank0_busy_reg) == bank0_flight && int'(bank1_busy_reg) == bank1_flight)
  else
    $error(
        "in-flight counts %0d, %0d against %0d, %0d admitted and not finished",
        bank0_busy_reg,
        bank1_busy_reg,
        bank0_flight,
        bank1_flight
    );

endmodule

bind bceq_regs bceq_regs_commit_checker #(
    .BUSY_W(BUSY_W)
) u_regs_commit_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .admit             (admit),
    .adm_load          (adm_load),
    .seg_done          (seg_done),
    .seg_done_bank     (seg_done_bank),
    .next_bank         (next_bank),
    .access_start      (access_start),
    .active_ctrl_reg   (active_ctrl_reg),
    .active_start_reg  (active_start_reg),
    .active_len_reg    (active_len_reg),
    .pending_ctrl_reg  (pending_ctrl_reg),
    .pending_start_reg (pending_start_reg),
    .pending_len_reg   (pending_len_reg),
    .commit_pending_reg(commit_pending_reg),
    .swap_pending_reg  (swap_pending_reg),
    .bank_valid_reg    (bank_valid_reg),
    .bank0_busy_reg    (bank0_busy_reg),
    .bank1_busy_reg    (bank1_busy_reg)
);
