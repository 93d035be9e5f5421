// Behavioural stand-in for bcpr_top with both stages bypassed, used only by the testbench self-test
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module bcpr_top #(
    parameter integer LANES = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  s_axis_tvalid,
    output logic                                  s_axis_tready,
    input  logic [ LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input  logic [             `BCPR_TUSER_W-1:0] s_axis_tuser,
    output logic                                  m_axis_tvalid,
    input  logic                                  m_axis_tready,
    output logic [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] m_axis_tdata,
    output logic [                   LANES*8-1:0] m_axis_tuser,
    output logic                                  m_axis_tlast,
    input  logic                                  s_apb_psel,
    input  logic                                  s_apb_penable,
    input  logic                                  s_apb_pwrite,
    input  logic [          `BCPR_APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [                          31:0] s_apb_pwdata,
    input  logic [                           3:0] s_apb_pstrb,
    input  logic [                           2:0] s_apb_pprot,
    output logic [                          31:0] s_apb_prdata,
    output logic                                  s_apb_pready,
    output logic                                  s_apb_pslverr,
    output logic                                  irq
);

  localparam integer SYMBOL_IN_W = 8 * `BCPR_IN_SAMPLE_W;
  localparam integer SYMBOL_OUT_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer OUT_BEAT_W = LANES * (SYMBOL_OUT_W + 9);
  localparam integer QUEUE_LIMIT = 2 * `BCPR_MAX_WINDOW / LANES;

  // REGISTERS
  logic [31:0] ctrl_reg;
  logic [31:0] window_reg;
  logic [31:0] pending_ctrl;
  logic [31:0] pending_window;
  logic [31:0] active_ctrl;
  logic [31:0] active_window;
  logic pending;
  logic [6:0] events;
  logic [6:0] irq_enable;
  int wait_count;

  // SEGMENT ASSEMBLY
  logic [SYMBOL_IN_W-1:0] segment[`BCPR_NFFT];
  int fill;
  bit open;
  int phase;
  logic [OUT_BEAT_W-1:0] out_queue[$];

  // FAULT INJECTION FOR THE SELF-TEST
  // 1 corrupts one sample, 2 moves a TLAST, 3 loses a beat, 4 changes a stalled beat
  int fault;
  int emitted;
  initial begin
    if (!$value$plusargs("fault=%d", fault)) fault = 0;
    emitted = 0;
  end

  assign s_axis_tready = rst_n && (out_queue.size() < QUEUE_LIMIT);
  assign m_axis_tvalid = rst_n && (out_queue.size() != 0);
  assign irq = |(events & irq_enable);

  always_comb begin
    logic [OUT_BEAT_W-1:0] head;
    head = (out_queue.size() != 0) ? out_queue[0] : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      m_axis_tdata[lane*SYMBOL_OUT_W+:SYMBOL_OUT_W] = head[lane*(SYMBOL_OUT_W+9)+:SYMBOL_OUT_W];
      m_axis_tuser[lane*8+:8] = head[lane*(SYMBOL_OUT_W+9)+SYMBOL_OUT_W+:8];
    end
    m_axis_tlast = head[LANES*(SYMBOL_OUT_W+9)-1];
  end

  // WINDOW OF A FINISHED SEGMENT, AS 4X WITH PILOT FLAGS
  task automatic emit_window();
    int start;
    int length;
    int period;
    int subcarriers;
    logic [OUT_BEAT_W-1:0] beat;
    start = active_window[10:0];
    length = active_window[26:16];
    period = active_ctrl[4] ? 32 : 16;
    subcarriers = active_ctrl[3:2] + 1;
    beat = '0;
    for (int k = start; k < start + length; k++) begin
      int lane;
      logic [SYMBOL_OUT_W+8:0] word;
      lane = (k - start) % LANES;
      word = '0;
      for (int c = 0; c < 8; c++) begin
        logic signed [9:0] re;
        logic signed [9:0] im;
        re = segment[k][20*c+:10];
        im = segment[k][20*c+10+:10];
        if (c / 2 < subcarriers) begin
          word[24*c+:12] = 12'(re * 4);
          word[24*c+12+:12] = 12'(im * 4);
        end
      end
      word[SYMBOL_OUT_W+:8] = (k >= phase && (k - phase) % period == 0) ? 8'hff : 8'h00;
      word[SYMBOL_OUT_W+8] = (k == start + length - 1);
      beat[lane*(SYMBOL_OUT_W+9)+:SYMBOL_OUT_W+9] = word;
      if (lane == LANES - 1) begin
        beat[LANES*(SYMBOL_OUT_W+9)-1] = word[SYMBOL_OUT_W+8];
        emitted++;
        if (fault == 1 && emitted == 300) beat[5] = !beat[5];
        if (fault == 2 && emitted == 301) beat[LANES*(SYMBOL_OUT_W+9)-1] = 1'b1;
        if (fault == 3 && emitted == 302) continue;
        out_queue.push_back(beat);
        beat = '0;
      end
    end
  endtask

  task automatic admit(input int segment_phase);
    if (pending) begin
      active_ctrl = pending_ctrl;
      active_window = pending_window;
      pending = 1'b0;
    end
    phase = segment_phase;
    fill = 0;
    open = 1'b1;
    events[`BCPR_EV_BANK_INVALID] = 1'b1;
  endtask

  // STREAMS
  always @(posedge clk) begin
    if (!rst_n) begin
      out_queue.delete();
      open = 1'b0;
      fill = 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) void'(out_queue.pop_front());
      else if (fault == 4 && m_axis_tvalid && out_queue.size() > 1 && $urandom_range(999) == 0)
        void'(out_queue.pop_front());
      if (s_axis_tvalid && s_axis_tready) begin
        if (s_axis_tuser[`BCPR_TU_SOS]) begin
          if (open) begin
            for (int k = fill; k < `BCPR_NFFT; k++) segment[k] = '0;
            events[`BCPR_EV_FRAME_SHORT] = 1'b1;
            emit_window();
          end
          admit(s_axis_tuser[`BCPR_TU_PHASE]);
        end
        if (open) begin
          for (int lane = 0; lane < LANES; lane++) begin
            segment[fill] = s_axis_tdata[lane*SYMBOL_IN_W+:SYMBOL_IN_W];
            fill++;
          end
          if (fill == `BCPR_NFFT) begin
            open = 1'b0;
            emit_window();
          end
        end else begin
          events[`BCPR_EV_FRAME_ORPHAN] = 1'b1;
        end
      end
    end
  end

  // APB
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg = 32'h3f;
      window_reg = 32'h05a0_00fa;
      active_ctrl = 32'h3f;
      active_window = 32'h05a0_00fa;
      pending = 1'b0;
      events = '0;
      irq_enable = '0;
      wait_count = 0;
      s_apb_pready  <= 1'b0;
      s_apb_pslverr <= 1'b0;
    end else if (s_apb_psel && !s_apb_penable) begin
      logic [31:0] data;
      bit error;
      int length;
      data = 0;
      error = 1'b0;
      wait_count = (s_apb_paddr >= `BCPR_C_TABLE_BASE) ? 2 : 0;
      if (s_apb_pwrite && s_apb_pstrb != 4'hf) error = 1'b1;
      else
        case (s_apb_paddr)
          `BCPR_REG_ID:
          if (s_apb_pwrite) error = 1'b1;
          else data = `BCPR_ID_VALUE;
          `BCPR_REG_CTRL:
          if (s_apb_pwrite) ctrl_reg = s_apb_pwdata & 32'h3f;
          else data = ctrl_reg;
          `BCPR_REG_WINDOW:
          if (s_apb_pwrite) window_reg = s_apb_pwdata & 32'h07ff_07ff;
          else data = window_reg;
          `BCPR_REG_COMMIT: begin
            length = window_reg[26:16];
            if (!s_apb_pwrite) data = 0;
            else if (s_apb_pwdata[0]) begin
              if (pending || length < 4 || length > `BCPR_MAX_WINDOW || length % 4 != 0 ||
                window_reg[10:0] + length > `BCPR_NFFT)
                error = 1'b1;
              else begin
                pending = 1'b1;
                pending_ctrl = ctrl_reg;
                pending_window = window_reg;
              end
            end
          end
          `BCPR_REG_STATUS:
          if (s_apb_pwrite) error = 1'b1;
          else data = {25'd0, pending, 6'd0};
          `BCPR_REG_EVENTS:
          if (s_apb_pwrite) events = events & ~s_apb_pwdata[6:0];
          else data = events;
          `BCPR_REG_IRQ_EN:
          if (s_apb_pwrite) irq_enable = s_apb_pwdata[6:0];
          else data = irq_enable;
          `BCPR_REG_ACTIVE_CTRL:
          if (s_apb_pwrite) error = 1'b1;
          else data = active_ctrl;
          `BCPR_REG_ACTIVE_WINDOW:
          if (s_apb_pwrite) error = 1'b1;
          else data = active_window;
          default: error = (s_apb_paddr < `BCPR_C_TABLE_BASE) || (s_apb_paddr >= 20'h4a000);
        endcase
      s_apb_prdata  <= data;
      s_apb_pslverr <= error;
      s_apb_pready  <= (wait_count == 0);
    end else if (s_apb_psel && s_apb_penable) begin
      if (s_apb_pready) begin
        s_apb_pready <= 1'b0;
      end else begin
        wait_count--;
        s_apb_pready <= (wait_count == 0);
      end
    end
  end

endmodule
