// APB4 registers, modes and commit, table banks, tap access, events and interrupt
`include "bceq_defines.vh"

module bceq_regs #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [`BCEQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,

    // ADMISSION
    input  wire                     admit,
    output wire [ `BCEQ_CTRL_W-1:0] adm_ctrl,
    output wire [`BCEQ_START_W-1:0] adm_start,
    output wire [  `BCEQ_LEN_W-1:0] adm_len,
    output wire [  `BCEQ_LEN_W-1:0] adm_len_max,
    output wire                     adm_bank,
    output wire                     adm_bank_valid,
    output wire [`BCEQ_GUARD_W-1:0] adm_guard,
    output wire                     adm_load,

    // EVENTS FROM THE INPUT AND OUTPUT
    input wire ev_aborted,
    input wire ev_orphan,
    input wire ev_illegal,
    input wire ev_bank_invalid,
    input wire seg_out,

    // CD TABLE ACCESS
    output wire                       cd_tbl_req,
    output wire                       cd_tbl_we,
    output wire                       cd_tbl_bank,
    output wire [`BCEQ_LOG2_NFFT-1:0] cd_tbl_addr,
    output wire [               31:0] cd_tbl_wdata,
    input  wire                       cd_tbl_ack,
    input  wire [               31:0] cd_tbl_rdata,

    // RING TABLES, BOTH BANKS
    output wire [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_radius,
    output wire [2*`BCEQ_RINGS*`BCEQ_R2_W-1:0] ring_threshold,
    output wire [    2*`BCEQ_RING_COUNT_W-1:0] ring_count,
    output wire [            2*`BCEQ_R2_W-1:0] cma_radius,

    // TAP ACCESS, LOAD AND SNAPSHOT
    output wire                        stg_we,
    output wire [`BCEQ_TAP_WORD_W-1:0] stg_addr,
    output wire [     `BCEQ_TAP_W-1:0] stg_wdata,
    output wire                        tap_rd_snapshot,
    output wire [`BCEQ_TAP_WORD_W-1:0] tap_rd_addr,
    input  wire [     `BCEQ_TAP_W-1:0] tap_rd_data,
    output wire                        snap_req,
    input  wire                        snap_done,
    input  wire                        load_done,
    input  wire                        seg_done,
    input  wire                        seg_done_bank,
    input  wire [    `BCEQ_EPOW_W-1:0] seg_epow,
    input  wire                        tap_saturated,
    input  wire [                 7:0] event_seq
);

  localparam integer EVENTS_W = `BCEQ_EV_COUNT;
  localparam integer CTRL_W = `BCEQ_CTRL_W;
  localparam integer START_W = `BCEQ_START_W;
  localparam integer LEN_W = `BCEQ_LEN_W;
  localparam integer GUARD_W = `BCEQ_GUARD_W;
  localparam integer R2_W = `BCEQ_R2_W;
  localparam integer COUNT_W = `BCEQ_RING_COUNT_W;
  localparam integer RINGS = `BCEQ_RINGS;
  localparam integer BANK_RING_W = RINGS * R2_W;
  localparam integer TAP_W = `BCEQ_TAP_W;
  localparam integer WORD_W = `BCEQ_TAP_WORD_W;
  localparam integer BUSY_W = 4;
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer WINDOW_SUM_W = LEN_W + 1;

  localparam [CTRL_W-1:0] CTRL_RESET = {CTRL_W{1'b0}};
  localparam [START_W-1:0] START_RESET = `BCEQ_RESET_START;
  localparam [LEN_W-1:0] LEN_RESET = `BCEQ_RESET_LEN;
  localparam [LEN_W-1:0] LEN_MIN = `BCEQ_MIN_LEN;
  localparam [LEN_W-1:0] LEN_MAX = `BCEQ_MAX_LEN;
  localparam [START_W-1:0] START_MIN = 3;  // 2 s - 5 >= 0 with G = 0
  localparam [WINDOW_SUM_W-1:0] END_MAX = 1022;  // s + W, 2 (s + W - 1) + 5 <= 2,047
  localparam [COUNT_W-1:0] RING_COUNT_MAX = RINGS[COUNT_W-1:0];
  localparam [WORD_W-1:0] LAST_TAP_WORD = `BCEQ_TAP_WORDS - 1;
  localparam [15:0] RING_BASE = `BCEQ_RING_BASE;
  localparam [15:0] STAGED_BASE = `BCEQ_STAGED_BASE;
  localparam [15:0] SNAPSHOT_BASE = `BCEQ_SNAPSHOT_BASE;
  localparam [15:0] CD_BASE = `BCEQ_CD_BASE;

  // Register indices, byte offset / 4
  localparam [4:0] IDX_ID = 5'd0;
  localparam [4:0] IDX_CTRL = 5'd1;
  localparam [4:0] IDX_WINDOW = 5'd2;
  localparam [4:0] IDX_COMMIT = 5'd3;
  localparam [4:0] IDX_STATUS = 5'd4;
  localparam [4:0] IDX_EVENTS = 5'd5;
  localparam [4:0] IDX_IRQ_EN = 5'd6;
  localparam [4:0] IDX_TAP_CTRL = 5'd7;
  localparam [4:0] IDX_ERROR_POWER = 5'd8;
  localparam [4:0] IDX_EPOW_THRESHOLD = 5'd9;
  localparam [4:0] IDX_SEG_IN = 5'd10;
  localparam [4:0] IDX_SEG_OUT = 5'd11;
  localparam [4:0] IDX_ORPHANS = 5'd12;
  localparam [4:0] IDX_SNAPSHOT_SEGMENT = 5'd13;
  localparam [4:0] IDX_LOAD_SEGMENT = 5'd14;
  localparam [4:0] IDX_ACTIVE_CTRL = 5'd15;
  localparam [4:0] IDX_ACTIVE_WINDOW = 5'd16;
  localparam [4:0] IDX_GUARD = 5'd17;
  localparam [4:0] IDX_RING_COUNT = 5'd18;
  localparam [4:0] IDX_CMA_RADIUS = 5'd19;
  localparam [4:0] IDX_ACTIVE_GUARD = 5'd20;

  // Access states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_TABLE = 2'd1;
  localparam [1:0] ST_RESPOND = 2'd2;

  // STATE
  reg  [              1:0] state_reg;
  reg                      pready_reg;
  reg                      pslverr_reg;
  reg  [             31:0] prdata_reg;
  reg                      tap_read_reg;  // the response carries tap_rd_data

  reg  [       CTRL_W-1:0] ctrl_reg;
  reg  [      START_W-1:0] start_reg;
  reg  [        LEN_W-1:0] len_reg;
  reg                      window_ok_reg;  // the staged window is possible
  reg  [       CTRL_W-1:0] pending_ctrl_reg;
  reg  [      START_W-1:0] pending_start_reg;
  reg  [        LEN_W-1:0] pending_len_reg;
  reg  [       CTRL_W-1:0] active_ctrl_reg;
  reg  [      START_W-1:0] active_start_reg;
  reg  [        LEN_W-1:0] active_len_reg;
  reg                      commit_pending_reg;
  reg                      swap_pending_reg;
  reg                      active_bank_reg;
  reg                      bank_valid_reg;

  reg                      load_carry_reg;  // the next admission carries the load
  reg                      load_pending_reg;
  reg                      snapshot_pending_reg;
  reg                      snapshot_valid_reg;

  reg  [     EVENTS_W-1:0] events_reg;
  reg  [     EVENTS_W-1:0] irq_en_reg;
  reg                      irq_reg;
  reg  [             31:0] epow_reg;
  reg  [             31:0] epow_threshold_reg;
  reg  [             31:0] seg_in_reg;
  reg  [             31:0] seg_out_reg;
  reg  [             31:0] orphans_reg;
  reg  [              7:0] snapshot_segment_reg;
  reg  [              7:0] load_segment_reg;
  reg  [       BUSY_W-1:0] bank0_busy_reg;  // bank 0 segments before their seg_done
  reg  [       BUSY_W-1:0] bank1_busy_reg;

  // TABLE BANKS
  // Kept over reset, so they carry no reset.
  reg  [    2*GUARD_W-1:0] guard_reg;
  reg  [    2*COUNT_W-1:0] ring_count_reg;
  reg  [       2*R2_W-1:0] cma_radius_reg;
  reg  [2*BANK_RING_W-1:0] ring_r2_reg;
  reg  [2*BANK_RING_W-1:0] ring_th_reg;

  // NEXT ADMISSION
  wire                     shadow_bank = !active_bank_reg;
  wire                     next_bank = active_bank_reg ^ swap_pending_reg;
  wire [        LEN_W-1:0] next_len = commit_pending_reg ? pending_len_reg : active_len_reg;

  // An admission up to two cycles on can also take the staged window, through
  // a commit written in the meantime, so the credit check uses the longer one.
  wire                     staged_can_commit = window_ok_reg && !commit_pending_reg;
  wire                     staged_longer = staged_can_commit && (len_reg > next_len);

  assign adm_ctrl       = commit_pending_reg ? pending_ctrl_reg : active_ctrl_reg;
  assign adm_start      = commit_pending_reg ? pending_start_reg : active_start_reg;
  assign adm_len        = next_len;
  assign adm_len_max    = staged_longer ? len_reg : next_len;
  assign adm_bank       = next_bank;
  assign adm_bank_valid = bank_valid_reg || swap_pending_reg;
  assign adm_guard      = guard_reg[next_bank*GUARD_W+:GUARD_W];
  assign adm_load       = load_carry_reg;

  // ADDRESS DECODE
  wire [`BCEQ_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire [4:0] reg_index = addr[6:2];
  wire [4:0] ring_word = addr[6:2];
  wire [4:0] ring_entry = {shadow_bank, ring_word[4:1]};  // bank and ring j
  wire [WORD_W-1:0] tap_word = addr[8:2];
  wire aligned = addr[1:0] == 2'b00;
  wire reg_hit = aligned && (addr[15:7] == 9'd0) && (reg_index <= IDX_ACTIVE_GUARD);
  wire ring_hit = aligned && (addr[15:7] == RING_BASE[15:7]);
  wire staged_hit = aligned && (addr[15:9] == STAGED_BASE[15:9]) && (tap_word <= LAST_TAP_WORD);
  wire snapshot_hit = aligned && (addr[15:9] == SNAPSHOT_BASE[15:9]) && (tap_word <= LAST_TAP_WORD);
  wire cd_hit = aligned && (addr[15:13] == CD_BASE[15:13]);

  wire write = s_apb_pwrite;
  wire [31:0] wdata = s_apb_pwdata;
  wire read_only = (reg_index == IDX_ID) || (reg_index == IDX_STATUS) ||
      (reg_index == IDX_ERROR_POWER) || (reg_index == IDX_SEG_IN) ||
      (reg_index == IDX_SEG_OUT) || (reg_index == IDX_ORPHANS) ||
      (reg_index == IDX_SNAPSHOT_SEGMENT) || (reg_index == IDX_LOAD_SEGMENT) ||
      (reg_index == IDX_ACTIVE_CTRL) || (reg_index == IDX_ACTIVE_WINDOW) ||
      (reg_index == IDX_ACTIVE_GUARD);
  wire shadow_reg = (reg_index == IDX_GUARD) || (reg_index == IDX_RING_COUNT) ||
      (reg_index == IDX_CMA_RADIUS);
  wire shadow_hit = (reg_hit && shadow_reg) || ring_hit || cd_hit;
  wire shadow_busy = active_bank_reg ? (bank0_busy_reg != 0) : (bank1_busy_reg != 0);
  wire commit_request = reg_hit && write && (reg_index == IDX_COMMIT) && wdata[`BCEQ_COMMIT_MODES];
  wire tap_ctrl_write = reg_hit && write && (reg_index == IDX_TAP_CTRL);
  wire load_request = tap_ctrl_write && wdata[`BCEQ_TAP_LOAD];
  wire snapshot_request = tap_ctrl_write && wdata[`BCEQ_TAP_SNAPSHOT];

  // ACCESS ERRORS
  wire err_unmapped = !(reg_hit || ring_hit || staged_hit || snapshot_hit || cd_hit);
  wire err_strobe = write && (s_apb_pstrb != 4'hF);
  wire err_read_only = write && ((reg_hit && read_only) || snapshot_hit);
  wire err_ring_count = reg_hit && write && (reg_index == IDX_RING_COUNT) &&
      (wdata[COUNT_W-1:0] > RING_COUNT_MAX);
  wire err_shadow = shadow_hit && (swap_pending_reg || shadow_busy);
  wire err_staged = staged_hit && write && load_pending_reg;
  wire err_load = load_request && load_pending_reg;
  wire err_snapshot = (snapshot_request && snapshot_pending_reg) ||
      (snapshot_hit && !write && !snapshot_valid_reg);
  wire err_commit = commit_request && (commit_pending_reg || !window_ok_reg);
  wire access_error = err_unmapped || err_strobe || err_read_only || err_ring_count ||
      err_shadow || err_staged || err_load || err_snapshot || err_commit;

  // The decision and every register effect are taken in the setup cycle.
  wire access_start = (state_reg == ST_IDLE) && s_apb_psel && !s_apb_penable;
  wire access_ok = access_start && !access_error;
  wire reg_write = access_ok && reg_hit && write;
  wire commit_accept = reg_write && (reg_index == IDX_COMMIT) && wdata[`BCEQ_COMMIT_MODES];
  wire load_accept = reg_write && (reg_index == IDX_TAP_CTRL) && wdata[`BCEQ_TAP_LOAD];
  wire snapshot_accept = reg_write && (reg_index == IDX_TAP_CTRL) && wdata[`BCEQ_TAP_SNAPSHOT];
  wire shadow_write = access_ok && write && shadow_hit;
  wire staged_write = access_ok && write && staged_hit;
  wire tap_read = access_ok && !write && (staged_hit || snapshot_hit);
  wire [EVENTS_W-1:0] events_clear = (reg_write && reg_index == IDX_EVENTS) ?
      wdata[EVENTS_W-1:0] : {EVENTS_W{1'b0}};
  wire [EVENTS_W-1:0] irq_en_next = (reg_write && reg_index == IDX_IRQ_EN) ?
      wdata[EVENTS_W-1:0] : irq_en_reg;

  // REGISTER READ
  wire [GUARD_W-1:0] shadow_guard = guard_reg[shadow_bank*GUARD_W+:GUARD_W];
  wire [GUARD_W-1:0] active_guard = guard_reg[active_bank_reg*GUARD_W+:GUARD_W];
  wire [COUNT_W-1:0] shadow_count = ring_count_reg[shadow_bank*COUNT_W+:COUNT_W];
  wire [R2_W-1:0] shadow_cma = cma_radius_reg[shadow_bank*R2_W+:R2_W];
  wire [R2_W-1:0] shadow_ring = ring_word[0] ?
      ring_th_reg[ring_entry*R2_W+:R2_W] :
      ring_r2_reg[ring_entry*R2_W+:R2_W];

  wire [31:0] status_word = {
    24'd0,
    swap_pending_reg,
    shadow_busy,
    snapshot_valid_reg,
    snapshot_pending_reg,
    load_pending_reg,
    bank_valid_reg,
    active_bank_reg,
    commit_pending_reg
  };

  reg [31:0] reg_rdata;

  always @* begin
    case (reg_index)
      IDX_ID: reg_rdata = `BCEQ_ID_VALUE;
      IDX_CTRL: reg_rdata = {{(32 - CTRL_W) {1'b0}}, ctrl_reg};
      IDX_WINDOW: reg_rdata = {5'd0, len_reg, 6'd0, start_reg};
      IDX_STATUS: reg_rdata = status_word;
      IDX_EVENTS: reg_rdata = {{(32 - EVENTS_W) {1'b0}}, events_reg};
      IDX_IRQ_EN: reg_rdata = {{(32 - EVENTS_W) {1'b0}}, irq_en_reg};
      IDX_ERROR_POWER: reg_rdata = epow_reg;
      IDX_EPOW_THRESHOLD: reg_rdata = epow_threshold_reg;
      IDX_SEG_IN: reg_rdata = seg_in_reg;
      IDX_SEG_OUT: reg_rdata = seg_out_reg;
      IDX_ORPHANS: reg_rdata = orphans_reg;
      IDX_SNAPSHOT_SEGMENT: reg_rdata = {24'd0, snapshot_segment_reg};
      IDX_LOAD_SEGMENT: reg_rdata = {24'd0, load_segment_reg};
      IDX_ACTIVE_CTRL: reg_rdata = {{(32 - CTRL_W) {1'b0}}, active_ctrl_reg};
      IDX_ACTIVE_WINDOW: reg_rdata = {5'd0, active_len_reg, 6'd0, active_start_reg};
      IDX_GUARD: reg_rdata = {{(32 - GUARD_W) {1'b0}}, shadow_guard};
      IDX_RING_COUNT: reg_rdata = {{(32 - COUNT_W) {1'b0}}, shadow_count};
      IDX_CMA_RADIUS: reg_rdata = {{(32 - R2_W) {1'b0}}, shadow_cma};
      IDX_ACTIVE_GUARD: reg_rdata = {{(32 - GUARD_W) {1'b0}}, active_guard};
      default: reg_rdata = 32'd0;
    endcase
  end

  wire [               31:0] read_word = ring_hit ? {{(32 - R2_W) {1'b0}}, shadow_ring} : reg_rdata;

  // ACCESS SEQUENCE
  // Register and tap words answer in the access cycle, CD words after the
  // table's acknowledge.
  reg                        cd_req_reg;
  reg                        cd_we_reg;
  reg                        cd_bank_reg;
  reg  [`BCEQ_LOG2_NFFT-1:0] cd_addr_reg;
  reg  [               31:0] cd_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      pready_reg   <= 1'b0;
      pslverr_reg  <= 1'b0;
      tap_read_reg <= 1'b0;
      cd_req_reg   <= 1'b0;
    end else begin
      pready_reg   <= 1'b0;
      pslverr_reg  <= 1'b0;
      tap_read_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (access_start) begin
            if (access_error) begin
              pready_reg  <= 1'b1;
              pslverr_reg <= 1'b1;
              state_reg   <= ST_RESPOND;
            end else if (cd_hit) begin
              cd_req_reg <= 1'b1;
              state_reg  <= ST_TABLE;
            end else begin
              pready_reg   <= 1'b1;
              tap_read_reg <= tap_read;
              state_reg    <= ST_RESPOND;
            end
          end
        end

        ST_TABLE: begin
          if (cd_tbl_ack) begin
            cd_req_reg <= 1'b0;
            pready_reg <= 1'b1;
            state_reg  <= ST_RESPOND;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Read data and table request fields carry no reset.
  always @(posedge clk) begin
    if (access_start) begin
      prdata_reg   <= (!write && !access_error) ? read_word : 32'd0;
      cd_we_reg    <= write;
      cd_bank_reg  <= shadow_bank;
      cd_addr_reg  <= addr[`BCEQ_LOG2_NFFT+1:2];
      cd_wdata_reg <= wdata;
    end else if (state_reg == ST_TABLE && cd_tbl_ack) begin
      prdata_reg <= cd_we_reg ? 32'd0 : cd_tbl_rdata;
    end
  end

  // STAGED MODES
  // A window is possible when W is 4 to 1,024 in steps of LANES, s >= 3 and
  // s + W <= 1,022. The check is taken from the write data, so the flag is
  // right in the cycle after the write.
  wire [START_W-1:0] write_start = wdata[`BCEQ_WIN_START];
  wire [LEN_W-1:0] write_len = wdata[`BCEQ_WIN_LEN];
  wire [WINDOW_SUM_W-1:0] write_end = {1'b0, write_len} +
      {{(WINDOW_SUM_W - START_W) {1'b0}}, write_start};
  wire write_step_ok;

  generate
    if (LANES > 1) begin : g_step
      assign write_step_ok = write_len[LANE_SHIFT-1:0] == {LANE_SHIFT{1'b0}};
    end else begin : g_step_any
      assign write_step_ok = 1'b1;
    end
  endgenerate

  wire write_window_ok = write_step_ok && (write_len >= LEN_MIN) && (write_len <= LEN_MAX) &&
      (write_start >= START_MIN) && (write_end <= END_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg           <= CTRL_RESET;
      start_reg          <= START_RESET;
      len_reg            <= LEN_RESET;
      window_ok_reg      <= 1'b1;
      irq_en_reg         <= {EVENTS_W{1'b0}};
      epow_threshold_reg <= 32'hFFFF_FFFF;
    end else begin
      if (reg_write && reg_index == IDX_CTRL) begin
        ctrl_reg <= wdata[CTRL_W-1:0];
      end
      if (reg_write && reg_index == IDX_WINDOW) begin
        start_reg     <= write_start;
        len_reg       <= write_len;
        window_ok_reg <= write_window_ok;
      end
      if (reg_write && reg_index == IDX_EPOW_THRESHOLD) begin
        epow_threshold_reg <= wdata;
      end
      irq_en_reg <= irq_en_next;
    end
  end

  // COMMIT, ADMISSION AND BANK SWAP
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_ctrl_reg   <= CTRL_RESET;
      pending_start_reg  <= START_RESET;
      pending_len_reg    <= LEN_RESET;
      active_ctrl_reg    <= CTRL_RESET;
      active_start_reg   <= START_RESET;
      active_len_reg     <= LEN_RESET;
      commit_pending_reg <= 1'b0;
      swap_pending_reg   <= 1'b0;
      active_bank_reg    <= 1'b0;
      bank_valid_reg     <= 1'b0;
    end else begin
      if (admit) begin
        if (commit_pending_reg) begin
          active_ctrl_reg  <= pending_ctrl_reg;
          active_start_reg <= pending_start_reg;
          active_len_reg   <= pending_len_reg;
        end
        if (swap_pending_reg) begin
          active_bank_reg <= !active_bank_reg;
          bank_valid_reg  <= 1'b1;
        end
        commit_pending_reg <= 1'b0;
        swap_pending_reg   <= 1'b0;
      end

      // Accepted only while nothing is pending, so on the pending bits it
      // never meets the admission above.
      if (commit_accept) begin
        pending_ctrl_reg   <= ctrl_reg;
        pending_start_reg  <= start_reg;
        pending_len_reg    <= len_reg;
        commit_pending_reg <= 1'b1;
        swap_pending_reg   <= wdata[`BCEQ_COMMIT_SWAP];
      end
    end
  end

  // SHADOW BANK WRITES
  always @(posedge clk) begin
    if (shadow_write && reg_hit && reg_index == IDX_GUARD) begin
      guard_reg[shadow_bank*GUARD_W+:GUARD_W] <= wdata[GUARD_W-1:0];
    end
    if (shadow_write && reg_hit && reg_index == IDX_RING_COUNT) begin
      ring_count_reg[shadow_bank*COUNT_W+:COUNT_W] <= wdata[COUNT_W-1:0];
    end
    if (shadow_write && reg_hit && reg_index == IDX_CMA_RADIUS) begin
      cma_radius_reg[shadow_bank*R2_W+:R2_W] <= wdata[R2_W-1:0];
    end
    if (shadow_write && ring_hit && !ring_word[0]) begin
      ring_r2_reg[ring_entry*R2_W+:R2_W] <= wdata[R2_W-1:0];
    end
    if (shadow_write && ring_hit && ring_word[0]) begin
      ring_th_reg[ring_entry*R2_W+:R2_W] <= wdata[R2_W-1:0];
    end
  end

  // TAP LOAD AND SNAPSHOT
  // The load is carried by the next admission after the write and stays
  // pending until bceq_adapt has made it.
  always @(posedge clk) begin
    if (!rst_n) begin
      load_carry_reg       <= 1'b0;
      load_pending_reg     <= 1'b0;
      snapshot_pending_reg <= 1'b0;
      snapshot_valid_reg   <= 1'b0;
    end else begin
      if (load_accept) begin
        load_carry_reg   <= 1'b1;
        load_pending_reg <= 1'b1;
      end else begin
        if (admit) begin
          load_carry_reg <= 1'b0;
        end
        if (load_done) begin
          load_pending_reg <= 1'b0;
        end
      end
      if (snapshot_accept) begin
        snapshot_pending_reg <= 1'b1;
        snapshot_valid_reg   <= 1'b0;
      end else if (snap_done) begin
        snapshot_pending_reg <= 1'b0;
        snapshot_valid_reg   <= 1'b1;
      end
    end
  end

  reg              stg_we_reg;
  reg [WORD_W-1:0] stg_addr_reg;
  reg [ TAP_W-1:0] stg_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_we_reg <= 1'b0;
    end else begin
      stg_we_reg <= staged_write;
    end
  end

  always @(posedge clk) begin
    if (staged_write) begin
      stg_addr_reg  <= tap_word;
      stg_wdata_reg <= wdata[TAP_W-1:0];
    end
  end

  // SEGMENTS IN FLIGHT PER BANK
  wire bank0_admit = admit && !next_bank;
  wire bank1_admit = admit && next_bank;
  wire bank0_done = seg_done && !seg_done_bank;
  wire bank1_done = seg_done && seg_done_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank0_busy_reg <= {BUSY_W{1'b0}};
      bank1_busy_reg <= {BUSY_W{1'b0}};
    end else begin
      if (bank0_admit != bank0_done) begin
        bank0_busy_reg <= bank0_admit ? bank0_busy_reg + 1'b1 : bank0_busy_reg - 1'b1;
      end
      if (bank1_admit != bank1_done) begin
        bank1_busy_reg <= bank1_admit ? bank1_busy_reg + 1'b1 : bank1_busy_reg - 1'b1;
      end
    end
  end

  // COUNTERS AND SEGMENT RESULTS
  // The 32-bit counters take the pulses one cycle late to keep the incoming
  // strobes off their carry chains.
  reg admit_count_reg;
  reg seg_out_count_reg;
  reg orphan_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_count_reg      <= 1'b0;
      seg_out_count_reg    <= 1'b0;
      orphan_count_reg     <= 1'b0;
      seg_in_reg           <= 32'd0;
      seg_out_reg          <= 32'd0;
      orphans_reg          <= 32'd0;
      epow_reg             <= 32'd0;
      snapshot_segment_reg <= 8'd0;
      load_segment_reg     <= 8'd0;
    end else begin
      admit_count_reg   <= admit;
      seg_out_count_reg <= seg_out;
      orphan_count_reg  <= ev_orphan;
      if (admit_count_reg) begin
        seg_in_reg <= seg_in_reg + 1'b1;
      end
      if (seg_out_count_reg) begin
        seg_out_reg <= seg_out_reg + 1'b1;
      end
      if (orphan_count_reg) begin
        orphans_reg <= orphans_reg + 1'b1;
      end
      if (seg_done) begin
        epow_reg <= seg_epow;
      end
      if (snap_done) begin
        snapshot_segment_reg <= event_seq;
      end
      if (load_done) begin
        load_segment_reg <= event_seq;
      end
    end
  end

  // EVENTS AND INTERRUPT
  wire [EVENTS_W-1:0] events_set;
  wire [EVENTS_W-1:0] events_next = (events_reg & ~events_clear) | events_set;

  assign events_set[`BCEQ_EV_SEGMENT_ABORTED]  = ev_aborted;
  assign events_set[`BCEQ_EV_FRAME_ORPHAN]     = ev_orphan;
  assign events_set[`BCEQ_EV_WINDOW_ILLEGAL]   = ev_illegal;
  assign events_set[`BCEQ_EV_TAP_SATURATED]    = tap_saturated;
  assign events_set[`BCEQ_EV_ERROR_POWER_HIGH] = seg_done && (seg_epow > epow_threshold_reg);
  assign events_set[`BCEQ_EV_SNAPSHOT_DONE]    = snap_done;
  assign events_set[`BCEQ_EV_LOAD_DONE]        = load_done;
  assign events_set[`BCEQ_EV_BANK_INVALID]     = ev_bank_invalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {EVENTS_W{1'b0}};
      irq_reg    <= 1'b0;
    end else begin
      events_reg <= events_next;
      irq_reg    <= |(events_next & irq_en_next);
    end
  end

  // OUTPUTS
  // Tap words come back registered from bceq_adapt one cycle after the setup
  // cycle, which is the access cycle, so they bypass prdata_reg.
  wire [31:0] tap_word_data = {{(32 - TAP_W) {tap_rd_data[TAP_W-1]}}, tap_rd_data};

  assign s_apb_prdata    = tap_read_reg ? tap_word_data : prdata_reg;
  assign s_apb_pready    = pready_reg;
  assign s_apb_pslverr   = pslverr_reg;
  assign irq             = irq_reg;

  assign cd_tbl_req      = cd_req_reg;
  assign cd_tbl_we       = cd_we_reg;
  assign cd_tbl_bank     = cd_bank_reg;
  assign cd_tbl_addr     = cd_addr_reg;
  assign cd_tbl_wdata    = cd_wdata_reg;

  assign ring_radius     = ring_r2_reg;
  assign ring_threshold  = ring_th_reg;
  assign ring_count      = ring_count_reg;
  assign cma_radius      = cma_radius_reg;

  assign stg_we          = stg_we_reg;
  assign stg_addr        = stg_addr_reg;
  assign stg_wdata       = stg_wdata_reg;
  assign tap_rd_snapshot = addr[11];
  assign tap_rd_addr     = tap_word;
  assign snap_req        = snapshot_accept;

endmodule
