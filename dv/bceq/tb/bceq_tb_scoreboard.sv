`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_tb_scoreboard #(
    parameter integer LANES = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input longint                                  cycle,
    input logic                                    tvalid,
    input logic                                    tready,
    input logic   [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] tdata,
    input logic                                    tlast
);

  localparam integer BEAT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam integer MAX_WINDOWS = 1024;
  localparam integer REPORT_LIMIT = 20;

  // EXPECTED WINDOWS
  logic [BEAT_W-1:0] expected[$];
  logic [31:0] taps[$];
  int window_epoch[MAX_WINDOWS];
  int window_seq[MAX_WINDOWS];
  int window_idx[MAX_WINDOWS];
  int window_len[MAX_WINDOWS];
  int window_offset[MAX_WINDOWS];
  int window_count;
  int expected_beats;

  // PROGRESS
  int sent_windows;
  int current;
  int position;
  int received_fd;
  string case_dir;
  longint first_out_cycle[MAX_WINDOWS];
  longint last_out_cycle[MAX_WINDOWS];
  bit complete[MAX_WINDOWS];

  // RESULTS
  int n_pass;
  int n_fail;
  int beats_checked;
  int windows_completed;
  int windows_dropped;
  int tlast_stalled;
  longint last_window_end;  // edge that took the last beat of the latest window

  initial begin
    window_count = 0;
    expected_beats = 0;
    sent_windows = 0;
    current = 0;
    position = 0;
    received_fd = 0;
    n_pass = 0;
    n_fail = 0;
    beats_checked = 0;
    windows_completed = 0;
    windows_dropped = 0;
    tlast_stalled = 0;
    last_window_end = -1;
    for (int i = 0; i < MAX_WINDOWS; i++) begin
      first_out_cycle[i] = -1;
      last_out_cycle[i] = -1;
      complete[i] = 1'b0;
    end
  end

  task automatic fail(input string message);
    n_fail++;
    if (n_fail <= REPORT_LIMIT) $display("[%0t] FAIL scoreboard: %s", $time, message);
    if (n_fail == REPORT_LIMIT) $display("[%0t] further scoreboard failures not shown", $time);
  endtask

  // CASE FILES
  task automatic load(input string dir);
    int fd;
    int epoch;
    int seq;
    int idx;
    int len;
    string line;
    logic [BEAT_W-1:0] beat;
    logic [31:0] word;

    fd = $fopen({dir, "/expected.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.hex", dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h", beat) == 1) expected.push_back(beat);
    end
    $fclose(fd);

    fd = $fopen({dir, "/taps.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/taps.hex", dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h", word) == 1) taps.push_back(word);
    end
    $fclose(fd);

    fd = $fopen({dir, "/windows.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/windows.txt", dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%d %d %d %d", epoch, seq, idx, len) == 4) begin
        if (window_count == MAX_WINDOWS) $fatal(1, "too many windows in windows.txt");
        if (len % LANES != 0) $fatal(1, "window of segment %0d has %0d symbols", idx, len);
        window_epoch[window_count] = epoch;
        window_seq[window_count] = seq;
        window_idx[window_count] = idx;
        window_len[window_count] = len;
        window_offset[window_count] = expected_beats;
        expected_beats += len / LANES;
        window_count++;
      end
    end
    $fclose(fd);
    if (expected.size() != expected_beats)
      $fatal(1, "windows.txt lists %0d beats, expected.hex has %0d", expected_beats, expected.size());
    if (taps.size() != window_count * `BCEQ_TAP_WORDS)
      $fatal(1, "taps.hex has %0d words for %0d windows", taps.size(), window_count);
    case_dir = dir;
    received_fd = $fopen({dir, "/received.hex"}, "w");
    if (received_fd == 0) $fatal(1, "cannot write %s/received.hex", dir);
  endtask

  // A send command of the scenario adds its window
  task automatic note_send(input int idx);
    if (sent_windows >= window_count) begin
      fail($sformatf("send of segment %0d has no line in windows.txt", idx));
    end else if (window_idx[sent_windows] != idx) begin
      fail($sformatf("send of segment %0d meets line %0d of windows.txt for segment %0d", idx,
                     sent_windows, window_idx[sent_windows]));
    end
    sent_windows++;
  endtask

  function automatic bit all_received();
    return current >= sent_windows;
  endfunction

  // Window of the current epoch whose sequence number is seq, or -1
  function automatic int window_of_seq(input int epoch, input int seq);
    int found;
    found = -1;
    for (int w = 0; w < sent_windows; w++)
      if (window_epoch[w] == epoch && window_seq[w] == seq) found = w;
    return found;
  endfunction

  function automatic int window_of_idx(input int epoch, input int idx);
    int found;
    found = -1;
    for (int w = 0; w < sent_windows; w++)
      if (window_epoch[w] == epoch && window_idx[w] == idx) found = w;
    return found;
  endfunction

  function automatic logic [31:0] tap_word(input int window, input int word);
    return taps[window*`BCEQ_TAP_WORDS+word];
  endfunction

  // OUTPUT BEATS
  always @(posedge clk) begin
    if (rst_n && tvalid && !tready && tlast) tlast_stalled++;
    if (rst_n && tvalid && tready) begin
      if (received_fd != 0) $fdisplay(received_fd, "%0h", tdata);
      if (current >= sent_windows) begin
        fail($sformatf("output beat with no window expected (%0d windows sent, %0d complete)",
                       sent_windows, current));
      end else begin
        logic [BEAT_W-1:0] want;
        bit last_expected;
        if (position == 0) first_out_cycle[current] = cycle;
        want = expected[window_offset[current]+position];
        beats_checked++;
        if (tdata !== want) begin
          for (int c = 0; c < 2 * LANES; c++) begin
            logic [19:0] got_symbol;
            logic [19:0] want_symbol;
            got_symbol  = tdata[20*c+:20];
            want_symbol = want[20*c+:20];
            if (got_symbol !== want_symbol)
              fail($sformatf(
                   "window %0d (segment %0d) beat %0d symbol %0d %s: got I %0d Q %0d, expected I %0d Q %0d",
                   current, window_idx[current], position, position * LANES + c % LANES,
                   c < LANES ? "X" : "Y", $signed(got_symbol[9:0]), $signed(got_symbol[19:10]),
                   $signed(want_symbol[9:0]), $signed(want_symbol[19:10])));
          end
        end else begin
          n_pass++;
        end
        position++;
        last_expected = (position == window_len[current] / LANES);
        if (tlast !== last_expected)
          fail($sformatf("window %0d (segment %0d) beat %0d of %0d: TLAST %b", current,
                         window_idx[current], position - 1, window_len[current] / LANES, tlast));
        else n_pass++;
        if (last_expected) begin
          complete[current] = 1'b1;
          last_out_cycle[current] = cycle;
          last_window_end = cycle;
          windows_completed++;
          current++;
          position = 0;
        end
      end
    end
  end

  // RESET DROPS EVERY WINDOW NOT YET COMPLETE
  always @(negedge clk) begin
    if (!rst_n && current < sent_windows) begin
      windows_dropped += sent_windows - current;
      current  = sent_windows;
      position = 0;
    end
  end

  // The windows seen whole, for the datapath cover of the case
  task automatic close();
    int fd;
    if (received_fd != 0) $fclose(received_fd);
    received_fd = 0;
    fd = $fopen({case_dir, "/completed.txt"}, "w");
    for (int w = 0; w < sent_windows; w++) if (complete[w]) $fdisplay(fd, "%0d", w);
    $fclose(fd);
  endtask

endmodule
