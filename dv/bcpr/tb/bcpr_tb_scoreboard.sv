// Output scoreboard: symbols, pilot flags, window framing and the |z| = |y| invariant
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module bcpr_tb_scoreboard #(
    parameter integer LANES = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input longint                                  cycle,
    input logic                                    tvalid,
    input logic                                    tready,
    input logic   [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] tdata,
    input logic   [                   LANES*8-1:0] tuser,
    input logic                                    tlast
);

  localparam integer SYMBOL_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer WORD_W = SYMBOL_W + 8;
  localparam integer MAX_WINDOWS = 4096;
  localparam integer REPORT_LIMIT = 20;

  // EXPECTED WINDOWS
  logic [WORD_W-1:0] expected[$];
  logic [WORD_W-1:0] expected_y[$];
  int window_idx[MAX_WINDOWS];
  int window_len[MAX_WINDOWS];
  int window_offset[MAX_WINDOWS];
  int window_count;
  int expected_total;

  // PROGRESS
  int sent_windows;
  int current;
  int position;
  int received_fd;
  longint first_out_cycle[MAX_WINDOWS];
  bit complete[MAX_WINDOWS];

  // RESULTS
  int n_pass;
  int n_fail;
  int symbols_checked;
  int magnitude_checked;
  int magnitude_skipped;
  int windows_completed;
  int windows_dropped;
  int beats_received;

  initial begin
    window_count = 0;
    expected_total = 0;
    sent_windows = 0;
    current = 0;
    position = 0;
    received_fd = 0;
    n_pass = 0;
    n_fail = 0;
    symbols_checked = 0;
    magnitude_checked = 0;
    magnitude_skipped = 0;
    windows_completed = 0;
    windows_dropped = 0;
    beats_received = 0;
    for (int i = 0; i < MAX_WINDOWS; i++) begin
      first_out_cycle[i] = -1;
      complete[i] = 1'b0;
    end
  end

  task automatic fail(input string message);
    n_fail++;
    if (n_fail <= REPORT_LIMIT) $display("[%0t] FAIL scoreboard: %s", $time, message);
    if (n_fail == REPORT_LIMIT) $display("[%0t] further scoreboard failures not shown", $time);
  endtask

  // CASE FILES
  task automatic load_words(input string path, ref logic [WORD_W-1:0] words[$]);
    int fd;
    string line;
    logic [WORD_W-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
  endtask

  task automatic load(input string dir);
    int fd;
    int idx;
    int len;
    string line;
    load_words({dir, "/expected.hex"}, expected);
    load_words({dir, "/expected_y.hex"}, expected_y);
    fd = $fopen({dir, "/windows.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/windows.txt", dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%d %d", idx, len) == 2) begin
        if (window_count == MAX_WINDOWS) $fatal(1, "too many windows in windows.txt");
        if (len % LANES != 0) $fatal(1, "window of segment %0d has %0d symbols", idx, len);
        window_idx[window_count] = idx;
        window_len[window_count] = len;
        window_offset[window_count] = expected_total;
        expected_total += len;
        window_count++;
      end
    end
    $fclose(fd);
    if (expected.size() != expected_total || expected_y.size() != expected_total)
      $fatal(
          1,
          "windows.txt lists %0d symbols, expected.hex has %0d, expected_y.hex %0d",
          expected_total,
          expected.size(),
          expected_y.size()
      );
    received_fd = $fopen({dir, "/received.hex"}, "w");
    if (received_fd == 0) $fatal(1, "cannot write %s/received.hex", dir);
  endtask

  // A send command of the scenario adds its window
  task automatic note_send(input int idx);
    if (sent_windows >= window_count) begin
      fail($sformatf("send of segment %0d has no line in windows.txt", idx));
    end else if (window_idx[sent_windows] != idx) begin
      fail($sformatf(
           "send of segment %0d meets line %0d of windows.txt for segment %0d",
           idx,
           sent_windows,
           window_idx[sent_windows]
           ));
    end
    sent_windows++;
  endtask

  function automatic bit all_received();
    return current >= sent_windows;
  endfunction

  function automatic int segment_of(input int window);
    return window_idx[window];
  endfunction

  // MAGNITUDE INVARIANT
  function automatic real magnitude(input logic [`BCPR_OUT_SAMPLE_W-1:0] sample);
    real re;
    real im;
    re = $itor($signed(sample[`BCPR_OUT_W-1:0]));
    im = $itor($signed(sample[2*`BCPR_OUT_W-1:`BCPR_OUT_W]));
    return $sqrt(re * re + im * im);
  endfunction

  // One symbol against line number line of the expected files
  task automatic check_symbol(input int line, input logic [SYMBOL_W-1:0] data,
                              input logic [7:0] flags);
    logic [WORD_W-1:0] want;
    logic [WORD_W-1:0] want_y;
    bit symbol_ok;
    want = expected[line];
    want_y = expected_y[line];
    symbol_ok = 1'b1;
    if (flags !== want[WORD_W-1:SYMBOL_W]) begin
      symbol_ok = 1'b0;
      fail($sformatf(
           "window %0d symbol %0d: pilot flags %02h, expected %02h",
           current,
           position,
           flags,
           want[WORD_W-1:SYMBOL_W]
           ));
    end
    for (int c = 0; c < 8; c++) begin
      logic [`BCPR_OUT_SAMPLE_W-1:0] got;
      logic [`BCPR_OUT_SAMPLE_W-1:0] exp;
      logic [`BCPR_OUT_SAMPLE_W-1:0] exp_y;
      real got_mag;
      real y_mag;
      got   = data[c*`BCPR_OUT_SAMPLE_W+:`BCPR_OUT_SAMPLE_W];
      exp   = want[c*`BCPR_OUT_SAMPLE_W+:`BCPR_OUT_SAMPLE_W];
      exp_y = want_y[c*`BCPR_OUT_SAMPLE_W+:`BCPR_OUT_SAMPLE_W];
      if (got !== exp) begin
        symbol_ok = 1'b0;
        fail($sformatf(
             "window %0d (segment %0d) symbol %0d sample %0d: got I %0d Q %0d, expected I %0d Q %0d",
             current,
             window_idx[current],
             position,
             c,
             $signed(
                 got[`BCPR_OUT_W-1:0]
             ),
             $signed(
                 got[2*`BCPR_OUT_W-1:`BCPR_OUT_W]
             ),
             $signed(
                 exp[`BCPR_OUT_W-1:0]
             ),
             $signed(
                 exp[2*`BCPR_OUT_W-1:`BCPR_OUT_W]
             )
             ));
      end

      // Past |y| = 2047 the rotated z can saturate, so the invariant is not claimed there.
      y_mag   = magnitude(exp_y);
      got_mag = magnitude(got);
      if (y_mag <= 2047.0) begin
        magnitude_checked++;
        if (got_mag - y_mag > 1.0 || y_mag - got_mag > 1.0) begin
          symbol_ok = 1'b0;
          fail($sformatf(
               "window %0d symbol %0d sample %0d: |z| %f differs from |y| %f",
               current,
               position,
               c,
               got_mag,
               y_mag
               ));
        end
      end else begin
        magnitude_skipped++;
      end
    end
    symbols_checked++;
    if (symbol_ok) n_pass++;
  endtask

  // OUTPUT BEATS
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beats_received++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (received_fd != 0)
          $fdisplay(received_fd, "%050h", {tuser[lane*8+:8], tdata[lane*SYMBOL_W+:SYMBOL_W]});
      end
      if (current >= sent_windows) begin
        fail($sformatf(
             "output beat with no window expected (%0d windows sent, %0d complete)",
             sent_windows,
             current
             ));
      end else begin
        bit last_expected;
        if (position == 0) first_out_cycle[current] = cycle;
        for (int lane = 0; lane < LANES; lane++) begin
          check_symbol(window_offset[current] + position, tdata[lane*SYMBOL_W+:SYMBOL_W],
                       tuser[lane*8+:8]);
          position++;
        end
        last_expected = (position == window_len[current]);
        if (tlast !== last_expected) begin
          fail($sformatf(
               "window %0d (segment %0d) symbol %0d of %0d: TLAST %b",
               current,
               window_idx[current],
               position - LANES,
               window_len[current],
               tlast
               ));
        end else begin
          n_pass++;
        end
        if (last_expected) begin
          complete[current] = 1'b1;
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

  task automatic close();
    if (received_fd != 0) $fclose(received_fd);
    received_fd = 0;
  endtask

endmodule
