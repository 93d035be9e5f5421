// Unit test of bceq_mimo and bceq_adapt against the Python reference
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module tb_eq;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam integer LANES = `TB_LANES;
  localparam integer IN_W = LANES * 4 * 2 * `BCEQ_X_W;
  localparam integer OUT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam integer DW = `BCEQ_DESC_W;
  localparam integer STATE_W = `BCEQ_TAP_WORDS * `BCEQ_TAP_W;
  localparam integer TABLE_W = 2 * `BCEQ_RINGS * `BCEQ_R2_W;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            eq_in_valid = 1'b0;
  logic [                IN_W-1:0] eq_in_data = '0;
  logic                            eq_in_first = 1'b0;
  logic                            eq_in_last = 1'b0;
  logic [                  DW-1:0] eq_in_desc = '0;
  logic                            out_in_valid;
  logic [               OUT_W-1:0] out_in_data;
  logic                            out_in_last;
  logic [             TABLE_W-1:0] ring_radius;
  logic [             TABLE_W-1:0] ring_threshold;
  logic [2*`BCEQ_RING_COUNT_W-1:0] ring_count;
  logic [        2*`BCEQ_R2_W-1:0] cma_radius;
  logic                            stg_we = 1'b0;
  logic [    `BCEQ_TAP_WORD_W-1:0] stg_addr = '0;
  logic [         `BCEQ_TAP_W-1:0] stg_wdata = '0;
  logic                            tap_rd_snapshot = 1'b0;
  logic [    `BCEQ_TAP_WORD_W-1:0] tap_rd_addr = '0;
  logic [         `BCEQ_TAP_W-1:0] tap_rd_data;
  logic                            snap_req = 1'b0;
  logic                            snap_done;
  logic                            load_done;
  logic                            seg_done;
  logic                            seg_done_bank;
  logic [        `BCEQ_EPOW_W-1:0] seg_epow;
  logic                            tap_saturated;
  logic [         `BCEQ_SEQ_W-1:0] event_seq;

  always #1 clk = ~clk;

  bceq_eq_pair #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .eq_in_valid    (eq_in_valid),
      .eq_in_data     (eq_in_data),
      .eq_in_first    (eq_in_first),
      .eq_in_last     (eq_in_last),
      .eq_in_desc     (eq_in_desc),
      .out_in_valid   (out_in_valid),
      .out_in_data    (out_in_data),
      .out_in_last    (out_in_last),
      .ring_radius    (ring_radius),
      .ring_threshold (ring_threshold),
      .ring_count     (ring_count),
      .cma_radius     (cma_radius),
      .stg_we         (stg_we),
      .stg_addr       (stg_addr),
      .stg_wdata      (stg_wdata),
      .tap_rd_snapshot(tap_rd_snapshot),
      .tap_rd_addr    (tap_rd_addr),
      .tap_rd_data    (tap_rd_data),
      .snap_req       (snap_req),
      .snap_done      (snap_done),
      .load_done      (load_done),
      .seg_done       (seg_done),
      .seg_done_bank  (seg_done_bank),
      .seg_epow       (seg_epow),
      .tap_saturated  (tap_saturated),
      .event_seq      (event_seq)
  );

  // EXPECTED VALUES
  logic                exp_last       [$];
  logic  [  OUT_W-1:0] exp_out        [$];
  int                  exp_close_sat  [$];
  logic  [STATE_W-1:0] exp_close_state[$];
  logic  [        7:0] exp_seg_seq    [$];
  logic                exp_seg_bank   [$];
  logic  [       31:0] exp_seg_epow   [$];
  logic  [        3:0] exp_pulses     [int];
  logic  [        7:0] exp_load_seq   [$];
  logic  [        7:0] exp_snap_seq   [$];
  logic  [STATE_W-1:0] exp_snap_state [$];
  logic  [STATE_W-1:0] exp_staged;

  string               dir;
  string               dump_name;
  int                  dump;
  int                  errors = 0;
  int                  checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $error("%s", what);
  endtask

  initial begin
    int handle;
    logic [7:0] seq;
    logic bank;
    logic [31:0] epow;
    int saturated;
    logic [STATE_W-1:0] state;
    logic last;
    logic [OUT_W-1:0] beat;
    int at;
    logic [3:0] pulse;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = {dir, "/dump.txt"};
    handle = $fopen({dir, "/tables.txt"}, "r");
    void'($fscanf(handle, "%h\n%h\n%h\n%h\n", ring_radius, ring_threshold, ring_count, cma_radius));
    $fclose(handle);
    handle = $fopen({dir, "/exp_out.txt"}, "r");
    while ($fscanf(
        handle, "%h %h\n", last, beat
    ) == 2) begin
      exp_last.push_back(last);
      exp_out.push_back(beat);
    end
    $fclose(handle);
    handle = $fopen({dir, "/exp_close.txt"}, "r");
    while ($fscanf(
        handle, "%h %h %h %h %h\n", seq, bank, epow, saturated, state
    ) == 5) begin
      exp_close_sat.push_back(saturated);
      exp_close_state.push_back(state);
    end
    $fclose(handle);
    handle = $fopen({dir, "/exp_seg.txt"}, "r");
    while ($fscanf(
        handle, "%h %h %h\n", seq, bank, epow
    ) == 3) begin
      exp_seg_seq.push_back(seq);
      exp_seg_bank.push_back(bank);
      exp_seg_epow.push_back(epow);
    end
    $fclose(handle);
    handle = $fopen({dir, "/exp_events.txt"}, "r");
    while ($fscanf(handle, "%d %h\n", at, pulse) == 2) exp_pulses[at] = pulse;
    $fclose(handle);
    handle = $fopen({dir, "/exp_load.txt"}, "r");
    while ($fscanf(handle, "%h\n", seq) == 1) exp_load_seq.push_back(seq);
    $fclose(handle);
    handle = $fopen({dir, "/exp_snap.txt"}, "r");
    while ($fscanf(
        handle, "%h %h\n", seq, state
    ) == 2) begin
      exp_snap_seq.push_back(seq);
      exp_snap_state.push_back(state);
    end
    $fclose(handle);
    handle = $fopen({dir, "/exp_staged.txt"}, "r");
    void'($fscanf(handle, "%h\n", exp_staged));
    $fclose(handle);
    dump = $fopen(dump_name, "w");
  end

  // STIMULUS, ONE LINE A CYCLE
  logic stim_done = 1'b0;

  initial begin
    int handle;
    logic reset;
    logic valid;
    logic first;
    logic last;
    logic [DW-1:0] desc;
    logic [IN_W-1:0] data;
    logic we;
    logic [6:0] addr;
    logic [23:0] wdata;
    logic snap;

    #0;
    handle = $fopen({dir, "/stim.txt"}, "r");
    while ($fscanf(
        handle,
        "%h %h %h %h %h %h %h %h %h %h\n",
        reset,
        valid,
        first,
        last,
        desc,
        data,
        we,
        addr,
        wdata,
        snap
    ) == 10) begin
      @(negedge clk);
      rst_n       <= !reset;
      eq_in_valid <= valid;
      eq_in_first <= first;
      eq_in_last  <= last;
      eq_in_desc  <= desc;
      eq_in_data  <= data;
      stg_we      <= we;
      stg_addr    <= addr;
      stg_wdata   <= wdata;
      snap_req    <= snap;
    end
    $fclose(handle);
    @(negedge clk);
    eq_in_valid <= 1'b0;
    stg_we      <= 1'b0;
    snap_req    <= 1'b0;
    stim_done   <= 1'b1;
  end

  // CYCLE OF THE STIMULUS LINE SAMPLED AT EACH EDGE
  int cycle = -1;

  always @(negedge clk) cycle <= cycle + 1;

  // EVENT PULSES, EVERY CYCLE OUT OF RESET
  int pulse_errors = 0;

  always @(posedge clk) begin
    logic [3:0] expected;
    if (rst_n) begin
      expected = exp_pulses.exists(cycle) ? exp_pulses[cycle] : 4'b0000;
      checks++;
      if ({seg_done, snap_done, load_done, tap_saturated} !== expected) begin
        pulse_errors++;
        fail($sformatf(
             "cycle %0d: seg_done %b snap_done %b load_done %b tap_saturated %b, expected %b",
             cycle,
             seg_done,
             snap_done,
             load_done,
             tap_saturated,
             expected
             ));
      end
    end
  end

  // OUTPUT BEATS
  int beats_seen = 0;

  always @(posedge clk) begin
    if (rst_n && out_in_valid) begin
      checks++;
      if (beats_seen >= exp_out.size()) begin
        fail("extra output beat");
      end else begin
        if (out_in_data !== exp_out[beats_seen] || out_in_last !== exp_last[beats_seen])
          fail($sformatf(
               "beat %0d: %h last %b, expected %h last %b",
               beats_seen,
               out_in_data,
               out_in_last,
               exp_out[beats_seen],
               exp_last[beats_seen]
               ));
      end
      $fdisplay(dump, "out %b %h", out_in_last, out_in_data);
      beats_seen++;
    end
  end

  // TAP STATE AT EACH WINDOW END
  int windows_seen = 0;
  int pulses = 0;

  always @(posedge clk) begin
    int window_pulses;
    if (!rst_n) begin
      pulses <= 0;
    end else begin
      window_pulses = pulses + tap_saturated;
      if (dut.err_close) begin
        checks++;
        if (windows_seen >= exp_close_state.size()) begin
          fail("extra window end");
        end else begin
          if (dut.u_adapt.state !== exp_close_state[windows_seen])
            fail($sformatf("window %0d: tap state differs", windows_seen));
          if (window_pulses != exp_close_sat[windows_seen])
            fail($sformatf(
                 "window %0d: %0d saturating beats, expected %0d",
                 windows_seen,
                 window_pulses,
                 exp_close_sat[windows_seen]
                 ));
        end
        $fdisplay(dump, "close %0d %h", window_pulses, dut.u_adapt.state);
        windows_seen++;
        pulses <= 0;
      end else begin
        pulses <= window_pulses;
      end
    end
  end

  // EVENTS
  int seg_seen = 0;
  int load_seen = 0;
  int snap_seen = 0;
  int reads_pending = 0;
  logic [STATE_W-1:0] snap_expected;

  always @(posedge clk) begin
    if (rst_n && (seg_done + load_done + snap_done > 1)) fail("two events in one cycle");
    if (rst_n && seg_done) begin
      checks++;
      if (seg_seen >= exp_seg_seq.size()) begin
        fail("extra seg_done");
      end else if (event_seq !== exp_seg_seq[seg_seen] || seg_done_bank !== exp_seg_bank[seg_seen] ||
                   seg_epow !== exp_seg_epow[seg_seen]) begin
        fail($sformatf(
             "seg_done %0d: seq %h bank %b epow %h, expected %h %b %h",
             seg_seen,
             event_seq,
             seg_done_bank,
             seg_epow,
             exp_seg_seq[seg_seen],
             exp_seg_bank[seg_seen],
             exp_seg_epow[seg_seen]
             ));
      end
      $fdisplay(dump, "seg %h %b %h", event_seq, seg_done_bank, seg_epow);
      seg_seen++;
    end
    if (rst_n && load_done) begin
      checks++;
      if (load_seen >= exp_load_seq.size()) fail("extra load_done");
      else if (event_seq !== exp_load_seq[load_seen])
        fail($sformatf("load_done seq %h, expected %h", event_seq, exp_load_seq[load_seen]));
      $fdisplay(dump, "load %h", event_seq);
      load_seen++;
    end
    if (rst_n && snap_done) begin
      checks++;
      if (snap_seen >= exp_snap_seq.size()) begin
        fail("extra snap_done");
      end else begin
        if (event_seq !== exp_snap_seq[snap_seen])
          fail($sformatf("snap_done seq %h, expected %h", event_seq, exp_snap_seq[snap_seen]));
        snap_expected = exp_snap_state[snap_seen];
        reads_pending <= 1;
      end
      $fdisplay(dump, "snap %h", event_seq);
      snap_seen++;
    end
  end

  // SNAPSHOT AND STAGED READ-BACK THROUGH THE READ PORT
  task automatic read_set(input logic snapshot, input logic [STATE_W-1:0] expected,
                          input string what);
    logic [STATE_W-1:0] words;
    for (int word = 0; word < `BCEQ_TAP_WORDS; word++) begin
      @(negedge clk);
      tap_rd_snapshot <= snapshot;
      tap_rd_addr     <= word;
      @(posedge clk);
      #0.1;
      words[`BCEQ_TAP_W*word+:`BCEQ_TAP_W] = tap_rd_data;
    end
    checks++;
    if (words !== expected) fail($sformatf("%s read-back differs", what));
    $fdisplay(dump, "%s %h", what, words);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (reads_pending != 0) begin
        reads_pending = 0;
        read_set(1'b1, snap_expected, "snapshot");
      end
    end
  end

  // END
  initial begin
    wait (stim_done);
    repeat (200) @(posedge clk);
    read_set(1'b0, exp_staged, "staged");
    if (beats_seen != exp_out.size())
      fail($sformatf("%0d beats, expected %0d", beats_seen, exp_out.size()));
    if (windows_seen != exp_close_state.size())
      fail($sformatf("%0d window ends, expected %0d", windows_seen, exp_close_state.size()));
    if (seg_seen != exp_seg_seq.size())
      fail($sformatf("%0d seg_done, expected %0d", seg_seen, exp_seg_seq.size()));
    if (load_seen != exp_load_seq.size())
      fail($sformatf("%0d load_done, expected %0d", load_seen, exp_load_seq.size()));
    if (snap_seen != exp_snap_seq.size())
      fail($sformatf("%0d snap_done, expected %0d", snap_seen, exp_snap_seq.size()));
    $fclose(dump);
    $display("%0d beats, %0d windows, %0d checks, %0d errors (%0d cycles with wrong event pulses)",
             beats_seen, windows_seen, checks, errors, pulse_errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "watchdog");
  end

endmodule
