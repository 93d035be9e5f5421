// Formal harness for bceq_regs admitting through bceq_in, with a legal APB4 master and an in-order equalizer
`include "bceq_defines.vh"

module bceq_regs_formal #(
    parameter integer LANES = 1,
    parameter integer IN_FLIGHT = 4  // segments between admission and the equalizer
) (
    input logic clk,
    input logic rst_n,

    // APB MASTER, FREE WITHIN THE PROTOCOL
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [`BCEQ_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic [                 3:0] s_apb_pstrb,

    // SOURCE, FREE
    input logic                                 s_axis_tvalid,
    input logic [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [            `BCEQ_TUSER_W-1:0] s_axis_tuser,

    // DATAPATH, FREE WITHIN THE MODEL BELOW
    input logic                    credit_return,
    input logic                    seg_done,
    input logic                    load_done,
    input logic                    snap_done,
    input logic [`BCEQ_EPOW_W-1:0] seg_epow,
    input logic                    tap_saturated,
    input logic [             7:0] event_seq,
    input logic                    cd_tbl_ack,
    input logic [            31:0] cd_tbl_rdata,
    input logic [  `BCEQ_TAP_W-1:0] tap_rd_data
);

  localparam integer CREDIT_W = $clog2(`BCEQ_OUT_SYMBOLS / LANES + 1);
  localparam integer POOL = `BCEQ_OUT_SYMBOLS / LANES;
  localparam [CREDIT_W-1:0] POOL_BEATS = POOL[CREDIT_W-1:0];
  localparam integer BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam [15:0] COMMIT_ADDR = `BCEQ_REG_COMMIT;
  localparam [15:0] TAP_CTRL_ADDR = `BCEQ_REG_TAP_CTRL;
  localparam [2:0] FLIGHT_MAX = IN_FLIGHT[2:0];
  localparam integer LANE_SHIFT = $clog2(LANES);

  // UNITS
  logic [                31:0] s_apb_prdata;
  logic                        s_apb_pready;
  logic                        s_apb_pslverr;
  logic                        irq;
  logic                        admit;
  logic [   `BCEQ_CTRL_W-1:0] adm_ctrl;
  logic [  `BCEQ_START_W-1:0] adm_start;
  logic [    `BCEQ_LEN_W-1:0] adm_len;
  logic [    `BCEQ_LEN_W-1:0] adm_len_max;
  logic                        adm_bank;
  logic                        adm_bank_valid;
  logic [  `BCEQ_GUARD_W-1:0] adm_guard;
  logic                        adm_load;
  logic                        ev_aborted;
  logic                        ev_orphan;
  logic                        ev_illegal;
  logic                        ev_bank_invalid;
  logic                        s_axis_tready;
  logic [       CREDIT_W-1:0] credit_avail;
  logic                        credit_take;
  logic [    `BCEQ_LEN_W-1:0] credit_beats;
  logic                        fft_in_valid;
  logic [         BEAT_W-1:0] fft_in_data;
  logic                        fft_in_last;
  logic [   `BCEQ_DESC_W-1:0] fft_in_desc;
  logic                        seg_done_bank;

  bceq_in #(
      .LANES   (LANES),
      .CREDIT_W(CREDIT_W)
  ) u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .admit          (admit),
      .adm_ctrl       (adm_ctrl),
      .adm_start      (adm_start),
      .adm_len        (adm_len),
      .adm_len_max    (adm_len_max),
      .adm_bank       (adm_bank),
      .adm_bank_valid (adm_bank_valid),
      .adm_guard      (adm_guard),
      .adm_load       (adm_load),
      .ev_aborted     (ev_aborted),
      .ev_orphan      (ev_orphan),
      .ev_illegal     (ev_illegal),
      .ev_bank_invalid(ev_bank_invalid),
      .credit_avail   (credit_avail),
      .credit_take    (credit_take),
      .credit_beats   (credit_beats),
      .fft_in_valid   (fft_in_valid),
      .fft_in_data    (fft_in_data),
      .fft_in_last    (fft_in_last),
      .fft_in_desc    (fft_in_desc)
  );

  bceq_regs #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .admit          (admit),
      .adm_ctrl       (adm_ctrl),
      .adm_start      (adm_start),
      .adm_len        (adm_len),
      .adm_len_max    (adm_len_max),
      .adm_bank       (adm_bank),
      .adm_bank_valid (adm_bank_valid),
      .adm_guard      (adm_guard),
      .adm_load       (adm_load),
      .ev_aborted     (ev_aborted),
      .ev_orphan      (ev_orphan),
      .ev_illegal     (ev_illegal),
      .ev_bank_invalid(ev_bank_invalid),
      .seg_out        (1'b0),
      .cd_tbl_req     (),
      .cd_tbl_we      (),
      .cd_tbl_bank    (),
      .cd_tbl_addr    (),
      .cd_tbl_wdata   (),
      .cd_tbl_ack     (cd_tbl_ack),
      .cd_tbl_rdata   (cd_tbl_rdata),
      .ring_radius    (),
      .ring_threshold (),
      .ring_count     (),
      .cma_radius     (),
      .stg_we         (),
      .stg_addr       (),
      .stg_wdata      (),
      .tap_rd_snapshot(),
      .tap_rd_addr    (),
      .tap_rd_data    (tap_rd_data),
      .snap_req       (),
      .snap_done      (snap_done),
      .load_done      (load_done),
      .seg_done       (seg_done),
      .seg_done_bank  (seg_done_bank),
      .seg_epow       (seg_epow),
      .tap_saturated  (tap_saturated),
      .event_seq      (event_seq)
  );

  // CREDIT POOL
  logic [CREDIT_W-1:0] credit_reg;
  wire [CREDIT_W-1:0] charge = credit_take ? CREDIT_W'(credit_beats) : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= POOL_BEATS;
    end else begin
      credit_reg <= credit_reg - charge + CREDIT_W'(credit_return);
    end
  end

  assign credit_avail = credit_reg;

  // SEGMENTS IN FLIGHT
  // Bank tags of the admitted segments, oldest first, leaving the equalizer in order
  logic       flight_bank_reg[0:IN_FLIGHT-1];
  logic [2:0] flight_count_reg;
  logic       load_flight_reg;  // a segment carrying a load has not had it made

  wire [2:0] flight_after_done = flight_count_reg - 3'(seg_done);
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_count_reg <= 3'd0;
      load_flight_reg  <= 1'b0;
    end else begin
      flight_count_reg <= flight_after_done + 3'(admit);
      for (slot = 0; slot < IN_FLIGHT; slot = slot + 1) begin
        if (seg_done) begin
          flight_bank_reg[slot] <= (slot < IN_FLIGHT - 1) ? flight_bank_reg[slot+1] : 1'b0;
        end
        if (admit && flight_after_done == 3'(slot)) begin
          flight_bank_reg[slot] <= adm_bank;
        end
      end
      if (admit && adm_load) begin
        load_flight_reg <= 1'b1;
      end else if (load_done) begin
        load_flight_reg <= 1'b0;
      end
    end
  end

  assign seg_done_bank = flight_bank_reg[0];

  logic [2:0] bank0_flight;
  logic [2:0] bank1_flight;

  always @(*) begin
    bank0_flight = 3'd0;
    bank1_flight = 3'd0;
    for (slot = 0; slot < IN_FLIGHT; slot = slot + 1) begin
      if (3'(slot) < flight_count_reg) begin
        if (flight_bank_reg[slot]) bank1_flight = bank1_flight + 3'd1;
        else bank0_flight = bank0_flight + 3'd1;
      end
    end
  end

  // APB MASTER MODEL
  logic        access_reg;  // between the setup cycle and PREADY
  logic        load_write_reg;  // the access is a LOAD request
  logic [15:0] addr_reg;
  logic        write_reg;
  logic [31:0] wdata_reg;
  logic [ 3:0] strb_reg;

  wire setup = rst_n && s_apb_psel && !s_apb_penable && !access_reg;
  wire load_accepted = load_write_reg && s_apb_pready && !s_apb_pslverr;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg     <= 1'b0;
      load_write_reg <= 1'b0;
    end else if (setup) begin
      access_reg     <= 1'b1;
      load_write_reg <= s_apb_pwrite && s_apb_paddr == TAP_CTRL_ADDR &&
          s_apb_pwdata[`BCEQ_TAP_LOAD];
    end else if (s_apb_pready) begin
      access_reg     <= 1'b0;
      load_write_reg <= 1'b0;
    end
    if (setup) begin
      addr_reg  <= s_apb_paddr;
      write_reg <= s_apb_pwrite;
      wdata_reg <= s_apb_pwdata;
      strb_reg  <= s_apb_pstrb;
    end
  end

  // LOADS OWED TO THE NEXT ADMISSION
  logic [1:0] loads_owed_reg;
  wire  [1:0] loads_owed = loads_owed_reg + 2'(load_accepted);

  always @(posedge clk) begin
    if (!rst_n) begin
      loads_owed_reg <= 2'd0;
    end else begin
      loads_owed_reg <= loads_owed - 2'(admit && adm_load);
    end
  end

  // HISTORY
  logic past_valid_reg = 1'b0;
  logic past_run_reg;  // the previous cycle was out of reset
  logic past_admit_reg;
  logic past_bank_reg;
  logic past_bank_valid_reg;
  logic past_commit_pending_reg;
  logic past_swap_pending_reg;
  logic past_refusal_reg;  // a commit request met a pending commit
  logic [`BCEQ_CTRL_W-1:0] past_active_ctrl_reg;
  logic [`BCEQ_START_W-1:0] past_active_start_reg;
  logic [`BCEQ_LEN_W-1:0] past_active_len_reg;
  logic [`BCEQ_CTRL_W-1:0] past_pending_ctrl_reg;
  logic [`BCEQ_START_W-1:0] past_pending_start_reg;
  logic [`BCEQ_LEN_W-1:0] past_pending_len_reg;
  logic [`BCEQ_LEN_W-1:0] len_max_1_reg;
  logic [`BCEQ_LEN_W-1:0] len_max_2_reg;

  always @(posedge clk) begin
    past_valid_reg          <= 1'b1;
    past_run_reg            <= rst_n;
    past_admit_reg          <= admit;
    past_bank_reg           <= dut.active_bank_reg;
    past_bank_valid_reg     <= dut.bank_valid_reg;
    past_commit_pending_reg <= dut.commit_pending_reg;
    past_swap_pending_reg   <= dut.swap_pending_reg;
    past_refusal_reg        <= setup && s_apb_pwrite && s_apb_paddr == COMMIT_ADDR &&
        s_apb_pwdata[`BCEQ_COMMIT_MODES] && dut.commit_pending_reg;
    past_active_ctrl_reg    <= dut.active_ctrl_reg;
    past_active_start_reg   <= dut.active_start_reg;
    past_active_len_reg     <= dut.active_len_reg;
    past_pending_ctrl_reg   <= dut.pending_ctrl_reg;
    past_pending_start_reg  <= dut.pending_start_reg;
    past_pending_len_reg    <= dut.pending_len_reg;
    len_max_1_reg           <= adm_len_max;
    len_max_2_reg           <= len_max_1_reg;
  end

  // ENVIRONMENT
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);

    // APB4: an access phase follows every setup and holds until PREADY
    if (access_reg) begin
      assume (s_apb_psel && s_apb_penable);
      assume (s_apb_paddr == addr_reg && s_apb_pwrite == write_reg);
      assume (s_apb_pwdata == wdata_reg && s_apb_pstrb == strb_reg);
    end else begin
      assume (!s_apb_penable);
    end

    // The pool returns only what was charged
    if (!rst_n || credit_reg == POOL_BEATS) assume (!credit_return);

    // The equalizer finishes segments in order, at most IN_FLIGHT at a time,
    // and makes a load only while its segment is in flight
    if (!rst_n || flight_count_reg == 3'd0) assume (!seg_done);
    if (admit && !seg_done) assume (flight_count_reg < FLIGHT_MAX);
    if (!rst_n || !load_flight_reg) assume (!load_done);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n && past_run_reg) begin
      // Banks swap and committed modes change only at an admission, which
      // applies the pending set
      if (!past_admit_reg) begin
        a_bank_held : assert (dut.active_bank_reg == past_bank_reg);
        a_bank_valid_held : assert (dut.bank_valid_reg == past_bank_valid_reg);
        a_ctrl_held : assert (dut.active_ctrl_reg == past_active_ctrl_reg);
        a_start_held : assert (dut.active_start_reg == past_active_start_reg);
        a_len_held : assert (dut.active_len_reg == past_active_len_reg);
      end else begin
        a_bank_swap : assert (dut.active_bank_reg == (past_bank_reg ^ past_swap_pending_reg));
        a_bank_valid_set : assert (dut.bank_valid_reg == (past_bank_valid_reg || past_swap_pending_reg));
        if (past_commit_pending_reg) begin
          a_pending_cleared : assert (!dut.commit_pending_reg && !dut.swap_pending_reg);
          a_ctrl_applied : assert (dut.active_ctrl_reg == past_pending_ctrl_reg);
          a_start_applied : assert (dut.active_start_reg == past_pending_start_reg);
          a_len_applied : assert (dut.active_len_reg == past_pending_len_reg);
        end
      end

      // A commit request while one is pending is refused and changes nothing
      if (past_refusal_reg) begin
        a_refused : assert (s_apb_pready && s_apb_pslverr);
        a_pending_ctrl_kept : assert (dut.pending_ctrl_reg == past_pending_ctrl_reg);
        a_pending_start_kept : assert (dut.pending_start_reg == past_pending_start_reg);
        a_pending_len_kept : assert (dut.pending_len_reg == past_pending_len_reg);
        a_swap_kept : assert (dut.swap_pending_reg == (past_swap_pending_reg && !past_admit_reg));
      end

      // SHADOW_BUSY counts the segments of each bank up to their seg_done
      a_bank0_busy : assert (dut.bank0_busy_reg == 4'(bank0_flight));
      a_bank1_busy : assert (dut.bank1_busy_reg == 4'(bank1_flight));
      a_shadow_busy : assert (dut.shadow_busy == (dut.active_bank_reg ? bank0_flight != 3'd0 :
                                                  bank1_flight != 3'd0));
    end

    if (past_valid_reg && rst_n) begin
      // Every accepted LOAD request is carried by exactly one admission, the next
      a_load_owed : assert (loads_owed <= 2'd1);
      if (admit) begin
        a_load_carried : assert (adm_load == (loads_owed != 2'd0));
      end

      // The admitted window fits the credits checked for it
      if (admit) begin
        a_len_checked : assert (adm_len <= len_max_2_reg);
      end
      if (credit_take) begin
        a_credit_charge : assert (CREDIT_W'(credit_beats) <= credit_reg);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The master model follows the access state, the loads owed follow the
  // carry flag, and a start beat is offered only with its credits checked.
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      a_access : assert (access_reg == (dut.state_reg != 2'd0));
      a_respond : assert (dut.pready_reg == (dut.state_reg == 2'd2));
      a_state : assert (dut.state_reg != 2'd3);
      a_load_write : assert (!load_write_reg || dut.state_reg == 2'd2);
      a_load_carry : assert (loads_owed == 2'(dut.load_carry_reg));
      a_carry_pending : assert (!dut.load_carry_reg || dut.load_pending_reg);
      a_load_flight : assert (!load_flight_reg || (dut.load_pending_reg && !dut.load_carry_reg));
      a_flight_bound : assert (flight_count_reg <= FLIGHT_MAX);
      a_pool : assert (credit_reg <= POOL_BEATS);
      a_ready_checked : assert (!(s_axis_tready && !u_in.open_reg) || u_in.admit_ok_reg);
      if (u_in.admit_ok_reg) begin
        a_ok_checked : assert (CREDIT_W'(len_max_1_reg >> LANE_SHIFT) <= credit_reg);
      end
      if (admit) begin
        a_admit_checked : assert (CREDIT_W'(len_max_2_reg >> LANE_SHIFT) <= credit_reg);
        a_admit_open : assert (u_in.open_reg);
      end
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n && past_run_reg) begin
      c_swap : cover (past_admit_reg && past_swap_pending_reg && past_commit_pending_reg &&
                      dut.active_len_reg != past_active_len_reg);
      c_refused : cover (past_refusal_reg);
      c_load : cover (admit && adm_load && bank1_flight != 3'd0);
      c_busy_both : cover (bank0_flight == 3'd2 && bank1_flight == 3'd2);
    end
  end

endmodule
