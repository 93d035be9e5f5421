// APB4 registers, table routing, capture and interrupt
`include "bcpr_defines.vh"

module bcpr_regs #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [`BCPR_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,

    // CONFIGURATION AND ADMISSION
    output wire [`BCPR_CFG_W-1:0] cfg_next,
    input  wire                   admit,
    input  wire [            3:0] admit_seq,
    output wire                   tbl_bank,

    // TABLE PORTS
    output wire        c_req,
    output wire        c_we,
    output wire [13:0] c_addr,
    output wire [31:0] c_wdata,
    input  wire        c_ack,
    input  wire [31:0] c_rdata,
    output wire        d_req,
    output wire        d_we,
    output wire [13:0] d_addr,
    output wire [31:0] d_wdata,
    input  wire        d_ack,
    input  wire [31:0] d_rdata,
    output wire        p_req,
    output wire        p_we,
    output wire [ 7:0] p_addr,
    output wire [15:0] p_wdata,
    input  wire        p_ack,
    input  wire [15:0] p_rdata,

    // CAPTURE STREAMS
    input wire                           int_valid,
    input wire [LANES*4*`BCPR_INT_W-1:0] int_data,
    input wire                           int_first,
    input wire                           int_last,
    input wire [       `BCPR_DESC_W-1:0] int_desc,
    input wire                           cap_valid,
    input wire [    8*2*`BCPR_EST_W-1:0] cap_est,
    input wire [                    6:0] cap_index,
    input wire [                    3:0] cap_seq,

    // EVENTS AND COMPLETION
    input wire evt_frame_short,
    input wire evt_frame_orphan,
    input wire evt_window_illegal,
    input wire evt_int_sat,
    input wire evt_est_zero,
    input wire seg_done,
    input wire seg_done_bank
);

  localparam integer EVENTS_W = `BCPR_EV_COUNT;
  localparam integer CTRL_W = 6;
  localparam integer POS_W = 11;
  localparam integer BUSY_COUNT_W = 4;

  localparam [CTRL_W-1:0] CTRL_RESET = 6'h3F;
  localparam [POS_W-1:0] START_RESET = 11'd304;
  localparam [POS_W-1:0] LEN_RESET = 11'd1440;
  localparam [POS_W:0] SEGMENT_SYMBOLS = `BCPR_NFFT;
  localparam [POS_W-1:0] LEN_MAX = `BCPR_MAX_WINDOW;

  // Register indices, byte offset / 4
  localparam [3:0] IDX_ID = 4'd0;
  localparam [3:0] IDX_CTRL = 4'd1;
  localparam [3:0] IDX_WINDOW = 4'd2;
  localparam [3:0] IDX_COMMIT = 4'd3;
  localparam [3:0] IDX_STATUS = 4'd4;
  localparam [3:0] IDX_EVENTS = 4'd5;
  localparam [3:0] IDX_IRQ_EN = 4'd6;
  localparam [3:0] IDX_CAPTURE = 4'd7;
  localparam [3:0] IDX_SEG_IN = 4'd8;
  localparam [3:0] IDX_SEG_OUT = 4'd9;
  localparam [3:0] IDX_ACTIVE_CTRL = 4'd10;
  localparam [3:0] IDX_ACTIVE_WINDOW = 4'd11;

  // Access states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_TABLE = 2'd1;
  localparam [1:0] ST_CAPTURE = 2'd2;
  localparam [1:0] ST_RESPOND = 2'd3;

  // Table select, one-hot
  localparam integer TBL_C = 0;
  localparam integer TBL_D = 1;
  localparam integer TBL_P = 2;

  // STATE
  reg  [             1:0] state_reg;
  reg                     pready_reg;
  reg                     pslverr_reg;
  reg  [            31:0] prdata_reg;

  reg  [      CTRL_W-1:0] ctrl_reg;
  reg  [       POS_W-1:0] start_reg;
  reg  [       POS_W-1:0] len_reg;
  reg                     window_ok_reg;
  reg  [      CTRL_W-1:0] pending_ctrl_reg;
  reg  [       POS_W-1:0] pending_start_reg;
  reg  [       POS_W-1:0] pending_len_reg;
  reg  [      CTRL_W-1:0] active_ctrl_reg;
  reg  [       POS_W-1:0] active_start_reg;
  reg  [       POS_W-1:0] active_len_reg;
  reg                     commit_pending_reg;
  reg                     swap_pending_reg;
  reg                     active_bank_reg;
  reg                     bank_valid_reg;

  reg  [    EVENTS_W-1:0] events_reg;
  reg  [    EVENTS_W-1:0] irq_en_reg;
  reg                     irq_reg;
  reg  [            31:0] seg_in_reg;
  reg  [            31:0] seg_out_reg;
  reg  [BUSY_COUNT_W-1:0] bank0_count_reg;  // segments of bank 0 not yet written out
  reg  [BUSY_COUNT_W-1:0] bank1_count_reg;

  reg  [             2:0] table_req_reg;
  reg                     table_we_reg;
  reg  [            13:0] table_addr_reg;
  reg  [            31:0] table_wdata_reg;
  reg                     table_narrow_reg;  // D and pilot words hold 16 bits
  reg                     cap_rd_reg;
  reg                     cap_est_reg;
  reg  [            11:0] cap_addr_reg;

  wire                    capture_armed;
  wire                    capture_busy;
  wire                    capture_done;
  wire                    cap_rd_valid;
  wire [            31:0] cap_rd_data;

  // NEXT ADMISSION
  wire                    admit_bank = active_bank_reg ^ swap_pending_reg;
  wire                    admit_bank_valid = bank_valid_reg || swap_pending_reg;

  assign cfg_next[`BCPR_C_S1] = commit_pending_reg ? pending_ctrl_reg[0] : active_ctrl_reg[0];
  assign cfg_next[`BCPR_C_S2] = commit_pending_reg ? pending_ctrl_reg[1] : active_ctrl_reg[1];
  assign cfg_next[`BCPR_C_NSUB] = commit_pending_reg ? pending_ctrl_reg[3:2] : active_ctrl_reg[3:2];
  assign cfg_next[`BCPR_C_P32] = commit_pending_reg ? pending_ctrl_reg[4] : active_ctrl_reg[4];
  assign cfg_next[`BCPR_C_ND5] = commit_pending_reg ? pending_ctrl_reg[5] : active_ctrl_reg[5];
  assign cfg_next[`BCPR_C_START] = commit_pending_reg ? pending_start_reg : active_start_reg;
  assign cfg_next[`BCPR_C_LEN] = commit_pending_reg ? pending_len_reg : active_len_reg;
  assign cfg_next[`BCPR_C_BANK] = admit_bank;
  assign cfg_next[`BCPR_C_BANK_VALID] = admit_bank_valid;

  // ADDRESS DECODE
  wire [`BCPR_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire [3:0] reg_index = addr[5:2];
  wire aligned = addr[1:0] == 2'b00;
  wire reg_hit = aligned && (addr[19:6] == 14'd0) && (reg_index <= IDX_ACTIVE_WINDOW);
  wire c_hit = aligned && (addr[19:16] == 4'h1);
  wire d_hit = aligned && (addr[19:16] == 4'h2) && (addr[4:2] <= 3'd4);
  wire p_hit = aligned && (addr[19:10] == 10'h0C0);
  wire int_hit = aligned && (addr[19:14] == 6'h10);
  wire est_hit = aligned && (addr[19:12] == 8'h48);
  wire table_hit = c_hit || d_hit || p_hit;
  wire cap_hit = int_hit || est_hit;

  wire write = s_apb_pwrite;
  wire read_only = (reg_index == IDX_ID) || (reg_index == IDX_STATUS) ||
      (reg_index == IDX_SEG_IN) || (reg_index == IDX_SEG_OUT) ||
      (reg_index == IDX_ACTIVE_CTRL) || (reg_index == IDX_ACTIVE_WINDOW);
  wire shadow_busy = active_bank_reg ? (bank0_count_reg != 0) : (bank1_count_reg != 0);
  wire commit_request = reg_hit && write && (reg_index == IDX_COMMIT) && s_apb_pwdata[0];

  // ACCESS ERRORS
  wire err_unmapped = !(reg_hit || table_hit || cap_hit);
  wire err_strobe = write && (s_apb_pstrb != 4'hF);
  wire err_read_only = write && ((reg_hit && read_only) || cap_hit);
  wire err_table = table_hit && (swap_pending_reg || shadow_busy);
  wire err_capture = cap_hit && (capture_armed || capture_busy);
  wire err_commit = commit_request && (commit_pending_reg || !window_ok_reg);
  wire access_error = err_unmapped || err_strobe || err_read_only || err_table ||
      err_capture || err_commit;

  // The decision and every register effect are taken in the setup cycle, and
  // the response follows in the access cycle without wait states.
  wire access_start = (state_reg == ST_IDLE) && s_apb_psel && !s_apb_penable;
  wire reg_write = access_start && !access_error && reg_hit && write;
  wire commit_accept = reg_write && (reg_index == IDX_COMMIT) && s_apb_pwdata[0];
  wire arm = reg_write && (reg_index == IDX_CAPTURE) && s_apb_pwdata[0];
  wire [EVENTS_W-1:0] events_clear = (reg_write && reg_index == IDX_EVENTS) ?
      s_apb_pwdata[EVENTS_W-1:0] : {EVENTS_W{1'b0}};
  wire [EVENTS_W-1:0] irq_en_next = (reg_write && reg_index == IDX_IRQ_EN) ?
      s_apb_pwdata[EVENTS_W-1:0] : irq_en_reg;

  // REGISTER READ
  wire [31:0] status_word = {
    25'd0,
    commit_pending_reg,
    capture_busy,
    capture_armed,
    bank_valid_reg,
    active_bank_reg,
    shadow_busy,
    swap_pending_reg
  };
  reg [31:0] reg_rdata;

  always @* begin
    case (reg_index)
      IDX_ID: reg_rdata = `BCPR_ID_VALUE;
      IDX_CTRL: reg_rdata = {26'd0, ctrl_reg};
      IDX_WINDOW: reg_rdata = {5'd0, len_reg, 5'd0, start_reg};
      IDX_STATUS: reg_rdata = status_word;
      IDX_EVENTS: reg_rdata = {25'd0, events_reg};
      IDX_IRQ_EN: reg_rdata = {25'd0, irq_en_reg};
      IDX_SEG_IN: reg_rdata = seg_in_reg;
      IDX_SEG_OUT: reg_rdata = seg_out_reg;
      IDX_ACTIVE_CTRL: reg_rdata = {26'd0, active_ctrl_reg};
      IDX_ACTIVE_WINDOW: reg_rdata = {5'd0, active_len_reg, 5'd0, active_start_reg};
      default: reg_rdata = 32'd0;
    endcase
  end

  // TABLE ACKNOWLEDGE
  wire table_ack = (table_req_reg[TBL_C] && c_ack) || (table_req_reg[TBL_D] && d_ack) ||
      (table_req_reg[TBL_P] && p_ack);
  wire [31:0] table_rdata = table_req_reg[TBL_C] ? c_rdata :
      table_req_reg[TBL_D] ? d_rdata : {16'd0, p_rdata};

  // ACCESS SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      pready_reg    <= 1'b0;
      pslverr_reg   <= 1'b0;
      table_req_reg <= 3'b000;
      cap_rd_reg    <= 1'b0;
    end else begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      cap_rd_reg  <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (access_start) begin
            if (access_error) begin
              pready_reg  <= 1'b1;
              pslverr_reg <= 1'b1;
              state_reg   <= ST_RESPOND;
            end else if (table_hit) begin
              table_req_reg <= {p_hit, d_hit, c_hit};
              state_reg     <= ST_TABLE;
            end else if (cap_hit) begin
              cap_rd_reg <= 1'b1;
              state_reg  <= ST_CAPTURE;
            end else begin
              pready_reg <= 1'b1;
              state_reg  <= ST_RESPOND;
            end
          end
        end

        ST_TABLE: begin
          if (table_ack) begin
            table_req_reg <= 3'b000;
            pready_reg    <= 1'b1;
            state_reg     <= ST_RESPOND;
          end
        end

        ST_CAPTURE: begin
          if (cap_rd_valid) begin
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
      prdata_reg       <= (reg_hit && !write && !access_error) ? reg_rdata : 32'd0;
      table_we_reg     <= write;
      table_addr_reg   <= addr[15:2];
      table_wdata_reg  <= (d_hit || p_hit) ? {16'd0, s_apb_pwdata[15:0]} : s_apb_pwdata;
      table_narrow_reg <= d_hit || p_hit;
      cap_est_reg      <= est_hit;
      cap_addr_reg     <= addr[13:2];
    end else if (state_reg == ST_TABLE && table_ack) begin
      prdata_reg <= table_we_reg ? 32'd0 :
          table_narrow_reg ? {16'd0, table_rdata[15:0]} : table_rdata;
    end else if (state_reg == ST_CAPTURE && cap_rd_valid) begin
      prdata_reg <= cap_rd_data;
    end
  end

  // STAGED MODES
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg      <= CTRL_RESET;
      start_reg     <= START_RESET;
      len_reg       <= LEN_RESET;
      window_ok_reg <= 1'b1;
      irq_en_reg    <= {EVENTS_W{1'b0}};
    end else begin
      if (reg_write && reg_index == IDX_CTRL) begin
        ctrl_reg <= s_apb_pwdata[CTRL_W-1:0];
      end
      if (reg_write && reg_index == IDX_WINDOW) begin
        start_reg <= s_apb_pwdata[10:0];
        len_reg   <= s_apb_pwdata[26:16];
      end
      irq_en_reg <= irq_en_next;

      // A commit is decided at least two cycles after the last WINDOW write,
      // so the size check is registered to keep the adder off the APB path.
      window_ok_reg <= (len_reg[1:0] == 2'b00) && (len_reg >= 11'd4) && (len_reg <= LEN_MAX) &&
          ({1'b0, start_reg} + {1'b0, len_reg} <= SEGMENT_SYMBOLS);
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

      // Only accepted while nothing is pending, so it never meets the
      // admission above on the pending bits.
      if (commit_accept) begin
        pending_ctrl_reg   <= ctrl_reg;
        pending_start_reg  <= start_reg;
        pending_len_reg    <= len_reg;
        commit_pending_reg <= 1'b1;
        swap_pending_reg   <= s_apb_pwdata[1];
      end
    end
  end

  // SEGMENTS IN FLIGHT PER BANK
  // The 32-bit counters take the pulses one cycle late to keep the late
  // admit and seg_done inputs off their carry chains.
  reg  admit_count_reg;
  reg  seg_done_count_reg;
  wire bank0_admit = admit && !admit_bank;
  wire bank1_admit = admit && admit_bank;
  wire bank0_done = seg_done && !seg_done_bank;
  wire bank1_done = seg_done && seg_done_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank0_count_reg    <= {BUSY_COUNT_W{1'b0}};
      bank1_count_reg    <= {BUSY_COUNT_W{1'b0}};
      admit_count_reg    <= 1'b0;
      seg_done_count_reg <= 1'b0;
      seg_in_reg         <= 32'd0;
      seg_out_reg        <= 32'd0;
    end else begin
      if (bank0_admit != bank0_done) begin
        bank0_count_reg <= bank0_admit ? bank0_count_reg + 1'b1 : bank0_count_reg - 1'b1;
      end
      if (bank1_admit != bank1_done) begin
        bank1_count_reg <= bank1_admit ? bank1_count_reg + 1'b1 : bank1_count_reg - 1'b1;
      end
      admit_count_reg    <= admit;
      seg_done_count_reg <= seg_done;
      if (admit_count_reg) begin
        seg_in_reg <= seg_in_reg + 1'b1;
      end
      if (seg_done_count_reg) begin
        seg_out_reg <= seg_out_reg + 1'b1;
      end
    end
  end

  // EVENTS AND INTERRUPT
  wire [EVENTS_W-1:0] events_set;
  wire [EVENTS_W-1:0] events_next = (events_reg & ~events_clear) | events_set;

  assign events_set[`BCPR_EV_FRAME_SHORT]    = evt_frame_short;
  assign events_set[`BCPR_EV_FRAME_ORPHAN]   = evt_frame_orphan;
  assign events_set[`BCPR_EV_WINDOW_ILLEGAL] = evt_window_illegal;
  assign events_set[`BCPR_EV_INT_SAT]        = evt_int_sat;
  assign events_set[`BCPR_EV_EST_ZERO]       = evt_est_zero;
  assign events_set[`BCPR_EV_CAPTURE_DONE]   = capture_done;
  assign events_set[`BCPR_EV_BANK_INVALID]   = admit && !admit_bank_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {EVENTS_W{1'b0}};
      irq_reg    <= 1'b0;
    end else begin
      events_reg <= events_next;
      irq_reg    <= |(events_next & irq_en_next);
    end
  end

  // TRAINING CAPTURE
  bcpr_capture #(
      .LANES(LANES)
  ) u_capture (
      .clk      (clk),
      .rst_n    (rst_n),
      .arm      (arm),
      .admit    (admit),
      .admit_seq(admit_seq),
      .seg_done (seg_done),
      .armed    (capture_armed),
      .busy     (capture_busy),
      .done     (capture_done),
      .int_valid(int_valid),
      .int_data (int_data),
      .int_first(int_first),
      .int_last (int_last),
      .int_desc (int_desc),
      .cap_valid(cap_valid),
      .cap_est  (cap_est),
      .cap_index(cap_index),
      .cap_seq  (cap_seq),
      .rd_en    (cap_rd_reg),
      .rd_est   (cap_est_reg),
      .rd_addr  (cap_addr_reg),
      .rd_valid (cap_rd_valid),
      .rd_data  (cap_rd_data)
  );

  // OUTPUTS
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;
  assign irq           = irq_reg;
  assign tbl_bank      = !active_bank_reg;

  assign c_req         = table_req_reg[TBL_C];
  assign c_we          = table_we_reg;
  assign c_addr        = table_addr_reg;
  assign c_wdata       = table_wdata_reg;
  assign d_req         = table_req_reg[TBL_D];
  assign d_we          = table_we_reg;
  assign d_addr        = table_addr_reg;
  assign d_wdata       = table_wdata_reg;
  assign p_req         = table_req_reg[TBL_P];
  assign p_we          = table_we_reg;
  assign p_addr        = table_addr_reg[7:0];
  assign p_wdata       = table_wdata_reg[15:0];

endmodule
