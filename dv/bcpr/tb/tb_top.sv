// Top-level testbench: runs one case directory, or a list of them, against bcpr_top
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

`ifndef TB_LANES
`define TB_LANES 4
`endif

module tb_top;

  parameter integer LANES = `TB_LANES;

  localparam integer IN_BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer OUT_BEAT_W = LANES * 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer SEG_BEATS = `BCPR_NFFT / LANES;
  localparam integer LATENCY_LIMIT = 1600;
  localparam integer DRAIN_CYCLES = 3000;
  localparam integer REPORT_LIMIT = 20;
  localparam integer CAPTURE_INT_WORDS = 4096;
  localparam integer CAPTURE_EST_WORDS = 1024;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.125 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  logic [       IN_BEAT_W-1:0] s_axis_tdata;
  logic [   `BCPR_TUSER_W-1:0] s_axis_tuser;
  logic                        m_axis_tvalid;
  logic                        m_axis_tready;
  logic [      OUT_BEAT_W-1:0] m_axis_tdata;
  logic [         LANES*8-1:0] m_axis_tuser;
  logic                        m_axis_tlast;
  logic                        s_apb_psel;
  logic                        s_apb_penable;
  logic                        s_apb_pwrite;
  logic [`BCPR_APB_ADDR_W-1:0] s_apb_paddr;
  logic [                31:0] s_apb_pwdata;
  logic [                 3:0] s_apb_pstrb;
  logic [                 2:0] s_apb_pprot;
  logic [                31:0] s_apb_prdata;
  logic                        s_apb_pready;
  logic                        s_apb_pslverr;
  logic                        irq;

  bcpr_top #(
      .LANES(LANES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // BUS-FUNCTIONAL MODELS
  bcpr_tb_axis_source #(
      .LANES(LANES)
  ) u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tuser (s_axis_tuser)
  );

  tb_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tready(m_axis_tready)
  );

  tb_apb_master #(
      .ADDR_W     (`BCPR_APB_ADDR_W),
      .RANDOM_PROT(1'b1)
  ) u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  bcpr_tb_scoreboard #(
      .LANES(LANES)
  ) u_scoreboard (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

  // RESULTS OF THE CONTROL THREAD AND MEASUREMENTS
  int n_pass;
  int n_fail;
  string case_name;
  string case_dir;
  longint case_start;
  longint timeout_cycles;
  int check_latency;
  int check_throughput;
  int checker_base;
  int cases_run;
  int cases_failed;
  int total_pass;
  int total_fail;

  task automatic fail(input string message);
    n_fail++;
    if (n_fail <= REPORT_LIMIT) $display("[%0t] FAIL: %s", $time, message);
  endtask

  task automatic check(input bit ok, input string message);
    if (ok) n_pass++;
    else fail(message);
  endtask

  // APB COMMANDS
  task automatic apb_write(input logic [31:0] addr, input logic [31:0] data, input bit want_err,
                           input logic [3:0] strb);
    bit err;
    u_apb.write(addr[`BCPR_APB_ADDR_W-1:0], data, strb, err);
    check(
        err == want_err, $sformatf(
        "apb_write %05h %08h strobes %h: PSLVERR %0d, expected %0d", addr, data, strb, err, want_err
        ));
  endtask

  task automatic apb_read(input logic [31:0] addr, input logic [31:0] data, input logic [31:0] mask,
                          input bit want_err);
    bit err;
    logic [31:0] value;
    u_apb.read(addr[`BCPR_APB_ADDR_W-1:0], value, err);
    check(err == want_err, $sformatf("apb_read %05h: PSLVERR %0d, expected %0d", addr, err, want_err
          ));
    if (!want_err) begin
      check((value & mask) === (data & mask), $sformatf(
            "apb_read %05h: %08h under mask %08h, expected %08h", addr, value, mask, data & mask));
    end
  endtask

  task automatic check_events(input logic [31:0] mask);
    bit err;
    logic [31:0] value;
    u_apb.read(`BCPR_REG_EVENTS, value, err);
    check(!err && value === mask, $sformatf(
          "EVENTS %08h (PSLVERR %0d), expected %08h", value, err, mask));
    u_apb.write(`BCPR_REG_EVENTS, mask, 4'hf, err);
    check(!err, "EVENTS clear write ended with PSLVERR");
  endtask

  // Lines that are all x stand for words the read may return at any value
  task automatic capture_compare(input string path, input logic [19:0] base, input int words);
    int fd;
    int index;
    int mismatches;
    string line;
    logic [31:0] want;
    logic [31:0] value;
    bit err;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    index = 0;
    mismatches = 0;
    while ($fgets(
        line, fd
    ) != 0 && index < words) begin
      if (line.len() < 8) continue;
      u_apb.read(base + 20'(4 * index), value, err);
      if (line.getc(0) == "x" || line.getc(0) == "X") begin
        check(!err, $sformatf("capture read %05h ended with PSLVERR", base + 4 * index));
      end else begin
        void'($sscanf(line, "%h", want));
        if (err || value !== want) begin
          mismatches++;
          if (mismatches <= 8)
            $display(
                "[%0t] capture word %05h: read %08h (PSLVERR %0d), expected %08h",
                $time,
                base + 4 * index,
                value,
                err,
                want
            );
        end
      end
      index++;
    end
    $fclose(fd);
    check(index == words, $sformatf("%s has %0d words, expected %0d", path, index, words));
    check(mismatches == 0, $sformatf("%0d capture words differ from %s", mismatches, path));
  endtask

  // RESET RELEASE
  // first_high_cycle is the cycle of the first edge that samples rst_n high
  // after a reset, and ready_after_reset holds s_axis_tready as sampled at
  // that edge and the ones after it.
  localparam integer READY_HISTORY = 64;
  longint first_high_cycle = -1;
  bit rst_n_sampled = 1'b0;
  int edges_since_release = READY_HISTORY;
  bit ready_after_reset[READY_HISTORY];

  always @(posedge clk) begin
    if (rst_n && !rst_n_sampled) begin
      first_high_cycle = cycle;
      edges_since_release = 0;
    end
    if (rst_n && edges_since_release < READY_HISTORY) begin
      ready_after_reset[edges_since_release] = (s_axis_tready === 1'b1);
      edges_since_release++;
    end
    rst_n_sampled = rst_n;
  end

  // s_axis_tready low at the first edges with rst_n high
  task automatic check_ready_low(input int edges, input int line_number);
    if (edges > READY_HISTORY)
      $fatal(1, "scenario line %0d: at most %0d edges", line_number, READY_HISTORY);
    while (edges_since_release < edges) @(posedge clk);
    for (int k = 0; k < edges; k++) begin
      check(!ready_after_reset[k], $sformatf(
            "scenario line %0d: s_axis_tready high at edge %0d after the reset release",
            line_number,
            k
            ));
    end
  endtask

  // The start beat of segment idx is taken at edge offset after the release
  task automatic check_accept(input int idx, input int offset, input int line_number);
    while (u_source.sos_accept_cycle[idx] < 0) @(posedge clk);
    check(u_source.sos_accept_cycle[idx] - first_high_cycle == offset, $sformatf(
          "scenario line %0d: start beat of segment %0d taken at edge %0d after the release, expected %0d",
          line_number,
          idx,
          u_source.sos_accept_cycle[idx] - first_high_cycle,
          offset
          ));
  endtask

  // An APB access met by a reset: the reset starts at the edge that ends
  // the first after cycles of the access (0 puts it on the setup phase). The
  // master holds the access through the reset and ends it at the release.
  task automatic apb_reset(input bit write, input logic [31:0] addr, input logic [31:0] data,
                           input int after, input int cycles, input int line_number);
    bit done;
    u_apb.start_held(write, addr[`BCPR_APB_ADDR_W-1:0], data, after, done);
    check(!done, $sformatf(
          "scenario line %0d: APB access to %05h ended before the reset", line_number, addr));
    $display("[%0t] scenario line %0d: reset for %0d cycles during an APB access to %05h", $time,
             line_number, cycles, addr);
    u_source.flush();
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (s_apb_pready === 1'b1) done = 1'b1;
      @(posedge clk);
    end
    check(!done, $sformatf(
          "scenario line %0d: APB access to %05h completed in reset", line_number, addr));
    u_apb.abandon();
    rst_n <= 1'b1;
  endtask

  // COVER POINTS OF THE RESET AND STROBE SCENARIOS
  c_reset_output_stalled :
  cover property (@(posedge clk) rst_n && m_axis_tvalid && !m_axis_tready ##1 !rst_n);
  c_reset_apb_setup :
  cover property (@(posedge clk) !rst_n && s_apb_psel && !s_apb_penable);
  c_reset_apb_wait :
  cover property (@(posedge clk) rst_n && s_apb_psel && s_apb_penable && !s_apb_pready ##1 !rst_n &&
      s_apb_psel && s_apb_penable);
  c_apb_partial_strobe :
  cover property (@(posedge clk) rst_n && s_apb_psel && s_apb_penable && s_apb_pready &&
      s_apb_pwrite && s_apb_pstrb != 4'hf && s_apb_pslverr);

  // SCENARIO RUNNER
  // Lines are split into words by hand because a short scan ends at end of
  // input with a count of -1 in some simulators.
  function automatic void split(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte character;
      character = line.getc(i);
      if (character == "#") break;
      if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, line.substr(i, i)};
      end
    end
    if (word != "") words.push_back(word);
  endfunction

  function automatic logic [31:0] hex(input string word);
    logic [31:0] value;
    if ($sscanf(word, "%h", value) != 1) $fatal(1, "not a hex number: %s", word);
    return value;
  endfunction

  function automatic int dec(input string word);
    int value;
    if ($sscanf(word, "%d", value) != 1) $fatal(1, "not a decimal number: %s", word);
    return value;
  endfunction

  task automatic run_scenario(input string path);
    int fd;
    int line_number;
    string raw;
    string words[$];
    string command;
    int idx;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    line_number = 0;
    while ($fgets(
        raw, fd
    ) != 0) begin
      line_number++;
      split(raw, words);
      if (words.size() == 0) continue;
      command = words[0];

      if (command == "apb_write" && (words.size() == 4 || words.size() == 5)) begin
        apb_write(hex(words[1]), hex(words[2]), hex(words[3]) != 0, words.size() == 5 ? hex(words[4]
                  ) : 4'hf);
      end else if (command == "apb_read" && words.size() == 5) begin
        apb_read(hex(words[1]), hex(words[2]), hex(words[3]), hex(words[4]) != 0);
      end else if (command == "send" && words.size() == 5) begin
        idx = dec(words[1]);
        u_source.push_segment(idx, dec(words[2]), dec(words[3]), dec(words[4]));
        u_scoreboard.note_send(idx);
      end else if (command == "orphan" && words.size() == 2) begin
        u_source.push_orphan(dec(words[1]));
      end else if (command == "wait_sent" && words.size() == 3) begin
        idx = dec(words[1]);
        while (u_source.sent_symbols[idx] < dec(words[2])) @(posedge clk);
      end else if (command == "wait_done" && words.size() == 1) begin
        while (u_source.busy() || !u_scoreboard.all_received()) @(posedge clk);
      end else if (command == "cycles" && words.size() == 2) begin
        repeat (dec(words[1])) @(posedge clk);
      end else if (command == "reset" && words.size() == 2 && dec(words[1]) > 0) begin
        $display("[%0t] scenario line %0d: reset for %0d cycles", $time, line_number, dec(words[1]
                 ));
        u_source.flush();
        rst_n <= 1'b0;
        repeat (dec(words[1])) @(posedge clk);
        rst_n <= 1'b1;
      end else if (command == "check_events" && words.size() == 2) begin
        check_events(hex(words[1]));
      end else if (command == "capture_check" && words.size() == 1) begin
        capture_compare({case_dir, "/capture_int.hex"}, `BCPR_CAP_INT_BASE, CAPTURE_INT_WORDS);
        capture_compare({case_dir, "/capture_est.hex"}, `BCPR_CAP_EST_BASE, CAPTURE_EST_WORDS);
      end else if (command == "irq_check" && words.size() == 2) begin
        // the level is sampled two edges after the preceding command
        repeat (2) @(posedge clk);
        check(irq === dec(words[1]) % 2, $sformatf(
              "scenario line %0d: irq %b, expected %s", line_number, irq, words[1]));
      end else if (command == "sink_hold" && words.size() == 2) begin
        u_sink.hold_low = dec(words[1]) != 0;
      end else if (command == "wait_out_valid" && words.size() == 1) begin
        while (m_axis_tvalid !== 1'b1) @(posedge clk);
      end else if (command == "wait_offered" && words.size() == 2) begin
        idx = dec(words[1]);
        while (!u_source.offering_start(idx)) @(posedge clk);
      end else if (command == "check_ready_low" && words.size() == 2) begin
        check_ready_low(dec(words[1]), line_number);
      end else if (command == "check_accept" && words.size() == 3) begin
        check_accept(dec(words[1]), dec(words[2]), line_number);
      end else if (command == "apb_reset" && words.size() == 6) begin
        apb_reset(dec(words[1]) != 0, hex(words[2]), hex(words[3]), dec(words[4]), dec(words[5]),
                  line_number);
      end else begin
        $fatal(1, "scenario line %0d not understood: %s", line_number, raw);
      end
    end
    $fclose(fd);
  endtask

  // TARGET MEASUREMENTS
  task automatic measure_targets();
    longint worst_latency;
    longint best_latency;
    int latency_samples;
    int interval_samples;
    int interval_errors;
    longint expected_interval;
    int previous;

    worst_latency = -1;
    best_latency = -1;
    latency_samples = 0;
    for (int w = 0; w < u_scoreboard.sent_windows; w++) begin
      int idx;
      longint latency;
      idx = u_scoreboard.segment_of(w);
      if (!u_scoreboard.complete[w] || u_source.dropped[idx]) continue;
      if (u_source.segment_symbols[idx] != `BCPR_NFFT) continue;
      latency = u_scoreboard.first_out_cycle[w] - u_source.last_beat_cycle[idx];
      latency_samples++;
      if (latency > worst_latency) worst_latency = latency;
      if (best_latency < 0 || latency < best_latency) best_latency = latency;
      if (check_latency != 0 && LANES == 4 && u_sink.always_ready() && latency > LATENCY_LIMIT)
        fail($sformatf("segment %0d: latency %0d cycles, limit %0d", idx, latency, LATENCY_LIMIT));
    end
    $display("latency: %0d full segments, %0d to %0d cycles from last input beat to first output",
             latency_samples, best_latency, worst_latency);
    if (check_latency != 0) begin
      check(latency_samples > 0, "latency check found no complete full segment");
      check(u_sink.always_ready(), "latency check needs a sink that is always ready");
    end

    expected_interval = SEG_BEATS;
    interval_samples = 0;
    interval_errors = 0;
    previous = -1;
    for (int w = 0; w < u_scoreboard.sent_windows; w++) begin
      int idx;
      idx = u_scoreboard.segment_of(w);
      if (u_source.dropped[idx] || u_source.segment_symbols[idx] != `BCPR_NFFT ||
          u_source.sos_accept_cycle[idx] < 0) begin
        previous = -1;
        continue;
      end
      if (previous >= 0 && u_source.contiguous[idx]) begin
        longint interval;
        interval = u_source.sos_accept_cycle[idx] - u_source.sos_accept_cycle[previous];
        interval_samples++;
        if (interval != expected_interval) begin
          interval_errors++;
          if (check_throughput != 0)
            fail($sformatf(
                 "segment %0d started %0d cycles after segment %0d, expected %0d",
                 idx,
                 interval,
                 previous,
                 expected_interval
                 ));
        end
      end
      previous = idx;
    end
    $display("throughput: %0d back-to-back segment starts, %0d not %0d cycles apart",
             interval_samples, interval_errors, expected_interval);
    if (check_throughput != 0) begin
      check(interval_samples > 0, "throughput check found no back-to-back segments");
      check(u_source.gap_pct == 0 && u_sink.always_ready(),
            "throughput check needs no input gaps and a sink that is always ready");
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle - case_start > timeout_cycles) begin
      fail($sformatf("watchdog: no completion after %0d cycles", timeout_cycles));
      report();
      $fatal(1, "watchdog expired in case %s", case_name);
    end
  end

  // SUMMARY OF ONE CASE
  // The checker counts for the whole run, so each case reports its own part.
  task automatic report();
    int case_pass;
    int case_fail;
    u_scoreboard.close();
    case_pass = n_pass + u_scoreboard.n_pass;
    case_fail = n_fail + u_scoreboard.n_fail + u_dut.u_checker.failures - checker_base;
    $display(
        "symbols %0d, windows %0d of %0d (%0d dropped by reset), magnitude checks %0d (skipped %0d), APB accesses %0d (most wait states %0d)",
        u_scoreboard.symbols_checked, u_scoreboard.windows_completed, u_scoreboard.sent_windows,
        u_scoreboard.windows_dropped, u_scoreboard.magnitude_checked,
        u_scoreboard.magnitude_skipped, u_apb.accesses, u_apb.max_waits);
    $display("case %s ran %0d cycles", case_name, cycle - case_start);
    $display("case %s: %0d passed, %0d failed", case_name, case_pass, case_fail);
    total_pass += case_pass;
    total_fail += case_fail;
    cases_run++;
    if (case_fail != 0) cases_failed++;
  endtask

  // CASE SETTINGS
  // A case in a list carries its own settings as +name=value words; a lone
  // case takes them from the plusargs.
  task automatic settings_from_plusargs();
    if (!$value$plusargs("timeout_cycles=%d", timeout_cycles)) timeout_cycles = 4000000;
    if (!$value$plusargs("check_latency=%d", check_latency)) check_latency = 0;
    if (!$value$plusargs("check_throughput=%d", check_throughput)) check_throughput = 0;
  endtask

  task automatic apply_setting(input string word);
    int equals;
    string key;
    int value;
    equals = -1;
    for (int i = 0; i < word.len(); i++) if (word.getc(i) == "=" && equals < 0) equals = i;
    if (word.len() < 4 || word.getc(0) != "+" || equals < 2)
      $fatal(1, "case %s: setting %s is not +name=value", case_name, word);
    key   = word.substr(1, equals - 1);
    value = dec(word.substr(equals + 1, word.len() - 1));
    if (key == "gap_pct") u_source.gap_pct = value;
    else if (key == "stall_pct") u_sink.stall_pct = value;
    else if (key == "stall_long") u_sink.stall_long = value;
    else if (key == "timeout_cycles") timeout_cycles = value;
    else if (key == "check_latency") check_latency = value;
    else if (key == "check_throughput") check_throughput = value;
    else $fatal(1, "case %s: unknown setting %s", case_name, word);
  endtask

  // MODEL STATE BETWEEN CASES
  // The bus models keep their records for one case, so they are cleared here
  // while the DUT is held in reset.
  task automatic clear_models();
    u_source.symbols.delete();
    u_source.items.delete();
    u_source.next_line = 0;
    u_source.beat_pending = 1'b0;
    u_source.beat_count = 0;
    u_source.flush_request = 1'b0;
    u_source.last_accept_cycle = -10;
    u_source.accepted_beats = 0;
    u_source.orphan_beats = 0;
    for (int i = 0; i < u_source.MAX_SEGMENTS; i++) begin
      u_source.sent_symbols[i] = 0;
      u_source.segment_symbols[i] = 0;
      u_source.sos_accept_cycle[i] = -1;
      u_source.last_beat_cycle[i] = -1;
      u_source.contiguous[i] = 1'b0;
      u_source.dropped[i] = 1'b0;
    end
    u_source.gap_pct = 0;

    u_scoreboard.close();
    u_scoreboard.expected.delete();
    u_scoreboard.expected_y.delete();
    u_scoreboard.window_count = 0;
    u_scoreboard.expected_total = 0;
    u_scoreboard.sent_windows = 0;
    u_scoreboard.current = 0;
    u_scoreboard.position = 0;
    u_scoreboard.n_pass = 0;
    u_scoreboard.n_fail = 0;
    u_scoreboard.symbols_checked = 0;
    u_scoreboard.magnitude_checked = 0;
    u_scoreboard.magnitude_skipped = 0;
    u_scoreboard.windows_completed = 0;
    u_scoreboard.windows_dropped = 0;
    u_scoreboard.beats_received = 0;
    for (int i = 0; i < u_scoreboard.MAX_WINDOWS; i++) begin
      u_scoreboard.first_out_cycle[i] = -1;
      u_scoreboard.complete[i] = 1'b0;
    end

    u_sink.stall_pct = 0;
    u_sink.stall_long = 0;
    u_sink.long_remaining = 0;
    u_sink.long_stalls = 0;
    u_sink.hold_low = 1'b0;
    u_sink.held = 1'b0;
    u_apb.accesses = 0;
    u_apb.max_waits = 0;

    n_pass = 0;
    n_fail = 0;
    timeout_cycles = 4000000;
    check_latency = 0;
    check_throughput = 0;
  endtask

  // ONE CASE
  // Every case starts with a reset. Reset keeps the tables, so a case that
  // follows another finds the banks that one left.
  task automatic run_case(input string name, input string dir, input bit listed,
                          input string settings[$]);
    case_name = name;
    case_dir = dir;
    checker_base = u_dut.u_checker.failures;
    $display("[%0t] case %s begins (%s)", $time, case_name, case_dir);
    rst_n <= 1'b0;
    @(posedge clk);
    case_start = cycle;
    if (listed) begin
      clear_models();
      foreach (settings[i]) apply_setting(settings[i]);
    end else begin
      settings_from_plusargs();
    end
    u_source.load({case_dir, "/input.hex"});
    u_scoreboard.load(case_dir);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    run_scenario({case_dir, "/scenario.txt"});

    // DRAIN AND LOOK FOR STRAY OUTPUT
    while (u_source.busy() || !u_scoreboard.all_received()) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    check(u_scoreboard.sent_windows == u_scoreboard.window_count, $sformatf(
          "scenario sent %0d segments, windows.txt lists %0d",
          u_scoreboard.sent_windows,
          u_scoreboard.window_count
          ));

    measure_targets();
    report();
  endtask

  // CASE LIST
  // Each line is a name, a case directory and that case's settings.
  task automatic run_list(input string path);
    int fd;
    string raw;
    string words[$];
    string settings[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        raw, fd
    ) != 0) begin
      split(raw, words);
      if (words.size() == 0) continue;
      if (words.size() < 2)
        $fatal(1, "%s: a case line needs a name and a directory: %s", path, raw);
      settings.delete();
      for (int i = 2; i < words.size(); i++) settings.push_back(words[i]);
      run_case(words[0], words[1], 1'b1, settings);
    end
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    string list;
    string settings[$];
    rst_n = 1'b0;
    cycle = 0;
    case_start = 0;
    cases_run = 0;
    cases_failed = 0;
    total_pass = 0;
    total_fail = 0;
    timeout_cycles = 4000000;
    checker_base = 0;

    // the models clear their state at time zero, so the first case is loaded after the first edge
    @(posedge clk);
    if ($value$plusargs("cases=%s", list)) begin
      run_list(list);
    end else if ($value$plusargs("case=%s", case_dir)) begin
      run_case(case_dir, case_dir, 1'b0, settings);
    end else begin
      $fatal(1, "no +case=DIR or +cases=FILE given");
    end

    $display("%0d cases, %0d failed", cases_run, cases_failed);
    $display("%0d passed, %0d failed", total_pass, total_fail);
    if (cases_run == 0 || total_fail != 0) $error("test failed");
    $finish;
  end

endmodule
