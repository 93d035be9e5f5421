// Formal harness for bcpr_regs with a legal APB4 master and a plausible datapath
`include "bcpr_defines.vh"

module bcpr_regs_formal #(
    parameter integer LANES = 1,
    parameter integer MAX_IN_FLIGHT = 15  // per-bank counters are four bits wide
) (
    input logic clk,
    input logic rst_n,

    // APB MASTER, FREE
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [`BCPR_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic [                 3:0] s_apb_pstrb,
    input logic [                 2:0] s_apb_pprot,

    // DATAPATH, FREE
    input logic                           admit,
    input logic [                    3:0] admit_seq,
    input logic                           seg_done,
    input logic                           seg_done_bank,
    input logic                           c_ack,
    input logic [                   31:0] c_rdata,
    input logic                           d_ack,
    input logic [                   31:0] d_rdata,
    input logic                           p_ack,
    input logic [                   15:0] p_rdata,
    input logic                           int_valid,
    input logic [LANES*4*`BCPR_INT_W-1:0] int_data,
    input logic                           int_first,
    input logic                           int_last,
    input logic [       `BCPR_DESC_W-1:0] int_desc,
    input logic                           cap_valid,
    input logic [    8*2*`BCPR_EST_W-1:0] cap_est,
    input logic [                    6:0] cap_index,
    input logic [                    3:0] cap_seq,
    input logic                           evt_frame_short,
    input logic                           evt_frame_orphan,
    input logic                           evt_window_illegal,
    input logic                           evt_int_sat,
    input logic                           evt_est_zero
);

  logic [           31:0] s_apb_prdata;
  logic                   s_apb_pready;
  logic                   s_apb_pslverr;
  logic                   irq;
  logic [`BCPR_CFG_W-1:0] cfg_next;
  logic                   tbl_bank;
  logic c_req, c_we, d_req, d_we, p_req, p_we;
  logic [13:0] c_addr, d_addr;
  logic [7:0] p_addr;
  logic [31:0] c_wdata, d_wdata;
  logic [15:0] p_wdata;

  bcpr_regs #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .cfg_next          (cfg_next),
      .admit             (admit),
      .admit_seq         (admit_seq),
      .tbl_bank          (tbl_bank),
      .c_req             (c_req),
      .c_we              (c_we),
      .c_addr            (c_addr),
      .c_wdata           (c_wdata),
      .c_ack             (c_ack),
      .c_rdata           (c_rdata),
      .d_req             (d_req),
      .d_we              (d_we),
      .d_addr            (d_addr),
      .d_wdata           (d_wdata),
      .d_ack             (d_ack),
      .d_rdata           (d_rdata),
      .p_req             (p_req),
      .p_we              (p_we),
      .p_addr            (p_addr),
      .p_wdata           (p_wdata),
      .p_ack             (p_ack),
      .p_rdata           (p_rdata),
      .int_valid         (int_valid),
      .int_data          (int_data),
      .int_first         (int_first),
      .int_last          (int_last),
      .int_desc          (int_desc),
      .cap_valid         (cap_valid),
      .cap_est           (cap_est),
      .cap_index         (cap_index),
      .cap_seq           (cap_seq),
      .evt_frame_short   (evt_frame_short),
      .evt_frame_orphan  (evt_frame_orphan),
      .evt_window_illegal(evt_window_illegal),
      .evt_int_sat       (evt_int_sat),
      .evt_est_zero      (evt_est_zero),
      .seg_done          (seg_done),
      .seg_done_bank     (seg_done_bank)
  );

  // HISTORY
  logic                        past_valid_reg = 1'b0;
  logic                        past_rst_n_reg;
  logic                        past_admit_reg;
  logic                        past_active_bank_reg;
  logic                        past_tbl_bank_reg;
  logic                        past_cfg_bank_reg;
  logic                        past_swap_pending_reg;
  logic                        past_commit_pending_reg;
  logic                        past_swap_request_reg;  // swap commit accepted
  logic                        past_psel_reg;
  logic                        past_penable_reg;
  logic                        past_pready_reg;
  logic                        past_pwrite_reg;
  logic [`BCPR_APB_ADDR_W-1:0] past_paddr_reg;
  logic [                31:0] past_pwdata_reg;
  logic [                 3:0] past_pstrb_reg;
  logic [                 2:0] past_pprot_reg;

  always @(posedge clk) begin
    past_valid_reg          <= 1'b1;
    past_rst_n_reg          <= rst_n;
    past_admit_reg          <= admit;
    past_active_bank_reg    <= dut.active_bank_reg;
    past_tbl_bank_reg       <= tbl_bank;
    past_cfg_bank_reg       <= cfg_next[`BCPR_C_BANK];
    past_swap_pending_reg   <= dut.swap_pending_reg;
    past_commit_pending_reg <= dut.commit_pending_reg;
    past_swap_request_reg   <= dut.commit_accept && s_apb_pwdata[1];
    past_psel_reg           <= s_apb_psel;
    past_penable_reg        <= s_apb_penable;
    past_pready_reg         <= s_apb_pready;
    past_pwrite_reg         <= s_apb_pwrite;
    past_paddr_reg          <= s_apb_paddr;
    past_pwdata_reg         <= s_apb_pwdata;
    past_pstrb_reg          <= s_apb_pstrb;
    past_pprot_reg          <= s_apb_pprot;
  end

  // REFERENCE SEGMENT COUNTS
  // Every admitted segment is tagged with the bank cfg_next shows at admission.
  logic [4:0] ref_count0_reg;
  logic [4:0] ref_count1_reg;
  wire        admit_bank = cfg_next[`BCPR_C_BANK];
  wire        ref_admit0 = admit && !admit_bank;
  wire        ref_admit1 = admit && admit_bank;
  wire        ref_done0 = seg_done && !seg_done_bank;
  wire        ref_done1 = seg_done && seg_done_bank;
  wire  [5:0] ref_total = {1'b0, ref_count0_reg} + {1'b0, ref_count1_reg};
  wire        ref_shadow_busy = tbl_bank ? (ref_count1_reg != 0) : (ref_count0_reg != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_count0_reg <= 5'd0;
      ref_count1_reg <= 5'd0;
    end else begin
      ref_count0_reg <= ref_count0_reg + ref_admit0 - ref_done0;
      ref_count1_reg <= ref_count1_reg + ref_admit1 - ref_done1;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);

    // Legal APB4 master
    if (!rst_n) assume (!s_apb_psel);
    if (!s_apb_psel) assume (!s_apb_penable);
    if (past_valid_reg && past_rst_n_reg && rst_n && past_psel_reg &&
        !(past_penable_reg && past_pready_reg)) begin
      assume (s_apb_psel && s_apb_penable);
      assume (s_apb_pwrite == past_pwrite_reg);
      assume (s_apb_paddr == past_paddr_reg);
      assume (s_apb_pwdata == past_pwdata_reg);
      assume (s_apb_pstrb == past_pstrb_reg);
      assume (s_apb_pprot == past_pprot_reg);
    end
    if (!(past_valid_reg && past_rst_n_reg && past_psel_reg &&
          !(past_penable_reg && past_pready_reg))) begin
      assume (!s_apb_penable);
    end

    // Acknowledges only answer a request
    if (!c_req) assume (!c_ack);
    if (!d_req) assume (!d_ack);
    if (!p_req) assume (!p_ack);

    // A window completes only for a segment in flight, and the slice holds
    // no more segments than the counters can count
    if (seg_done && !seg_done_bank) assume (ref_count0_reg != 0);
    if (seg_done && seg_done_bank) assume (ref_count1_reg != 0);
    if (admit) assume (ref_total < MAX_IN_FLIGHT);
  end

  // PROPERTIES
  wire checked = past_valid_reg && past_rst_n_reg && rst_n;

  always @(posedge clk) begin
    if (checked) begin
      // Banks swap only at an admission
      if (!past_admit_reg) begin
        a_active_bank_at_admit : assert (dut.active_bank_reg == past_active_bank_reg);
        a_tbl_bank_at_admit : assert (tbl_bank == past_tbl_bank_reg);
        // cfg_next already shows the bank of the next admission once a swap is requested
        a_cfg_bank_at_swap_request :
        assert (cfg_next[`BCPR_C_BANK] == (past_cfg_bank_reg ^ past_swap_request_reg));
      end

      // An admitted segment is tagged with the bank that is active after it
      if (past_admit_reg) begin
        a_admit_tag_active : assert (past_cfg_bank_reg == dut.active_bank_reg);
      end

      // An admission swaps exactly when a swap was pending
      if (past_admit_reg) begin
        a_swap_iff_pending :
        assert (dut.active_bank_reg == (past_active_bank_reg ^ past_swap_pending_reg));
      end

      // Pending bits clear at that admission and only there
      if (past_admit_reg && past_commit_pending_reg) begin
        a_pending_cleared : assert (!dut.commit_pending_reg && !dut.swap_pending_reg);
      end
      if (!past_admit_reg && past_commit_pending_reg) begin
        a_commit_pending_held : assert (dut.commit_pending_reg);
      end
      if (!past_admit_reg && past_swap_pending_reg) begin
        a_swap_pending_held : assert (dut.swap_pending_reg);
      end
    end

    if (past_valid_reg && rst_n) begin
      // A swap is only ever pending as part of a commit
      a_swap_needs_commit : assert (!dut.swap_pending_reg || dut.commit_pending_reg);

      // A table request is raised only by the table state
      a_table_state : assert ((dut.table_req_reg != 3'b000) == (dut.state_reg == 2'd1));
      a_table_onehot : assert ((dut.table_req_reg & (dut.table_req_reg - 3'd1)) == 3'b000);

      // No table access during a pending swap or while the shadow bank is in use
      a_table_idle_when_swapping :
      assert (!((c_req || d_req || p_req) && (dut.swap_pending_reg || ref_shadow_busy)));

      // Per-bank counts follow the segments in flight and never wrap
      a_bank0_no_underflow :
      assert (!(dut.bank0_done && !dut.bank0_admit && dut.bank0_count_reg == 0));
      a_bank1_no_underflow :
      assert (!(dut.bank1_done && !dut.bank1_admit && dut.bank1_count_reg == 0));
      a_bank0_count : assert ({1'b0, dut.bank0_count_reg} == ref_count0_reg);
      a_bank1_count : assert ({1'b0, dut.bank1_count_reg} == ref_count1_reg);
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (checked) begin
      c_swap_at_admit : cover (past_admit_reg && past_swap_pending_reg);
      c_table_after_swap : cover (d_req && d_ack && dut.bank_valid_reg && dut.active_bank_reg);
      c_done_after_swap : cover (seg_done && !seg_done_bank && dut.active_bank_reg);
      c_table_refused :
      cover (s_apb_pready && s_apb_pslverr && dut.swap_pending_reg &&
                               past_paddr_reg[19:16] == 4'h3);
    end
  end

endmodule
