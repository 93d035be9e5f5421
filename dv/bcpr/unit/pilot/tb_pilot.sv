// Unit test of bcpr_pilot against the Python reference
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module tb_pilot;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam integer LANES = `TB_LANES;
  localparam integer BEAT_W = LANES * 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer LANE_EST_W = 8 * 5 * 2 * `BCPR_EST_W;
  localparam integer EST_BEAT_W = LANES * LANE_EST_W;
  localparam integer CAP_W = 8 * 2 * `BCPR_EST_W;
  localparam integer DESC_W = `BCPR_DESC_W;
  localparam integer PIPE = 7;  // y beat to w beat, less the y delay

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  y_valid = 1'b0;
  logic [    BEAT_W-1:0] y_data = '0;
  logic                  y_first = 1'b0;
  logic                  y_last = 1'b0;
  logic [          10:0] y_index = '0;
  logic [    DESC_W-1:0] y_desc = '0;
  logic                  tbl_bank = 1'b0;
  logic                  p_req = 1'b0;
  logic                  p_we = 1'b0;
  logic [           7:0] p_addr = '0;
  logic [          15:0] p_wdata = '0;
  logic                  p_ack;
  logic [          15:0] p_rdata;
  logic                  s2_idle;
  logic                  w_valid;
  logic [    BEAT_W-1:0] w_y;
  logic [EST_BEAT_W-1:0] w_est;
  logic [   LANES*5-1:0] w_row;
  logic [     LANES-1:0] w_lane_en;
  logic [     LANES-1:0] w_pilot;
  logic                  w_first;
  logic                  w_last;
  logic [    DESC_W-1:0] w_desc;
  logic                  cap_valid;
  logic [     CAP_W-1:0] cap_est;
  logic [           6:0] cap_index;
  logic [           3:0] cap_seq;

  always #1 clk = ~clk;

  // CYCLE WATCHDOG
  longint watchdog_cycles = 0;
  longint watchdog_limit = 20_000_000;
  initial void'($value$plusargs("timeout_cycles=%d", watchdog_limit));
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > watchdog_limit)
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
  end

  bcpr_pilot #(
      .LANES(LANES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .y_valid  (y_valid),
      .y_data   (y_data),
      .y_first  (y_first),
      .y_index  (y_index),
      .y_desc   (y_desc),
      .tbl_bank (tbl_bank),
      .p_req    (p_req),
      .p_we     (p_we),
      .p_addr   (p_addr),
      .p_wdata  (p_wdata),
      .p_ack    (p_ack),
      .p_rdata  (p_rdata),
      .s2_idle  (s2_idle),
      .w_valid  (w_valid),
      .w_y      (w_y),
      .w_est    (w_est),
      .w_row    (w_row),
      .w_lane_en(w_lane_en),
      .w_pilot  (w_pilot),
      .w_first  (w_first),
      .w_last   (w_last),
      .w_desc   (w_desc),
      .cap_valid(cap_valid),
      .cap_est  (cap_est),
      .cap_index(cap_index),
      .cap_seq  (cap_seq)
  );

  // EXPECTED W BEATS AND CAPTURES
  typedef struct {
    logic [LANES-1:0]      enables;
    logic [LANES-1:0]      pilots;
    logic [LANES*5-1:0]    rows;
    logic [LANES-1:0]      compare;
    logic [BEAT_W-1:0]     y;
    logic [EST_BEAT_W-1:0] est;
    int                    offset;
    int                    segment;
    bit                    first;
    bit                    last;
  } w_beat_t;

  typedef struct {
    logic [6:0]       index;
    logic [CAP_W-1:0] est;
    logic [3:0]       seq;
  } capture_t;

  w_beat_t               w_q                [$];
  capture_t              cap_q              [$];
  logic     [DESC_W-1:0] segment_desc       [int];
  int                    segment_start      [int];

  int                    errors = 0;
  int                    w_beats = 0;
  int                    captures = 0;
  int                    cycle = 0;
  int                    last_y_cycle = -10;
  int                    latency_seen       [int];
  string                 dir;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (y_valid) last_y_cycle <= cycle;
  end

  // W CHECK
  always @(posedge clk) begin
    if (rst_n && w_valid) begin
      if (w_q.size() == 0) begin
        fail($sformatf("unexpected w beat at cycle %0d", cycle));
      end else begin
        w_beat_t beat;
        beat = w_q.pop_front();
        if (cycle != segment_start[beat.segment] + beat.offset + PIPE)
          fail($sformatf(
               "segment %0d: w beat at cycle %0d, expected %0d",
               beat.segment,
               cycle,
               segment_start[beat.segment] + beat.offset + PIPE
               ));
        latency_seen[beat.segment] = cycle - segment_start[beat.segment];
        if (w_lane_en !== beat.enables || w_pilot !== beat.pilots || w_row !== beat.rows)
          fail($sformatf(
               "segment %0d: lane flags %b %b %h, expected %b %b %h",
               beat.segment,
               w_lane_en,
               w_pilot,
               w_row,
               beat.enables,
               beat.pilots,
               beat.rows
               ));
        if (w_y !== beat.y) fail($sformatf("segment %0d: w_y", beat.segment));
        for (int lane = 0; lane < LANES; lane++) begin
          if (beat.compare[lane] && w_est[LANE_EST_W*lane+:LANE_EST_W] !== beat.est[LANE_EST_W*lane+:LANE_EST_W])
            fail($sformatf(
                 "segment %0d: estimates of lane %0d: %h expected %h",
                 beat.segment,
                 lane,
                 w_est[LANE_EST_W*lane+:LANE_EST_W],
                 beat.est[LANE_EST_W*lane+:LANE_EST_W]
                 ));
        end
        if (w_first !== beat.first || w_last !== beat.last)
          fail($sformatf("segment %0d: first/last %b%b", beat.segment, w_first, w_last));
        if (w_desc !== segment_desc[beat.segment])
          fail($sformatf("segment %0d: w_desc", beat.segment));
      end
      w_beats++;
    end
  end

  // CAPTURE CHECK
  always @(posedge clk) begin
    if (rst_n && cap_valid) begin
      if (cap_q.size() == 0) begin
        fail($sformatf("unexpected capture of pilot %0d", cap_index));
      end else begin
        capture_t expected;
        expected = cap_q.pop_front();
        if (cap_index !== expected.index || cap_est !== expected.est || cap_seq !== expected.seq)
          fail($sformatf(
               "capture %0d/%h/%0d, expected %0d/%h/%0d",
               cap_index,
               cap_est,
               cap_seq,
               expected.index,
               expected.est,
               expected.seq
               ));
      end
      captures++;
    end
  end

  // STIMULUS
  initial begin
    int fd;
    int we, bank, entry;
    logic [31:0] wdata, rdata;
    string tag;
    logic [DESC_W-1:0] desc;
    int beats, expected, capture_count, gap;
    int segment;
    logic [10:0] index_q[$];
    logic [BEAT_W-1:0] data_q[$];
    logic [10:0] index;
    logic [BEAT_W-1:0] data;
    w_beat_t beat;
    capture_t capture;
    int expected_w;
    int expected_captures;
    w_beat_t seg_w[$];
    capture_t seg_cap[$];
    w_beat_t last_w[$];
    capture_t last_cap[$];
    logic [10:0] last_index_q[$];
    logic [BEAT_W-1:0] last_data_q[$];
    logic [DESC_W-1:0] last_desc;
    int last_beats;
    int last_gap;
    int cut;

    expected_w = 0;
    expected_captures = 0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "missing +dir");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // PILOT TABLE
    fd = $fopen({dir, "/table.txt"}, "r");
    if (fd == 0) $fatal(1, "missing table.txt");
    while ($fscanf(
        fd, "%h %h %h %h %h", we, bank, entry, wdata, rdata
    ) == 5) begin
      @(negedge clk);
      p_req = 1'b1;
      p_we = we[0];
      tbl_bank = bank[0];
      p_addr = entry[7:0];
      p_wdata = wdata[15:0];
      do @(posedge clk); while (!p_ack);
      if (!we[0] && {16'd0, p_rdata} !== rdata)
        fail($sformatf("table read %0d bank %0d: %h expected %h", entry, bank, p_rdata, rdata));
      @(negedge clk);
      p_req = 1'b0;
    end
    $fclose(fd);

    // SEGMENTS
    fd = $fopen({dir, "/segments.txt"}, "r");
    if (fd == 0) $fatal(1, "missing segments.txt");
    segment = 0;
    while ($fscanf(
        fd, "%s %h %d %d %d %h", tag, desc, beats, expected, capture_count, gap
    ) == 6) begin
      if (tag != "S") $fatal(1, "bad segment record");
      index_q.delete();
      data_q.delete();
      for (int i = 0; i < beats; i++) begin
        if ($fscanf(fd, "%s %h %h", tag, index, data) != 3 || tag != "Y") $fatal(1, "bad y record");
        index_q.push_back(index);
        data_q.push_back(data);
      end
      for (int i = 0; i < expected; i++) begin
        if ($fscanf(
                fd,
                "%s %h %h %h %h %h %h %h",
                tag,
                beat.enables,
                beat.pilots,
                beat.rows,
                beat.compare,
                beat.y,
                beat.est,
                beat.offset
            ) != 8 || tag != "W")
          $fatal(1, "bad w record");
        beat.segment = segment;
        beat.first = (i == 0);
        beat.last = (i == expected - 1);
        w_q.push_back(beat);
        if (i == 0) seg_w.delete();
        seg_w.push_back(beat);
      end
      seg_cap.delete();
      for (int i = 0; i < capture_count; i++) begin
        if ($fscanf(
                fd, "%s %h %h %h", tag, capture.index, capture.est, capture.seq
            ) != 4 || tag != "C")
          $fatal(1, "bad capture record");
        cap_q.push_back(capture);
        seg_cap.push_back(capture);
      end
      // the segment with the longest w stream is replayed around a reset
      if (expected > last_w.size()) begin
        last_w = seg_w;
        last_cap = seg_cap;
        last_index_q = index_q;
        last_data_q = data_q;
        last_desc = desc;
        last_beats = beats;
        last_gap = gap;
      end
      expected_w += expected;
      expected_captures += capture_count;
      segment_desc[segment] = desc;

      // Start rule of the stage-1 side: pilot idle and two cycles after the last y beat
      @(negedge clk);
      while (!s2_idle || cycle - last_y_cycle < 2) @(negedge clk);
      repeat (gap) @(negedge clk);
      segment_start[segment] = cycle;
      for (int i = 0; i < beats; i++) begin
        y_valid = 1'b1;
        y_first = (i == 0);
        y_last  = (i == beats - 1);
        y_index = index_q[i];
        y_data  = data_q[i];
        y_desc  = desc;
        @(negedge clk);
      end
      y_valid = 1'b0;
      y_first = 1'b0;
      y_last  = 1'b0;
      segment++;
    end
    $fclose(fd);
    if (segment == 0) $fatal(1, "no segments");

    while (!s2_idle) @(negedge clk);
    repeat (20) @(negedge clk);
    if (w_q.size() != 0) fail($sformatf("%0d w beats missing", w_q.size()));
    if (cap_q.size() != 0) fail($sformatf("%0d captures missing", cap_q.size()));

    // RESET IN MID-SEGMENT
    // The longest segment is sent again and cut by a reset once its w beats have
    // begun. During and after the reset y_index rests on the window's first
    // beat, at a pilot position, so that stale pipeline state would start a
    // w stream or a capture if any valid survived the reset.
    segment_desc[segment] = last_desc;
    foreach (last_w[i]) begin
      beat = last_w[i];
      beat.segment = segment;
      w_q.push_back(beat);
    end
    foreach (last_cap[i]) cap_q.push_back(last_cap[i]);
    @(negedge clk);
    segment_start[segment] = cycle;
    cut = 0;
    for (int i = 0; i < last_beats; i++) begin
      y_valid = 1'b1;
      y_first = (i == 0);
      y_last  = (i == last_beats - 1);
      y_index = last_index_q[i];
      y_data  = last_data_q[i];
      y_desc  = last_desc;
      @(negedge clk);
      if (w_beats > expected_w + 2) begin
        cut = i;
        break;
      end
    end
    if (cut == 0) fail("the reset did not cut a w stream");
    rst_n   = 1'b0;
    y_valid = 1'b0;
    y_first = 1'b0;
    y_last  = 1'b0;
    y_index = last_desc[`BCPR_D_START] & ~(LANES - 1);
    @(negedge clk);
    w_q.delete();
    cap_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) begin
      if (!s2_idle) fail("s2_idle low after reset with no y beat");
      @(negedge clk);
    end
    segment++;

    // and once more in full after the reset
    segment_desc[segment] = last_desc;
    foreach (last_w[i]) begin
      beat = last_w[i];
      beat.segment = segment;
      w_q.push_back(beat);
    end
    foreach (last_cap[i]) cap_q.push_back(last_cap[i]);
    repeat (last_gap) @(negedge clk);
    segment_start[segment] = cycle;
    for (int i = 0; i < last_beats; i++) begin
      y_valid = 1'b1;
      y_first = (i == 0);
      y_last  = (i == last_beats - 1);
      y_index = last_index_q[i];
      y_data  = last_data_q[i];
      y_desc  = last_desc;
      @(negedge clk);
    end
    y_valid = 1'b0;
    y_first = 1'b0;
    y_last  = 1'b0;
    segment++;
    while (!s2_idle) @(negedge clk);
    repeat (20) @(negedge clk);
    if (w_q.size() != 0) fail($sformatf("%0d w beats missing after reset", w_q.size()));
    if (cap_q.size() != 0) fail($sformatf("%0d captures missing after reset", cap_q.size()));
    $display("%0d segments, %0d w beats, %0d captures", segment, w_beats, captures);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
