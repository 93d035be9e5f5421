// Directed test of bceq_regs with table, tap and datapath stand-ins
`timescale 1ns / 1ps
`include "bceq_defines.vh"

module tb_bceq_regs;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam int LANES = `TB_LANES;
  localparam int RING_BUS_W = 2 * `BCEQ_RINGS * `BCEQ_R2_W;
  localparam int ERROR_LIMIT = 40;

  // DUT
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            psel = 1'b0;
  logic                            penable = 1'b0;
  logic                            pwrite = 1'b0;
  logic [    `BCEQ_APB_ADDR_W-1:0] paddr = '0;
  logic [                    31:0] pwdata = '0;
  logic [                     3:0] pstrb = 4'hF;
  logic [                    31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;
  logic                            admit = 1'b0;
  logic [        `BCEQ_CTRL_W-1:0] adm_ctrl;
  logic [       `BCEQ_START_W-1:0] adm_start;
  logic [         `BCEQ_LEN_W-1:0] adm_len;
  logic [         `BCEQ_LEN_W-1:0] adm_len_max;
  logic                            adm_bank;
  logic                            adm_bank_valid;
  logic [       `BCEQ_GUARD_W-1:0] adm_guard;
  logic                            adm_load;
  logic                            ev_aborted = 1'b0;
  logic                            ev_orphan = 1'b0;
  logic                            ev_illegal = 1'b0;
  logic                            ev_bank_invalid = 1'b0;
  logic                            seg_out = 1'b0;
  logic                            cd_tbl_req;
  logic                            cd_tbl_we;
  logic                            cd_tbl_bank;
  logic [     `BCEQ_LOG2_NFFT-1:0] cd_tbl_addr;
  logic [                    31:0] cd_tbl_wdata;
  logic                            cd_tbl_ack = 1'b0;
  logic [                    31:0] cd_tbl_rdata = '0;
  logic [          RING_BUS_W-1:0] ring_radius;
  logic [          RING_BUS_W-1:0] ring_threshold;
  logic [2*`BCEQ_RING_COUNT_W-1:0] ring_count;
  logic [        2*`BCEQ_R2_W-1:0] cma_radius;
  logic                            stg_we;
  logic [    `BCEQ_TAP_WORD_W-1:0] stg_addr;
  logic [         `BCEQ_TAP_W-1:0] stg_wdata;
  logic                            tap_rd_snapshot;
  logic [    `BCEQ_TAP_WORD_W-1:0] tap_rd_addr;
  logic [         `BCEQ_TAP_W-1:0] tap_rd_data;
  logic                            snap_req;
  logic                            snap_done = 1'b0;
  logic                            load_done = 1'b0;
  logic                            seg_done = 1'b0;
  logic                            seg_done_bank = 1'b0;
  logic [        `BCEQ_EPOW_W-1:0] seg_epow = '0;
  logic                            tap_saturated = 1'b0;
  logic [                     7:0] event_seq = '0;

  always #1 clk = ~clk;

  bceq_regs #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .admit          (admit),
      .adm_ctrl       (adm_ctrl),
      .adm_start      (adm_start),
      .adm_len        (adm_len),
      .adm_len_max    (adm_len_max),
      .adm_bank       (adm_bank),
      .adm_bank_valid (adm_bank_valid),
      .adm_guard      (adm_guard),
      .adm_load       (adm_load),
      .ev_aborted     (ev_aborted),
      .ev_orphan      (ev_orphan),
      .ev_illegal     (ev_illegal),
      .ev_bank_invalid(ev_bank_invalid),
      .seg_out        (seg_out),
      .cd_tbl_req     (cd_tbl_req),
      .cd_tbl_we      (cd_tbl_we),
      .cd_tbl_bank    (cd_tbl_bank),
      .cd_tbl_addr    (cd_tbl_addr),
      .cd_tbl_wdata   (cd_tbl_wdata),
      .cd_tbl_ack     (cd_tbl_ack),
      .cd_tbl_rdata   (cd_tbl_rdata),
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

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= ERROR_LIMIT) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_bceq_regs LANES=%0d: stopped at %0d errors", LANES, errors);
    end
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: %h, expected %h", what, seen, expected));
  endtask

  // CD TABLE STAND-IN
  // Two banks of 2,048 words, acknowledged after 0 to 3 further cycles
  logic [31:0] cd_mem[2][2048];
  int cd_writes = 0;

  initial begin
    forever begin
      @(posedge clk);
      cd_tbl_ack <= 1'b0;
      // No answer in a reset cycle, where the table holds its acknowledge
      // low and the request may still show the state from before the reset.
      if (rst_n && cd_tbl_req && !cd_tbl_ack) begin
        // the acknowledge leaves two to four cycles after the setup cycle
        repeat ($urandom_range(0, 2)) @(posedge clk);
        if (cd_tbl_we) begin
          cd_mem[cd_tbl_bank][cd_tbl_addr] = cd_tbl_wdata;
          cd_writes++;
        end
        cd_tbl_rdata <= cd_mem[cd_tbl_bank][cd_tbl_addr];
        cd_tbl_ack   <= 1'b1;
      end
    end
  end

  // TAP STAND-IN
  // Staged and snapshot words, read data registered as bceq_adapt returns it
  logic [23:0] staged_mem[88];
  logic [23:0] snapshot_mem[88];
  int stg_writes = 0;
  int snap_reqs = 0;

  always @(posedge clk) begin
    // The counts skip reset cycles, whose strobes may still show the state
    // from before the reset.
    if (stg_we) begin
      staged_mem[stg_addr] <= stg_wdata;
      if (rst_n) stg_writes++;
    end
    tap_rd_data <= (tap_rd_addr > 87) ? 24'd0 :
        (tap_rd_snapshot ? snapshot_mem[tap_rd_addr] : staged_mem[tap_rd_addr]);
    if (snap_req && rst_n) snap_reqs++;
  end

  // APB REQUESTER
  // Every access records its setup cycle and its wait states.
  int last_setup_cycle;
  int last_waits;

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= strb;
    @(posedge clk);
    last_setup_cycle = cycle - 1;
    penable <= 1'b1;
    last_waits = 0;
    @(posedge clk);
    while (!pready) begin
      last_waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwdata  <= 'x;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, strb, rdata, err);
    expect_eq($sformatf("PSLVERR of write %h to %h", data, addr), err, expect_err);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
    expect_eq($sformatf("PSLVERR of read of %h", addr), err, expect_err);
    if (err) expect_eq($sformatf("refused read of %h", addr), data, 0);
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    expect_eq($sformatf("read of %h", addr), data, expected);
  endtask

  // DATAPATH PULSES
  task automatic pulse_admit();
    admit <= 1'b1;
    @(posedge clk);
    admit <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_seg_done(input bit bank, input logic [31:0] epow, input logic [7:0] seq);
    seg_done      <= 1'b1;
    seg_done_bank <= bank;
    seg_epow      <= epow;
    event_seq     <= seq;
    @(posedge clk);
    seg_done <= 1'b0;
  endtask

  // REFERENCE VALUES
  function automatic bit window_possible(input int s, input int w);
    return (w >= 4) && (w <= 1024) && (w % LANES == 0) && (s >= 3) && (2 * (s + w - 1) + 5 <= 2047);
  endfunction

  logic [31:0] data;
  int seg_in_expected = 0;
  logic [15:0] unmapped[] = '{
      16'h0002,
      16'h0054,
      16'h0080,
      16'h0180,
      16'h0560,
      16'h0960,
      16'h1000,
      16'h4000,
      16'hFFFC
  };
  logic [15:0] read_only[] = '{
      `BCEQ_REG_ID,
      `BCEQ_REG_STATUS,
      `BCEQ_REG_ERROR_POWER,
      `BCEQ_REG_SEG_IN,
      `BCEQ_REG_SEG_OUT,
      `BCEQ_REG_ORPHANS,
      `BCEQ_REG_SNAPSHOT_SEGMENT,
      `BCEQ_REG_LOAD_SEGMENT,
      `BCEQ_REG_ACTIVE_CTRL,
      `BCEQ_REG_ACTIVE_WINDOW,
      `BCEQ_REG_ACTIVE_GUARD,
      `BCEQ_SNAPSHOT_BASE,
      16'h095C
  };
  int bad_len[] = '{2, 1028, 0};

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // RESET VALUES, first access in the first cycle after reset
    $display("test: reset values");
    rd_expect(`BCEQ_REG_ID, `BCEQ_ID_VALUE);
    expect_eq("ID wait states", last_waits, 0);
    rd_expect(`BCEQ_REG_CTRL, 0);
    rd_expect(`BCEQ_REG_WINDOW, 32'h0378_0044);
    rd_expect(`BCEQ_REG_STATUS, 0);
    rd_expect(`BCEQ_REG_EVENTS, 0);
    rd_expect(`BCEQ_REG_IRQ_EN, 0);
    rd_expect(`BCEQ_REG_ERROR_POWER, 0);
    rd_expect(`BCEQ_REG_EPOW_THRESHOLD, 32'hFFFF_FFFF);
    rd_expect(`BCEQ_REG_SEG_IN, 0);
    rd_expect(`BCEQ_REG_SEG_OUT, 0);
    rd_expect(`BCEQ_REG_ORPHANS, 0);
    rd_expect(`BCEQ_REG_ACTIVE_CTRL, 0);
    rd_expect(`BCEQ_REG_ACTIVE_WINDOW, 32'h0378_0044);
    rd_expect(`BCEQ_REG_COMMIT, 0);
    rd_expect(`BCEQ_REG_TAP_CTRL, 0);
    expect_eq("adm_len", adm_len, 888);
    expect_eq("adm_start", adm_start, 68);
    expect_eq("adm_bank_valid", adm_bank_valid, 0);

    // FIELDS
    $display("test: fields");
    wr(`BCEQ_REG_CTRL, 32'hFFFF_FFFF);
    rd_expect(`BCEQ_REG_CTRL, 32'h0000_3FFF);
    wr(`BCEQ_REG_WINDOW, 32'hFFFF_FFFF);
    rd_expect(`BCEQ_REG_WINDOW, 32'h07FF_03FF);
    wr(`BCEQ_REG_IRQ_EN, 32'hFFFF_FFFF);
    rd_expect(`BCEQ_REG_IRQ_EN, 32'h0000_00FF);
    wr(`BCEQ_REG_IRQ_EN, 32'h0);

    // APB ERRORS
    $display("test: access errors");
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, 1);
      wr(unmapped[i], 32'h1, 1);
    end
    foreach (read_only[i]) wr(read_only[i], 32'h0, 1);
    wr(`BCEQ_REG_CTRL, 32'h5, 1, 4'h7);
    wr(`BCEQ_REG_CTRL, 32'h5, 1, 4'h0);
    rd_expect(`BCEQ_REG_CTRL, 32'h0000_3FFF);
    rd(`BCEQ_SNAPSHOT_BASE, data, 1);  // no snapshot yet

    // COMMIT
    $display("test: commit");
    foreach (bad_len[i]) begin
      wr(`BCEQ_REG_WINDOW, (bad_len[i] << 16) | 68);
      wr(`BCEQ_REG_COMMIT, 1, 1);
    end
    wr(`BCEQ_REG_WINDOW, (888 << 16) | 2);
    wr(`BCEQ_REG_COMMIT, 1, 1);  // s below 3
    wr(`BCEQ_REG_WINDOW, (900 << 16) | 123);
    wr(`BCEQ_REG_COMMIT, 1, 1);  // ends past sample 2,047
    if (LANES > 1) begin
      wr(`BCEQ_REG_WINDOW, (890 << 16) | 68);
      wr(`BCEQ_REG_COMMIT, 1, 1);  // not a multiple of LANES
    end
    rd_expect(`BCEQ_REG_STATUS, 0);
    expect_eq("window possible at the edge", window_possible(122, 900), 1);
    wr(`BCEQ_REG_WINDOW, (900 << 16) | 122);
    expect_eq("adm_len_max with a longer staged window", adm_len_max, 900);
    expect_eq("adm_len before the commit", adm_len, 888);
    wr(`BCEQ_REG_CTRL, 32'h0000_2A5B);
    wr(`BCEQ_REG_COMMIT, 32'h0);  // REQUEST clear does nothing
    rd_expect(`BCEQ_REG_STATUS, 0);
    wr(`BCEQ_REG_COMMIT, 1);
    rd_expect(`BCEQ_REG_STATUS, 32'h1);
    expect_eq("adm_len with the commit pending", adm_len, 900);
    expect_eq("adm_ctrl with the commit pending", adm_ctrl, 14'h2A5B);
    wr(`BCEQ_REG_COMMIT, 1, 1);  // already pending
    wr(`BCEQ_REG_WINDOW, (1000 << 16) | 10);  // staged after the commit
    expect_eq("adm_len_max with a commit pending", adm_len_max, 900);
    rd_expect(`BCEQ_REG_ACTIVE_WINDOW, 32'h0378_0044);
    pulse_admit();
    seg_in_expected++;
    rd_expect(`BCEQ_REG_STATUS, 0);
    rd_expect(`BCEQ_REG_ACTIVE_WINDOW, (900 << 16) | 122);
    rd_expect(`BCEQ_REG_ACTIVE_CTRL, 32'h0000_2A5B);
    expect_eq("adm_len_max after the admission", adm_len_max, 1000);
    wr(`BCEQ_REG_WINDOW, (16 << 16) | 68);
    expect_eq("adm_len_max with a shorter staged window", adm_len_max, 900);

    // a commit written in the cycle of an admission applies at the next one
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    pstrb   <= 4'hF;
    paddr   <= `BCEQ_REG_COMMIT;
    pwdata  <= 32'h1;
    admit   <= 1'b1;
    @(posedge clk);
    admit   <= 1'b0;
    penable <= 1'b1;
    @(posedge clk);
    expect_eq("PSLVERR of commit with an admission", pslverr, 0);
    psel    <= 1'b0;
    penable <= 1'b0;
    seg_in_expected++;
    rd_expect(`BCEQ_REG_STATUS, 32'h1);
    rd_expect(`BCEQ_REG_ACTIVE_WINDOW, (900 << 16) | 122);
    pulse_admit();
    seg_in_expected++;
    rd_expect(`BCEQ_REG_ACTIVE_WINDOW, (16 << 16) | 68);

    // BANKS
    $display("test: banks");
    wr(`BCEQ_REG_GUARD, 32'hFFFF_F07B);  // bank 1 is the shadow
    rd_expect(`BCEQ_REG_GUARD, 32'h07B);
    wr(`BCEQ_REG_RING_COUNT, 17, 1);
    wr(`BCEQ_REG_RING_COUNT, 16);
    rd_expect(`BCEQ_REG_RING_COUNT, 16);
    wr(`BCEQ_REG_CMA_RADIUS, 32'hABCD_1234);
    rd_expect(`BCEQ_REG_CMA_RADIUS, 32'h000D_1234);
    for (int j = 0; j < 16; j++) begin
      wr(`BCEQ_RING_BASE + 8 * j, 32'hF000_0000 | (j * 4099));
      wr(`BCEQ_RING_BASE + 8 * j + 4, 32'h0F00_0000 | (j * 7919 + 5));
    end
    for (int j = 0; j < 16; j++) begin
      rd_expect(`BCEQ_RING_BASE + 8 * j, (j * 4099) & 32'hF_FFFF);
      expect_eq($sformatf("ring_radius bank 1 ring %0d", j), ring_radius[(16+j)*20+:20],
                (j * 4099) & 32'hF_FFFF);
      expect_eq($sformatf("ring_threshold bank 1 ring %0d", j), ring_threshold[(16+j)*20+:20],
                (j * 7919 + 5) & 32'hF_FFFF);
    end
    expect_eq("ring_count bank 1", ring_count[9:5], 16);
    expect_eq("cma_radius bank 1", cma_radius[39:20], 20'hD_1234);
    for (int k = 0; k < 8; k++) wr(`BCEQ_CD_BASE + 4 * (k * 255), 32'h1000_0000 * k + k);
    for (int k = 0; k < 8; k++) begin
      rd_expect(`BCEQ_CD_BASE + 4 * (k * 255), 32'h1000_0000 * k + k);
      if (last_waits < 1 || last_waits > 4)
        fail($sformatf("CD read with %0d wait states", last_waits));
    end
    expect_eq("CD words in bank 1", cd_mem[1][255], 32'h1000_0001);
    wr(`BCEQ_REG_WINDOW, (888 << 16) | 68);
    wr(`BCEQ_REG_COMMIT, 32'h3);
    rd_expect(`BCEQ_REG_STATUS, 32'h81);
    wr(`BCEQ_REG_GUARD, 5, 1);  // swap pending
    rd(`BCEQ_CD_BASE, data, 1);
    rd(`BCEQ_RING_BASE, data, 1);
    expect_eq("adm_bank with the swap pending", adm_bank, 1);
    expect_eq("adm_bank_valid with the swap pending", adm_bank_valid, 1);
    expect_eq("adm_guard with the swap pending", adm_guard, 10'h07B);
    pulse_admit();  // tagged bank 1
    seg_in_expected++;
    // bank 0 still has the three segments admitted before the swap in flight
    rd_expect(`BCEQ_REG_STATUS, 32'h46);
    wr(`BCEQ_REG_GUARD, 5, 1);
    rd_expect(`BCEQ_REG_ACTIVE_GUARD, 32'h07B);
    pulse_seg_done(1'b0, 32'd100, 8'd0);
    pulse_seg_done(1'b0, 32'd200, 8'd1);
    rd_expect(`BCEQ_REG_STATUS, 32'h46);
    pulse_seg_done(1'b0, 32'd300, 8'd2);
    rd_expect(`BCEQ_REG_STATUS, 32'h06);
    rd_expect(`BCEQ_REG_ERROR_POWER, 300);
    wr(`BCEQ_REG_GUARD, 32'd40);  // bank 0 now
    expect_eq("guard bank 0", dut.guard_reg[9:0], 40);
    expect_eq("adm_guard stays with the active bank", adm_guard, 10'h07B);
    wr(`BCEQ_REG_RING_COUNT, 3);
    expect_eq("ring_count bank 0", ring_count[4:0], 3);
    expect_eq("ring_count bank 1 kept", ring_count[9:5], 16);
    wr(`BCEQ_CD_BASE + 8, 32'hCAFE_F00D);
    expect_eq("CD word in bank 0", cd_mem[0][2], 32'hCAFE_F00D);
    expect_eq("CD word in bank 1 kept", cd_mem[1][0], 32'h0);
    pulse_seg_done(1'b1, 32'd5, 8'd3);

    // TAPS
    $display("test: taps");
    for (int w = 0; w < 88; w += 29) wr(`BCEQ_STAGED_BASE + 4 * w, 32'hA580_0000 | w);
    wr(`BCEQ_STAGED_BASE + 4 * 87, 32'h0012_3456);
    rd_expect(`BCEQ_STAGED_BASE + 4 * 29, 32'hFF80_001D);
    expect_eq("STAGED read wait states", last_waits, 0);
    rd_expect(`BCEQ_STAGED_BASE + 4 * 87, 32'h0012_3456);
    expect_eq("staged writes", stg_writes, 5);
    wr(`BCEQ_REG_TAP_CTRL, 32'h1);
    rd_expect(`BCEQ_REG_STATUS, 32'h0E);
    expect_eq("adm_load", adm_load, 1);
    wr(`BCEQ_STAGED_BASE, 32'h1, 1);
    wr(`BCEQ_REG_TAP_CTRL, 32'h1, 1);
    wr(`BCEQ_REG_TAP_CTRL, 32'h3, 1);  // refused whole, the load is pending
    expect_eq("no snapshot request from a refused write", snap_reqs, 0);
    rd_expect(`BCEQ_STAGED_BASE + 4 * 58, 32'hFF80_003A);
    pulse_admit();
    seg_in_expected++;
    expect_eq("adm_load after the admission", adm_load, 0);
    rd_expect(`BCEQ_REG_STATUS, 32'h0E);
    load_done <= 1'b1;
    event_seq <= 8'd77;
    @(posedge clk);
    load_done <= 1'b0;
    rd_expect(`BCEQ_REG_STATUS, 32'h06);
    rd_expect(`BCEQ_REG_LOAD_SEGMENT, 77);
    rd_expect(`BCEQ_REG_EVENTS, 32'h40);

    // a load written in the cycle of an admission is carried by the next one
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    pstrb   <= 4'hF;
    paddr   <= `BCEQ_REG_TAP_CTRL;
    pwdata  <= 32'h1;
    admit   <= 1'b1;
    @(posedge clk);
    admit   <= 1'b0;
    penable <= 1'b1;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    seg_in_expected++;
    expect_eq("adm_load after a load written with an admission", adm_load, 1);
    pulse_admit();
    seg_in_expected++;
    expect_eq("adm_load carried", adm_load, 0);
    load_done <= 1'b1;
    @(posedge clk);
    load_done <= 1'b0;

    // snapshot
    for (int w = 0; w < 88; w++) snapshot_mem[w] = 24'(w * 99991);
    wr(`BCEQ_REG_TAP_CTRL, 32'h2);
    expect_eq("snapshot requests", snap_reqs, 1);
    rd_expect(`BCEQ_REG_STATUS, 32'h16);
    wr(`BCEQ_REG_TAP_CTRL, 32'h2, 1);
    rd(`BCEQ_SNAPSHOT_BASE, data, 1);
    snap_done <= 1'b1;
    event_seq <= 8'd201;
    @(posedge clk);
    snap_done <= 1'b0;
    rd_expect(`BCEQ_REG_STATUS, 32'h26);
    rd_expect(`BCEQ_REG_SNAPSHOT_SEGMENT, 201);
    for (int w = 0; w < 88; w += 7) begin
      automatic logic [23:0] v = 24'(w * 99991);
      rd_expect(`BCEQ_SNAPSHOT_BASE + 4 * w, {{8{v[23]}}, v});
      expect_eq("SNAPSHOT read wait states", last_waits, 0);
    end
    wr(`BCEQ_REG_TAP_CTRL, 32'h2);
    rd_expect(`BCEQ_REG_STATUS, 32'h16);  // valid cleared by the new request
    snap_done <= 1'b1;
    @(posedge clk);
    snap_done <= 1'b0;

    // EVENTS AND INTERRUPT
    $display("test: events");
    wr(`BCEQ_REG_EVENTS, 32'hFF);
    rd_expect(`BCEQ_REG_EVENTS, 0);
    expect_eq("irq with no events", irq, 0);
    wr(`BCEQ_REG_IRQ_EN, 32'h10);
    wr(`BCEQ_REG_EPOW_THRESHOLD, 32'd1000);
    pulse_seg_done(1'b1, 32'd1000, 8'd4);  // equal is not above
    rd_expect(`BCEQ_REG_EVENTS, 0);
    seg_done      <= 1'b1;
    seg_done_bank <= 1'b1;
    seg_epow      <= 32'd1001;
    @(posedge clk);
    seg_done <= 1'b0;
    expect_eq("irq in the cycle of the event", irq, 0);
    @(posedge clk);
    expect_eq("irq in the cycle after the event", irq, 1);
    rd_expect(`BCEQ_REG_EVENTS, 32'h10);
    ev_aborted <= 1'b1;
    ev_orphan <= 1'b1;
    ev_illegal <= 1'b1;
    tap_saturated <= 1'b1;
    ev_bank_invalid <= 1'b1;
    @(posedge clk);
    ev_aborted <= 1'b0;
    ev_orphan <= 1'b0;
    ev_illegal <= 1'b0;
    tap_saturated <= 1'b0;
    ev_bank_invalid <= 1'b0;
    rd_expect(`BCEQ_REG_EVENTS, 32'h9F);
    rd_expect(`BCEQ_REG_ORPHANS, 1);

    // an event in the cycle of its clearing write stays set
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    pstrb   <= 4'hF;
    paddr   <= `BCEQ_REG_EVENTS;
    pwdata  <= 32'h9F;
    ev_orphan <= 1'b1;
    @(posedge clk);
    ev_orphan <= 1'b0;
    penable   <= 1'b1;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    rd_expect(`BCEQ_REG_EVENTS, 32'h02);
    @(posedge clk);
    expect_eq("irq with ERROR_POWER_HIGH cleared", irq, 0);
    wr(`BCEQ_REG_IRQ_EN, 32'h02);
    @(posedge clk);
    expect_eq("irq after enabling a set event", irq, 1);
    wr(`BCEQ_REG_EVENTS, 32'h02);
    @(posedge clk);
    expect_eq("irq after clearing", irq, 0);

    // COUNTERS
    $display("test: counters");
    repeat (3) begin
      seg_out <= 1'b1;
      @(posedge clk);
      seg_out <= 1'b0;
      @(posedge clk);
    end
    rd_expect(`BCEQ_REG_SEG_OUT, 3);
    rd_expect(`BCEQ_REG_SEG_IN, seg_in_expected);
    rd_expect(`BCEQ_REG_ORPHANS, 2);

    // RESET
    // Control state clears and the tables stay
    $display("test: reset");
    wr(`BCEQ_REG_TAP_CTRL, 32'h3);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    rd_expect(`BCEQ_REG_STATUS, 0);
    rd_expect(`BCEQ_REG_SEG_IN, 0);
    rd_expect(`BCEQ_REG_ACTIVE_GUARD, 40);  // bank 0 active again
    rd_expect(`BCEQ_REG_GUARD, 32'h07B);
    rd_expect(`BCEQ_RING_BASE + 8 * 3, (3 * 4099) & 32'hF_FFFF);
    rd_expect(`BCEQ_CD_BASE + 4 * 255, 32'h1000_0001);
    expect_eq("adm_load after reset", adm_load, 0);

    $display("LANES %0d: %0d checks, %0d CD writes", LANES, checks, cd_writes);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #200000;
    fail("timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
