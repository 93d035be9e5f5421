// Simulation copies of the formal properties of bcpr_regs, bcpr_out and bcpr_seg_buf
`include "bcpr_defines.vh"

module bcpr_formal_regs_props (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   admit,
    input logic [`BCPR_CFG_W-1:0] cfg_next,
    input logic                   tbl_bank,
    input logic                   active_bank_reg,
    input logic                   commit_pending_reg,
    input logic                   swap_pending_reg,
    input logic                   commit_accept,
    input logic                   swap_request,
    input logic                   shadow_busy,
    input logic                   c_req,
    input logic                   d_req,
    input logic                   p_req,
    input logic                   bank0_admit,
    input logic                   bank1_admit,
    input logic                   bank0_done,
    input logic                   bank1_done,
    input logic [            3:0] bank0_count_reg,
    input logic [            3:0] bank1_count_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire cfg_bank = cfg_next[`BCPR_C_BANK];

  // BANK SWAP
  p_active_bank_at_admit :
  assert property (!admit |=> $stable(active_bank_reg))
  else $error("active bank changed without an admission");
  p_tbl_bank_at_admit :
  assert property (!admit |=> $stable(tbl_bank))
  else $error("shadow bank changed without an admission");
  // cfg_next shows the next admission's bank, so an accepted swap request
  // moves it ahead of the admission
  p_cfg_bank_at_swap_request :
  assert property (!admit |=> cfg_bank == ($past(cfg_bank) ^ $past(swap_request)))
  else $error("next bank changed without an admission or a swap request");
  p_swap_iff_pending :
  assert property (admit |=> active_bank_reg == ($past(active_bank_reg) ^ $past(swap_pending_reg)))
  else $error("admission swapped banks without a pending swap, or missed one");
  p_admit_tag_active :
  assert property (admit |=> active_bank_reg == $past(cfg_bank))
  else $error("admitted segment tagged with another bank than the active one");

  // PENDING BITS
  p_pending_cleared :
  assert property (admit && commit_pending_reg |=> !commit_pending_reg && !swap_pending_reg)
  else $error("pending bits survived the admission that applied them");
  p_commit_pending_held :
  assert property (commit_pending_reg && !admit |=> commit_pending_reg)
  else $error("COMMIT_PENDING cleared without an admission");
  p_swap_pending_held :
  assert property (swap_pending_reg && !admit |=> swap_pending_reg)
  else $error("SWAP_PENDING cleared without an admission");

  // TABLE ACCESS
  p_table_idle_when_swapping :
  assert property ((c_req || d_req || p_req) |-> !swap_pending_reg && !shadow_busy)
  else $error("table access while a swap is pending or the shadow bank is busy");

  // SEGMENTS IN FLIGHT
  p_bank0_no_underflow :
  assert property (bank0_done && !bank0_admit |-> bank0_count_reg != 4'd0)
  else $error("bank 0 count underflow");
  p_bank1_no_underflow :
  assert property (bank1_done && !bank1_admit |-> bank1_count_reg != 4'd0)
  else $error("bank 1 count underflow");

endmodule

module bcpr_formal_out_props #(
    parameter integer LANES = 4,
    parameter integer BEAT_W = 768,
    parameter integer FIFO_DEPTH = 387
) (
    input logic               clk,
    input logic               rst_n,
    input logic               z_valid,
    input logic [ BEAT_W-1:0] z_data,
    input logic [  LANES-1:0] z_pilot,
    input logic               z_last,
    input logic               s2_start,
    input logic [       11:0] s2_beats,
    input logic [       11:0] out_credit,
    input logic               push_reg,
    input logic               fifo_full,
    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic [ BEAT_W-1:0] m_axis_tdata,
    input logic [LANES*8-1:0] m_axis_tuser,
    input logic               m_axis_tlast
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire out_beat = m_axis_tvalid && m_axis_tready;

  // CREDITS
  p_credit_bound :
  assert property (32'(out_credit) <= FIFO_DEPTH)
  else $error("output credit above the FIFO depth or wrapped below zero");
  p_fifo_room :
  assert property (!(push_reg && fifo_full))
  else $error("push into a full output FIFO");

  // WINDOWS
  // Every reserved window leaves with exactly its beats and TLAST on the last.
  int window_beats[$];
  int beats_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_beats.delete();
      beats_out <= 0;
    end else begin
      if (out_beat && window_beats.size() != 0) begin
        beats_out <= m_axis_tlast ? 0 : beats_out + 1;
        if (m_axis_tlast) void'(window_beats.pop_front());
      end
      if (s2_start) window_beats.push_back(int'(s2_beats));
    end
  end

  logic window_known;
  logic last_expected;

  always_comb begin
    window_known  = window_beats.size() != 0;
    last_expected = window_known && (beats_out + 1 == window_beats[0]);
  end

  p_beat_reserved :
  assert property (out_beat |-> window_known)
  else $error("output beat without a reserved window");
  p_tlast_every_window :
  assert property (out_beat && window_known |-> m_axis_tlast == last_expected)
  else $error("TLAST not on exactly the last beat of a window");

  // BEAT ORDER
  // At LANES 1 no lanes are realigned, so every z beat leaves once, in order.
  generate
    if (LANES == 1) begin : g_order
      logic [BEAT_W+1:0] beats_in[$];
      logic [BEAT_W+1:0] head;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          beats_in.delete();
        end else begin
          if (out_beat && beats_in.size() != 0) void'(beats_in.pop_front());
          if (z_valid) beats_in.push_back({z_last, z_pilot[0], z_data});
        end
      end

      always_comb head = (beats_in.size() != 0) ? beats_in[0] : '0;

      p_beat_in_order :
      assert property (out_beat |-> beats_in.size() != 0 &&
          head == {m_axis_tlast, m_axis_tuser[0], m_axis_tdata})
      else $error("output beat lost, duplicated or out of order");
    end
  endgenerate

endmodule

module bcpr_formal_seg_buf_props #(
    parameter integer LANES = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic [LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [            `BCPR_TUSER_W-1:0] s_axis_tuser,
    input logic                                 admit,
    input logic                                 open_reg,
    input logic                                 pad_reg,
    input logic                                 fft_in_valid,
    input logic [LANES*8*`BCPR_IN_SAMPLE_W-1:0] fft_in_data,
    input logic                                 fft_in_last,
    input logic                                 spec_release,
    input logic                                 store_release,
    input logic                                 wr_en,
    input logic [                          2:0] wr_slot
);

  localparam int SLOTS = `BCPR_STORE_SLOTS;
  localparam int SPEC_SLOTS = `BCPR_SPEC_SLOTS;
  localparam int SAMPLE_W = `BCPR_IN_SAMPLE_W;
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_WRITE = 2'd1;
  localparam logic [1:0] ST_READ = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SLOT OWNERSHIP
  logic [1:0] slot_state[SLOTS];
  int alloc;
  int release_slot;
  int spec_used;
  int busy;

  always_comb begin
    busy = 0;
    for (int slot = 0; slot < SLOTS; slot++) busy += (slot_state[slot] != ST_FREE);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] <= ST_FREE;
      alloc <= 0;
      release_slot <= 0;
      spec_used <= 0;
    end else begin
      if (wr_en && fft_in_last) slot_state[wr_slot] <= ST_READ;
      if (store_release) begin
        slot_state[release_slot] <= ST_FREE;
        release_slot <= (release_slot + 1) % SLOTS;
      end
      if (admit) begin
        slot_state[alloc] <= ST_WRITE;
        alloc <= (alloc + 1) % SLOTS;
      end
      spec_used <= spec_used + int'(admit) - int'(spec_release);
    end
  end

  p_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high during reset");
  p_write_owned :
  assert property (wr_en |-> slot_state[wr_slot] == ST_WRITE)
  else $error("store slot written while not owned by the writer");
  p_release_owned :
  assert property (store_release |-> slot_state[release_slot] == ST_READ)
  else $error("store slot released twice or before it was written");
  p_admit_slot :
  assert property (admit |-> busy < SLOTS && slot_state[alloc] == ST_FREE)
  else $error("admission without a free store slot");
  p_admit_credit :
  assert property (admit |-> spec_used < SPEC_SLOTS)
  else $error("admission without a spectrum credit");

  // BEATS
  // A non-orphan beat reaches fft_in in the next cycle, and every fft_in beat
  // is such a beat or padding. Sample 0 is never masked.
  wire body = s_axis_tvalid && s_axis_tready && (s_axis_tuser[`BCPR_TU_SOS] || open_reg);

  p_beat_forwarded :
  assert property (body |=> fft_in_valid && fft_in_data[SAMPLE_W-1:0] == $past(
      s_axis_tdata[SAMPLE_W-1:0]
  ))
  else $error("accepted beat lost on fft_in");
  p_beat_not_invented :
  assert property (fft_in_valid |-> $past(body) || $past(pad_reg))
  else $error("fft_in beat without an accepted beat or padding");

endmodule

bind bcpr_regs bcpr_formal_regs_props u_formal_regs_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .admit             (admit),
    .cfg_next          (cfg_next),
    .tbl_bank          (tbl_bank),
    .active_bank_reg   (active_bank_reg),
    .commit_pending_reg(commit_pending_reg),
    .swap_pending_reg  (swap_pending_reg),
    .commit_accept     (commit_accept),
    .swap_request      (commit_accept && s_apb_pwdata[1]),
    .shadow_busy       (shadow_busy),
    .c_req             (c_req),
    .d_req             (d_req),
    .p_req             (p_req),
    .bank0_admit       (bank0_admit),
    .bank1_admit       (bank1_admit),
    .bank0_done        (bank0_done),
    .bank1_done        (bank1_done),
    .bank0_count_reg   (bank0_count_reg),
    .bank1_count_reg   (bank1_count_reg)
);

bind bcpr_out bcpr_formal_out_props #(
    .LANES     (LANES),
    .BEAT_W    (BEAT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_formal_out_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .z_valid      (z_valid),
    .z_data       (z_data),
    .z_pilot      (z_pilot),
    .z_last       (z_last),
    .s2_start     (s2_start),
    .s2_beats     (s2_beats),
    .out_credit   (out_credit),
    .push_reg     (push_reg),
    .fifo_full    (fifo_full),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);

bind bcpr_seg_buf bcpr_formal_seg_buf_props #(
    .LANES(LANES)
) u_formal_seg_buf_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .admit        (admit),
    .open_reg     (open_reg),
    .pad_reg      (pad_reg),
    .fft_in_valid (fft_in_valid),
    .fft_in_data  (fft_in_data),
    .fft_in_last  (fft_in_last),
    .spec_release (spec_release),
    .store_release(store_release),
    .wr_en        (beat_valid_reg),
    .wr_slot      (beat_slot_reg)
);
