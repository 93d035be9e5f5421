// Unit test of bcpr_regs through its APB port, with table responders and capture streams
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module tb_bcpr_regs;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam int LANES = `TB_LANES;
  localparam int INT_BEATS = `BCPR_NFFT / LANES;
  localparam int INT_W = LANES * 4 * `BCPR_INT_W;
  localparam int EST_W = `BCPR_EST_W;
  localparam logic [31:0] WINDOW_RESET = 32'h05A0_0130;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;

  // APB
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic [           19:0] paddr = '0;
  logic [           31:0] pwdata = '0;
  logic [            3:0] pstrb = '0;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  // DATAPATH SIDE
  logic [`BCPR_CFG_W-1:0] cfg_next;
  logic                   admit = 1'b0;
  logic [            3:0] admit_seq = '0;
  logic                   tbl_bank;
  logic c_req, d_req, p_req;
  logic c_we, d_we, p_we;
  logic [13:0] c_addr, d_addr;
  logic [7:0] p_addr;
  logic [31:0] c_wdata, d_wdata;
  logic [15:0] p_wdata;
  logic c_ack = 1'b0, d_ack = 1'b0, p_ack = 1'b0;
  logic [31:0] c_rdata = '0, d_rdata = '0;
  logic [            15:0] p_rdata = '0;
  logic                    int_valid = 1'b0;
  logic [       INT_W-1:0] int_data = '0;
  logic                    int_first = 1'b0;
  logic                    int_last = 1'b0;
  logic [`BCPR_DESC_W-1:0] int_desc = '0;
  logic                    cap_valid = 1'b0;
  logic [   8*2*EST_W-1:0] cap_est = '0;
  logic [             6:0] cap_index = '0;
  logic [             3:0] cap_seq = '0;
  logic                    evt_frame_short = 1'b0;
  logic                    evt_frame_orphan = 1'b0;
  logic                    evt_window_illegal = 1'b0;
  logic                    evt_int_sat = 1'b0;
  logic                    evt_est_zero = 1'b0;
  logic                    seg_done = 1'b0;
  logic                    seg_done_bank = 1'b0;

  always #1 clk = ~clk;

  bcpr_regs #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .irq               (irq),
      .cfg_next          (cfg_next),
      .admit             (admit),
      .admit_seq         (admit_seq),
      .tbl_bank          (tbl_bank),
      .c_req             (c_req),
      .c_we              (c_we),
      .c_addr            (c_addr),
      .c_wdata           (c_wdata),
      .c_ack             (c_ack),
      .c_rdata           (c_rdata),
      .d_req             (d_req),
      .d_we              (d_we),
      .d_addr            (d_addr),
      .d_wdata           (d_wdata),
      .d_ack             (d_ack),
      .d_rdata           (d_rdata),
      .p_req             (p_req),
      .p_we              (p_we),
      .p_addr            (p_addr),
      .p_wdata           (p_wdata),
      .p_ack             (p_ack),
      .p_rdata           (p_rdata),
      .int_valid         (int_valid),
      .int_data          (int_data),
      .int_first         (int_first),
      .int_last          (int_last),
      .int_desc          (int_desc),
      .cap_valid         (cap_valid),
      .cap_est           (cap_est),
      .cap_index         (cap_index),
      .cap_seq           (cap_seq),
      .evt_frame_short   (evt_frame_short),
      .evt_frame_orphan  (evt_frame_orphan),
      .evt_window_illegal(evt_window_illegal),
      .evt_int_sat       (evt_int_sat),
      .evt_est_zero      (evt_est_zero),
      .seg_done          (seg_done),
      .seg_done_bank     (seg_done_bank)
  );

  // RESULTS
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    $error("%s (cycle %0d)", message, cycle);
    errors++;
  endtask

  task automatic check(input string what, input logic [31:0] actual, input logic [31:0] expected);
    if (actual !== expected) fail($sformatf("%s: got %h, expected %h", what, actual, expected));
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // APB MASTER
  int last_waits;

  task automatic apb(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= strb;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    last_waits = 0;
    while (pready !== 1'b1) begin
      last_waits++;
      if (last_waits > 200) begin
        fail($sformatf("no PREADY for address %h", addr));
        break;
      end
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write %h to %h ended with PSLVERR", data, addr));
  endtask

  task automatic write_err(input logic [19:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (!err) fail($sformatf("write %h to %h (strobe %h) without PSLVERR", data, addr, strb));
  endtask

  task automatic read_word(input logic [19:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'hDEAD_BEEF, 4'h0, data, err);
    if (err) fail($sformatf("read of %h ended with PSLVERR", addr));
  endtask

  task automatic read_check(input logic [19:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_word(addr, data);
    check($sformatf("read %h", addr), data, expected);
  endtask

  task automatic read_err(input logic [19:0] addr);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    if (!err) fail($sformatf("read of %h without PSLVERR", addr));
  endtask

  task automatic read_register_check(input logic [19:0] addr, input logic [31:0] expected);
    read_check(addr, expected);
    if (last_waits != 0) fail($sformatf("register %h took %0d wait states", addr, last_waits));
  endtask

  // TABLE RESPONDERS
  // Each port acknowledges after a random delay and keeps a model of both banks.
  logic [31:0] c_mem[2][16384];
  logic [31:0] d_mem[2][16384];
  logic [31:0] p_mem[2][256];
  int table_requests = 0;
  int max_table_delay = 3;
  int c_delay = 0, d_delay = 0, p_delay = 0;
  bit hold_acks = 1'b0;

  always @(posedge clk) begin
    c_ack <= 1'b0;
    if (!c_req || c_ack) begin
      c_delay <= $urandom_range(0, max_table_delay);
    end else if (c_delay != 0 || hold_acks) begin
      c_delay <= c_delay - 1;
    end else begin
      c_ack <= 1'b1;
      table_requests++;
      if (c_we) c_mem[tbl_bank][c_addr] <= c_wdata;
      else c_rdata <= c_mem[tbl_bank][c_addr];
    end
  end

  always @(posedge clk) begin
    d_ack <= 1'b0;
    if (!d_req || d_ack) begin
      d_delay <= $urandom_range(0, max_table_delay);
    end else if (d_delay != 0 || hold_acks) begin
      d_delay <= d_delay - 1;
    end else begin
      d_ack <= 1'b1;
      table_requests++;
      if (d_we) begin
        d_mem[tbl_bank][d_addr] <= d_wdata;
        if (d_wdata[31:16] != 0) fail("D write with nonzero upper bits");
      end else begin
        d_rdata <= d_mem[tbl_bank][d_addr];
      end
    end
  end

  always @(posedge clk) begin
    p_ack <= 1'b0;
    if (!p_req || p_ack) begin
      p_delay <= $urandom_range(0, max_table_delay);
    end else if (p_delay != 0 || hold_acks) begin
      p_delay <= p_delay - 1;
    end else begin
      p_ack <= 1'b1;
      table_requests++;
      if (p_we) begin
        p_mem[tbl_bank][p_addr] <= {16'd0, p_wdata};
      end else begin
        p_rdata <= p_mem[tbl_bank][p_addr][15:0];
      end
    end
  end

  // ADMISSIONS AND COMPLETIONS
  bit inflight_bank[$];
  logic [3:0] next_seq = 0;
  int admits = 0;
  int completions = 0;

  task automatic do_admit(output logic [3:0] seq);
    seq = next_seq;
    admit     <= 1'b1;
    admit_seq <= next_seq;
    @(posedge clk);
    inflight_bank.push_back(cfg_next[`BCPR_C_BANK]);
    admit <= 1'b0;
    next_seq++;
    admits++;
  endtask

  task automatic admit_one();
    logic [3:0] seq;
    do_admit(seq);
  endtask

  task automatic complete_oldest();
    if (inflight_bank.size() == 0) begin
      fail("no segment in flight to complete");
    end else begin
      seg_done      <= 1'b1;
      seg_done_bank <= inflight_bank.pop_front();
      @(posedge clk);
      seg_done <= 1'b0;
      completions++;
    end
  endtask

  task automatic complete_all();
    while (inflight_bank.size() != 0) complete_oldest();
  endtask

  // CAPTURE STREAMS
  logic [15:0] intensity[`BCPR_NFFT][4];
  logic [31:0] estimate[1024];

  task automatic send_intensities(input logic [3:0] seq, input bit aborted, input bit keep);
    logic [`BCPR_DESC_W-1:0] desc;
    for (int word = 0; word < 3; word++) desc[word*32+:32] = $urandom;
    desc[`BCPR_D_SEQ] = seq;
    desc[`BCPR_D_ABORTED] = aborted;
    for (int beat = 0; beat < INT_BEATS; beat++) begin
      logic [INT_W-1:0] data;
      for (int t = 0; t < LANES; t++) begin
        for (int q = 0; q < 4; q++) begin
          logic [15:0] value = $urandom_range(0, 32767);
          data[64*t+16*q+:16] = value;
          if (keep) intensity[LANES*beat+t][q] = value;
        end
      end
      int_valid <= 1'b1;
      int_data  <= data;
      int_first <= (beat == 0);
      int_last  <= (beat == INT_BEATS - 1);
      if (beat == INT_BEATS - 1) int_desc <= desc;
      @(posedge clk);
      // input gaps, as the stream follows the accepted input beats
      if ($urandom_range(0, 7) == 0) begin
        int_valid <= 1'b0;
        int_first <= 1'b0;
        int_last  <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    int_valid <= 1'b0;
    int_first <= 1'b0;
    int_last  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic send_estimate(input logic [3:0] seq, input int index, input bit keep);
    logic [8*2*EST_W-1:0] est;
    for (int c = 0; c < 8; c++) begin
      logic signed [EST_W-1:0] re = $urandom;
      logic signed [EST_W-1:0] im = $urandom;
      est[c*2*EST_W+:2*EST_W] = {im, re};
      if (keep)
        estimate[8*index+c] = {{(16 - EST_W) {im[EST_W-1]}}, im, {(16 - EST_W) {re[EST_W-1]}}, re};
    end
    cap_valid <= 1'b1;
    cap_est   <= est;
    cap_index <= index;
    cap_seq   <= seq;
    @(posedge clk);
    cap_valid <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  task automatic status_check(input string what, input logic [6:0] mask, input logic [6:0] value);
    logic [31:0] status;
    read_word(`BCPR_REG_STATUS, status);
    if ((status[6:0] & mask) !== value)
      fail($sformatf("%s: STATUS %h, bits %h should be %h", what, status, mask, value));
  endtask

  localparam logic [6:0] ST_SWAP_PENDING = 7'h01;
  localparam logic [6:0] ST_SHADOW_BUSY = 7'h02;
  localparam logic [6:0] ST_ACTIVE_BANK = 7'h04;
  localparam logic [6:0] ST_BANK_VALID = 7'h08;
  localparam logic [6:0] ST_ARMED = 7'h10;
  localparam logic [6:0] ST_BUSY = 7'h20;
  localparam logic [6:0] ST_COMMIT_PENDING = 7'h40;

  task automatic apply_reset();
    psel    <= 1'b0;
    penable <= 1'b0;
    rst_n   <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    inflight_bank.delete();
    next_seq = 0;
    admits = 0;
    completions = 0;
  endtask

  // TESTS
  task automatic test_reset_values();
    int errors_at_start = errors;
    read_register_check(`BCPR_REG_ID, `BCPR_ID_VALUE);
    read_register_check(`BCPR_REG_CTRL, 32'h3F);
    read_register_check(`BCPR_REG_WINDOW, WINDOW_RESET);
    read_register_check(`BCPR_REG_COMMIT, 32'h0);
    read_register_check(`BCPR_REG_STATUS, 32'h0);
    read_register_check(`BCPR_REG_EVENTS, 32'h0);
    read_register_check(`BCPR_REG_IRQ_EN, 32'h0);
    read_register_check(`BCPR_REG_CAPTURE, 32'h0);
    read_register_check(`BCPR_REG_SEG_IN, 32'h0);
    read_register_check(`BCPR_REG_SEG_OUT, 32'h0);
    read_register_check(`BCPR_REG_ACTIVE_CTRL, 32'h3F);
    read_register_check(`BCPR_REG_ACTIVE_WINDOW, WINDOW_RESET);
    check("cfg_next after reset", cfg_next, {1'b0, 1'b0, 11'd1440, 11'd304, 6'h3F});
    check("tbl_bank after reset", tbl_bank, 1);
    check("irq after reset", irq, 0);
    finish_test("reset values", errors_at_start);
  endtask

  task automatic test_access_types();
    int errors_at_start = errors;
    write_ok(`BCPR_REG_CTRL, 32'h15);
    read_register_check(`BCPR_REG_CTRL, 32'h15);
    write_ok(`BCPR_REG_CTRL, 32'hFFFF_FFC0);
    read_register_check(`BCPR_REG_CTRL, 32'h0);
    write_ok(`BCPR_REG_CTRL, 32'hFFFF_FFFF);
    read_register_check(`BCPR_REG_CTRL, 32'h3F);
    write_ok(`BCPR_REG_WINDOW, 32'hFFFF_FFFF);
    read_register_check(`BCPR_REG_WINDOW, 32'h07FF_07FF);
    write_ok(`BCPR_REG_WINDOW, 32'h0123_0456);
    read_register_check(`BCPR_REG_WINDOW, 32'h0123_0456);
    write_ok(`BCPR_REG_IRQ_EN, 32'hFFFF_FFFF);
    read_register_check(`BCPR_REG_IRQ_EN, 32'h7F);
    write_ok(`BCPR_REG_IRQ_EN, 32'h0);
    read_register_check(`BCPR_REG_IRQ_EN, 32'h0);

    // write-only registers read as zero, a commit without REQUEST does nothing
    write_ok(`BCPR_REG_COMMIT, 32'hFFFF_FFFE);
    read_register_check(`BCPR_REG_COMMIT, 32'h0);
    read_register_check(`BCPR_REG_STATUS, 32'h0);
    read_register_check(`BCPR_REG_CAPTURE, 32'h0);

    // read-only registers refuse writes and keep their values
    write_err(`BCPR_REG_ID, 32'h0);
    write_err(`BCPR_REG_STATUS, 32'hFF);
    write_err(`BCPR_REG_SEG_IN, 32'h5);
    write_err(`BCPR_REG_SEG_OUT, 32'h5);
    write_err(`BCPR_REG_ACTIVE_CTRL, 32'h0);
    write_err(`BCPR_REG_ACTIVE_WINDOW, 32'h0);
    read_register_check(`BCPR_REG_ID, `BCPR_ID_VALUE);
    read_register_check(`BCPR_REG_STATUS, 32'h0);
    read_register_check(`BCPR_REG_SEG_IN, 32'h0);
    read_register_check(`BCPR_REG_SEG_OUT, 32'h0);
    read_register_check(`BCPR_REG_ACTIVE_CTRL, 32'h3F);
    read_register_check(`BCPR_REG_ACTIVE_WINDOW, WINDOW_RESET);

    write_ok(`BCPR_REG_WINDOW, WINDOW_RESET);
    finish_test("access types", errors_at_start);
  endtask

  task automatic test_errors();
    int errors_at_start = errors;
    int requests;
    logic [19:0] unmapped[] = '{
        20'h00030,
        20'h00034,
        20'h0003C,
        20'h00040,
        20'h00100,
        20'h0FFFC,
        20'h20014,
        20'h20018,
        20'h2001C,
        20'h3FFF4,
        20'h30400,
        20'h3FFFC,
        20'h44000,
        20'h47FFC,
        20'h49000,
        20'h4FFFC,
        20'h50000,
        20'hFFFFC,
        20'h00006,
        20'h10002,
        20'h00005
    };
    foreach (unmapped[i]) begin
      read_err(unmapped[i]);
      if (last_waits != 0) fail("error response with wait states");
      write_err(unmapped[i], 32'h0);
    end

    // strobes other than all ones on a write
    requests = table_requests;
    write_err(`BCPR_REG_CTRL, 32'h0, 4'h7);
    write_err(`BCPR_REG_CTRL, 32'h0, 4'h0);
    write_err(`BCPR_REG_IRQ_EN, 32'h7F, 4'hE);
    write_err(`BCPR_C_TABLE_BASE, 32'h1234, 4'h3);
    write_err(`BCPR_REG_COMMIT, 32'h1, 4'h1);
    write_err(`BCPR_REG_CAPTURE, 32'h1, 4'h3);
    write_err(`BCPR_REG_ID, 32'h0, 4'h8);
    write_err(`BCPR_D_TABLE_BASE + 20'h4, 32'h5678, 4'hC);
    write_err(`BCPR_P_TABLE_BASE + 20'h10, 32'h9ABC, 4'h8);
    write_err(`BCPR_CAP_INT_BASE + 20'h8, 32'h0, 4'h1);
    write_err(`BCPR_CAP_EST_BASE + 20'h4, 32'h0, 4'h7);
    write_err(20'h00030, 32'h0, 4'h3);
    write_err(20'h50000, 32'h0, 4'h0);
    read_register_check(`BCPR_REG_CTRL, 32'h3F);
    read_register_check(`BCPR_REG_IRQ_EN, 32'h0);
    read_register_check(`BCPR_REG_STATUS, 32'h0);
    read_register_check(`BCPR_REG_EVENTS, 32'h0);
    if (table_requests != requests) fail("a refused table write reached a table");

    // writes to the capture memory
    write_err(`BCPR_CAP_INT_BASE, 32'h0);
    write_err(`BCPR_CAP_INT_BASE + 20'h3FFC, 32'h0);
    write_err(`BCPR_CAP_EST_BASE, 32'h0);
    write_err(`BCPR_CAP_EST_BASE + 20'hFFC, 32'h0);

    // commit refused for a bad window
    begin
      logic [31:0] windows[] = '{
          {5'd0, 11'd0, 5'd0, 11'd0},
          {5'd0, 11'd2, 5'd0, 11'd0},
          {5'd0, 11'd6, 5'd0, 11'd8},
          {5'd0, 11'd1552, 5'd0, 11'd0},
          {5'd0, 11'd1548, 5'd0, 11'd501},
          {5'd0, 11'd4, 5'd0, 11'd2045},
          {5'd0, 11'd2044, 5'd0, 11'd0},
          {5'd0, 11'd1549, 5'd0, 11'd0}
      };
      foreach (windows[i]) begin
        write_ok(`BCPR_REG_WINDOW, windows[i]);
        write_err(`BCPR_REG_COMMIT, 32'h1);
        write_err(`BCPR_REG_COMMIT, 32'h3);
        status_check("refused commit", ST_COMMIT_PENDING | ST_SWAP_PENDING, 7'h0);
      end
    end

    // the largest legal windows are accepted, and a second request is refused
    write_ok(`BCPR_REG_WINDOW, {5'd0, 11'd4, 5'd0, 11'd2044});
    write_ok(`BCPR_REG_COMMIT, 32'h1);
    status_check("commit at the end of the segment", ST_COMMIT_PENDING, ST_COMMIT_PENDING);
    write_ok(`BCPR_REG_WINDOW, {5'd0, 11'd1548, 5'd0, 11'd500});
    write_err(`BCPR_REG_COMMIT, 32'h1);
    check("pending set unchanged by a refused commit", cfg_next[`BCPR_C_START], 2044);
    admit_one();
    write_ok(`BCPR_REG_COMMIT, 32'h1);
    admit_one();
    read_register_check(`BCPR_REG_ACTIVE_WINDOW, {5'd0, 11'd1548, 5'd0, 11'd500});
    write_ok(`BCPR_REG_WINDOW, WINDOW_RESET);
    write_ok(`BCPR_REG_COMMIT, 32'h1);
    admit_one();
    complete_all();
    write_ok(`BCPR_REG_EVENTS, 32'h7F);
    finish_test("error responses", errors_at_start);
  endtask

  task automatic test_commit_swap();
    int errors_at_start = errors;
    int requests;
    logic [31:0] data;
    bit err;

    // a plain commit, then staged writes that must not reach the pending set
    write_ok(`BCPR_REG_CTRL, 32'h12);
    write_ok(`BCPR_REG_WINDOW, {5'd0, 11'd8, 5'd0, 11'd100});
    write_ok(`BCPR_REG_COMMIT, 32'h1);
    status_check("after commit", 7'h7F, ST_COMMIT_PENDING);
    write_ok(`BCPR_REG_CTRL, 32'h3F);
    write_ok(`BCPR_REG_WINDOW, {5'd0, 11'd16, 5'd0, 11'd200});
    check("cfg_next pending set", cfg_next, {1'b0, 1'b0, 11'd8, 11'd100, 6'h12});
    read_register_check(`BCPR_REG_ACTIVE_CTRL, 32'h3F);

    // admission applies it, bank still invalid
    admit_one();
    status_check("after admission", 7'h7F, 7'h0);
    read_register_check(`BCPR_REG_ACTIVE_CTRL, 32'h12);
    read_register_check(`BCPR_REG_ACTIVE_WINDOW, {5'd0, 11'd8, 5'd0, 11'd100});
    read_check(`BCPR_REG_EVENTS, 32'h1 << `BCPR_EV_BANK_INVALID);
    write_ok(`BCPR_REG_EVENTS, 32'h1 << `BCPR_EV_BANK_INVALID);
    check("cfg_next active set", cfg_next, {1'b0, 1'b0, 11'd8, 11'd100, 6'h12});

    // commit with a swap
    write_ok(`BCPR_REG_COMMIT, 32'h3);
    status_check("swap pending", 7'h7F, ST_COMMIT_PENDING | ST_SWAP_PENDING);
    check("cfg_next with swap", cfg_next, {1'b1, 1'b1, 11'd16, 11'd200, 6'h3F});
    check("shadow bank before the swap", tbl_bank, 1);
    requests = table_requests;
    apb(1'b0, `BCPR_C_TABLE_BASE, 0, 0, data, err);
    if (!err) fail("table read while a swap is pending");
    apb(1'b1, `BCPR_P_TABLE_BASE, 0, 4'hF, data, err);
    if (!err) fail("table write while a swap is pending");
    if (table_requests != requests) fail("a refused table access reached a table");
    admit_one();
    status_check("after swap", 7'h7F, ST_ACTIVE_BANK | ST_BANK_VALID | ST_SHADOW_BUSY);
    check("shadow bank after the swap", tbl_bank, 0);
    read_check(`BCPR_REG_EVENTS, 32'h0);
    complete_all();
    status_check("segments done", 7'h7F, ST_ACTIVE_BANK | ST_BANK_VALID);

    // a commit in the same cycle as an admission waits for the next one
    write_ok(`BCPR_REG_CTRL, 32'h21);
    write_ok(`BCPR_REG_WINDOW, {5'd0, 11'd1000, 5'd0, 11'd300});
    fork
      write_ok(`BCPR_REG_COMMIT, 32'h3);
      admit_one();
    join
    status_check("commit beside an admission", 7'h7F,
                 ST_COMMIT_PENDING | ST_SWAP_PENDING | ST_ACTIVE_BANK | ST_BANK_VALID);
    read_register_check(`BCPR_REG_ACTIVE_CTRL, 32'h3F);
    check("bank of the admission beside the commit", inflight_bank[0], 1);
    admit_one();
    read_register_check(`BCPR_REG_ACTIVE_CTRL, 32'h21);
    read_register_check(`BCPR_REG_ACTIVE_WINDOW, {5'd0, 11'd1000, 5'd0, 11'd300});
    check("bank of the admission after the commit", inflight_bank[1], 0);
    status_check("second swap", 7'h7F, ST_BANK_VALID | ST_SHADOW_BUSY);
    complete_all();
    status_check("second swap done", 7'h7F, ST_BANK_VALID);
    finish_test("commit and swap", errors_at_start);
  endtask

  task automatic test_tables();
    int errors_at_start = errors;
    int requests;
    int waits_seen = 0;
    int shadow = tbl_bank;
    logic [31:0] data;
    bit err;
    logic [31:0] last_value[logic [19:0]];

    check("shadow bank at the start", shadow, 1);

    // random words in all three tables
    for (int i = 0; i < 60; i++) begin
      int table_kind = i % 3;
      int index;
      logic [31:0] value = $urandom;
      logic [19:0] addr;
      if (table_kind == 0) begin
        index = (i < 3) ? 0 : (i < 6) ? 16383 : $urandom_range(0, 16383);
        addr  = `BCPR_C_TABLE_BASE + 4 * index;
      end else if (table_kind == 1) begin
        index = $urandom_range(0, 2047) * 8 + $urandom_range(0, 4);
        addr  = `BCPR_D_TABLE_BASE + 4 * index;
      end else begin
        index = (i < 3) ? 255 : $urandom_range(0, 255);
        addr  = `BCPR_P_TABLE_BASE + 4 * index;
      end
      requests = table_requests;
      write_ok(addr, value);
      if (last_waits > 0) waits_seen++;
      if (table_requests != requests + 1) fail($sformatf("write to %h not routed once", addr));
      if (table_kind == 0) check("C word", c_mem[shadow][index], value);
      if (table_kind == 1) check("D word", d_mem[shadow][index], {16'd0, value[15:0]});
      if (table_kind == 2) check("pilot word", p_mem[shadow][index], {16'd0, value[15:0]});
      last_value[addr] = (table_kind == 0) ? value : {16'd0, value[15:0]};
    end
    foreach (last_value[addr]) read_check(addr, last_value[addr]);
    if (waits_seen == 0) fail("table accesses never inserted wait states");

    // stray upper bits held by a table never reach PRDATA
    d_mem[shadow][4] = 32'hFFFF_1234;
    p_mem[shadow][7] = 32'hABCD_5678;
    read_check(`BCPR_D_TABLE_BASE + 16, 32'h0000_1234);
    read_check(`BCPR_P_TABLE_BASE + 28, 32'h0000_5678);

    // SHADOW_BUSY with segments of the old active bank still in flight
    admit_one();
    admit_one();
    check("segments on bank 0", inflight_bank[0] | inflight_bank[1], 0);
    write_ok(`BCPR_REG_COMMIT, 32'h3);
    admit_one();
    status_check("shadow busy", 7'h7F, ST_ACTIVE_BANK | ST_BANK_VALID | ST_SHADOW_BUSY);
    requests = table_requests;
    apb(1'b0, `BCPR_D_TABLE_BASE, 0, 0, data, err);
    if (!err) fail("table read while the shadow bank is busy");
    apb(1'b1, `BCPR_C_TABLE_BASE + 8, 32'h1, 4'hF, data, err);
    if (!err) fail("table write while the shadow bank is busy");
    if (table_requests != requests) fail("a refused table access reached a table");
    complete_oldest();
    status_check("one segment left", ST_SHADOW_BUSY, ST_SHADOW_BUSY);
    complete_oldest();
    status_check("shadow free", ST_SHADOW_BUSY, 7'h0);
    write_ok(`BCPR_P_TABLE_BASE + 4, 32'h0000_0055);
    check("pilot word in bank 0", p_mem[0][1], 32'h55);
    complete_all();

    // and back to bank 1 as the shadow
    write_ok(`BCPR_REG_COMMIT, 32'h3);
    admit_one();
    status_check("active bank 0", 7'h7F, ST_BANK_VALID);
    write_ok(`BCPR_P_TABLE_BASE + 4, 32'h0000_0066);
    check("pilot word in bank 1", p_mem[1][1], 32'h66);
    read_check(`BCPR_P_TABLE_BASE + 4, 32'h66);
    complete_all();
    finish_test("table routing", errors_at_start);
  endtask

  task automatic pulse_event(input int bit_index);
    case (bit_index)
      `BCPR_EV_FRAME_SHORT: evt_frame_short <= 1'b1;
      `BCPR_EV_FRAME_ORPHAN: evt_frame_orphan <= 1'b1;
      `BCPR_EV_WINDOW_ILLEGAL: evt_window_illegal <= 1'b1;
      `BCPR_EV_INT_SAT: evt_int_sat <= 1'b1;
      default: evt_est_zero <= 1'b1;
    endcase
    @(posedge clk);
    evt_frame_short    <= 1'b0;
    evt_frame_orphan   <= 1'b0;
    evt_window_illegal <= 1'b0;
    evt_int_sat        <= 1'b0;
    evt_est_zero       <= 1'b0;
  endtask

  task automatic test_events();
    int errors_at_start = errors;
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      pulse_event(bit_index);
      @(posedge clk);
      read_check(`BCPR_REG_EVENTS, 32'h1 << bit_index);
      if (irq !== 1'b0) fail("irq without an enable");
      write_ok(`BCPR_REG_IRQ_EN, 32'h7F & ~(32'h1 << bit_index));
      @(posedge clk);
      if (irq !== 1'b0) fail("irq from a disabled event");
      write_ok(`BCPR_REG_IRQ_EN, 32'h1 << bit_index);
      @(posedge clk);
      if (irq !== 1'b1) fail($sformatf("no irq for event %0d", bit_index));
      write_ok(`BCPR_REG_EVENTS, 32'h7F & ~(32'h1 << bit_index));
      read_check(`BCPR_REG_EVENTS, 32'h1 << bit_index);

      // an event raised in the cycle of its clearing write stays set
      fork
        write_ok(`BCPR_REG_EVENTS, 32'h1 << bit_index);
        pulse_event(bit_index);
      join
      read_check(`BCPR_REG_EVENTS, 32'h1 << bit_index);
      if (irq !== 1'b1) fail("irq dropped by a clear that lost to its event");
      write_ok(`BCPR_REG_EVENTS, 32'h1 << bit_index);
      read_check(`BCPR_REG_EVENTS, 32'h0);
      @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq stays after clearing event %0d", bit_index));
      write_ok(`BCPR_REG_IRQ_EN, 32'h0);
    end

    // BANK_INVALID from an admission before any swap, with its interrupt
    apply_reset();
    write_ok(`BCPR_REG_IRQ_EN, 32'h1 << `BCPR_EV_BANK_INVALID);
    admit_one();
    @(posedge clk);
    if (irq !== 1'b1) fail("no irq for BANK_INVALID");
    read_check(`BCPR_REG_EVENTS, 32'h1 << `BCPR_EV_BANK_INVALID);
    write_ok(`BCPR_REG_EVENTS, 32'h7F);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq stays after clearing BANK_INVALID");
    write_ok(`BCPR_REG_IRQ_EN, 32'h0);
    complete_all();
    finish_test("events and irq", errors_at_start);
  endtask

  task automatic check_capture_memory(input string what, input int indices[$]);
    logic [31:0] data;
    for (int k = 0; k < `BCPR_NFFT; k++) begin
      for (int j = 0; j < 2; j++) begin
        read_word(`BCPR_CAP_INT_BASE + 4 * (2 * k + j), data);
        if (data !== {intensity[k][2*j+1], intensity[k][2*j]}) begin
          fail($sformatf(
               "%s: intensity word %0d is %h, expected %h",
               what,
               2 * k + j,
               data,
               {
                 intensity[k][2*j+1], intensity[k][2*j]
               }
               ));
          return;
        end
      end
    end
    foreach (indices[i]) begin
      for (int c = 0; c < 8; c++) begin
        read_word(`BCPR_CAP_EST_BASE + 4 * (8 * indices[i] + c), data);
        check($sformatf("%s: estimate %0d component %0d", what, indices[i], c), data,
              estimate[8*indices[i]+c]);
      end
    end
  endtask

  task automatic test_capture();
    int errors_at_start = errors;
    logic [3:0] seq_a, seq_b, seq_c, seq_d, seq_e;
    logic [31:0] data;
    int written[$];
    int all_pilots[$];

    write_ok(`BCPR_REG_IRQ_EN, 32'h1 << `BCPR_EV_CAPTURE_DONE);
    write_ok(`BCPR_REG_CAPTURE, 32'h1);
    status_check("armed", ST_ARMED | ST_BUSY, ST_ARMED);
    read_err(`BCPR_CAP_INT_BASE);
    read_err(`BCPR_CAP_EST_BASE + 4);
    write_ok(`BCPR_REG_CAPTURE, 32'h1);
    status_check("armed twice", ST_ARMED | ST_BUSY, ST_ARMED);

    // the first admitted segment turns out aborted
    do_admit(seq_a);
    status_check("busy", ST_ARMED | ST_BUSY, ST_ARMED | ST_BUSY);
    read_err(`BCPR_CAP_INT_BASE + 8);
    send_intensities(seq_a, 1'b1, 1'b0);
    status_check("re-armed after abort", ST_ARMED | ST_BUSY, ST_ARMED);
    read_err(`BCPR_CAP_INT_BASE + 12);
    read_err(`BCPR_CAP_EST_BASE);
    write_ok(`BCPR_REG_CAPTURE, 32'h1);
    repeat (20) @(posedge clk);
    status_check("still armed until the next admission", ST_ARMED | ST_BUSY, ST_ARMED);
    check("no CAPTURE_DONE for an aborted segment", irq, 0);

    // the next one is recorded, while a later one and other estimates pass by
    do_admit(seq_b);
    status_check("busy again at the next admission", ST_ARMED | ST_BUSY, ST_ARMED | ST_BUSY);
    fork
      send_intensities(seq_b, 1'b0, 1'b1);
      begin
        repeat (INT_BEATS / 2) @(posedge clk);
        do_admit(seq_c);
      end
    join
    for (int n = 0; n < 128; n += 3) begin
      send_estimate(seq_b, n, 1'b1);
      written.push_back(n);
      send_estimate(seq_c, (n + 1) % 128, 1'b0);
    end
    complete_oldest();
    status_check("still busy after the aborted segment", ST_ARMED | ST_BUSY, ST_ARMED | ST_BUSY);
    if (irq !== 1'b0) fail("irq before the capture is done");
    complete_oldest();
    @(posedge clk);
    status_check("capture done", ST_ARMED | ST_BUSY, 7'h0);
    // BANK_INVALID is also set, as no swap followed the last reset
    read_check(`BCPR_REG_EVENTS,
               (32'h1 << `BCPR_EV_CAPTURE_DONE) | (32'h1 << `BCPR_EV_BANK_INVALID));
    if (irq !== 1'b1) fail("no irq for CAPTURE_DONE");
    write_ok(`BCPR_REG_EVENTS, 32'h7F);
    complete_all();
    check_capture_memory("first capture", written);

    // abort while the next segment is already admitted, fewer estimates
    write_ok(`BCPR_REG_CAPTURE, 32'h1);
    do_admit(seq_d);
    fork
      send_intensities(seq_d, 1'b1, 1'b0);
      begin
        repeat (10) @(posedge clk);
        do_admit(seq_e);
      end
    join
    status_check("busy with the following segment", ST_ARMED | ST_BUSY, ST_ARMED | ST_BUSY);
    send_intensities(seq_e, 1'b0, 1'b1);
    for (int n = 0; n < 128; n += 7) begin
      send_estimate(seq_e, n, 1'b1);
      send_estimate(seq_d, n, 1'b0);
    end
    complete_oldest();
    status_check("busy until the captured window is done", ST_BUSY, ST_BUSY);
    complete_oldest();
    @(posedge clk);
    status_check("second capture done", ST_ARMED | ST_BUSY, 7'h0);
    // BANK_INVALID is also set, as no swap followed the last reset
    read_check(`BCPR_REG_EVENTS,
               (32'h1 << `BCPR_EV_CAPTURE_DONE) | (32'h1 << `BCPR_EV_BANK_INVALID));
    write_ok(`BCPR_REG_EVENTS, 32'h7F);
    write_ok(`BCPR_REG_IRQ_EN, 32'h0);

    // estimates of pilots not seen this time keep the first capture's values
    for (int n = 0; n < 128; n++) all_pilots.push_back(n);
    written = {};
    foreach (all_pilots[i]) begin
      if (all_pilots[i] % 3 == 0 || all_pilots[i] % 7 == 0) written.push_back(all_pilots[i]);
    end
    check_capture_memory("second capture", written);
    finish_test("training capture", errors_at_start);
  endtask

  // A reset in the middle of a capture's intensities ends it. Beats recorded
  // before the first reset cycle keep their new values, and the beat of that
  // cycle and every later row keep those of the previous capture.
  task automatic test_reset_during_capture();
    int errors_at_start = errors;
    int cut;
    int empty[$];
    logic [3:0] seq;
    logic [`BCPR_DESC_W-1:0] desc;

    write_ok(`BCPR_REG_CAPTURE, 32'h1);
    do_admit(seq);
    desc = '0;
    desc[`BCPR_D_SEQ] = seq;
    int_desc <= desc;
    cut = $urandom_range(INT_BEATS / 4, 3 * INT_BEATS / 4);
    for (int beat = 0; beat <= cut; beat++) begin
      logic [INT_W-1:0] data;
      for (int t = 0; t < LANES; t++) begin
        for (int q = 0; q < 4; q++) begin
          logic [15:0] value = $urandom_range(0, 32767);
          data[64*t+16*q+:16] = value;
          if (beat < cut) intensity[LANES*beat+t][q] = value;
        end
      end
      int_valid <= 1'b1;
      int_data  <= data;
      int_first <= (beat == 0);
      int_last  <= 1'b0;
      // the cut beat is presented in the first reset cycle
      if (beat == cut) rst_n <= 1'b0;
      @(posedge clk);
    end
    int_valid <= 1'b0;
    int_first <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    inflight_bank.delete();
    next_seq = 0;
    admits = 0;
    completions = 0;
    status_check("capture state cleared by reset", ST_ARMED | ST_BUSY, 7'h0);
    check_capture_memory("capture cut by reset", empty);
    finish_test("reset during a capture", errors_at_start);
  endtask

  task automatic test_reset_during_access();
    int errors_at_start = errors;
    logic [31:0] data;
    logic [31:0] kept;
    bit err;

    read_word(`BCPR_CAP_INT_BASE + 4 * 77, kept);
    write_ok(`BCPR_REG_CTRL, 32'h5);
    write_ok(`BCPR_REG_IRQ_EN, 32'h1F);
    write_ok(`BCPR_REG_CAPTURE, 32'h1);
    pulse_event(`BCPR_EV_FRAME_ORPHAN);

    // a table access left waiting, then reset
    hold_acks = 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= `BCPR_C_TABLE_BASE;
    @(posedge clk);
    penable <= 1'b1;
    repeat (3) @(posedge clk);
    if (pready !== 1'b0) fail("table access completed too early for this test");
    rst_n   <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (pready !== 1'b0) fail("PREADY high during reset");
      if (c_req !== 1'b0) fail("table request held through reset");
    end

    // an access in the first cycle after reset
    rst_n <= 1'b1;
    inflight_bank.delete();
    next_seq = 0;
    apb(1'b0, `BCPR_REG_ID, 0, 0, data, err);
    check("ID in the first cycle after reset", data, `BCPR_ID_VALUE);
    if (err || last_waits != 0) fail("first access after reset not completed normally");
    hold_acks = 1'b0;
    read_register_check(`BCPR_REG_CTRL, 32'h3F);
    read_register_check(`BCPR_REG_STATUS, 32'h0);
    read_register_check(`BCPR_REG_EVENTS, 32'h0);
    read_register_check(`BCPR_REG_IRQ_EN, 32'h0);
    read_register_check(`BCPR_REG_SEG_IN, 32'h0);
    if (irq !== 1'b0) fail("irq after reset");
    read_check(`BCPR_CAP_INT_BASE + 4 * 77, kept);

    // a write in the first cycle after another reset
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    write_ok(`BCPR_REG_CTRL, 32'h2A);
    read_register_check(`BCPR_REG_CTRL, 32'h2A);
    finish_test("reset during an access", errors_at_start);
  endtask

  task automatic test_counters();
    int errors_at_start = errors;
    // the slice holds at most seven segments in flight
    int count = $urandom_range(5, 7);
    repeat (count) admit_one();
    // the counters follow admit and seg_done one cycle later
    @(posedge clk);
    read_register_check(`BCPR_REG_SEG_IN, admits);
    read_register_check(`BCPR_REG_SEG_OUT, completions);
    complete_all();
    @(posedge clk);
    read_register_check(`BCPR_REG_SEG_IN, admits);
    read_register_check(`BCPR_REG_SEG_OUT, completions);
    finish_test("segment counters", errors_at_start);
  endtask

  // RUN
  initial begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 16384; i++) begin
        c_mem[b][i] = $urandom;
        d_mem[b][i] = $urandom & 32'hFFFF;
      end
      for (int i = 0; i < 256; i++) p_mem[b][i] = $urandom & 32'hFFFF;
    end
    repeat (3) @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high during reset");
    rst_n <= 1'b1;

    test_reset_values();
    test_access_types();
    test_errors();
    test_commit_swap();
    test_tables();
    test_events();
    test_capture();
    test_reset_during_capture();
    test_counters();
    test_reset_during_access();

    repeat (5) @(posedge clk);
    $display("LANES %0d", LANES);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("bcpr_regs unit test failed");
    $finish;
  end

  initial begin
    #4000000;
    $error("timeout");
    $finish;
  end

endmodule
