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
  localparam integer LATENCY = 24;  // w beat to z beat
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
    if (watchdog_cycles > watchdog_limit)
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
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
      .z_pilot     (z_pilot),
      .z_first     (z_first),
      .z_last      (z_last),
      .z_desc      (z_desc),
      .evt_est_zero(evt_est_zero)
  );

  // EXPECTED BEATS
  logic               first_q             [$];
  logic               last_q              [$];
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
        if (z_pilot !== pilot_q[received]) fail($sformatf("beat %0d: pilot flags", received));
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
  // In the flip-flop build row r of a bank sits in class r mod LANES.
  // The load waits for the first reset edge, because until then the write
  // selects hold their power-up values and may write a row at that edge.
  generate
    if (LANES == 1) begin : g_load_ram
      initial begin
        string path;
        if (!$value$plusargs("dir=%s", path)) $fatal(1, "missing +dir");
        @(posedge clk);
        #1 $readmemh({path, "/dtable.hex"}, dut.g_table_ram.u_dtable.u_ram.g_flop.mem_reg);
      end
    end else begin : g_load_flop
      logic [320*16-1:0] rows[0:63];

      initial begin
        string path;
        if (!$value$plusargs("dir=%s", path)) $fatal(1, "missing +dir");
        $readmemh({path, "/dtable.hex"}, rows);
      end

      for (genvar class_number = 0; class_number < LANES; class_number++) begin : g_class
        for (genvar bank = 0; bank < 2; bank++) begin : g_bank
          for (genvar row = 0; row < 32 / LANES; row++) begin : g_row
            initial begin
              @(posedge clk);
              #1
                dut.g_table_flop.u_dtable.g_class[class_number].g_bank[bank].g_row[row].taps_row_reg =
                  rows[32*bank+LANES*row+class_number];
            end
          end
        end
      end
    end
  endgenerate

  // ROTATIONS SEEN
  // Every segment of stage 2 reads its rows through one class rotation,
  // phi modulo LANES; each amount must occur.
  int rotations[int];

  always @(posedge clk) begin
    if (rst_n && w_valid && w_first && w_desc[`BCPR_D_S2]) begin
      rotations[w_desc[`BCPR_D_PHASE]%LANES]++;
    end
  end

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

  // NORMALIZATION CASES
  // A normalizer of its own takes one estimate a cycle: directed cases,
  // random ones, the reference's vectors when +norm_vectors names them, and
  // the reference's table sweep from +sweep_vectors. Every result is checked
  // against the steps of the specification computed here, with the two
  // tables from their formulas in floating point, and a reference vector
  // against its own u as well. A sweep case also marks the table entries it
  // reads when this model's u moves with y1 one LSB up or down, and every
  // entry of RSA and RSB must be marked both ways.
  localparam integer NORM_LATENCY = 10;
  localparam real MAGNITUDE_BOUND = 7.0e-5;
  localparam integer RANDOM_NORM_CASES = 20000;

  logic        [31:0] norm_vhat = '0;
  logic               norm_unit = 1'b0;
  logic signed [15:0] norm_u_real;
  logic signed [16:0] norm_u_sum;
  logic signed [16:0] norm_u_dif;
  logic               norm_done = 1'b0;
  int                 norm_checks = 0;
  int                 norm_reference_cases = 0;
  int                 norm_sections            [int];  // o x 32 + t0 of the cases of step 3
  int                 norm_sweep_cases = 0;
  // Table entries whose one-LSB error up (bit 0) or down (bit 1) a sweep case saw
  bit          [ 1:0] probed_a                 [2048];
  bit          [ 1:0] probed_b                 [1024];

  bcpr_wiener_norm u_norm_check (
      .clk   (clk),
      .vhat  (norm_vhat),
      .unit  (norm_unit),
      .u_real(norm_u_real),
      .u_sum (norm_u_sum),
      .u_dif (norm_u_dif)
  );

  function automatic longint rne_shift(input longint value, input int shift);
    longint quotient = value >>> shift;
    longint remainder = value - (quotient <<< shift);
    longint half = 64'sd1 <<< (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    return quotient;
  endfunction

  function automatic longint clamp_unit(input longint value);
    if (value > 16384) return 16384;
    if (value < -16384) return -16384;
    return value;
  endfunction

  function automatic longint isqrt(input longint value);
    longint root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Steps 1 to 6 of the normalization, with y1 moved by y1_offset; returns 1
  // for a case of step 3, with its RSA index o x 1024 + t0 x 32 + t1 and RSB
  // index o x 512 + t0 x 16 + t2
  function automatic bit unit_model(input int a0, input int b0, input int y1_offset, output int u_r,
                                    output int u_i, output int region, output int index_a,
                                    output int index_b);
    longint a, b, radius, scaled, rsa, rsb, y1;
    int g, e, o, t, t0, t1, t2, largest;
    real x_a, x_b;
    region  = -1;
    index_a = -1;
    index_b = -1;
    if (a0 == 0 && b0 == 0) begin
      u_r = 16384;
      u_i = 0;
      return 0;
    end
    if (b0 == 0) begin
      u_r = a0 > 0 ? 16384 : -16384;
      u_i = 0;
      return 0;
    end
    if (a0 == 0) begin
      u_r = 0;
      u_i = b0 > 0 ? 16384 : -16384;
      return 0;
    end
    largest = (a0 < 0 ? -a0 : a0) > (b0 < 0 ? -b0 : b0) ? (a0 < 0 ? -a0 : a0) : (b0 < 0 ? -b0 : b0);
    g = 0;
    while (g < 14 && (largest << (g + 1)) < 32768) g++;
    a = longint'(a0) <<< g;
    b = longint'(b0) <<< g;
    radius = a * a + b * b;
    e = radius >= (64'sd1 <<< 30);
    scaled = e ? radius >>> 2 : radius;
    o = scaled >= (64'sd1 <<< 29);
    t = int'((scaled >>> (14 + o)) - 16384);
    t0 = t / 512;
    t1 = (t / 16) % 32;
    t2 = t % 16;
    x_a = (2.0 ** o) * (1.0 + (512.0 * t0 + 16.0 * t1 + 8.0) / 16384.0);
    x_b = (2.0 ** o) * (1.0 + (512.0 * t0 + 256.0) / 16384.0);
    rsa = longint'($floor(131072.0 / $sqrt(x_a) + 0.5));
    rsb = longint'($floor(-65536.0 * $pow(x_b, -1.5) * (2.0 ** o) * (t2 - 7.5) / 16384.0 + 0.5));
    y1 = rsa + rsb + y1_offset;
    u_r = int'(clamp_unit(rne_shift(a * y1, 17 + e)));
    u_i = int'(clamp_unit(rne_shift(b * y1, 17 + e)));
    region = 64 * e + 32 * o + t0;
    index_a = 1024 * o + 32 * t0 + t1;
    index_b = 512 * o + 16 * t0 + t2;
    return 1;
  endfunction

  initial begin
    int cases_a[$];
    int cases_b[$];
    bit cases_unit[$];
    int pending_a[$];
    int pending_b[$];
    bit pending_unit[$];
    bit pending_valid[$];
    int cases_reference[$];  // u_i << 16 | u_r from the reference, or -1
    int pending_reference[$];
    bit cases_sweep[$];
    bit pending_sweep[$];
    int magnitudes[$];
    int boundary_a[$];
    int boundary_b[$];

    // ON EACH AXIS AND ZERO
    magnitudes = '{1, 2, 3, 100, 4095, 16383, 16384, 32766, 32767};
    foreach (magnitudes[index]) begin
      cases_a = {cases_a, magnitudes[index], -magnitudes[index], 0, 0};
      cases_b = {cases_b, 0, 0, magnitudes[index], -magnitudes[index]};
    end
    cases_a.push_back(0);
    cases_b.push_back(0);

    // EQUAL MAGNITUDES
    magnitudes = '{1, 2, 3, 5, 181, 12345, 16383, 16384, 23170, 23171, 32767};
    foreach (magnitudes[index]) begin
      cases_a = {
        cases_a, magnitudes[index], magnitudes[index], -magnitudes[index], -magnitudes[index]
      };
      cases_b = {
        cases_b, magnitudes[index], -magnitudes[index], magnitudes[index], -magnitudes[index]
      };
    end

    // SMALLEST AND LARGEST MAGNITUDES
    cases_a = {cases_a, 1, 2, -1, 1, 32767, -32767, 32767, 1, -32767, 32766};
    cases_b = {cases_b, 2, 1, 1, -32767, 1, -32767, -1, 32767, 32767, -32767};

    // R AROUND 2^29 AND 2^30
    // R = 2^29 - 3, 2^29, 2^30 - 6 and 2^30 + 1. No two nonzero squares add
    // up to 2^30, so the nearest sums on either side stand in for it.
    boundary_a = '{22997, 16384, 25827, 24065};
    boundary_b = '{2830, 16384, 20167, 22240};
    foreach (boundary_a[index]) begin
      cases_a = {
        cases_a, boundary_a[index], -boundary_a[index], boundary_b[index], -boundary_b[index]
      };
      cases_b = {
        cases_b, boundary_b[index], boundary_b[index], -boundary_a[index], boundary_a[index]
      };
    end
    cases_a = {cases_a, 22997 / 2, 1, 24065 / 4};
    cases_b = {cases_b, 2830 / 2, 1, 22240 / 4};

    // EVERY t0, BOTH o AND BOTH e
    for (int section = 0; section < 3; section++) begin
      for (int coarse = 0; coarse < 32; coarse++) begin
        longint target;
        longint largest_part;
        target = (64'sd1 <<< (28 + (section == 1))) * (16384 + 512 * coarse + 256) / 16384;
        if (section == 2) target = 4 * target;
        largest_part = section == 0 ? 16384 : section == 1 ? 23170 : 32767;
        cases_a.push_back(int'(largest_part));
        cases_b.push_back(int'(isqrt(target - largest_part * largest_part)));
      end
    end

    foreach (cases_a[index]) cases_unit.push_back(1'b0);

    // UNIT REQUESTS
    cases_a = {cases_a, 1234, 0, -32767};
    cases_b = {cases_b, -4321, 0, 5};
    cases_unit = {cases_unit, 1'b1, 1'b1, 1'b1};

    // RANDOM ESTIMATES
    for (int index = 0; index < RANDOM_NORM_CASES; index++) begin
      cases_a.push_back($signed($urandom_range(0, 65534)) - 32767 >>> $urandom_range(0, 15));
      cases_b.push_back($signed($urandom_range(0, 65534)) - 32767 >>> $urandom_range(0, 15));
      cases_unit.push_back(1'b0);
    end

    foreach (cases_a[index]) begin
      cases_reference.push_back(-1);
      cases_sweep.push_back(1'b0);
    end

    // REFERENCE VECTORS
    begin
      string path;
      int fd;
      logic [15:0] a0, b0, u_r, u_i;
      if ($value$plusargs("norm_vectors=%s", path)) begin
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "missing %s", path);
        while ($fscanf(
            fd, "%h %h %h %h", a0, b0, u_r, u_i
        ) == 4) begin
          cases_a.push_back($signed(a0));
          cases_b.push_back($signed(b0));
          cases_unit.push_back(1'b0);
          cases_reference.push_back({u_i, u_r});
          cases_sweep.push_back(1'b0);
          norm_reference_cases++;
        end
        $fclose(fd);
        if (norm_reference_cases == 0) fail($sformatf("no vectors in %s", path));
      end
    end

    // TABLE SWEEP
    begin
      string path;
      int fd;
      logic [15:0] a0, b0, u_r, u_i;
      if ($value$plusargs("sweep_vectors=%s", path)) begin
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "missing %s", path);
        while ($fscanf(
            fd, "%h %h %h %h", a0, b0, u_r, u_i
        ) == 4) begin
          cases_a.push_back($signed(a0));
          cases_b.push_back($signed(b0));
          cases_unit.push_back(1'b0);
          cases_reference.push_back({u_i, u_r});
          cases_sweep.push_back(1'b1);
          norm_sweep_cases++;
        end
        $fclose(fd);
        if (norm_sweep_cases == 0) fail($sformatf("no vectors in %s", path));
      end else begin
        fail("missing +sweep_vectors");
      end
    end

    // One case a cycle, then idle cycles until the last has left
    wait (rst_n);
    foreach (cases_a[index]) begin
      @(negedge clk);
      norm_check_output(pending_a, pending_b, pending_unit, pending_valid, pending_reference,
                        pending_sweep);
      norm_vhat = {cases_b[index][15:0], cases_a[index][15:0]};
      norm_unit = cases_unit[index];
      pending_a.push_back(cases_a[index]);
      pending_b.push_back(cases_b[index]);
      pending_unit.push_back(cases_unit[index]);
      pending_valid.push_back(1'b1);
      pending_reference.push_back(cases_reference[index]);
      pending_sweep.push_back(cases_sweep[index]);
    end
    repeat (NORM_LATENCY + 1) begin
      @(negedge clk);
      norm_check_output(pending_a, pending_b, pending_unit, pending_valid, pending_reference,
                        pending_sweep);
      pending_a.push_back(0);
      pending_b.push_back(0);
      pending_unit.push_back(1'b0);
      pending_valid.push_back(1'b0);
      pending_reference.push_back(-1);
      pending_sweep.push_back(1'b0);
    end
    foreach (pending_valid[index]) begin
      if (pending_valid[index]) fail("normalization cases left unchecked");
    end
    for (int region = 0; region < 96; region++) begin
      if (!norm_sections.exists(region))
        fail($sformatf("no normalization case in table region %0d", region));
    end
    foreach (probed_a[index])
    if (probed_a[index] != 2'b11)
      fail($sformatf("RSA entry %0d not probed both ways by the sweep", index));
    foreach (probed_b[index])
    if (probed_b[index] != 2'b11)
      fail($sformatf("RSB entry %0d not probed both ways by the sweep", index));
    norm_done = 1'b1;
  end

  // The case applied NORM_LATENCY negative edges ago shows at the output.
  task automatic norm_check_output(ref int pending_a[$], ref int pending_b[$],
                                   ref bit pending_unit[$], ref bit pending_valid[$],
                                   ref int pending_reference[$], ref bit pending_sweep[$]);
    int a0, b0, u_r, u_i, region, seen_r, seen_i, reference, index_a, index_b;
    int moved_r, moved_i, moved_region, moved_a, moved_b;
    bit  general;
    bit  unit;
    bit  sweep;
    real magnitude;
    if (pending_a.size() < NORM_LATENCY) return;
    a0 = pending_a.pop_front();
    b0 = pending_b.pop_front();
    unit = pending_unit.pop_front();
    reference = pending_reference.pop_front();
    sweep = pending_sweep.pop_front();
    if (!pending_valid.pop_front()) return;
    if (unit) begin
      general = 1'b0;
      u_r = 16384;
      u_i = 0;
    end else begin
      general = unit_model(a0, b0, 0, u_r, u_i, region, index_a, index_b);
    end

    // table entries this case would show one LSB off
    if (sweep && general) begin
      for (int direction = 0; direction < 2; direction++) begin
        void'(unit_model(
            a0, b0, direction == 0 ? 1 : -1, moved_r, moved_i, moved_region, moved_a, moved_b
        ));
        if (moved_r != u_r || moved_i != u_i) begin
          probed_a[index_a][direction] = 1'b1;
          probed_b[index_b][direction] = 1'b1;
        end
      end
    end
    seen_r = norm_u_real;
    seen_i = norm_u_real - norm_u_sum;
    norm_checks++;
    checks++;
    if (seen_r != u_r || seen_i != u_i)
      fail($sformatf(
           "normalization of (%0d, %0d): (%0d, %0d) expected (%0d, %0d)",
           a0,
           b0,
           seen_r,
           seen_i,
           u_r,
           u_i
           ));
    if (reference != -1 && (seen_r != $signed(
            reference[15:0]
        ) || seen_i != $signed(
            reference[31:16]
        )))
      fail($sformatf(
           "normalization of (%0d, %0d): (%0d, %0d), the reference gives (%0d, %0d)",
           a0,
           b0,
           seen_r,
           seen_i,
           $signed(
               reference[15:0]
           ),
           $signed(
               reference[31:16]
           )
           ));
    if (norm_u_dif != -seen_r - seen_i)
      fail($sformatf("normalization of (%0d, %0d): u_dif %0d", a0, b0, norm_u_dif));
    if (general) begin
      norm_sections[region]++;
      magnitude = $sqrt(real'(seen_r) * seen_r + real'(seen_i) * seen_i);
      if (magnitude > 16384.0 * (1.0 + MAGNITUDE_BOUND) ||
          magnitude < 16384.0 * (1.0 - MAGNITUDE_BOUND))
        fail($sformatf("normalization of (%0d, %0d): |u| = %f", a0, b0, magnitude));
    end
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
    wait (norm_done);
    for (int amount = 0; amount < LANES; amount++) begin
      if (!rotations.exists(amount)) fail($sformatf("no segment with class rotation %0d", amount));
    end
    $display("%0d beats, %0d zero-estimate pulses, %0d table accesses", received, pulses,
             table_accesses);
    $display("%0d normalization cases, %0d of them from the reference and %0d from its table sweep",
             norm_checks, norm_reference_cases, norm_sweep_cases);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
