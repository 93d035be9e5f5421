// Framing and credit test of bceq_in and bceq_out with a fixed-latency datapath in between
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module tb_bceq_frame;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam int LANES = `TB_LANES;
  localparam int BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam int IN_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam int OUT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam int DEPTH = `BCEQ_OUT_SYMBOLS / LANES;
  localparam int CREDIT_W = $clog2(DEPTH + 1);
  localparam int DATAPATH_LAT = 150;  // fft_in last beat to the window's first beat
  localparam int ERROR_LIMIT = 40;

  // DUT
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     s_axis_tvalid = 1'b0;
  logic                     s_axis_tready;
  logic [         IN_W-1:0] s_axis_tdata = '0;
  logic [`BCEQ_TUSER_W-1:0] s_axis_tuser = '0;
  logic                     admit;
  logic [ `BCEQ_CTRL_W-1:0] adm_ctrl = '0;
  logic [`BCEQ_START_W-1:0] adm_start = 10'd68;
  logic [  `BCEQ_LEN_W-1:0] adm_len = 11'd888;
  logic                     adm_bank = 1'b0;
  logic                     adm_bank_valid = 1'b0;
  logic [`BCEQ_GUARD_W-1:0] adm_guard = '0;
  logic                     adm_load = 1'b0;
  logic                     ev_aborted;
  logic                     ev_orphan;
  logic                     ev_illegal;
  logic                     ev_bank_invalid;
  logic [     CREDIT_W-1:0] credit_avail;
  logic                     credit_take;
  logic [  `BCEQ_LEN_W-1:0] credit_beats;
  logic                     fft_in_valid;
  logic [         IN_W-1:0] fft_in_data;
  logic                     fft_in_last;
  logic [ `BCEQ_DESC_W-1:0] fft_in_desc;
  logic                     out_in_valid = 1'b0;
  logic [        OUT_W-1:0] out_in_data = '0;
  logic                     out_in_last = 1'b0;
  logic                     seg_out;
  logic                     m_axis_tvalid;
  logic                     m_axis_tready = 1'b0;
  logic [        OUT_W-1:0] m_axis_tdata;
  logic                     m_axis_tlast;

  always #1 clk = ~clk;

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
      .adm_len_max    (adm_len),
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

  bceq_out #(
      .LANES   (LANES),
      .CREDIT_W(CREDIT_W)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_in_valid (out_in_valid),
      .out_in_data  (out_in_data),
      .out_in_last  (out_in_last),
      .credit_avail (credit_avail),
      .credit_take  (credit_take),
      .credit_beats (credit_beats),
      .seg_out      (seg_out),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= ERROR_LIMIT) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_bceq_frame LANES=%0d: stopped at %0d errors", LANES, errors);
    end
  endtask

  // MODES SEEN BY ADMISSIONS
  // Each admission takes the next entry, drawn at random, and the descriptor it
  // should produce is worked out here from the specification's rules.
  typedef struct {
    logic [`BCEQ_CTRL_W-1:0] ctrl;
    int                      start;
    int                      len;
    bit                      bank;
    bit                      bank_valid;
    int                      guard;
    bit                      load;
  } modes_t;

  bit random_modes = 1'b0;

  function automatic modes_t draw_modes();
    modes_t m;
    int span;
    m.ctrl = `BCEQ_CTRL_W'($urandom());
    m.len  = LANES * $urandom_range(1, 1024 / LANES);
    if ($urandom_range(0, 7) == 0) m.len = 1024;
    if ($urandom_range(0, 7) == 0) m.len = (LANES == 1) ? 4 : LANES;
    if (m.len < 4) m.len = 4;
    span = 1022 - m.len;
    m.start = $urandom_range(3, (span < 3) ? 3 : span);
    if (m.start + m.len > 1022) m.start = 1022 - m.len;
    m.guard = $urandom_range(0, 3) == 0 ? $urandom_range(0, 1023) : $urandom_range(0, 160);
    // the guard on either side of each legality edge
    if ($urandom_range(0, 2) == 0) begin
      automatic int head = 2 * m.start - 5;
      automatic int tail = 2047 - (2 * (m.start + m.len - 1) + 5);
      m.guard = ($urandom_range(0, 1) ? head : tail) + $urandom_range(0, 1);
      if (m.guard > 1023) m.guard = 1023;
      if (m.guard < 0) m.guard = 0;
    end
    m.bank = $urandom_range(0, 1);
    m.bank_valid = $urandom_range(0, 3) != 0;
    m.load = $urandom_range(0, 3) == 0;
    return m;
  endfunction

  function automatic modes_t default_modes();
    modes_t m;
    m.ctrl = '0;
    m.start = `BCEQ_RESET_START;
    m.len = `BCEQ_RESET_LEN;
    m.bank = 1'b0;
    m.bank_valid = 1'b0;
    m.guard = 0;
    m.load = 1'b0;
    return m;
  endfunction

  modes_t next_modes;

  task automatic present(input modes_t m);
    adm_ctrl       <= m.ctrl;
    adm_start      <= m.start;
    adm_len        <= m.len;
    adm_bank       <= m.bank;
    adm_bank_valid <= m.bank_valid;
    adm_guard      <= m.guard;
    adm_load       <= m.load;
  endtask

  function automatic logic [`BCEQ_DESC_W-1:0] expected_desc(input modes_t m, input int seq);
    logic [`BCEQ_DESC_W-1:0] d;
    bit legal;
    legal = (2 * m.start - 5 >= m.guard) && (2 * (m.start + m.len - 1) + 5 <= 2047 - m.guard);
    d = '0;
    d[`BCEQ_D_SEQ] = seq % 256;
    d[`BCEQ_D_BANK] = m.bank;
    d[`BCEQ_D_BANK_VALID] = m.bank_valid;
    d[`BCEQ_D_CD_EN] = m.ctrl[`BCEQ_CTRL_CD_EN];
    d[`BCEQ_D_EQ_EN] = m.ctrl[`BCEQ_CTRL_EQ_EN];
    d[`BCEQ_D_RDE] = m.ctrl[`BCEQ_CTRL_RDE];
    d[`BCEQ_D_FREEZE] = m.ctrl[`BCEQ_CTRL_FREEZE];
    d[`BCEQ_D_STEP_CMA] = m.ctrl[`BCEQ_CTRL_STEP_CMA];
    d[`BCEQ_D_STEP_RDE] = m.ctrl[`BCEQ_CTRL_STEP_RDE];
    d[`BCEQ_D_START] = m.start;
    d[`BCEQ_D_LEN] = m.len;
    d[`BCEQ_D_LOAD_TAPS] = m.load;
    d[`BCEQ_D_ILLEGAL] = !legal;
    return d;
  endfunction

  // ADMISSIONS
  // The modes change right after each admission, as a commit would apply at
  // the next one.
  logic [`BCEQ_DESC_W-1:0] desc_q[$];
  int admissions = 0;
  int last_admit_cycle = -1;
  int admit_gaps[$];
  int illegal_expected = 0;
  int bank_invalid_expected = 0;

  // OUTPUT CREDIT MODEL
  int credits = DEPTH;
  int admit_need;

  always @(posedge clk) begin
    if (!rst_n) begin
      admissions <= 0;
      last_admit_cycle <= -1;
    end else if (admit) begin
      automatic logic [`BCEQ_DESC_W-1:0] d = expected_desc(next_modes, admissions);
      desc_q.push_back(d);
      if (d[`BCEQ_D_ILLEGAL]) illegal_expected++;
      if (!next_modes.bank_valid) bank_invalid_expected++;
      if (last_admit_cycle >= 0) admit_gaps.push_back(cycle - last_admit_cycle);
      last_admit_cycle <= cycle;
      admissions <= admissions + 1;
      admit_need = next_modes.len / LANES;
      if (credit_avail < admit_need)
        fail($sformatf("admission needs %0d beats with %0d credits", admit_need, credit_avail));
      if (!credit_take || credit_beats != admit_need) fail("credit not taken at the admission");
      if (random_modes) next_modes = draw_modes();
      present(next_modes);
    end else if (credit_take) begin
      fail("credit taken without an admission");
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credits = DEPTH;
    end else begin
      if (credit_avail != credits)
        fail($sformatf("credit_avail %0d, model %0d", credit_avail, credits));
      if (credit_take) credits -= credit_beats;
      if (m_axis_tvalid && m_axis_tready) credits++;
    end
  end

  // FRAMING MODEL AND READY RULES
  // Accepted beats make the expected fft_in segments: a start beat opens one,
  // a start beat inside an open one cuts it and zero beats fill the rest, and
  // a beat without a start outside a segment is an orphan. Between segments
  // the port is ready exactly when the credits of the cycle before cover the
  // next window, and a start beat taken there is admitted in the next cycle.
  typedef logic [IN_W-1:0] beat_data_t;

  beat_data_t beat_q[$];  // expected fft_in beats, in order
  bit aborted_q[$];  // per finished segment
  int building = 0;  // beats of the open segment so far
  bit model_open = 1'b0;
  bit model_hold = 1'b0;  // a cutting start beat waits
  int orphans_expected = 0;
  int cuts_expected = 0;
  bit prev_idle = 1'b0;
  bit prev_direct_start = 1'b0;
  int prev_credits = DEPTH;
  int prev_need = 0;
  int ready_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_open = 1'b0;
      model_hold = 1'b0;
      prev_idle = 1'b0;
      prev_direct_start = 1'b0;
      building = 0;
    end else begin
      if (prev_idle) begin
        ready_checks++;
        if (s_axis_tready != (prev_credits >= prev_need))
          fail($sformatf(
               "ready %0b between segments with %0d credits for %0d beats",
               s_axis_tready,
               prev_credits,
               prev_need
               ));
      end
      if (model_hold && !admit && s_axis_tready) fail("ready while a start beat is held");
      if (prev_direct_start && !admit) fail("start beat not admitted in the next cycle");
      if (!prev_direct_start && !model_hold && admit) fail("admission without a start beat");
      if (admit) model_hold = 1'b0;

      prev_direct_start = 1'b0;
      if (s_axis_tvalid && s_axis_tready) begin
        if (s_axis_tuser[`BCEQ_TU_SOS]) begin
          if (model_open) begin
            while (building < BEATS) begin
              beat_q.push_back('0);
              building++;
            end
            aborted_q.push_back(1'b1);
            cuts_expected++;
            model_hold = 1'b1;
          end else begin
            prev_direct_start = 1'b1;
          end
          beat_q.push_back(s_axis_tdata);
          building   = 1;
          model_open = 1'b1;
        end else if (model_open) begin
          beat_q.push_back(s_axis_tdata);
          building++;
        end else begin
          orphans_expected++;
        end
        if (model_open && building == BEATS) begin
          aborted_q.push_back(1'b0);
          building   = 0;
          model_open = 1'b0;
        end
      end
      prev_idle = !model_open && !model_hold;
      prev_credits = credit_avail;
      prev_need = adm_len / LANES;
    end
  end

  // FFT_IN MONITOR
  logic [`BCEQ_DESC_W-1:0] seen_desc;
  int seen_beats = 0;
  bit in_segment = 1'b0;
  int segments_seen = 0;

  typedef struct {
    int due;
    int seq;
    int beats;
  } window_t;
  window_t window_plan[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_segment = 1'b0;
    end else if (fft_in_valid) begin
      if (!in_segment) begin
        if (desc_q.size() == 0) fail("fft_in segment without an admission");
        else seen_desc = desc_q.pop_front();
        in_segment = 1'b1;
        seen_beats = 0;
      end
      begin
        if (beat_q.size() == 0) fail("fft_in beat with none expected");
        else if (fft_in_data !== beat_q.pop_front())
          fail($sformatf("fft_in segment %0d beat %0d data", segments_seen, seen_beats));
        if ((fft_in_desc & ~(`BCEQ_DESC_W'(1) << `BCEQ_D_ABORTED)) !==
            (seen_desc & ~(`BCEQ_DESC_W'(1) << `BCEQ_D_ABORTED)))
          fail($sformatf(
               "fft_in segment %0d beat %0d descriptor %h, expected %h",
               segments_seen,
               seen_beats,
               fft_in_desc,
               seen_desc
               ));
        if (fft_in_last != (seen_beats == BEATS - 1))
          fail($sformatf("fft_in last flag on beat %0d", seen_beats));
        seen_beats++;
        if (fft_in_last) begin
          automatic bit aborted = (aborted_q.size() != 0) ? aborted_q.pop_front() : 1'b0;
          if (fft_in_desc[`BCEQ_D_ABORTED] !== aborted)
            fail($sformatf(
                 "segment %0d ABORTED %0b, expected %0b",
                 segments_seen,
                 fft_in_desc[`BCEQ_D_ABORTED],
                 aborted
                 ));
          window_plan.push_back('{cycle + DATAPATH_LAT, seen_desc[`BCEQ_D_SEQ],
                                seen_desc[`BCEQ_D_LEN] / LANES});
          in_segment = 1'b0;
          segments_seen++;
        end
      end
    end
  end

  // DATAPATH STAND-IN
  // Every window leaves at a fixed latency without stalls, as the real
  // equalizer does. Its beats are labelled with the sequence number.
  function automatic logic [OUT_W-1:0] window_beat(input int seq, input int index);
    logic [OUT_W-1:0] v;
    for (int word = 0; word < (OUT_W + 31) / 32; word++) begin
      automatic int lo = word * 32;
      automatic logic [31:0] w = {seq[7:0], index[11:0], word[11:0]} ^ 32'h5A3C_96E1;
      for (int bit_index = 0; bit_index < 32; bit_index++)
      if (lo + bit_index < OUT_W) v[lo+bit_index] = w[bit_index];
    end
    return v;
  endfunction

  typedef struct {
    logic [OUT_W-1:0] data;
    bit last;
  } out_beat_t;
  out_beat_t out_q[$];
  int windows_expected = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        window_plan.delete();
        out_in_valid <= 1'b0;
      end else if (window_plan.size() != 0 && cycle >= window_plan[0].due) begin
        automatic window_t w = window_plan.pop_front();
        for (int b = 0; b < w.beats; b++) begin
          automatic logic [OUT_W-1:0] v = window_beat(w.seq, b);
          out_in_valid <= 1'b1;
          out_in_data  <= v;
          out_in_last  <= (b == w.beats - 1);
          out_q.push_back('{v, b == w.beats - 1});
          @(posedge clk);
        end
        windows_expected++;
        out_in_valid <= 1'b0;
        out_in_last  <= 1'b0;
      end
    end
  end

  // SINK
  int stall_pct = 0;
  bit sink_stop = 1'b0;
  int windows_left = 0;
  int seg_out_count = 0;

  always @(negedge clk) m_axis_tready <= !sink_stop && ($urandom_range(0, 99) >= stall_pct);

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (out_q.size() == 0) begin
        fail("m_axis beat with none expected");
      end else begin
        automatic out_beat_t e = out_q.pop_front();
        if (m_axis_tdata !== e.data) fail("m_axis data");
        if (m_axis_tlast !== e.last) fail("m_axis tlast");
        if (e.last) windows_left++;
      end
    end
    if (rst_n && seg_out) seg_out_count++;
  end

  // EVENT COUNTS
  int aborted_seen = 0;
  int orphan_seen = 0;
  int illegal_seen = 0;
  int bank_invalid_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      aborted_seen += ev_aborted;
      orphan_seen += ev_orphan;
      illegal_seen += ev_illegal;
      bank_invalid_seen += ev_bank_invalid;
    end
  end

  // SOURCE
  int gap_pct = 0;

  function automatic beat_data_t random_beat();
    beat_data_t v;
    for (int i = 0; i < IN_W; i += 32) v[i+:32] = $urandom();
    return v;
  endfunction

  task automatic send_beat(input bit sos);
    while ($urandom_range(
        0, 99
    ) < gap_pct) begin
      s_axis_tvalid <= 1'b0;
      @(posedge clk);
    end
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= random_beat();
    s_axis_tuser  <= sos;
    @(posedge clk);
    while (!s_axis_tready) @(posedge clk);
    s_axis_tvalid <= 1'b0;
    s_axis_tdata  <= 'x;
    s_axis_tuser  <= 'x;
  endtask

  task automatic send_segment(input int length);
    send_beat(1'b1);
    for (int b = 1; b < length; b++) send_beat(1'b0);
  endtask

  task automatic wait_drained();
    int quiet;
    quiet = 0;
    while (quiet < 4 * BEATS + DATAPATH_LAT) begin
      @(posedge clk);
      if (fft_in_valid || out_in_valid || m_axis_tvalid || admit) quiet = 0;
      else quiet++;
    end
  endtask

  // SEQUENCE
  initial begin
    int first_admissions;

    next_modes = default_modes();
    present(next_modes);
    repeat (4) @(posedge clk);

    // reset release: ready low in the first cycle after reset, high in the second
    rst_n <= 1'b1;
    @(posedge clk);
    if (s_axis_tready !== 1'b0) fail("ready in the first cycle after reset");
    @(posedge clk);
    if (s_axis_tready !== 1'b1) fail("not ready in the second cycle after reset");

    // back to back with the sink ready, default window
    $display("phase: back to back");
    for (int n = 0; n < 8; n++) send_segment(BEATS);
    wait_drained();
    foreach (admit_gaps[i])
    if (admit_gaps[i] != BEATS) fail($sformatf("admissions %0d cycles apart", admit_gaps[i]));
    if (admit_gaps.size() != 7) fail($sformatf("%0d admission gaps", admit_gaps.size()));

    // cut segments, orphans and gaps
    $display("phase: cuts and orphans");
    gap_pct = 20;
    send_segment(BEATS);
    send_segment(BEATS / 3);  // cut by the next start beat
    send_segment(BEATS);
    send_beat(1'b0);  // orphans
    send_beat(1'b0);
    send_segment(1);  // cut right after its start beat
    send_segment(BEATS - 1);
    send_segment(BEATS);
    send_beat(1'b0);
    gap_pct = 0;
    wait_drained();

    // credit stall: the sink stops while segments keep coming
    $display("phase: credit stall");
    sink_stop = 1'b1;
    first_admissions = admissions;
    fork
      begin
        for (int n = 0; n < 10; n++) send_segment(BEATS);
      end
      begin
        repeat (12 * BEATS + 2 * DATAPATH_LAT) @(posedge clk);
        if (admissions - first_admissions != DEPTH / (`BCEQ_RESET_LEN / LANES))
          fail($sformatf("%0d admissions with the sink stopped", admissions - first_admissions));
        if (!m_axis_tvalid) fail("m_axis idle with windows waiting");
        sink_stop = 1'b0;
      end
    join
    wait_drained();

    // random modes, windows, cuts, orphans, gaps and sink stalls
    $display("phase: random traffic");
    random_modes = 1'b1;
    next_modes   = draw_modes();
    present(next_modes);
    // as a commit would, the new window reaches the credit check first
    repeat (2) @(posedge clk);
    stall_pct = 30;
    for (int n = 0; n < 40; n++) begin
      automatic int kind = $urandom_range(0, 9);
      gap_pct = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 40) : 0;
      if (n % 10 == 5) begin
        sink_stop = 1'b1;
      end else if (n % 10 == 8) begin
        sink_stop = 1'b0;
      end
      if (kind == 0) send_segment($urandom_range(1, BEATS - 1));
      else if (kind == 1) repeat ($urandom_range(1, 5)) send_beat(1'b0);
      else send_segment(BEATS);
    end
    sink_stop = 1'b0;
    gap_pct   = 0;
    send_segment(BEATS);
    wait_drained();

    // SUMMARY
    if (beat_q.size() != 0 || desc_q.size() != 0)
      fail($sformatf("%0d beats and %0d descriptors never left", beat_q.size(), desc_q.size()));
    if (out_q.size() != 0) fail($sformatf("%0d output beats never left", out_q.size()));
    if (credits != DEPTH) fail($sformatf("%0d credits at the end", credits));
    if (segments_seen != admissions)
      fail($sformatf("%0d segments for %0d admissions", segments_seen, admissions));
    if (windows_left != windows_expected || seg_out_count != windows_left)
      fail($sformatf(
           "windows: %0d sent, %0d left, %0d seg_out", windows_expected, windows_left, seg_out_count
           ));
    if (aborted_seen != cuts_expected)
      fail($sformatf("%0d aborted events for %0d cuts", aborted_seen, cuts_expected));
    if (orphan_seen != orphans_expected)
      fail($sformatf("%0d orphan events for %0d orphans", orphan_seen, orphans_expected));
    if (illegal_seen != illegal_expected)
      fail($sformatf("%0d illegal events, %0d expected", illegal_seen, illegal_expected));
    if (bank_invalid_seen != bank_invalid_expected)
      fail($sformatf(
           "%0d bank invalid events, %0d expected", bank_invalid_seen, bank_invalid_expected));
    $display("LANES %0d: %0d segments, %0d cuts, %0d orphans, %0d illegal, %0d ready checks", LANES,
             segments_seen, cuts_expected, orphans_expected, illegal_expected, ready_checks);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #(2 * 400 * BEATS * 4);
    fail("timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
