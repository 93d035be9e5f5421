// Unit test of bcpr_wiener against the Python reference
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module tb_wiener;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam integer LANES = `TB_LANES;
  localparam integer BEAT_W = LANES * 8 * `BCPR_OUT_SAMPLE_W;
  localparam integer EST_BEAT_W = LANES * 8 * 5 * 2 * `BCPR_EST_W;
  localparam integer DESC_W = `BCPR_DESC_W;
  localparam integer LATENCY = 33;  // w beat to z beat
  localparam integer EVT_LATENCY = 11;  // w beat to its zero-estimate pulse

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  w_valid = 1'b0;
  logic [    BEAT_W-1:0] w_y = '0;
  logic [EST_BEAT_W-1:0] w_est = '0;
  logic [   LANES*5-1:0] w_row = '0;
  logic [     LANES-1:0] w_lane_en = '0;
  logic [     LANES-1:0] w_pilot = '0;
  logic                  w_first = 1'b0;
  logic                  w_last = 1'b0;
  logic [    DESC_W-1:0] w_desc = '0;
  logic                  tbl_bank = 1'b0;
  logic                  d_req = 1'b0;
  logic                  d_we = 1'b0;
  logic [          13:0] d_addr = '0;
  logic [          31:0] d_wdata = '0;
  logic                  d_ack;
  logic [          31:0] d_rdata;
  logic                  z_valid;
  logic [    BEAT_W-1:0] z_data;
  logic [     LANES-1:0] z_lane_en;
  logic [     LANES-1:0] z_pilot;
  logic                  z_first;
  logic                  z_last;
  logic [    DESC_W-1:0] z_desc;
  logic                  evt_est_zero;

  always #1 clk = ~clk;

  // CYCLE WATCHDOG
  longint watchdog_cycles = 0;
  longint watchdog_limit = 20_000_000;
  initial void'($value$plusargs("timeout_cycles=%d", watchdog_limit));
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > watchdog_limit) $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
  end

  bcpr_wiener #(
      .LANES(LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .w_valid     (w_valid),
      .w_y         (w_y),
      .w_est       (w_est),
      .w_row       (w_row),
      .w_lane_en   (w_lane_en),
      .w_pilot     (w_pilot),
      .w_first     (w_first),
      .w_last      (w_last),
      .w_desc      (w_desc),
      .tbl_bank    (tbl_bank),
      .d_req       (d_req),
      .d_we        (d_we),
      .d_addr      (d_addr),
      .d_wdata     (d_wdata),
      .d_ack       (d_ack),
      .d_rdata     (d_rdata),
      .z_valid     (z_valid),
      .z_data      (z_data),
      .z_lane_en   (z_lane_en),
      .z_pilot     (z_pilot),
      .z_first     (z_first),
      .z_last      (z_last),
      .z_desc      (z_desc),
      .evt_est_zero(evt_est_zero)
  );

  // EXPECTED BEATS
  logic               first_q             [$];
  logic               last_q              [$];
  logic  [ LANES-1:0] enable_q            [$];
  logic  [ LANES-1:0] pilot_q             [$];
  logic  [DESC_W-1:0] desc_q              [$];
  logic  [BEAT_W-1:0] z_q                 [$];
  logic               zero_q              [$];

  int                 errors = 0;
  int                 checks = 0;
  int                 cycle = 0;
  int                 sent = 0;
  int                 received = 0;
  int                 pulses = 0;
  int                 expected_pulses = 0;
  int                 table_accesses = 0;
  int                 sent_cycle          [int];
  int                 beat_at_cycle       [int];
  string              dir;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && w_valid) begin
      sent_cycle[sent] = cycle;
      beat_at_cycle[cycle] = sent;
      sent <= sent + 1;
    end
  end

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && z_valid) begin
      checks++;
      if (received >= z_q.size()) begin
        fail($sformatf("extra z beat at cycle %0d", cycle));
      end else begin
        if (cycle != sent_cycle[received] + LATENCY)
          fail($sformatf("beat %0d: latency %0d", received, cycle - sent_cycle[received]));
        if (z_data !== z_q[received])
          fail($sformatf("beat %0d: z %h expected %h", received, z_data, z_q[received]));
        if (z_lane_en !== enable_q[received] || z_pilot !== pilot_q[received])
          fail($sformatf("beat %0d: lane flags", received));
        if (z_first !== first_q[received] || z_last !== last_q[received])
          fail($sformatf("beat %0d: first/last %b%b", received, z_first, z_last));
        if (z_desc !== desc_q[received]) fail($sformatf("beat %0d: desc %h", received, z_desc));
      end
      received <= received + 1;
    end
    if (rst_n && evt_est_zero) begin
      pulses++;
      if (!beat_at_cycle.exists(cycle - EVT_LATENCY))
        fail($sformatf("zero-estimate pulse at cycle %0d without a beat", cycle));
      else if (!zero_q[beat_at_cycle[cycle-EVT_LATENCY]])
        fail($sformatf("zero-estimate pulse for beat %0d", beat_at_cycle[cycle-EVT_LATENCY]));
    end
  end

  // D TABLE CONTENTS
  // Loaded behind the table port, which the test then writes over in part.
  generate
    if (LANES == 1) begin : g_load_ram
      initial begin
        string path;
        if (!$value$plusargs("dir=%s", path)) $fatal(1, "missing +dir");
        $readmemh({path, "/dtable.hex"}, dut.u_dtable.g_ram.u_ram.g_flop.mem);
      end
    end else begin : g_load_flop
      logic [320*16-1:0] rows[0:63];

      initial begin
        string path;
        if (!$value$plusargs("dir=%s", path)) $fatal(1, "missing +dir");
        $readmemh({path, "/dtable.hex"}, rows);
      end

      for (genvar row = 0; row < 64; row++) begin : g_row
        initial #1 dut.u_dtable.g_flop.g_row[row].taps_row_reg = rows[row];
      end
    end
  endgenerate

  // TABLE PORT
  // Accesses of one phase, each held until its acknowledge
  task automatic table_phase(input int phase);
    int fd;
    int access_phase, write, bank;
    logic [13:0] address;
    logic [31:0] wdata, rdata;
    fd = $fopen({dir, "/apb.txt"}, "r");
    if (fd == 0) $fatal(1, "missing apb.txt");
    while ($fscanf(
        fd, "%h %h %h %h %h %h", access_phase, write, bank, address, wdata, rdata
    ) == 6) begin
      if (access_phase != phase) continue;
      @(negedge clk);
      d_req = 1'b1;
      d_we = write[0];
      tbl_bank = bank[0];
      d_addr = address;
      d_wdata = wdata;
      do @(posedge clk); while (!d_ack);
      checks++;
      table_accesses++;
      if (!write[0] && d_rdata !== rdata)
        fail($sformatf("table read %h bank %0d: %h expected %h", address, bank, d_rdata, rdata));
      @(negedge clk);
      d_req = 1'b0;
    end
    $fclose(fd);
  endtask

  // W STREAM
  // One line a cycle, the lines of one part
  task automatic stream_part(input int part);
    int fd;
    int line_part;
    logic valid, first, last;
    logic [LANES-1:0] enables, pilots;
    logic [LANES*5-1:0] rows;
    logic [DESC_W-1:0] desc;
    logic [BEAT_W-1:0] ys;
    logic [EST_BEAT_W-1:0] ests;
    fd = $fopen({dir, "/stimulus.txt"}, "r");
    if (fd == 0) $fatal(1, "missing stimulus.txt");
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h",
        line_part,
        valid,
        first,
        last,
        enables,
        pilots,
        rows,
        desc,
        ys,
        ests
    ) == 10) begin
      if (line_part != part) continue;
      @(negedge clk);
      w_valid = valid;
      w_first = first;
      w_last = last;
      w_lane_en = enables;
      w_pilot = pilots;
      w_row = rows;
      w_desc = desc;
      w_y = ys;
      w_est = ests;
    end
    $fclose(fd);
    @(negedge clk);
    w_valid = 1'b0;
    w_first = 1'b0;
    w_last  = 1'b0;
  endtask

  // STIMULUS
  initial begin
    int fd;
    logic first, last;
    logic [LANES-1:0] enables, pilots;
    logic [DESC_W-1:0] desc;
    logic [BEAT_W-1:0] zs;
    logic zero;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "missing +dir");

    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "missing expected.txt");
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h", first, last, enables, pilots, desc, zs, zero
    ) == 7) begin
      first_q.push_back(first);
      last_q.push_back(last);
      enable_q.push_back(enables);
      pilot_q.push_back(pilots);
      desc_q.push_back(desc);
      z_q.push_back(zs);
      zero_q.push_back(zero);
      expected_pulses += zero;
    end
    $fclose(fd);
    if (z_q.size() == 0) $fatal(1, "no expected beats");

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // PART 1 AFTER THE FIRST TABLE ACCESSES
    table_phase(0);
    stream_part(1);

    // PART 2 WHILE THE TABLE PORT WRITES THE OTHER BANK, THEN PART 3
    fork
      table_phase(1);
      stream_part(2);
    join
    stream_part(3);
    repeat (LATENCY + 10) @(negedge clk);

    if (received != z_q.size()) fail($sformatf("%0d z beats, expected %0d", received, z_q.size()));
    if (pulses != expected_pulses)
      fail($sformatf("%0d zero-estimate pulses, expected %0d", pulses, expected_pulses));
    if (table_accesses == 0) fail("no table accesses");
    $display("%0d beats, %0d zero-estimate pulses, %0d table accesses", received, pulses,
             table_accesses);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
