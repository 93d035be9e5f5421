// Unit test of bcpr_seg_buf against a framing, descriptor and store model
`include "bcpr_defines.vh"

module tb_seg_buf;

`ifndef TB_LANES
  `define TB_LANES 4
`endif
`ifndef TB_SEGMENTS
  `define TB_SEGMENTS 12
`endif

  localparam int LANES = `TB_LANES;
  localparam int BEATS = `BCPR_NFFT / LANES;
  localparam int BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam int ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam int SLOTS = `BCPR_STORE_SLOTS;
  localparam int CREDITS = `BCPR_SPEC_SLOTS;
  localparam int READ_LAT = `BCPR_STORE_RD_LAT;
  localparam int ADMIT_LAT = 1;  // start beat taken, or released from the hold, to admit
  localparam int BEAT_LAT = 2;  // accepted beat to its fft_in beat
  localparam int PAD_LAT = 3;  // cutting start beat taken to the first padding beat

  // DUT
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     s_axis_tvalid = 1'b0;
  logic                     s_axis_tready;
  logic [       BEAT_W-1:0] s_axis_tdata = '0;
  logic [`BCPR_TUSER_W-1:0] s_axis_tuser = '0;
  logic [  `BCPR_CFG_W-1:0] cfg_next = '0;
  logic                     admit;
  logic [              3:0] admit_seq;
  logic                     fft_in_valid;
  logic [       BEAT_W-1:0] fft_in_data;
  logic                     fft_in_first;
  logic                     fft_in_last;
  logic [ `BCPR_DESC_W-1:0] fft_in_desc;
  logic                     spec_release = 1'b0;
  logic                     store_rd_en = 1'b0;
  logic [              2:0] store_rd_slot = '0;
  logic [       ADDR_W-1:0] store_rd_addr = '0;
  logic [       BEAT_W-1:0] store_rd_data;
  logic                     store_release = 1'b0;
  logic                     evt_frame_short;
  logic                     evt_frame_orphan;
  logic                     evt_window_illegal;

  always #5 clk = ~clk;

  bcpr_seg_buf #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .cfg_next          (cfg_next),
      .admit             (admit),
      .admit_seq         (admit_seq),
      .fft_in_valid      (fft_in_valid),
      .fft_in_data       (fft_in_data),
      .fft_in_first      (fft_in_first),
      .fft_in_last       (fft_in_last),
      .fft_in_desc       (fft_in_desc),
      .spec_release      (spec_release),
      .store_rd_en       (store_rd_en),
      .store_rd_slot     (store_rd_slot),
      .store_rd_addr     (store_rd_addr),
      .store_rd_data     (store_rd_data),
      .store_release     (store_release),
      .evt_frame_short   (evt_frame_short),
      .evt_frame_orphan  (evt_frame_orphan),
      .evt_window_illegal(evt_window_illegal)
  );

  int errors = 0;
  int cycle = 0;

  localparam int ERROR_LIMIT = 50;

  task automatic fail(input string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= ERROR_LIMIT)
      $fatal(1, "FAIL tb_seg_buf LANES=%0d: stopped at %0d errors", LANES, errors);
  endtask

  // REFERENCE CALCULATIONS
  function automatic int floor_div(input int a, input int b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  typedef struct {
    bit legal;
    int first;
    int last;
  } range_t;

  // Window legality and the stage-1 range m to e, written from the spec
  function automatic range_t window_range(input bit s1, input bit s2, input bit p32, input bit nd5,
                                          input int s, input int w, input int phi,
                                          input bit s2_runs);
    range_t r;
    int p, nd, n_first, n_last, p_low, p_high;
    p = p32 ? 32 : 16;
    nd = nd5 ? 2 : 1;
    n_first = floor_div(s - phi + p / 2, p);
    n_last = floor_div(s + w - 1 - phi + p / 2, p);
    p_low = phi + (n_first - nd) * p;
    p_high = phi + (n_last + nd) * p;
    if (s2) r.legal = (phi < p) && (p_low >= 250) && (p_high <= 1797);
    else if (s1) r.legal = (s >= 250) && (s + w - 1 <= 1797);
    else r.legal = 1;
    if (s2_runs) begin
      r.first = LANES * floor_div(p_low, LANES);
      r.last  = p_high;
    end else begin
      r.first = LANES * floor_div(s, LANES);
      r.last  = s + w - 1;
    end
    return r;
  endfunction

  function automatic logic [BEAT_W-1:0] zero_inactive(input logic [BEAT_W-1:0] data,
                                                      input int nsub);
    logic [BEAT_W-1:0] out;
    out = data;
    for (int lane = 0; lane < LANES; lane++)
    for (int c = 0; c < 8; c++)
    if (c / 2 > nsub) out[(8*lane+c)*`BCPR_IN_SAMPLE_W+:`BCPR_IN_SAMPLE_W] = '0;
    return out;
  endfunction

  // SOURCE
  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [`BCPR_TUSER_W-1:0] user;
  } src_beat_t;

  src_beat_t src_q[$];
  int gap_pct = 0;
  int short_pct = 0;
  int orphan_pct = 0;
  bit handshake;
  bit source_held;  // the test sequence drives the source itself

  function automatic src_beat_t make_beat(input bit sos);
    src_beat_t b;
    for (int i = 0; i < BEAT_W; i += 32) b.data[i+:32] = $urandom();
    b.user = '0;
    b.user[`BCPR_TU_SOS] = sos;
    if (sos) begin
      b.user[`BCPR_TU_PINDEX] = 8'($urandom());
      b.user[`BCPR_TU_PHASE]  = 5'($urandom());
    end else if ($urandom_range(1)) begin
      // fields are ignored off a start beat
      b.user[13:1] = 13'($urandom());
    end
    return b;
  endfunction

  task automatic queue_item();
    int kind;
    int length;
    kind = $urandom_range(99);
    if (kind < orphan_pct) begin
      repeat ($urandom_range(1, 4)) src_q.push_back(make_beat(0));
    end else begin
      length = (kind < orphan_pct + short_pct) ? $urandom_range(1, BEATS - 1) : BEATS;
      src_q.push_back(make_beat(1));
      repeat (length - 1) src_q.push_back(make_beat(0));
    end
  endtask

  always @(negedge clk) begin
    if (source_held) begin
    end else if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
    end else if (!s_axis_tvalid || handshake) begin
      if (src_q.size() == 0) queue_item();
      if ($urandom_range(99) < gap_pct) begin
        s_axis_tvalid <= 1'b0;
      end else begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= src_q[0].data;
        s_axis_tuser  <= src_q[0].user;
      end
    end
  end

  // CONFIGURATION
  // Windows are drawn near the legal region most of the time.
  int cfg_change_pct = 5;

  function automatic logic [`BCPR_CFG_W-1:0] random_cfg();
    logic [`BCPR_CFG_W-1:0] c;
    int s, w;
    c = '0;
    c[`BCPR_C_S1] = ($urandom_range(9) < 8);
    c[`BCPR_C_S2] = ($urandom_range(9) < 7);
    c[`BCPR_C_NSUB] = 2'($urandom());
    c[`BCPR_C_P32] = ($urandom_range(9) < 7);
    c[`BCPR_C_ND5] = ($urandom_range(9) < 6);
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: begin
        w = 4 * $urandom_range(200, 387);
        s = $urandom_range(200, 400);
        if (s + w > 2048) s = 2048 - w;
      end
      4, 5, 6: begin
        // well inside the valid region, legal for most phases
        w = 4 * $urandom_range(100, 250);
        s = $urandom_range(330, 420);
      end
      default: begin
        w = 4 * $urandom_range(1, 387);
        s = $urandom_range(0, 2048 - w);
      end
    endcase
    c[`BCPR_C_START] = 11'(s);
    c[`BCPR_C_LEN] = 11'(w);
    c[`BCPR_C_BANK] = $urandom_range(1);
    c[`BCPR_C_BANK_VALID] = ($urandom_range(9) < 8);
    return c;
  endfunction

  always @(negedge clk) begin
    if ($urandom_range(99) < cfg_change_pct) cfg_next <= random_cfg();
  end

  // MODEL
  typedef struct {
    logic [BEAT_W-1:0] data;
    bit first;
    bit last;
    bit pad;
    int due;  // cycle the beat must appear on fft_in
    logic [`BCPR_DESC_W-1:0] desc;
  } exp_beat_t;

  exp_beat_t expq[$];
  logic [BEAT_W-1:0] store_model[SLOTS][BEATS];

  bit m_open;
  int m_next;  // index of the next beat
  int m_admits;
  int m_spec_released;
  int m_store_released;
  logic [`BCPR_CFG_W-1:0] m_cfg;
  int m_pindex, m_phase, m_slot, m_spec, m_seq;
  int last_admit_cycle = -1000;
  bit m_held;  // start beat taken at a cut and not yet admitted
  src_beat_t m_held_beat;
  int m_held_from;  // first cycle the held beat may be admitted
  bit m_starting;  // start beat taken between segments, admitted in the next cycle
  src_beat_t m_start_beat;
  bit prev_credit_ok;
  bit prev_slot_ok;
  int admit_cycles[$];

  int exp_short, exp_orphan, exp_illegal;
  int got_short, got_orphan, got_illegal;
  int stall_run;

  // Coverage of the interesting cases
  int n_segments, n_aborted, n_illegal_seen, n_s2_runs, n_s1_only, n_orphans;
  int n_credit_blocked, n_slot_blocked, n_reads, n_resets, n_reset_admits;
  int n_held_admits, n_held_waits;
  int n_short_resets, n_ready_on_reset_edge;
  int blocked_run;  // cycles a beat has waited between segments for a slot or credit
  int held_run;  // cycles the held start beat has waited for a slot or credit
  int cut_cycle;

  task automatic expect_beat(input logic [BEAT_W-1:0] data, input bit pad, input int due);
    exp_beat_t e;
    e.data = pad ? '0 : zero_inactive(data, m_cfg[`BCPR_C_NSUB]);
    e.first = (m_next == 0);
    e.last = (m_next == BEATS - 1);
    e.pad = pad;
    e.due = due;
    e.desc = '0;
    store_model[m_slot][m_next] = e.data;
    if (e.last) e.desc = close_desc(pad);
    expq.push_back(e);
    m_next++;
    if (e.last) m_open = 0;
  endtask

  function automatic logic [`BCPR_DESC_W-1:0] close_desc(input bit aborted);
    logic [`BCPR_DESC_W-1:0] d;
    range_t r;
    bit usable, s1_runs, s2_runs;
    int s, w;
    s = m_cfg[`BCPR_C_START];
    w = m_cfg[`BCPR_C_LEN];
    r = window_range(
        m_cfg[`BCPR_C_S1],
        m_cfg[`BCPR_C_S2],
        m_cfg[`BCPR_C_P32],
        m_cfg[`BCPR_C_ND5],
        s,
        w,
        m_phase,
        0
    );
    usable = !aborted && r.legal && m_cfg[`BCPR_C_BANK_VALID];
    s1_runs = m_cfg[`BCPR_C_S1] && usable;
    s2_runs = m_cfg[`BCPR_C_S2] && usable;
    if (s2_runs) begin
      r = window_range(
          m_cfg[`BCPR_C_S1],
          m_cfg[`BCPR_C_S2],
          m_cfg[`BCPR_C_P32],
          m_cfg[`BCPR_C_ND5],
          s,
          w,
          m_phase,
          1
      );
    end
    d = '0;
    d[`BCPR_D_SEQ] = 4'(m_seq);
    d[`BCPR_D_BANK] = m_cfg[`BCPR_C_BANK];
    d[`BCPR_D_S1] = s1_runs;
    d[`BCPR_D_S2] = s2_runs;
    d[`BCPR_D_NSUB] = m_cfg[`BCPR_C_NSUB];
    d[`BCPR_D_P32] = m_cfg[`BCPR_C_P32];
    d[`BCPR_D_ND5] = m_cfg[`BCPR_C_ND5];
    d[`BCPR_D_START] = 11'(s);
    d[`BCPR_D_LEN] = 11'(w);
    d[`BCPR_D_PINDEX] = 8'(m_pindex);
    d[`BCPR_D_PHASE] = 5'(m_phase);
    d[`BCPR_D_ABORTED] = aborted;
    d[`BCPR_D_ILLEGAL] = !r.legal;
    d[`BCPR_D_FIRST] = 11'(r.first);
    d[`BCPR_D_LAST] = 11'(r.last);
    d[`BCPR_D_STORE_SLOT] = 3'(m_slot);
    d[`BCPR_D_SPEC_SLOT] = 2'(m_spec);
    if (aborted) n_aborted++;
    if (s2_runs) n_s2_runs++;
    if (s1_runs && !s2_runs) n_s1_only++;
    return d;
  endfunction

  task automatic admit_model(input src_beat_t beat);
    range_t r;
    m_cfg = cfg_next;
    m_pindex = beat.user[`BCPR_TU_PINDEX];
    m_phase = beat.user[`BCPR_TU_PHASE];
    m_seq = m_admits % 16;
    m_slot = m_admits % SLOTS;
    m_spec = m_admits % CREDITS;
    m_admits++;
    m_open = 1;
    m_next = 0;
    n_segments++;
    last_admit_cycle = cycle;
    admit_cycles.push_back(cycle);
    r = window_range(
        m_cfg[`BCPR_C_S1],
        m_cfg[`BCPR_C_S2],
        m_cfg[`BCPR_C_P32],
        m_cfg[`BCPR_C_ND5],
        m_cfg[`BCPR_C_START],
        m_cfg[`BCPR_C_LEN],
        m_phase,
        0
    );
    if (!r.legal) begin
      exp_illegal++;
      n_illegal_seen++;
    end
    expect_beat(beat.data, 0, cycle - ADMIT_LAT + BEAT_LAT);
  endtask

  // CONSUMER STATE
  int spec_pending;  // completed segments whose credit is still held
  int spec_delay;
  int spec_delay_min = 0;
  int spec_delay_max = 8;
  int store_q[$];  // completed segments' slots, oldest first
  int store_delay;
  int store_delay_min = 0;
  int store_delay_max = 8;
  int read_pct = 80;
  int read_addrs[$];
  int read_slot;
  int read_state;  // 0 idle, 1 reading, 2 draining
  int read_drain;
  bit full_reads = 1;

  typedef struct {
    bit valid;
    logic [BEAT_W-1:0] data;
  } read_exp_t;
  read_exp_t read_pipe[READ_LAT];

  int prev_fft_cycle;
  bit prev_fft_pad;
  int reset_cycles;
  bit reset_seen = 0;  // the first reset edge has passed

  function automatic void clear_model();
    expq.delete();
    src_q.delete();
    store_q.delete();
    read_addrs.delete();
    admit_cycles.delete();
    m_open = 0;
    m_held = 0;
    m_starting = 0;
    prev_credit_ok = 0;
    prev_slot_ok = 0;
    m_next = 0;
    m_admits = 0;
    m_spec_released = 0;
    m_store_released = 0;
    spec_pending = 0;
    read_state = 0;
    stall_run = 0;
    blocked_run = 0;
    held_run = 0;
    prev_fft_pad = 0;
    for (int i = 0; i < READ_LAT; i++) read_pipe[i].valid = 0;
  endfunction

  task automatic compare_events(input string where);
    if (got_short != exp_short)
      fail($sformatf("%s: %0d FRAME_SHORT pulses, expected %0d", where, got_short, exp_short));
    if (got_orphan != exp_orphan)
      fail($sformatf("%s: %0d FRAME_ORPHAN pulses, expected %0d", where, got_orphan, exp_orphan));
    if (got_illegal != exp_illegal)
      fail($sformatf("%s: %0d WINDOW_ILLEGAL pulses, expected %0d", where, got_illegal, exp_illegal
           ));
    got_short   = 0;
    got_orphan  = 0;
    got_illegal = 0;
    exp_short   = 0;
    exp_orphan  = 0;
    exp_illegal = 0;
  endtask

  always @(posedge clk) begin
    bit sos;
    bit credit_ok, slot_ok;
    exp_beat_t e;
    range_t r;

    cycle <= cycle + 1;
    handshake = rst_n && s_axis_tvalid && s_axis_tready;
    sos = s_axis_tuser[`BCPR_TU_SOS];

    // Pulses are counted in every cycle, so none is lost around a reset.
    if (evt_frame_short) got_short++;
    if (evt_frame_orphan) got_orphan++;
    if (evt_window_illegal) got_illegal++;

    // Ready is a register cleared by reset, so it is low from the second reset
    // edge through the first edge after reset.
    if (!rst_n) begin
      if (s_axis_tready && reset_cycles > 0) fail("ready during reset");
      if (fft_in_valid && reset_cycles > 0) fail("fft_in beat during reset");
      // The model is cleared on the first reset edge, because a reset may last
      // a single cycle. Pulses seen on that edge still belong to the old state.
      reset_cycles++;
      if (reset_cycles == 1) begin
        // Before the first reset edge the event registers hold their power-up
        // values, which are random in a two-state run, so those are dropped.
        if (reset_seen) begin
          compare_events("reset");
        end else begin
          got_short   = 0;
          got_orphan  = 0;
          got_illegal = 0;
        end
        reset_seen = 1;
        clear_model();
      end
    end else begin
      if (reset_cycles > 0 && s_axis_tready) fail("ready in the first cycle after reset");
      if (reset_cycles > 0 && admit) fail("admission in the first cycle after reset");
      reset_cycles = 0;

      // Resources as the slice saw them before this cycle's releases
      credit_ok = (m_admits - m_spec_released) < CREDITS;
      slot_ok = (m_admits - m_store_released) < SLOTS;

      // admit follows a start beat taken between segments by one cycle, or the
      // release of the held start beat, which happens as soon as the padding is
      // over and a slot and a credit are free. The segment takes the modes of
      // the cycle of admit.
      if (admit) begin
        if (admit_seq != 4'(m_admits))
          fail($sformatf("admit_seq %0d, expected %0d", admit_seq, m_admits % 16));
        if (m_starting) begin
          m_starting = 0;
          admit_model(m_start_beat);
        end else if (m_held) begin
          if (cycle < m_held_from) fail("held start beat admitted before the padding ended");
          if (!prev_credit_ok) fail("held beat admitted with no spectrum credit");
          if (!prev_slot_ok) fail("held beat admitted with no free store slot");
          m_held = 0;
          n_held_admits++;
          admit_model(m_held_beat);
        end else begin
          fail("admit without a start beat taken or held");
        end
      end else begin
        if (m_starting) fail("start beat accepted without admit in the next cycle");
        m_starting = 0;
        if (m_held && cycle >= m_held_from) begin
          if (prev_credit_ok && prev_slot_ok)
            fail("held start beat not admitted with a slot and credit free");
          n_held_waits++;
          held_run++;
          if (!prev_credit_ok) n_credit_blocked++;
          else if (!prev_slot_ok) n_slot_blocked++;
        end else begin
          held_run = 0;
        end
      end

      if (handshake) begin
        if (sos && m_open) begin
          // Start beat against an open segment: the rest is padded and the
          // start beat is held.
          if (m_held) fail("second start beat taken while one is held");
          exp_short++;
          for (int k = 0; m_open; k++) expect_beat('0, 1, cycle + PAD_LAT + k);
          m_held = 1;
          m_held_beat.data = s_axis_tdata;
          m_held_beat.user = s_axis_tuser;
          m_held_from = expq[$].due;
          cut_cycle = cycle;
        end else if (sos) begin
          if (m_held) fail("start beat taken while one is held");
          if (!credit_ok) fail("admitted with no spectrum credit");
          if (!slot_ok) fail("admitted with no free store slot");
          m_starting = 1;
          m_start_beat.data = s_axis_tdata;
          m_start_beat.user = s_axis_tuser;
        end else if (m_open) begin
          expect_beat(s_axis_tdata, 0, cycle + BEAT_LAT);
        end else begin
          if (m_held) fail("orphan beat taken while a start beat is held");
          if (!credit_ok || !slot_ok) fail("orphan beat taken while no segment could be admitted");
          exp_orphan++;
          n_orphans++;
        end
        void'(src_q.pop_front());
      end

      // Between segments any beat waits only while no segment can be admitted.
      if (s_axis_tvalid && !m_open && !m_held && !m_starting && !handshake) begin
        if (!credit_ok) n_credit_blocked++;
        else if (!slot_ok) n_slot_blocked++;
        if (credit_ok && slot_ok) stall_run++;
        else stall_run = 0;
        if (stall_run > 2) fail("beat held off between segments with a slot and a credit free");
        if (credit_ok && slot_ok) blocked_run = 0;
        else blocked_run++;
      end else begin
        stall_run   = 0;
        blocked_run = 0;
      end

      prev_credit_ok = credit_ok;
      prev_slot_ok   = slot_ok;
      if (spec_release) m_spec_released++;
      if (store_release) m_store_released++;

      // fft_in stream
      if (fft_in_valid) begin
        if (expq.size() == 0) begin
          fail("unexpected fft_in beat");
        end else begin
          e = expq.pop_front();
          if (fft_in_data !== e.data) fail("fft_in data mismatch");
          if (fft_in_first !== e.first) fail($sformatf("fft_in_first %b", fft_in_first));
          if (fft_in_last !== e.last) fail($sformatf("fft_in_last %b", fft_in_last));
          if (cycle != e.due) fail($sformatf("fft_in beat at cycle %0d, due at %0d", cycle, e.due));
          if (e.last) begin
            if (fft_in_desc !== e.desc)
              fail($sformatf("descriptor %h, expected %h", fft_in_desc, e.desc));
            spec_pending++;
            store_q.push_back(e.desc[`BCPR_D_STORE_SLOT]);
          end
          if (e.pad && prev_fft_pad && cycle != prev_fft_cycle + 1)
            fail("padding beats not back to back");
          prev_fft_pad   = e.pad;
          prev_fft_cycle = cycle;
        end
      end else if (fft_in_first || fft_in_last) begin
        fail("first or last without valid");
      end

      // Store read-back
      if (read_pipe[READ_LAT-1].valid && store_rd_data !== read_pipe[READ_LAT-1].data)
        fail("store read data mismatch");
      for (int i = READ_LAT - 1; i > 0; i--) read_pipe[i] = read_pipe[i-1];
      read_pipe[0].valid = store_rd_en;
      if (store_rd_en) begin
        read_pipe[0].data = store_model[store_rd_slot][store_rd_addr];
        n_reads++;
      end
    end
  end

  // CONSUMER DRIVERS
  always @(negedge clk) begin
    spec_release  <= 1'b0;
    store_release <= 1'b0;
    store_rd_en   <= 1'b0;
    if (rst_n && reset_cycles == 0) begin
      if (spec_pending > 0) begin
        if (spec_delay == 0) begin
          spec_release <= 1'b1;
          spec_pending--;
          spec_delay = $urandom_range(spec_delay_min, spec_delay_max);
        end else begin
          spec_delay--;
        end
      end

      case (read_state)
        0:
        if (store_q.size() > 0) begin
          if (store_delay == 0) begin
            read_slot = store_q[0];
            if (full_reads || $urandom_range(1)) begin
              for (int a = 0; a < BEATS; a++) read_addrs.push_back(a);
              read_addrs.shuffle();
            end else begin
              repeat (16) read_addrs.push_back($urandom_range(BEATS - 1));
            end
            read_state = 1;
          end else begin
            store_delay--;
          end
        end
        1:
        if (read_addrs.size() == 0) begin
          read_state = 2;
          read_drain = READ_LAT + 1;
        end else if ($urandom_range(99) < read_pct) begin
          store_rd_en   <= 1'b1;
          store_rd_slot <= 3'(read_slot);
          store_rd_addr <= ADDR_W'(read_addrs.pop_front());
        end
        default:
        if (read_drain == 0) begin
          store_release <= 1'b1;
          void'(store_q.pop_front());
          store_delay = $urandom_range(store_delay_min, store_delay_max);
          read_state  = 0;
        end else begin
          read_drain--;
        end
      endcase
    end
  end

  // TEST SEQUENCE
  // A wait that runs out fails the test and ends it, so a fault cannot hang it.
  task automatic wait_segments(input int count);
    int target;
    int guard;
    target = n_segments + count;
    guard  = 0;
    while (n_segments < target && guard < (count + 2) * 40 * BEATS) begin
      @(posedge clk);
      guard++;
    end
    if (n_segments < target)
      $fatal(
          1,
          "FAIL tb_seg_buf LANES=%0d: %0d of %0d segments admitted",
          LANES,
          count - (target - n_segments),
          count
      );
  endtask

  // Well inside an open segment, away from its admission
  task automatic wait_mid_segment();
    int guard;
    guard = 0;
    while (!(m_open && m_next > 4 && cycle - last_admit_cycle > 12) && guard < 40 * BEATS) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 40 * BEATS)
      $fatal(1, "FAIL tb_seg_buf LANES=%0d: no open segment to reset", LANES);
  endtask

  task automatic drain();
    int guard;
    gap_pct = 100;
    guard   = 0;
    while ((expq.size() != 0 || store_q.size() != 0 || spec_pending != 0 || s_axis_tvalid) &&
           guard < 20 * BEATS) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20 * BEATS) fail("pipeline did not drain");
    repeat (20) @(posedge clk);
  endtask

  // Reset while a segment is being written, well after its admission.
  task automatic reset_mid_segment();
    wait_mid_segment();
    @(negedge clk) rst_n <= 1'b0;
    repeat ($urandom_range(2, 4)) @(negedge clk);
    // A start beat offered in the first cycle after reset waits that cycle
    // out, ready being low, is accepted in the second and admitted in the
    // third.
    source_held = 1;
    src_q.delete();
    src_q.push_back(make_beat(1));
    repeat (BEATS - 1) src_q.push_back(make_beat(0));
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= src_q[0].data;
    s_axis_tuser  <= src_q[0].user;
    rst_n         <= 1'b1;
    #1;
    if (s_axis_tready || admit) fail("start beat taken in the first cycle after reset");
    @(posedge clk);
    #1;
    if (!s_axis_tready || admit) fail("start beat not accepted in the second cycle after reset");
    @(negedge clk);
    source_held = 0;
    @(posedge clk);
    #1;
    if (!admit) fail("start beat not admitted in the third cycle after reset");
    else n_reset_admits++;
    n_resets++;
  endtask

  // One-cycle resets, a single one or two with one high edge between them.
  // The beat offered from the first cycle after the first reset is held until
  // taken: the first cycle after each reset refuses it, the second cycle after
  // the last reset takes it, and a start beat is admitted in the third.
  task automatic short_resets(input int resets, input bit sos, input bit start_on_reset_edge);
    src_beat_t beat;
    source_held = 1;
    @(negedge clk);
    rst_n <= 1'b0;
    if (start_on_reset_edge) begin
      beat = make_beat(1);
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= beat.data;
      s_axis_tuser  <= beat.user;
    end
    beat = make_beat(sos);
    for (int r = 0; r < resets; r++) begin
      @(negedge clk);
      if (r == 0) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beat.data;
        s_axis_tuser  <= beat.user;
      end
      rst_n <= 1'b1;
      #1;
      if (s_axis_tready) fail("ready in the first cycle after a one-cycle reset");
      if (admit) fail("admission in the first cycle after a one-cycle reset");
      if (r + 1 < resets) begin
        @(negedge clk);
        rst_n <= 1'b0;
        #1;
        if (s_axis_tready) n_ready_on_reset_edge++;
      end
    end

    // the model was cleared on the last reset edge
    src_q.delete();
    src_q.push_back(beat);
    if (sos) repeat (BEATS - 1) src_q.push_back(make_beat(0));
    @(negedge clk);
    if (!s_axis_tready) fail("beat not taken in the second cycle after a one-cycle reset");
    if (admit) fail("admission in the second cycle after a one-cycle reset");
    @(negedge clk);
    s_axis_tvalid <= 1'b0;
    if (sos && !admit) fail("start beat not admitted in the third cycle after a one-cycle reset");
    if (!sos && admit) fail("beat without SOS admitted after a one-cycle reset");
    #1 source_held = 0;
    n_short_resets++;
  endtask

  task automatic wait_blocked(input bit held);
    int guard;
    guard = 0;
    while ((held ? held_run : blocked_run) < 4 && guard < 40 * BEATS) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 40 * BEATS)
      $fatal(
          1,
          "FAIL tb_seg_buf LANES=%0d: %s",
          LANES,
          held ? "no held start beat waited for a slot" : "no beat waited between segments"
      );
  endtask

  // Padding of a cut segment, away from the cut and from the last admission
  task automatic wait_mid_padding();
    int guard;
    guard = 0;
    while (!(m_held && cycle >= cut_cycle + 6 && cycle + 2 < m_held_from &&
             cycle - last_admit_cycle > 12) && guard < 40 * BEATS) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 40 * BEATS) $fatal(1, "FAIL tb_seg_buf LANES=%0d: no padding to reset", LANES);
  endtask

  // The reference must reproduce the example of the specification: at P = 32
  // and N_d = 5 a 1,440-symbol window is legal for exactly 12 phases.
  task automatic check_reference();
    int phases;
    phases = 0;
    for (int phi = 0; phi < 32; phi++) begin
      for (int s = 0; s + 1440 <= 2048; s++) begin
        if (window_range(1, 1, 1, 1, s, 1440, phi, 0).legal) begin
          phases++;
          break;
        end
      end
    end
    if (phases != 12) fail($sformatf("reference finds %0d legal phases for the example", phases));
  endtask

  initial begin
    int start_count;
    check_reference();
    clear_model();
    cfg_next = random_cfg();
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;

    // back to back, full segments, fast consumer
    gap_pct = 0;
    short_pct = 0;
    orphan_pct = 0;
    spec_delay_max = 4;
    store_delay_max = 4;
    read_pct = 100;
    full_reads = 1;
    wait_segments(1);
    start_count = admit_cycles.size();
    wait_segments(4);
    for (int i = start_count; i < admit_cycles.size(); i++) begin
      if (admit_cycles[i] - admit_cycles[i-1] != BEATS)
        fail($sformatf(
             "admissions %0d cycles apart with no gaps", admit_cycles[i] - admit_cycles[i-1]));
    end

    // gaps, short segments and orphans
    gap_pct = 20;
    short_pct = 25;
    orphan_pct = 15;
    cfg_change_pct = 20;
    full_reads = 0;
    read_pct = 70;
    wait_segments(`TB_SEGMENTS);

    // slow spectrum release: admission waits for credits
    spec_delay_min = 2 * BEATS;
    spec_delay_max = 3 * BEATS;
    store_delay_max = 4;
    gap_pct = 5;
    wait_segments(6);

    // slow store reader: admission waits for slots
    spec_delay_min = 0;
    spec_delay_max = 2;
    store_delay_min = 2 * BEATS;
    store_delay_max = 4 * BEATS;
    read_pct = 30;
    full_reads = 1;
    wait_segments(8);
    full_reads = 0;

    // reset in mid-segment, twice
    store_delay_min = 0;
    spec_delay_max = 16;
    store_delay_max = 16;
    read_pct = 80;
    gap_pct = 10;
    reset_mid_segment();
    wait_segments(3);
    reset_mid_segment();
    wait_segments(`TB_SEGMENTS / 2);

    // one-cycle reset in mid-segment, with a start beat on the reset edge
    wait_mid_segment();
    short_resets(1, 1, 1);
    wait_segments(2);

    // one-cycle reset while a beat waits between segments for a slot or credit,
    // then a beat without SOS
    gap_pct = 0;
    short_pct = 0;
    orphan_pct = 0;
    store_delay_min = 2 * BEATS;
    store_delay_max = 4 * BEATS;
    wait_blocked(0);
    short_resets(1, 0, 0);
    wait_segments(1);

    // one-cycle reset while a held start beat waits for a store slot
    short_pct = 60;
    wait_blocked(1);
    short_resets(1, 1, 0);
    store_delay_min = 0;
    store_delay_max = 16;
    wait_segments(2);

    // one-cycle reset while a cut segment is padded
    wait_mid_padding();
    short_resets(1, 1, 0);
    short_pct = 0;
    wait_segments(2);

    // two one-cycle resets back to back in mid-segment
    gap_pct = 10;
    wait_mid_segment();
    short_resets(2, 1, 1);
    wait_segments(2);

    drain();
    compare_events("end");

    $display("segments %0d aborted %0d illegal %0d s2 %0d s1-only %0d orphans %0d", n_segments,
             n_aborted, n_illegal_seen, n_s2_runs, n_s1_only, n_orphans);
    $display("credit-blocked cycles %0d slot-blocked cycles %0d reads %0d resets %0d",
             n_credit_blocked, n_slot_blocked, n_reads, n_resets);
    $display("held start beats admitted %0d, cycles a held beat waited for a slot or credit %0d",
             n_held_admits, n_held_waits);
    $display("one-cycle resets %0d, ready shown on the second of two back-to-back resets %0d",
             n_short_resets, n_ready_on_reset_edge);
    if (n_aborted == 0 || n_illegal_seen == 0 || n_s2_runs == 0 || n_s1_only == 0 ||
        n_orphans == 0 || n_credit_blocked == 0 || n_slot_blocked == 0 || n_reads == 0 ||
        n_held_admits == 0 ||
        n_reset_admits != 2 || n_short_resets != 5)
      fail("a case was not covered");
    if (errors == 0) $display("PASS tb_seg_buf LANES=%0d", LANES);
    else $fatal(1, "FAIL tb_seg_buf LANES=%0d: %0d errors", LANES, errors);
    $finish;
  end

endmodule
