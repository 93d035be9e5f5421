`timescale 1ns / 1ps
`include "bceq_defines.vh"

`ifndef TB_LANES
`define TB_LANES 4
`endif

module tb_top;

  parameter integer LANES = `TB_LANES;

  localparam integer IN_BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam integer OUT_BEAT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam integer SEG_BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer LATENCY_LIMIT = 640;
  localparam integer DRAIN_CYCLES = 2000;
  localparam integer REPORT_LIMIT = 30;
  localparam integer POLL_LIMIT = 20000;
  localparam integer EPOW_SETTLE = 24;  // ERROR_POWER follows a window's last beat by up to this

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
  logic [   `BCEQ_TUSER_W-1:0] s_axis_tuser;
  logic                        m_axis_tvalid;
  logic                        m_axis_tready;
  logic [      OUT_BEAT_W-1:0] m_axis_tdata;
  logic                        m_axis_tlast;
  logic                        s_apb_psel;
  logic                        s_apb_penable;
  logic                        s_apb_pwrite;
  logic [`BCEQ_APB_ADDR_W-1:0] s_apb_paddr;
  logic [                31:0] s_apb_pwdata;
  logic [                 3:0] s_apb_pstrb;
  logic [                31:0] s_apb_prdata;
  logic                        s_apb_pready;
  logic                        s_apb_pslverr;
  logic                        irq;

  bceq_top #(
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
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // BUS MODELS
  bceq_tb_axis_source #(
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

  tb_axis_sink #(
      .PLUSARG_SETTINGS(1'b0),
      .OWN_RANDOM      (1'b1)
  ) u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tready(m_axis_tready)
  );

  tb_apb_master #(
      .ADDR_W(`BCEQ_APB_ADDR_W)
  ) u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  bceq_tb_scoreboard #(
      .LANES(LANES)
  ) u_scoreboard (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tlast (m_axis_tlast)
  );

  // RESULTS AND SETTINGS
  int n_pass;
  int n_fail;
  string case_name;
  string case_dir;
  longint case_start;
  longint timeout_cycles;
  int check_latency;
  int check_throughput;
  int epoch;
  int line_number;

  // SNAPSHOT REQUEST RECORD
  longint snapshot_request_cycle;
  int snapshot_first_open;  // first window not complete at m_axis at the request

  // COVER FLAGS OF THE TESTBENCH
  logic [7:0] events_seen;
  string event_names[8] = '{"segment_aborted", "frame_orphan", "window_illegal", "tap_saturated",
                            "error_power_high", "snapshot_done", "load_done", "bank_invalid"};
  bit snapshot_boundary_found;
  bit credit_stall_seen;
  int snapshot_boundary_offset;
  logic cover_pulse_snapshot_boundary;
  logic cover_pulse_credit_stall;

  task automatic fail(input string message);
    n_fail++;
    if (n_fail <= REPORT_LIMIT) $display("[%0t] FAIL line %0d: %s", $time, line_number, message);
  endtask

  task automatic check(input bit ok, input string message);
    if (ok) n_pass++;
    else fail(message);
  endtask

  // APB COMMANDS
  task automatic apb_write(input logic [31:0] addr, input logic [31:0] data, input bit want_err,
                           input logic [3:0] strb);
    bit err;
    u_apb.write(addr[`BCEQ_APB_ADDR_W-1:0], data, strb, err);
    check(err == want_err, $sformatf("apb_write %04h %08h strobes %h: PSLVERR %0d, expected %0d",
                                     addr, data, strb, err, want_err));
  endtask

  task automatic apb_read(input logic [31:0] addr, input logic [31:0] data, input logic [31:0] mask,
                          input bit want_err);
    bit err;
    logic [31:0] value;
    u_apb.read(addr[`BCEQ_APB_ADDR_W-1:0], value, err);
    check(err == want_err, $sformatf("apb_read %04h: PSLVERR %0d, expected %0d", addr, err, want_err));
    if (!want_err && mask != 0)
      check((value & mask) === (data & mask), $sformatf(
            "apb_read %04h: %08h under mask %08h, expected %08h", addr, value, mask, data & mask));
  endtask

  task automatic read_register(input logic [15:0] addr, output logic [31:0] value);
    bit err;
    u_apb.read(addr, value, err);
    check(!err, $sformatf("read of %04h ended with PSLVERR", addr));
  endtask

  task automatic apb_poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] want,
                          input int limit);
    logic [31:0] value;
    bit err;
    for (int i = 0; i < limit; i++) begin
      u_apb.read(addr, value, err);
      if (!err && (value & mask) == (want & mask)) begin
        n_pass++;
        return;
      end
    end
    fail($sformatf("%04h never read %08h under mask %08h in %0d reads (last %08h)", addr, want, mask,
                   limit, value));
  endtask

  task automatic check_events(input logic [31:0] want, input logic [31:0] mask);
    logic [31:0] value;
    bit err;
    u_apb.read(`BCEQ_REG_EVENTS, value, err);
    events_seen |= value[7:0];
    check(!err && value[31:8] == 0 && (value & mask) === (want & mask), $sformatf(
          "EVENTS %08h (PSLVERR %0d), expected %08h under mask %08h", value, err, want, mask));
    u_apb.write(`BCEQ_REG_EVENTS, 32'hff, 4'hf, err);
    check(!err, "EVENTS clear ended with PSLVERR");
  endtask

  // SEGMENT TIMING
  // Returns in the time step of the edge that takes the start beat of idx,
  // so that an access begun now has its setup phase in the admission cycle.
  task automatic wait_accept(input int idx);
    if (u_source.sos_accept_cycle[idx] >= 0) begin
      fail($sformatf("segment %0d was taken before the scenario waited for it", idx));
      return;
    end
    forever begin
      @(negedge clk);
      #0.5;
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && u_source.offering_start(idx)) break;
    end
    @(posedge clk);
  endtask

  // RESET RELEASE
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

  task automatic check_ready_low(input int edges);
    while (edges_since_release < edges) @(posedge clk);
    for (int k = 0; k < edges; k++)
      check(!ready_after_reset[k], $sformatf("s_axis_tready high at edge %0d after the release", k));
  endtask

  task automatic check_accept(input int idx, input int offset);
    while (u_source.sos_accept_cycle[idx] < 0) @(posedge clk);
    check(u_source.sos_accept_cycle[idx] - first_high_cycle == offset, $sformatf(
          "start beat of segment %0d taken at edge %0d after the release, expected %0d", idx,
          u_source.sos_accept_cycle[idx] - first_high_cycle, offset));
  endtask

  task automatic reset_for(input int cycles);
    $display("[%0t] line %0d: reset for %0d cycles", $time, line_number, cycles);
    u_source.flush();
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    epoch++;
    snapshot_request_cycle = -1;
  endtask

  // An APB access met by a reset that starts at the edge ending its first
  // after cycles; the access must not complete, and the master ends it at
  // the release.
  task automatic apb_reset(input bit write, input logic [31:0] addr, input logic [31:0] data,
                           input int after, input int cycles);
    bit done;
    u_apb.start_held(write, addr[`BCEQ_APB_ADDR_W-1:0], data, after, done);
    check(!done, $sformatf("APB access to %04h ended before the reset", addr));
    $display("[%0t] line %0d: reset for %0d cycles during an APB access to %04h", $time, line_number,
             cycles, addr);
    u_source.flush();
    rst_n <= 1'b0;
    // no transfer takes place in a reset cycle, so only the effect is checked, by the scenario
    repeat (cycles) @(posedge clk);
    u_apb.abandon();
    rst_n <= 1'b1;
    epoch++;
    snapshot_request_cycle = -1;
  endtask

  // SNAPSHOTS
  task automatic snapshot_mark();
    snapshot_request_cycle = u_apb.setup_cycle;
    snapshot_first_open = u_scoreboard.current;
  endtask

  // The window a valid snapshot names, checked against the request bounds
  task automatic snapshot_window(output int window);
    logic [31:0] value;
    apb_poll(`BCEQ_REG_STATUS, 32'h1 << `BCEQ_ST_SNAPSHOT_VALID, 32'h1 << `BCEQ_ST_SNAPSHOT_VALID,
             POLL_LIMIT / 3);
    read_register(`BCEQ_REG_SNAPSHOT_SEGMENT, value);
    window = u_scoreboard.window_of_seq(epoch, value[7:0]);
    check(value[31:8] == 0 && window >= 0, $sformatf(
          "SNAPSHOT_SEGMENT %08h names no segment sent since the last reset", value));
    if (window < 0 || snapshot_request_cycle < 0) return;
    // first window that passes the equalizer after the request
    check(window >= snapshot_first_open, $sformatf(
          "snapshot of window %0d, which had left m_axis before the request", window));
    if (window > 0 && u_scoreboard.window_epoch[window-1] == epoch) begin
      int previous;
      previous = u_scoreboard.window_idx[window-1];
      check(u_source.sos_accept_cycle[previous] >= 0 &&
                u_source.sos_accept_cycle[previous] + 1 < snapshot_request_cycle, $sformatf(
            "snapshot of window %0d, but segment %0d before it was admitted after the request at %0d",
            window, previous, snapshot_request_cycle));
    end
  endtask

  task automatic snapshot_check(input int idx, input int pace);
    int window;
    int mismatches;
    logic [31:0] value;
    bit err;
    snapshot_window(window);
    if (window < 0) return;
    if (idx >= 0)
      check(u_scoreboard.window_idx[window] == idx, $sformatf(
            "snapshot of segment %0d, expected segment %0d", u_scoreboard.window_idx[window], idx));
    mismatches = 0;
    for (int word = 0; word < `BCEQ_TAP_WORDS; word++) begin
      repeat (pace) @(posedge clk);
      u_apb.read(`BCEQ_SNAPSHOT_BASE + 16'(4 * word), value, err);
      if (err || value !== u_scoreboard.tap_word(window, word)) begin
        mismatches++;
        if (mismatches <= 6)
          $display("[%0t] snapshot word %0d of segment %0d: read %08h (PSLVERR %0d), expected %08h",
                   $time, word, u_scoreboard.window_idx[window], value, err,
                   u_scoreboard.tap_word(window, word));
      end
    end
    check(mismatches == 0, $sformatf("%0d of 88 snapshot words of segment %0d differ from the model",
                                     mismatches, u_scoreboard.window_idx[window]));
    $display("[%0t] snapshot of segment %0d (window %0d) checked, pace %0d", $time,
             u_scoreboard.window_idx[window], window, pace);
  endtask

  // A request offset cycles after the admission of a segment, with the window it takes
  task automatic snapshot_probe(input int last, input int offset, output int distance);
    int idx;
    int window;
    int base;
    bit err;
    idx = u_source.last_sos_idx + 2;
    distance = -1000;
    if (idx > last) begin
      fail($sformatf("snapshot sweep ran out of segments at %0d", idx));
      return;
    end
    wait_accept(idx);
    repeat (offset) @(posedge clk);
    u_apb.write(`BCEQ_REG_TAP_CTRL, 32'h2, 4'hf, err);
    check(!err, "snapshot request of the sweep ended with PSLVERR");
    snapshot_mark();
    snapshot_window(window);
    base = u_scoreboard.window_of_idx(epoch, idx);
    if (window >= 0 && base >= 0) distance = window - base;
    $display("[%0t] sweep: request %0d cycles after the admission of segment %0d takes window %0d",
             $time, offset, idx, distance);
  endtask

  // Finds by bisection the request offset at which the snapshot moves to the
  // next window end, which puts one request in the cycle of a window end.
  task automatic snapshot_sweep(input int last);
    int low;
    int high;
    int low_distance;
    int distance;
    low = 0;
    high = SEG_BEATS - 1;
    snapshot_probe(last, low, low_distance);
    snapshot_probe(last, high, distance);
    if (distance == low_distance) begin
      // the step lies at offset 0, one period on
      snapshot_probe(last, 1, distance);
      check(distance == low_distance, "snapshot sweep found no single step over one period");
      high = 0;
    end else begin
      check(distance == low_distance + 1, $sformatf(
            "snapshot sweep: windows %0d and %0d one period apart", low_distance, distance));
      while (high - low > 1 && n_fail == 0) begin
        int middle;
        middle = (low + high) / 2;
        snapshot_probe(last, middle, distance);
        if (distance == low_distance) low = middle;
        else high = middle;
      end
    end
    snapshot_boundary_offset = high;
    snapshot_boundary_found = (n_fail == 0);
    $display("[%0t] snapshot sweep: a request %0d cycles after an admission meets a window end",
             $time, high);
  endtask

  // FLOW CONTROL
  // Waits until a first beat (start or orphan) has waited on s_axis_tready
  // for 16 cycles between segments, then checks that the credits were short.
  task automatic wait_credit_stall(input int limit);
    int waited;
    int run;
    waited = 0;
    run = 0;
    while (run < 16 && waited < limit) begin
      @(negedge clk);
      #0.5;
      if (u_source.offering_first() && s_axis_tready === 1'b0 &&
          u_dut.u_top_checker.open_beats == 0 && !u_dut.u_top_checker.holding)
        run++;
      else run = 0;
      waited++;
    end
    check(run == 16, $sformatf("no credit stall within %0d cycles", limit));
    if (run == 16) begin
      credit_stall_seen = 1'b1;
      check(u_dut.u_top_checker.outstanding + u_dut.u_top_checker.credit_need > `BCEQ_OUT_SYMBOLS,
            $sformatf("s_axis_tready low between segments with %0d symbol times reserved and W %0d",
                      u_dut.u_top_checker.outstanding, u_dut.u_top_checker.credit_need));
      $display("[%0t] credit stall with %0d symbol times reserved, next window %0d", $time,
               u_dut.u_top_checker.outstanding, u_dut.u_top_checker.credit_need);
    end
  endtask

  always @(posedge clk) begin
    cover_pulse_snapshot_boundary <= snapshot_boundary_found;
    cover_pulse_credit_stall <= credit_stall_seen;
  end

  // COVER POINTS OF THE TESTBENCH
  c_snapshot_at_window_end :
  cover property (@(posedge clk) cover_pulse_snapshot_boundary);
  c_credit_stall :
  cover property (@(posedge clk) cover_pulse_credit_stall);
  for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_event_cover
    c_event_set :
    cover property (@(posedge clk) events_seen[bit_index]);
  end
  c_apb_partial_strobe :
  cover property (@(posedge clk) rst_n && s_apb_psel && s_apb_penable && s_apb_pready &&
      s_apb_pwrite && s_apb_pstrb != 4'hf && s_apb_pslverr);
  c_reset_apb_wait :
  cover property (@(posedge clk) rst_n && s_apb_psel && s_apb_penable ##1 !rst_n && s_apb_psel);

  // SCENARIO RUNNER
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
    string raw;
    string words[$];
    string command;
    int count;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    line_number = 0;
    while ($fgets(
        raw, fd
    ) != 0) begin
      line_number++;
      split(raw, words);
      count = words.size();
      if (count == 0) continue;
      command = words[0];

      if (command == "apb_write" && count == 5) begin
        apb_write(hex(words[1]), hex(words[2]), hex(words[3]) != 0, hex(words[4]));
      end else if (command == "apb_read" && count == 5) begin
        apb_read(hex(words[1]), hex(words[2]), hex(words[3]), hex(words[4]) != 0);
      end else if (command == "apb_poll" && count == 5) begin
        apb_poll(hex(words[1]), hex(words[2]), hex(words[3]), dec(words[4]));
      end else if (command == "send" && count == 3) begin
        u_source.push_segment(dec(words[1]), dec(words[2]));
        u_scoreboard.note_send(dec(words[1]));
      end else if (command == "orphan" && count == 2) begin
        u_source.push_orphan(dec(words[1]));
      end else if (command == "wait_sent" && count == 3) begin
        // the scenario times its accesses from here, so a segment already past the mark fails
        check(u_source.sent_beats[dec(words[1])] <= dec(words[2]), $sformatf(
              "segment %s was %0d beats past the wait for %s beats", words[1],
              u_source.sent_beats[dec(words[1])], words[2]));
        while (u_source.sent_beats[dec(words[1])] < dec(words[2])) @(posedge clk);
      end else if (command == "wait_accept" && count == 2) begin
        wait_accept(dec(words[1]));
      end else if (command == "wait_done" && count == 1) begin
        while (u_source.busy() || !u_scoreboard.all_received()) @(posedge clk);
        while (cycle <= u_scoreboard.last_window_end + EPOW_SETTLE) @(posedge clk);
      end else if (command == "cycles" && count == 2) begin
        repeat (dec(words[1])) @(posedge clk);
      end else if (command == "reset" && count == 2 && dec(words[1]) > 0) begin
        reset_for(dec(words[1]));
      end else if (command == "apb_reset" && count == 6) begin
        apb_reset(dec(words[1]) != 0, hex(words[2]), hex(words[3]), dec(words[4]), dec(words[5]));
      end else if (command == "check_ready_low" && count == 2) begin
        check_ready_low(dec(words[1]));
      end else if (command == "check_accept" && count == 3) begin
        check_accept(dec(words[1]), dec(words[2]));
      end else if (command == "check_events" && count == 3) begin
        check_events(hex(words[1]), hex(words[2]));
      end else if (command == "irq_check" && count == 2) begin
        // the level is sampled two edges after the preceding command
        repeat (2) @(posedge clk);
        check(irq === dec(words[1]) % 2, $sformatf("irq %b, expected %s", irq, words[1]));
      end else if (command == "sink_hold" && count == 2) begin
        u_sink.hold_low = dec(words[1]) != 0;
      end else if (command == "traffic" && count == 4) begin
        u_source.gap_pct = dec(words[1]);
        u_sink.stall_pct = dec(words[2]);
        u_sink.stall_long = dec(words[3]);
      end else if (command == "snapshot_mark" && count == 1) begin
        snapshot_mark();
      end else if (command == "snapshot_check" && count == 3) begin
        snapshot_check(dec(words[1]), dec(words[2]));
      end else if (command == "snapshot_sweep" && count == 3) begin
        snapshot_sweep(dec(words[2]));
      end else if (command == "wait_credit_stall" && count == 2) begin
        wait_credit_stall(dec(words[1]));
      end else begin
        $fatal(1, "scenario line %0d not understood: %s", line_number, raw);
      end
    end
    $fclose(fd);
  endtask

  // TARGET MEASUREMENTS
  task automatic measure_targets();
    longint worst;
    longint best;
    int samples;
    int intervals;
    int interval_errors;
    int previous;

    worst = -1;
    best = -1;
    samples = 0;
    for (int w = 0; w < u_scoreboard.sent_windows; w++) begin
      int idx;
      longint latency;
      idx = u_scoreboard.window_idx[w];
      if (!u_scoreboard.complete[w] || u_source.dropped[idx]) continue;
      if (u_source.segment_beats[idx] != SEG_BEATS || u_source.last_beat_cycle[idx] < 0) continue;
      latency = u_scoreboard.first_out_cycle[w] - u_source.last_beat_cycle[idx];
      samples++;
      if (latency > worst) worst = latency;
      if (best < 0 || latency < best) best = latency;
      if (check_latency != 0)
        $display("latency: segment %0d, window %0d symbols, %0d cycles", idx,
                 u_scoreboard.window_len[w], latency);
      if (check_latency != 0 && LANES == 4 && latency > LATENCY_LIMIT)
        fail($sformatf("segment %0d: latency %0d cycles, limit %0d", idx, latency, LATENCY_LIMIT));
    end
    $display("latency: %0d full segments, %0d to %0d cycles from last input beat to first output",
             samples, best, worst);
    if (check_latency != 0) begin
      check(samples > 0, "latency check found no complete full segment");
      check(u_sink.always_ready(), "latency check needs a sink that is always ready");
    end

    intervals = 0;
    interval_errors = 0;
    previous = -1;
    for (int w = 0; w < u_scoreboard.sent_windows; w++) begin
      int idx;
      idx = u_scoreboard.window_idx[w];
      if (u_source.dropped[idx] || u_source.segment_beats[idx] != SEG_BEATS ||
          u_source.sos_accept_cycle[idx] < 0) begin
        previous = -1;
        continue;
      end
      if (previous >= 0 && u_source.contiguous[idx]) begin
        longint interval;
        interval = u_source.sos_accept_cycle[idx] - u_source.sos_accept_cycle[previous];
        intervals++;
        if (interval != SEG_BEATS) begin
          interval_errors++;
          if (check_throughput != 0)
            fail($sformatf("segment %0d admitted %0d cycles after segment %0d, expected %0d", idx,
                           interval, previous, SEG_BEATS));
        end
      end
      previous = idx;
    end
    $display("throughput: %0d back-to-back admissions, %0d not %0d cycles apart", intervals,
             interval_errors, SEG_BEATS);
    if (check_throughput != 0) begin
      check(intervals > 0, "throughput check found no back-to-back segments");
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

  task automatic report();
    int total_pass;
    int total_fail;
    u_scoreboard.close();
    total_pass = n_pass + u_scoreboard.n_pass;
    total_fail = n_fail + u_scoreboard.n_fail + u_dut.u_top_checker.failures;
    $display("beats %0d, windows %0d of %0d (%0d dropped by reset), APB accesses %0d (most wait states %0d)",
             u_scoreboard.beats_checked, u_scoreboard.windows_completed, u_scoreboard.sent_windows,
             u_scoreboard.windows_dropped, u_apb.accesses, u_apb.max_waits);
    $display("events seen %02h, snapshot boundary %0d (offset %0d), credit stall %0d, TLAST stalled %0d",
             events_seen, snapshot_boundary_found, snapshot_boundary_offset, credit_stall_seen,
             u_scoreboard.tlast_stalled);
    for (int i = 0; i < 8; i++) $display("cover event_%s %0d", event_names[i], events_seen[i]);
    $display("cover snapshot_at_window_end %0d", snapshot_boundary_found);
    $display("cover credit_stall_checked %0d", credit_stall_seen);
    $display("case %s ran %0d cycles", case_name, cycle - case_start);
    $display("case %s: %0d passed, %0d failed", case_name, total_pass, total_fail);
    $display("%0d passed, %0d failed", total_pass, total_fail);
    if (total_pass == 0 || total_fail != 0) $error("test failed");
  endtask

  // MAIN
  initial begin
    int seed;
    int gap_pct;
    int stall_pct;
    int stall_long;
    rst_n = 1'b0;
    cycle = 0;
    case_start = 0;
    n_pass = 0;
    n_fail = 0;
    epoch = 0;
    line_number = 0;
    events_seen = '0;
    snapshot_boundary_found = 1'b0;
    snapshot_boundary_offset = -1;
    credit_stall_seen = 1'b0;
    snapshot_request_cycle = -1;
    snapshot_first_open = 0;
    if ($test$plusargs("warm")) $finish;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR given");
    if (!$value$plusargs("name=%s", case_name)) case_name = case_dir;
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("timeout_cycles=%d", timeout_cycles)) timeout_cycles = 3000000;
    if (!$value$plusargs("check_latency=%d", check_latency)) check_latency = 0;
    if (!$value$plusargs("check_throughput=%d", check_throughput)) check_throughput = 0;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("stall_long=%d", stall_long)) stall_long = 0;
    u_source.gap_pct = gap_pct;
    u_sink.stall_pct = stall_pct;
    u_sink.stall_long = stall_long;
    u_source.seed(seed);
    u_sink.seed(seed + 7);

    @(posedge clk);
    $display("[%0t] case %s begins (%s), LANES %0d", $time, case_name, case_dir, LANES);
    u_source.load({case_dir, "/input.hex"});
    u_scoreboard.load(case_dir);
    repeat (8) @(posedge clk);
    case_start = cycle;
    rst_n <= 1'b1;
    run_scenario({case_dir, "/scenario.txt"});
    line_number = 0;

    // DRAIN AND LOOK FOR STRAY OUTPUT
    while (u_source.busy() || !u_scoreboard.all_received()) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    check(u_scoreboard.sent_windows == u_scoreboard.window_count, $sformatf(
          "scenario sent %0d segments, windows.txt lists %0d", u_scoreboard.sent_windows,
          u_scoreboard.window_count));
    measure_targets();
    report();
    $finish;
  end

endmodule
