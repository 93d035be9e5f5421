// bcpr_theta with behavioral spectrum slots, store, output credits and stage-2 idle
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module tb_theta;

`ifndef TB_LANES
  `define TB_LANES 4
`endif
`ifndef TB_SEGMENTS
  `define TB_SEGMENTS 10
`endif

  localparam int LANES = `TB_LANES;
  localparam int SEGMENTS = `TB_SEGMENTS;
  localparam int BEATS = `BCPR_NFFT / LANES;
  localparam int BEAT_ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam int SPEC_BEAT_W = LANES * 2 * `BCPR_IFFT_W;
  localparam int IN_BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam int OUT_BEAT_W = LANES * 8 * `BCPR_OUT_SAMPLE_W;
  localparam int THETA_BEAT_W = LANES * 4 * `BCPR_THETA_W;
  localparam int CREDITS = (`BCPR_MAX_WINDOW + LANES - 1) / LANES;
  localparam int TIMEOUT = 40 * BEATS * (SEGMENTS + 4);

  logic clk = 1'b0;
  always #1.125 clk = ~clk;
  logic                    rst_n = 1'b0;

  // DUT
  logic                    spec_done;
  logic [`BCPR_DESC_W-1:0] spec_desc;
  logic                    spec_rd_en;
  logic [             1:0] spec_rd_slot;
  logic [ BEAT_ADDR_W-1:0] spec_rd_addr;
  logic [ SPEC_BEAT_W-1:0] spec_rd_data0;
  logic [ SPEC_BEAT_W-1:0] spec_rd_data1;
  logic                    spec_release;
  logic                    store_rd_en;
  logic [             2:0] store_rd_slot;
  logic [ BEAT_ADDR_W-1:0] store_rd_addr;
  logic [   IN_BEAT_W-1:0] store_rd_data;
  logic                    store_release;
  logic [            11:0] out_credit;
  logic                    s2_start;
  logic [            11:0] s2_beats;
  logic                    s2_idle;
  logic                    y_valid;
  logic [  OUT_BEAT_W-1:0] y_data;
  logic                    y_first;
  logic                    y_last;  // internal to the unit's control
  logic [            10:0] y_index;
  logic [`BCPR_DESC_W-1:0] y_desc;

  bcpr_theta #(
      .LANES(LANES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .spec_done    (spec_done),
      .spec_desc    (spec_desc),
      .spec_rd_en   (spec_rd_en),
      .spec_rd_slot (spec_rd_slot),
      .spec_rd_addr (spec_rd_addr),
      .spec_rd_data0(spec_rd_data0),
      .spec_rd_data1(spec_rd_data1),
      .spec_release (spec_release),
      .store_rd_en  (store_rd_en),
      .store_rd_slot(store_rd_slot),
      .store_rd_addr(store_rd_addr),
      .store_rd_data(store_rd_data),
      .store_release(store_release),
      .out_credit   (out_credit),
      .s2_start     (s2_start),
      .s2_beats     (s2_beats),
      .s2_idle      (s2_idle),
      .y_valid      (y_valid),
      .y_data       (y_data),
      .y_first      (y_first),
      .y_index      (y_index),
      .y_desc       (y_desc)
  );

  assign y_last = u_dut.u_ctrl.y_last;

  // REFERENCE DATA
  logic [`BCPR_DESC_W-1:0] ref_desc [      SEGMENTS];
  logic [ BEAT_ADDR_W-1:0] ref_span [      SEGMENTS];
  logic [ SPEC_BEAT_W-1:0] ref_spec0[SEGMENTS*BEATS];
  logic [ SPEC_BEAT_W-1:0] ref_spec1[SEGMENTS*BEATS];
  logic [   IN_BEAT_W-1:0] ref_store[SEGMENTS*BEATS];
  logic [THETA_BEAT_W-1:0] ref_theta[SEGMENTS*BEATS];
  logic [  OUT_BEAT_W-1:0] ref_y    [SEGMENTS*BEATS];

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=");
    $readmemh({dir, "/desc.hex"}, ref_desc);
    $readmemh({dir, "/span.hex"}, ref_span);
    $readmemh({dir, "/spec0.hex"}, ref_spec0);
    $readmemh({dir, "/spec1.hex"}, ref_spec1);
    $readmemh({dir, "/store.hex"}, ref_store);
    $readmemh({dir, "/theta.hex"}, ref_theta);
    $readmemh({dir, "/y.hex"}, ref_y);
  end

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // SPECTRUM SLOTS
  // slot_segment is the segment a slot holds; the read model looks it up.
  int slot_segment[`BCPR_SPEC_SLOTS];
  logic [1:0] rd_slot_pipe[`BCPR_SPEC_RD_LAT];
  logic [BEAT_ADDR_W-1:0] rd_addr_pipe[`BCPR_SPEC_RD_LAT];

  always @(posedge clk) begin
    rd_slot_pipe[0] <= spec_rd_slot;
    rd_addr_pipe[0] <= spec_rd_addr;
    for (int i = 1; i < `BCPR_SPEC_RD_LAT; i++) begin
      rd_slot_pipe[i] <= rd_slot_pipe[i-1];
      rd_addr_pipe[i] <= rd_addr_pipe[i-1];
    end
  end

  always_comb begin
    automatic int segment = slot_segment[rd_slot_pipe[`BCPR_SPEC_RD_LAT-1]];
    automatic int row = segment * BEATS + rd_addr_pipe[`BCPR_SPEC_RD_LAT-1];
    spec_rd_data0 = (segment >= 0) ? ref_spec0[row] : 'x;
    spec_rd_data1 = (segment >= 0) ? ref_spec1[row] : 'x;
  end

  // STORE
  int store_segment[`BCPR_STORE_SLOTS];
  logic [2:0] st_slot_pipe[`BCPR_STORE_RD_LAT];
  logic [BEAT_ADDR_W-1:0] st_addr_pipe[`BCPR_STORE_RD_LAT];
  logic st_en_pipe[`BCPR_STORE_RD_LAT];

  always @(posedge clk) begin
    st_slot_pipe[0] <= store_rd_slot;
    st_addr_pipe[0] <= store_rd_addr;
    st_en_pipe[0]   <= store_rd_en;
    for (int i = 1; i < `BCPR_STORE_RD_LAT; i++) begin
      st_slot_pipe[i] <= st_slot_pipe[i-1];
      st_addr_pipe[i] <= st_addr_pipe[i-1];
      st_en_pipe[i]   <= st_en_pipe[i-1];
    end
  end

  always_comb begin
    automatic int segment = store_segment[st_slot_pipe[`BCPR_STORE_RD_LAT-1]];
    store_rd_data = (st_en_pipe[`BCPR_STORE_RD_LAT-1] && segment >= 0) ?
        ref_store[segment*BEATS+st_addr_pipe[`BCPR_STORE_RD_LAT-1]] : 'x;
  end

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // PRODUCER
  // A segment needs its spectrum slot back from the inverse-FFT read and its
  // store slot back from the rotation read, as upstream would.
  int released_spec = 0;
  int released_store = 0;
  int sent = 0;
  int spec_free_at[`BCPR_SPEC_SLOTS];

  always @(posedge clk) begin
    if (rst_n && spec_release) begin
      spec_free_at[released_spec%`BCPR_SPEC_SLOTS] <= cycle + BEATS + 8;
      released_spec <= released_spec + 1;
    end
    if (rst_n && store_release) begin
      check(store_rd_slot == released_store % `BCPR_STORE_SLOTS, "store_release out of order");
      store_segment[released_store%`BCPR_STORE_SLOTS] <= -1;
      released_store <= released_store + 1;
    end
  end

  initial begin
    for (int i = 0; i < `BCPR_SPEC_SLOTS; i++) begin
      slot_segment[i] = -1;
      spec_free_at[i] = 0;
    end
    for (int i = 0; i < `BCPR_STORE_SLOTS; i++) store_segment[i] = -1;
    spec_done = 1'b0;
    spec_desc = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (sent < SEGMENTS) begin
      automatic int spec_slot = sent % `BCPR_SPEC_SLOTS;
      automatic int store_slot = sent % `BCPR_STORE_SLOTS;
      automatic
      bit
      spec_ok = (sent < `BCPR_SPEC_SLOTS) ||
          (released_spec > sent - `BCPR_SPEC_SLOTS && cycle >= spec_free_at[spec_slot]);
      automatic bit store_ok = (sent - released_store < `BCPR_STORE_SLOTS);
      if (spec_ok && store_ok && ($urandom % 4 == 0)) begin
        slot_segment[spec_slot]   = sent;
        store_segment[store_slot] = sent;
        spec_done <= 1'b1;
        spec_desc <= ref_desc[sent];
        sent++;
        @(posedge clk);
        spec_done <= 1'b0;
        spec_desc <= 'x;
        repeat ($urandom % (sent < 6 ? 3 : BEATS)) @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  end

  // OUTPUT CREDITS
  // +slow_credits returns one credit in eight cycles, so theta backs up.
  int credit = CREDITS;
  int owed = 0;
  int credit_odds = $test$plusargs("slow_credits") ? 8 : 3;

  always @(posedge clk) begin
    automatic int next_credit = credit;
    automatic int next_owed = owed;
    if (!rst_n) begin
      next_credit = CREDITS;
      next_owed   = 0;
    end else begin
      if (s2_start) begin
        check(s2_beats <= credit, "s2_start without credit");
        next_credit -= s2_beats;
        next_owed += s2_beats;
      end
      if (owed > 0 && ($urandom % credit_odds == 0)) begin
        next_credit++;
        next_owed--;
      end
    end
    credit <= next_credit;
    owed   <= next_owed;
  end

  assign out_credit = credit[11:0];

  // STAGE-2 IDLE
  int idle_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_idle   <= 1'b1;
      idle_wait <= 0;
    end else if (y_valid) begin
      s2_idle   <= 1'b0;
      idle_wait <= y_last ? 3 + $urandom % 40 : 0;
    end else if (idle_wait > 1) begin
      idle_wait <= idle_wait - 1;
    end else if (idle_wait == 1) begin
      idle_wait <= 0;
      s2_idle   <= 1'b1;
    end
  end

  // THETA WRITES
  int theta_segment = 0;
  int theta_beat = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_theta_fifo.push_reg) begin
      check(theta_segment < SEGMENTS, "theta write past the last segment");
      if (theta_segment < SEGMENTS) begin
        check(u_dut.u_theta_fifo.theta_reg === ref_theta[theta_segment*BEATS+theta_beat], $sformatf(
              "theta segment %0d beat %0d: %h, expected %h",
              theta_segment,
              theta_beat,
              u_dut.u_theta_fifo.theta_reg,
              ref_theta[theta_segment*BEATS+theta_beat]
              ));
        if (theta_beat == ref_span[theta_segment]) begin
          theta_segment <= theta_segment + 1;
          theta_beat <= 0;
        end else begin
          theta_beat <= theta_beat + 1;
        end
      end
    end
  end

  // Y STREAM
  int y_segment = 0;
  int y_beat = 0;

  always @(posedge clk) begin
    if (rst_n && y_valid) begin
      if (y_segment >= SEGMENTS) begin
        check(0, "y beat past the last segment");
      end else begin
        automatic int first_beat = ref_desc[y_segment][`BCPR_D_FIRST] / LANES;
        check(y_first == (y_beat == 0), $sformatf("segment %0d beat %0d: y_first", y_segment, y_beat
              ));
        check(y_last == (y_beat == ref_span[y_segment]), $sformatf(
              "segment %0d beat %0d: y_last", y_segment, y_beat));
        check(y_index == (first_beat + y_beat) * LANES, $sformatf(
              "segment %0d beat %0d: y_index %0d", y_segment, y_beat, y_index));
        check(y_desc === ref_desc[y_segment], $sformatf("segment %0d: y_desc", y_segment));
        check(y_data === ref_y[y_segment*BEATS+y_beat], $sformatf(
              "segment %0d beat %0d: y %h, expected %h",
              y_segment,
              y_beat,
              y_data,
              ref_y[y_segment*BEATS+y_beat]
              ));
        if (y_last) begin
          y_segment <= y_segment + 1;
          y_beat <= 0;
        end else begin
          y_beat <= y_beat + 1;
        end
      end
    end
  end

  // LATENCY
  // Measured on the first segment, which meets an idle unit.
  int done_cycle = -1;
  int push_cycle = -1;
  int start_cycle = -1;
  int y_cycle = -1;

  // Cycles a ready segment waited on theta FIFO room, credits or stage-2 idle
  int room_waits = 0;
  int credit_waits = 0;
  int idle_waits = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ctrl.head_valid_reg && !u_dut.u_ctrl.room_ok_reg && !spec_rd_en)
      room_waits <= room_waits + 1;
    if (rst_n && u_dut.u_ctrl.s2_ptr_reg != u_dut.u_ctrl.started_ptr_reg &&
        !u_dut.u_ctrl.s2_busy_reg) begin
      if (!u_dut.u_ctrl.credit_ok_reg) credit_waits <= credit_waits + 1;
      else if (!s2_idle) idle_waits <= idle_waits + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (spec_done && done_cycle < 0) done_cycle <= cycle;
      if (u_dut.u_theta_fifo.push_reg && push_cycle < 0) push_cycle <= cycle;
      if (s2_start && start_cycle < 0) start_cycle <= cycle;
      if (y_valid && y_cycle < 0) y_cycle <= cycle;
    end
  end

  // END OF TEST
  initial begin
    wait (rst_n);
    fork
      wait (y_segment == SEGMENTS && released_store == SEGMENTS);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $fatal(1, "timeout: %0d of %0d segments out", y_segment, SEGMENTS);
      end
    join_any
    repeat (20) @(posedge clk);
    check(u_dut.u_ctrl.free_reg == 2 * BEATS, "theta FIFO space not returned");
    check(!u_dut.u_theta_fifo.out_valid, "theta FIFO not empty at the end");
    check(released_spec == SEGMENTS, "spec_release count");
    $display(
        "latency: spec_done to first theta push %0d cycles, s2_start to first y beat %0d cycles",
        push_cycle - done_cycle, y_cycle - start_cycle);
    $display("waits: %0d cycles on theta FIFO room, %0d on credits, %0d on stage-2 idle",
             room_waits, credit_waits, idle_waits);
    $display("theta LANES %0d: %0d passed, %0d failed", LANES, passed, failed);
    if (failed != 0) $fatal(1, "theta test failed");
    $finish;
  end

endmodule
