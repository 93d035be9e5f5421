// Unit test of bcpr_out with random windows, credit-driven starts and sink stalls
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module tb_bcpr_out;

`ifndef TB_LANES
  `define TB_LANES 4
`endif
`ifndef TB_SEGMENTS
  `define TB_SEGMENTS 60
`endif

  localparam int LANES = `TB_LANES;
  localparam int SEGMENTS = `TB_SEGMENTS;
  localparam int LANE_W = 8 * `BCPR_OUT_SAMPLE_W;
  localparam int BEAT_W = LANES * LANE_W;
  localparam int DEPTH = `BCPR_MAX_WINDOW / LANES;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    z_valid = 1'b0;
  logic [      BEAT_W-1:0] z_data = '0;
  logic [       LANES-1:0] z_pilot = '0;
  logic                    z_first = 1'b0;
  logic                    z_last = 1'b0;
  logic [`BCPR_DESC_W-1:0] z_desc = '0;
  logic                    s2_start = 1'b0;
  logic [            11:0] s2_beats = '0;
  logic [            11:0] out_credit;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready = 1'b0;
  logic [      BEAT_W-1:0] m_axis_tdata;
  logic [     LANES*8-1:0] m_axis_tuser;
  logic                    m_axis_tlast;
  logic                    seg_done;
  logic                    seg_done_bank;

  always #1 clk = ~clk;

  bcpr_out #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .z_valid      (z_valid),
      .z_data       (z_data),
      .z_pilot      (z_pilot),
      .z_first      (z_first),
      .z_last       (z_last),
      .z_desc       (z_desc),
      .s2_start     (s2_start),
      .s2_beats     (s2_beats),
      .out_credit   (out_credit),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .seg_done     (seg_done),
      .seg_done_bank(seg_done_bank)
  );

  // SEGMENT PLAN
  // one more entry for the window sent after the reset
  int plan_start[SEGMENTS+1];
  int plan_len  [SEGMENTS+1];
  bit plan_bank [SEGMENTS+1];

  typedef struct {
    logic [BEAT_W-1:0]  data;
    logic [LANES*8-1:0] user;
    logic               last;
  } beat_t;

  beat_t expected[$];
  int errors = 0;
  int cycle = 0;
  int reserved_beats = 0;
  int taken_beats = 0;
  int windows_out = 0;
  int done_count = 0;
  int credit_waits = 0;
  int stall_pct = 20;
  bit sink_hold = 1'b0;
  int reserved_count = 0;
  int reserve_cycle[SEGMENTS];

  function automatic logic [LANE_W-1:0] random_lane();
    logic [LANE_W-1:0] value;
    for (int word = 0; word < LANE_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  initial begin
    for (int n = 0; n < SEGMENTS; n++) begin
      automatic int kind = $urandom_range(0, 9);
      if (kind == 0) begin
        plan_len[n] = `BCPR_MAX_WINDOW;
      end else if (kind == 1) begin
        plan_len[n] = 4;
      end else if (kind < 5) begin
        plan_len[n] = 4 * $urandom_range(1, 40);
      end else begin
        plan_len[n] = 4 * $urandom_range(1, `BCPR_MAX_WINDOW / 4);
      end
      plan_start[n] = $urandom_range(0, `BCPR_NFFT - plan_len[n]);
      // every rotation, including the aligned one, in the first segments
      if (n < 8) begin
        plan_start[n] = (plan_start[n] & ~3) | (n % 4);
        if (plan_start[n] + plan_len[n] > `BCPR_NFFT) plan_start[n] = plan_start[n] - 4;
      end
      plan_bank[n] = $urandom_range(0, 1);
    end
  end

  // STAGE-2 STARTS
  // Reserves a window as soon as the credit covers it, as the theta unit does.
  initial begin
    @(posedge clk iff rst_n);
    for (int n = 0; n < SEGMENTS; n++) begin
      automatic int beats = plan_len[n] / LANES;
      repeat ($urandom_range(0, 30)) @(posedge clk);
      if (out_credit < beats) credit_waits++;
      while (out_credit < beats) @(posedge clk);
      s2_start <= 1'b1;
      s2_beats <= beats;
      @(posedge clk);
      reserve_cycle[n] = cycle;
      reserved_count   = n + 1;
      s2_start <= 1'b0;
      s2_beats <= '0;
      @(posedge clk);
    end
  end

  // Z STREAM
  initial begin
    @(posedge clk iff rst_n);
    for (int n = 0; n < SEGMENTS; n++) begin
      int first_beat;
      int last_beat;
      logic [LANE_W-1:0] symbol_data[`BCPR_NFFT];
      bit symbol_pilot[`BCPR_NFFT];
      wait (reserved_count > n);
      repeat ($urandom_range(1, 12)) @(posedge clk);

      first_beat = plan_start[n] / LANES;
      last_beat  = (plan_start[n] + plan_len[n] - 1) / LANES;
      for (int k = first_beat * LANES; k < (last_beat + 1) * LANES; k++) begin
        symbol_data[k]  = random_lane();
        symbol_pilot[k] = ($urandom_range(0, 3) == 0);
      end

      // expected output beats in window order
      for (int j = 0; j < plan_len[n] / LANES; j++) begin
        beat_t beat;
        for (int t = 0; t < LANES; t++) begin
          automatic int k = plan_start[n] + LANES * j + t;
          beat.data[t*LANE_W+:LANE_W] = symbol_data[k];
          beat.user[t*8+:8] = {8{symbol_pilot[k]}};
        end
        beat.last = (j == plan_len[n] / LANES - 1);
        expected.push_back(beat);
      end

      for (int b = first_beat; b <= last_beat; b++) begin
        logic [`BCPR_DESC_W-1:0] desc;
        z_valid <= 1'b1;
        z_first <= (b == first_beat);
        z_last  <= (b == last_beat);
        for (int t = 0; t < LANES; t++) begin
          automatic int k = LANES * b + t;
          automatic bit in_window = (k >= plan_start[n]) && (k < plan_start[n] + plan_len[n]);
          z_data[t*LANE_W+:LANE_W] <= in_window ? symbol_data[k] : random_lane();
          z_pilot[t] <= in_window ? symbol_pilot[k] : $urandom_range(0, 1);
        end
        if (b == first_beat) begin
          for (int word = 0; word < 3; word++) desc[word*32+:32] = $urandom;
          desc[`BCPR_D_START] = plan_start[n];
          desc[`BCPR_D_LEN]   = plan_len[n];
          desc[`BCPR_D_BANK]  = plan_bank[n];
          z_desc <= desc;
        end
        @(posedge clk);
      end
      z_valid <= 1'b0;
      z_first <= 1'b0;
      z_last  <= 1'b0;
      z_data  <= {(BEAT_W / 32) {$urandom}};
    end
  end

  // Z BEATS OF ONE WINDOW, FOR THE RESET TEST
  task automatic send_window(input int start, input int len, input bit bank, input bit keep,
                             input int cut_after);
    int first_beat;
    int last_beat;
    logic [`BCPR_DESC_W-1:0] desc;
    logic [LANE_W-1:0] symbol_data[`BCPR_NFFT];
    bit symbol_pilot[`BCPR_NFFT];
    first_beat = start / LANES;
    last_beat  = (start + len - 1) / LANES;
    for (int k = first_beat * LANES; k < (last_beat + 1) * LANES; k++) begin
      symbol_data[k]  = random_lane();
      symbol_pilot[k] = ($urandom_range(0, 1) == 0);
    end
    if (keep) begin
      for (int j = 0; j < len / LANES; j++) begin
        beat_t beat;
        for (int t = 0; t < LANES; t++) begin
          beat.data[t*LANE_W+:LANE_W] = symbol_data[start+LANES*j+t];
          beat.user[t*8+:8] = {8{symbol_pilot[start+LANES*j+t]}};
        end
        beat.last = (j == len / LANES - 1);
        expected.push_back(beat);
      end
    end
    for (int word = 0; word < 3; word++) desc[word*32+:32] = $urandom;
    desc[`BCPR_D_START] = start;
    desc[`BCPR_D_LEN]   = len;
    desc[`BCPR_D_BANK]  = bank;
    for (int b = first_beat; b <= last_beat; b++) begin
      if (b - first_beat == cut_after) break;
      z_valid <= 1'b1;
      z_first <= (b == first_beat);
      z_last  <= (b == last_beat);
      z_desc  <= desc;
      for (int t = 0; t < LANES; t++) begin
        z_data[t*LANE_W+:LANE_W] <= symbol_data[LANES*b+t];
        z_pilot[t] <= symbol_pilot[LANES*b+t];
      end
      @(posedge clk);
    end
    z_valid <= 1'b0;
    z_first <= 1'b0;
    z_last  <= 1'b0;
  endtask

  // SINK
  always @(posedge clk) begin
    m_axis_tready <= !sink_hold && ($urandom_range(0, 99) >= stall_pct);
  end

  initial begin
    // phases: light stalls, long stalls that exhaust the credit, no stalls
    forever begin
      stall_pct = 20;
      repeat (3000) @(posedge clk);
      stall_pct = 100;
      repeat (2500) @(posedge clk);
      stall_pct = 90;
      repeat (2000) @(posedge clk);
      stall_pct = 0;
      repeat (3000) @(posedge clk);
    end
  end

  // SCOREBOARD
  int min_credit = DEPTH;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // credit = depth - reserved + beats popped from the FIFO, and up to
      // two popped beats may still wait in the output register
      if (int'(out_credit) < DEPTH - reserved_beats + taken_beats ||
          int'(out_credit) > DEPTH - reserved_beats + taken_beats + 2) begin
        $error("credit %0d outside [%0d, %0d] at cycle %0d", out_credit,
               DEPTH - reserved_beats + taken_beats, DEPTH - reserved_beats + taken_beats + 2,
               cycle);
        errors++;
      end
      if (out_credit < min_credit) min_credit = out_credit;
      if (s2_start) reserved_beats += s2_beats;

      if (seg_done) begin
        if (seg_done_bank !== plan_bank[done_count]) begin
          $error("seg_done_bank %0b for window %0d, expected %0b", seg_done_bank, done_count,
                 plan_bank[done_count]);
          errors++;
        end
        done_count++;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        beat_t beat;
        taken_beats++;
        if (expected.size() == 0) begin
          $error("unexpected output beat at cycle %0d", cycle);
          errors++;
        end else begin
          beat = expected.pop_front();
          if (m_axis_tdata !== beat.data || m_axis_tuser !== beat.user ||
              m_axis_tlast !== beat.last) begin
            $error("window %0d beat mismatch at cycle %0d: tuser %h/%h tlast %0b/%0b data %0s",
                   windows_out, cycle, m_axis_tuser, beat.user, m_axis_tlast, beat.last,
                   (m_axis_tdata === beat.data) ? "ok" : "differs");
            errors++;
          end
          if (m_axis_tlast) begin
            if (done_count <= windows_out) begin
              $error("window %0d left before its seg_done", windows_out);
              errors++;
            end
            windows_out++;
          end
        end
      end
    end
  end

  // RUN
  initial begin
    repeat (5) @(posedge clk);
    if (m_axis_tvalid !== 1'b0) begin
      $error("m_axis_tvalid not low in reset");
      errors++;
    end
    rst_n <= 1'b1;
    fork
      begin
        wait (windows_out == SEGMENTS);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (SEGMENTS * 4000 + 20000) @(posedge clk);
        $error("timeout with %0d of %0d windows out", windows_out, SEGMENTS);
        errors++;
      end
    join_any
    disable fork;
    if (out_credit != DEPTH) begin
      $error("credit %0d after drain, expected %0d", out_credit, DEPTH);
      errors++;
    end

    // RESET IN MID-TRAFFIC
    // A window is reserved and half sent with the sink stalled, so that its
    // beats wait in the FIFO and on the port when rst_n falls. None of it may
    // leave, m_axis_tvalid is low from the second reset cycle through the
    // first cycle after reset, the credit is whole again, and a window
    // reserved in the first cycle after reset comes out intact.
    sink_hold = 1'b1;
    @(posedge clk);
    s2_start <= 1'b1;
    s2_beats <= 400 / LANES;
    @(posedge clk);
    s2_start <= 1'b0;
    s2_beats <= '0;
    repeat (3) @(posedge clk);
    send_window(5, 400, 1'b0, 1'b0, 200 / LANES);
    if (m_axis_tvalid !== 1'b1) begin
      $error("no beat waiting on the stalled port before the reset");
      errors++;
    end
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if (m_axis_tvalid !== 1'b0 || seg_done !== 1'b0) begin
        $error("m_axis_tvalid %b seg_done %b during reset", m_axis_tvalid, seg_done);
        errors++;
      end
    end
    rst_n <= 1'b1;
    sink_hold = 1'b0;
    stall_pct = 0;
    reserved_beats = 0;
    taken_beats = 0;
    plan_bank[SEGMENTS] = 1'b1;
    s2_start <= 1'b1;
    s2_beats <= 64 / LANES;
    @(posedge clk);
    s2_start <= 1'b0;
    s2_beats <= '0;
    if (m_axis_tvalid !== 1'b0) begin
      $error("m_axis_tvalid high in the first cycle after reset");
      errors++;
    end
    if (out_credit != DEPTH) begin
      $error("credit %0d in the first cycle after reset, expected %0d", out_credit, DEPTH);
      errors++;
    end
    send_window(6, 64, 1'b1, 1'b1, -1);
    repeat (200) @(posedge clk);
    if (windows_out != SEGMENTS + 1 || expected.size() != 0) begin
      $error("window after the reset not delivered whole: %0d windows, %0d beats left",
             windows_out - SEGMENTS, expected.size());
      errors++;
    end
    if (out_credit != DEPTH) begin
      $error("credit %0d after the reset test, expected %0d", out_credit, DEPTH);
      errors++;
    end
    if (done_count != SEGMENTS + 1) begin
      $error("%0d seg_done pulses for %0d windows", done_count, SEGMENTS);
      errors++;
    end
    if (credit_waits == 0) begin
      $error("no start ever waited for credit, back-pressure not exercised");
      errors++;
    end
    $display("LANES %0d: %0d windows, %0d beats, %0d starts waited for credit, minimum credit %0d",
             LANES, windows_out, taken_beats, credit_waits, min_credit);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
