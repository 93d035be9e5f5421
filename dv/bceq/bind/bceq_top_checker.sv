`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_top_checker #(
    parameter integer LANES = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_axis_tvalid,
    input logic                                  s_axis_tready,
    input logic [ LANES*4*`BCEQ_IN_SAMPLE_W-1:0] s_axis_tdata,
    input logic [             `BCEQ_TUSER_W-1:0] s_axis_tuser,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] m_axis_tdata,
    input logic                                  m_axis_tlast,
    input logic                                  s_apb_psel,
    input logic                                  s_apb_penable,
    input logic                                  s_apb_pwrite,
    input logic [          `BCEQ_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                          31:0] s_apb_pwdata,
    input logic [                           3:0] s_apb_pstrb,
    input logic [                          31:0] s_apb_prdata,
    input logic                                  s_apb_pready,
    input logic                                  s_apb_pslverr,
    input logic                                  irq
);

  localparam integer SEG_BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer CD_WAIT_LIMIT = 4;
  localparam integer RESET_LEN = `BCEQ_RESET_LEN;

  int   failures = 0;

  // PORT EVENTS
  logic s_handshake;
  logic m_handshake;
  logic s_sos;
  logic apb_setup;
  logic apb_access;
  logic apb_done;

  assign s_handshake = s_axis_tvalid && s_axis_tready;
  assign m_handshake = m_axis_tvalid && m_axis_tready;
  assign s_sos = s_axis_tuser[`BCEQ_TU_SOS];
  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_access = s_apb_psel && s_apb_penable;
  assign apb_done = apb_access && s_apb_pready;

  // ADDRESS DECODE
  function automatic bit mapped(input logic [15:0] addr);
    if (addr[1:0] != 0) return 1'b0;
    return addr <= `BCEQ_REG_ACTIVE_GUARD || (addr >= `BCEQ_RING_BASE && addr < `BCEQ_RING_BASE + 16'h80) ||
        (addr >= `BCEQ_STAGED_BASE && addr < `BCEQ_STAGED_BASE + 16'h160) ||
        (addr >= `BCEQ_SNAPSHOT_BASE && addr < `BCEQ_SNAPSHOT_BASE + 16'h160) ||
        (addr >= `BCEQ_CD_BASE && addr < `BCEQ_CD_BASE + 16'h2000);
  endfunction

  function automatic bit read_only(input logic [15:0] addr);
    return addr == `BCEQ_REG_ID || addr == `BCEQ_REG_STATUS || addr == `BCEQ_REG_ERROR_POWER ||
        addr == `BCEQ_REG_SEG_IN || addr == `BCEQ_REG_SEG_OUT || addr == `BCEQ_REG_ORPHANS ||
        addr == `BCEQ_REG_SNAPSHOT_SEGMENT || addr == `BCEQ_REG_LOAD_SEGMENT ||
        addr == `BCEQ_REG_ACTIVE_CTRL || addr == `BCEQ_REG_ACTIVE_WINDOW ||
        addr == `BCEQ_REG_ACTIVE_GUARD ||
        (addr >= `BCEQ_SNAPSHOT_BASE && addr < `BCEQ_SNAPSHOT_BASE + 16'h160);
  endfunction

  // Registers outside the shadow bank and the pending rules, never refused
  function automatic bit always_granted(input logic [15:0] addr, input bit write);
    if (!mapped(addr)) return 1'b0;
    if (write)
      return addr == `BCEQ_REG_CTRL || addr == `BCEQ_REG_WINDOW || addr == `BCEQ_REG_EVENTS ||
          addr == `BCEQ_REG_IRQ_EN || addr == `BCEQ_REG_EPOW_THRESHOLD;
    return addr <= `BCEQ_REG_ACTIVE_GUARD && addr != `BCEQ_REG_GUARD && addr != `BCEQ_REG_RING_COUNT &&
        addr != `BCEQ_REG_CMA_RADIUS ||
        (addr >= `BCEQ_STAGED_BASE && addr < `BCEQ_STAGED_BASE + 16'h160);
  endfunction

  function automatic bit cd_table(input logic [15:0] addr);
    return addr >= `BCEQ_CD_BASE && addr < `BCEQ_CD_BASE + 16'h2000;
  endfunction

  function automatic bit shadow_bank(input logic [15:0] addr);
    return addr == `BCEQ_REG_GUARD || addr == `BCEQ_REG_RING_COUNT || addr == `BCEQ_REG_CMA_RADIUS ||
        (addr >= `BCEQ_RING_BASE && addr < `BCEQ_RING_BASE + 16'h80) || cd_table(addr);
  endfunction

  // MODES SEEN AT THE APB
  // The window length that admission takes follows the writes of WINDOW and
  // COMMIT, each effective from its setup cycle when it completes without
  // PSLVERR; register accesses complete in the cycle after the setup.
  int staged_length;
  int pending_length;
  bit pending_valid;
  int committed_length;
  logic [7:0] irq_en;
  logic [15:0] setup_addr;
  logic [31:0] setup_data;
  bit setup_write;
  logic [3:0] setup_strobes;
  int apb_waits;

  // FRAMING AND WINDOWS
  int open_beats;  // beats taken of the open segment, 0 when none is open
  bit holding;  // a start beat that cut a segment waits in the slice
  int cut_low;  // cycles of s_axis_tready low still owed after a cut
  bit admit_next;
  bit admitted;  // an admission in the cycle just sampled
  int lengths[$];  // windows admitted and not yet out
  int head_beats;
  int outstanding;  // symbol times reserved in the output FIFO
  int next_length;
  int orphans = 0;
  int cuts = 0;
  int admissions = 0;
  int most_outstanding = 0;
  logic first_after_reset;
  logic released = 1'b0;

  assign next_length = pending_valid ? pending_length : committed_length;

  // s_axis_tready between segments asks for the credits of the longer of the
  // next window and the staged one, which a commit could still make the next
  int credit_need;
  assign credit_need = next_length > staged_length ? next_length : staged_length;

  always @(posedge clk) begin
    admitted <= 1'b0;
    if (!rst_n) begin
      staged_length <= RESET_LEN;
      pending_valid <= 1'b0;
      pending_length <= RESET_LEN;
      committed_length <= RESET_LEN;
      irq_en <= '0;
      open_beats <= 0;
      holding <= 1'b0;
      cut_low <= 0;
      admit_next <= 1'b0;
      lengths.delete();
      head_beats  <= 0;
      outstanding <= 0;
      apb_waits   <= 0;
    end else begin
      int length;
      int beats;
      int symbols;
      bit pending_now;
      int pending_now_length;
      bit admit;
      int staged_now;

      // APB completion, effective before an admission in the same cycle
      staged_now = staged_length;
      pending_now = pending_valid;
      pending_now_length = pending_length;
      if (apb_done && !s_apb_pslverr && setup_write) begin
        if (setup_addr == `BCEQ_REG_WINDOW) staged_now = int'(setup_data[26:16]);
        if (setup_addr == `BCEQ_REG_COMMIT && setup_data[0]) begin
          pending_now = 1'b1;
          pending_now_length = staged_length;
        end
      end
      staged_length <= staged_now;

      // admission
      admit  = admit_next || (holding && s_axis_tready);
      length = committed_length;
      if (admit) begin
        if (pending_now) length = pending_now_length;
        pending_now = 1'b0;
        admissions++;
      end
      pending_valid <= pending_now;
      pending_length <= pending_now_length;
      committed_length <= length;
      admitted <= admit;
      admit_next <= 1'b0;

      // input framing
      beats = open_beats;
      if (holding && s_axis_tready) begin
        holding <= 1'b0;
        beats = (SEG_BEATS == 1) ? 0 : 1;
      end
      if (cut_low > 0) cut_low <= cut_low - 1;
      if (s_handshake) begin
        if (s_sos && beats != 0) begin
          cuts++;
          cut_low <= SEG_BEATS - beats + 1;
          holding <= 1'b1;
          beats = 0;
        end else if (s_sos) begin
          admit_next <= 1'b1;
          beats = (SEG_BEATS == 1) ? 0 : 1;
        end else if (beats != 0) begin
          beats = (beats + 1 == SEG_BEATS) ? 0 : beats + 1;
        end else begin
          orphans++;
        end
      end
      open_beats <= beats;

      // output windows
      symbols = outstanding;
      if (admit) begin
        lengths.push_back(length);
        symbols += length;
      end
      if (m_handshake && lengths.size() != 0) begin
        symbols -= LANES;
        if (head_beats + 1 == lengths[0] / LANES) begin
          void'(lengths.pop_front());
          head_beats <= 0;
        end else begin
          head_beats <= head_beats + 1;
        end
      end
      outstanding <= symbols;
      if (symbols > most_outstanding) most_outstanding = symbols;

      // APB wait count
      if (!apb_access || s_apb_pready) apb_waits <= 0;
      else apb_waits <= apb_waits + 1;
    end
    // IRQ_EN takes a write from its setup cycle, a full-strobe write is never refused
    if (rst_n && apb_setup && s_apb_pwrite && s_apb_paddr == `BCEQ_REG_IRQ_EN && s_apb_pstrb == 4'hf)
      irq_en <= s_apb_pwdata[7:0];
    if (apb_setup) begin
      setup_addr <= s_apb_paddr;
      setup_data <= s_apb_pwdata;
      setup_write <= s_apb_pwrite;
      setup_strobes <= s_apb_pstrb;
    end
    first_after_reset <= !rst_n;
    if (rst_n) released <= 1'b1;
  end

  final begin
    $display(
        "top checker: %0d admissions, %0d cuts, %0d orphan beats, at most %0d symbol times reserved",
        admissions, cuts, orphans, most_outstanding);
  end

  // RESET
  // The three registered outputs may keep their values in the first reset
  // cycle and are low from the next one through the first cycle after reset.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && released |=> !s_axis_tready && !m_axis_tvalid && !s_apb_pready)
  else begin
    failures++;
    $error(
        "port active in reset or in the first cycle after it: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b",
        $sampled(s_axis_tready), $sampled(m_axis_tvalid), $sampled(s_apb_pready));
  end

  a_ready_after_reset :
  assert property (@(posedge clk) first_after_reset && rst_n && released ##1 rst_n |-> s_axis_tready)
  else begin
    failures++;
    $error("s_axis_tready low in the second cycle after reset");
  end

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid, s_apb_pready, irq}
  ))
  else begin
    failures++;
    $error("control output unknown");
  end

  // INPUT STREAM
  a_s_hold :
  assert property (@(posedge clk) rst_n && s_axis_tvalid && !s_axis_tready |=> !rst_n ||
      (s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  )))
  else begin
    failures++;
    $error("input beat changed or withdrawn before it was taken");
  end

  a_ready_while_open :
  assert property (@(posedge clk) rst_n && open_beats != 0 && !holding && cut_low == 0 |-> s_axis_tready)
  else begin
    failures++;
    $error("s_axis_tready low while a segment is open (%0d beats taken)", open_beats);
  end

  a_ready_low_after_cut :
  assert property (@(posedge clk) rst_n && cut_low > 0 |-> !s_axis_tready)
  else begin
    failures++;
    $error("s_axis_tready high while a cut segment is padded (%0d cycles owed)", cut_low);
  end

  // OUTPUT STREAM AND WINDOWS
  a_m_hold :
  assert property (@(posedge clk) rst_n && m_axis_tvalid && !m_axis_tready |=> !rst_n ||
      (m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  )))
  else begin
    failures++;
    $error("output beat changed or withdrawn before it was taken");
  end

  a_m_known :
  assert property (@(posedge clk) rst_n && m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  ))
  else begin
    failures++;
    $error("output beat carries unknown bits");
  end

  a_window_admitted :
  assert property (@(posedge clk) rst_n && m_axis_tvalid |-> lengths.size() != 0)
  else begin
    failures++;
    $error("output beat with no admitted window outstanding");
  end

  a_tlast_position :
  assert property (@(posedge clk) rst_n && m_handshake && lengths.size() != 0 |->
      m_axis_tlast == (head_beats + 1 == lengths[0] / LANES))
  else begin
    failures++;
    $error("TLAST %b on beat %0d of a window of %0d symbols", m_axis_tlast, head_beats, lengths[0]);
  end

  a_credit_bound :
  assert property (@(posedge clk) rst_n |-> outstanding <= `BCEQ_OUT_SYMBOLS)
  else begin
    failures++;
    $error("%0d symbol times outstanding between admission and output", outstanding);
  end

  // APB, DRIVEN BY THE MASTER
  a_apb_setup :
  assert property (@(posedge clk) rst_n && apb_setup |=> !rst_n || apb_access)
  else begin
    failures++;
    $error("APB setup phase not followed by an access phase");
  end

  a_apb_hold :
  assert property (@(posedge clk) rst_n && apb_access && !s_apb_pready |=> !rst_n ||
      (apb_access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  )))
  else begin
    failures++;
    $error("APB access changed before PREADY");
  end

  // APB, ANSWERED BY THE SLICE
  a_apb_no_wait :
  assert property (@(posedge clk) rst_n && apb_setup && mapped(
      s_apb_paddr
  ) && !cd_table(
      s_apb_paddr
  ) ##1 rst_n && apb_access |-> s_apb_pready)
  else begin
    failures++;
    $error("access to %04h inserted a wait state", s_apb_paddr);
  end

  a_apb_wait_bound :
  assert property (@(posedge clk) rst_n && apb_access |-> apb_waits <= CD_WAIT_LIMIT)
  else begin
    failures++;
    $error("access to %04h waited more than %0d cycles", s_apb_paddr, CD_WAIT_LIMIT);
  end

  a_apb_result_known :
  assert property (@(posedge clk) rst_n && apb_done |-> !$isunknown(
      s_apb_pslverr
  ) && (s_apb_pwrite || s_apb_pslverr || !$isunknown(
      s_apb_prdata
  )))
  else begin
    failures++;
    $error("APB completion with unknown PSLVERR or read data");
  end

  a_apb_error_reads_zero :
  assert property (@(posedge clk) rst_n && apb_done && !s_apb_pwrite && s_apb_pslverr |-> s_apb_prdata == 0)
  else begin
    failures++;
    $error("read of %04h with PSLVERR returned %08h", s_apb_paddr, s_apb_prdata);
  end

  a_apb_refused :
  assert property (@(posedge clk) rst_n && apb_done && (!mapped(
      s_apb_paddr
  ) || (s_apb_pwrite && (s_apb_pstrb != 4'hf || read_only(
      s_apb_paddr
  ) || (s_apb_paddr == `BCEQ_REG_RING_COUNT && s_apb_pwdata[4:0] > 16)))) |-> s_apb_pslverr)
  else begin
    failures++;
    $error("%s of %04h strobes %h data %08h completed without PSLVERR",
           s_apb_pwrite ? "write" : "read", s_apb_paddr, s_apb_pstrb, s_apb_pwdata);
  end

  a_apb_granted :
  assert property (@(posedge clk) rst_n && apb_done && always_granted(
      s_apb_paddr, s_apb_pwrite
  ) && (!s_apb_pwrite || s_apb_pstrb == 4'hf) |-> !s_apb_pslverr)
  else begin
    failures++;
    $error("%s of %04h ended with PSLVERR", s_apb_pwrite ? "write" : "read", s_apb_paddr);
  end

  a_apb_id :
  assert property (@(posedge clk) rst_n && apb_done && !s_apb_pwrite && s_apb_paddr == `BCEQ_REG_ID |->
      s_apb_prdata == `BCEQ_ID_VALUE)
  else begin
    failures++;
    $error("ID read %08h", s_apb_prdata);
  end

  // INTERRUPT
  // An EVENTS read returns the events of its setup cycle, and irq follows
  // EVENTS AND IRQ_EN one cycle later, which is the completion cycle.
  a_irq_events :
  assert property (@(posedge clk) rst_n && apb_done && !s_apb_pwrite && !s_apb_pslverr &&
      s_apb_paddr == `BCEQ_REG_EVENTS && $past(
      rst_n
  ) |-> irq == |(s_apb_prdata[7:0] & irq_en))
  else begin
    failures++;
    $error("irq %b with EVENTS %02h and IRQ_EN %02h", irq, s_apb_prdata[7:0], irq_en);
  end

  // A write that enables IRQ_EN may raise irq in the cycle after its setup
  // already, so irq is held low only once IRQ_EN has been clear for two cycles.
  a_irq_disabled :
  assert property (@(posedge clk) rst_n && irq_en == 0 ##1 rst_n && irq_en == 0 |-> !irq)
  else begin
    failures++;
    $error("irq high with IRQ_EN clear");
  end

  // COVER POINTS
  // Each is counted as well, so that the simulator's log shows the hits.
  localparam integer COVERS = 17;
  int cover_hits[COVERS];
  string cover_names[COVERS] = '{
      "back_to_back_start",
      "commit_at_admission",
      "load_at_admission",
      "cut_segment",
      "orphan",
      "orphan_no_credit",
      "credit_limit",
      "shadow_refused",
      "tlast_stalled",
      "input_gap_mid_segment",
      "cd_wait_state",
      "partial_strobe_refused",
      "irq_rise",
      "irq_fall",
      "reset_under_traffic",
      "apb_first_cycle",
      "sos_first_cycle"
  };

  c_back_to_back_start :
  cover property (@(posedge clk) rst_n && s_handshake && !s_sos && open_beats == SEG_BEATS - 1 ##1 rst_n && s_handshake && s_sos)
    cover_hits[0]++;
  c_commit_at_admission :
  cover property (@(posedge clk) rst_n && admit_next && apb_setup && s_apb_pwrite && s_apb_paddr == `BCEQ_REG_COMMIT && s_apb_pwdata[0] ##1 rst_n && apb_done && !s_apb_pslverr)
    cover_hits[1]++;
  c_load_at_admission :
  cover property (@(posedge clk) rst_n && admit_next && apb_setup && s_apb_pwrite && s_apb_paddr == `BCEQ_REG_TAP_CTRL && s_apb_pwdata[0] ##1 rst_n && apb_done && !s_apb_pslverr)
    cover_hits[2]++;
  c_cut_segment :
  cover property (@(posedge clk) rst_n && s_handshake && s_sos && open_beats != 0) cover_hits[3]++;
  c_orphan :
  cover property (@(posedge clk) rst_n && s_handshake && !s_sos && open_beats == 0 && !holding)
    cover_hits[4]++;
  c_orphan_no_credit :
  cover property (@(posedge clk) rst_n && s_axis_tvalid && !s_sos && !s_axis_tready && open_beats == 0 && !holding && outstanding + credit_need > `BCEQ_OUT_SYMBOLS)
    cover_hits[5]++;
  c_credit_limit :
  cover property (@(posedge clk) rst_n && s_axis_tvalid && s_sos && !s_axis_tready && open_beats == 0 && !holding && outstanding + credit_need > `BCEQ_OUT_SYMBOLS)
    cover_hits[6]++;
  c_shadow_refused :
  cover property (@(posedge clk) rst_n && apb_done && s_apb_pslverr && shadow_bank(
      s_apb_paddr
  ) && (!s_apb_pwrite || s_apb_pstrb == 4'hf) &&
      !(s_apb_pwrite && s_apb_paddr == `BCEQ_REG_RING_COUNT && s_apb_pwdata[4:0] > 16))
    cover_hits[7]++;
  c_tlast_stalled :
  cover property (@(posedge clk) rst_n && m_axis_tvalid && m_axis_tlast && !m_axis_tready)
    cover_hits[8]++;
  c_input_gap_mid_segment :
  cover property (@(posedge clk) rst_n && !s_axis_tvalid && open_beats != 0) cover_hits[9]++;
  c_cd_wait_state :
  cover property (@(posedge clk) rst_n && apb_access && !s_apb_pready && cd_table(
      s_apb_paddr
  ))
    cover_hits[10]++;
  c_partial_strobe_refused :
  cover property (@(posedge clk) rst_n && apb_done && s_apb_pwrite && s_apb_pstrb != 4'hf && s_apb_pslverr)
    cover_hits[11]++;
  c_irq_rise :
  cover property (@(posedge clk) rst_n && !irq ##1 rst_n && irq) cover_hits[12]++;
  c_irq_fall :
  cover property (@(posedge clk) rst_n && irq ##1 rst_n && !irq) cover_hits[13]++;
  c_reset_under_traffic :
  cover property (@(posedge clk) rst_n && (s_axis_tvalid || m_axis_tvalid) ##1 !rst_n)
    cover_hits[14]++;
  c_apb_first_cycle :
  cover property (@(posedge clk) first_after_reset && rst_n && apb_setup) cover_hits[15]++;
  c_sos_first_cycle :
  cover property (@(posedge clk) first_after_reset && rst_n && s_axis_tvalid && s_sos)
    cover_hits[16]++;

  final begin
    for (int i = 0; i < COVERS; i++) $display("cover %s %0d", cover_names[i], cover_hits[i]);
  end

endmodule

bind bceq_top bceq_top_checker #(.LANES(LANES)) u_top_checker (.*);
