// Unit test of bcpr_fd_mimo against the reference vectors of fd_mimo_model.py
`timescale 1ns / 1ps
`include "bcpr_defines.vh"
`include "count.vh"

module tb_fd_mimo;

`ifndef TB_LANES
  `define TB_LANES 4
`endif

  localparam integer LANES = `TB_LANES;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer SEGMENTS = `TB_SEGMENTS;
  localparam integer UPDATES = `TB_UPDATES;
  localparam integer BANK1_FIRST = `TB_BANK1_FIRST;  // segments from here read bank 1
  localparam integer BANK0_AGAIN = `TB_BANK0_AGAIN;  // and from here bank 0 again
  localparam integer WORDS = 1024 * 16;
  localparam integer BIN_BEAT_W = LANES * 2 * `BCPR_FFT_W;
  localparam integer SPEC_BEAT_W = LANES * 2 * `BCPR_IFFT_W;
  localparam integer ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam integer TIMEOUT = 2_000_000;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    bin_valid = 1'b0;
  logic [  BIN_BEAT_W-1:0] bin_data0 = '0;
  logic [  BIN_BEAT_W-1:0] bin_data1 = '0;
  logic                    bin_first = 1'b0;
  logic                    bin_last = 1'b0;
  logic [`BCPR_DESC_W-1:0] bin_desc = '0;
  logic                    tbl_bank = 1'b0;
  logic                    c_req = 1'b0;
  logic                    c_we = 1'b0;
  logic [            13:0] c_addr = '0;
  logic [            31:0] c_wdata = '0;
  logic                    c_ack;
  logic [            31:0] c_rdata;
  logic                    spec_done;
  logic [`BCPR_DESC_W-1:0] spec_desc;
  logic                    spec_rd_en = 1'b0;
  logic [             1:0] spec_rd_slot = '0;
  logic [      ADDR_W-1:0] spec_rd_addr = '0;
  logic [ SPEC_BEAT_W-1:0] spec_rd_data0;
  logic [ SPEC_BEAT_W-1:0] spec_rd_data1;

  always #1 clk = ~clk;

  bcpr_fd_mimo #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bin_valid    (bin_valid),
      .bin_data0    (bin_data0),
      .bin_data1    (bin_data1),
      .bin_first    (bin_first),
      .bin_last     (bin_last),
      .bin_desc     (bin_desc),
      .tbl_bank     (tbl_bank),
      .c_req        (c_req),
      .c_we         (c_we),
      .c_addr       (c_addr),
      .c_wdata      (c_wdata),
      .c_ack        (c_ack),
      .c_rdata      (c_rdata),
      .spec_done    (spec_done),
      .spec_desc    (spec_desc),
      .spec_rd_en   (spec_rd_en),
      .spec_rd_slot (spec_rd_slot),
      .spec_rd_addr (spec_rd_addr),
      .spec_rd_data0(spec_rd_data0),
      .spec_rd_data1(spec_rd_data1)
  );

  // VECTORS
  logic  [  BIN_BEAT_W-1:0] in0     [SEGMENTS*BEATS];
  logic  [  BIN_BEAT_W-1:0] in1     [SEGMENTS*BEATS];
  logic  [ SPEC_BEAT_W-1:0] expect0 [SEGMENTS*BEATS];
  logic  [ SPEC_BEAT_W-1:0] expect1 [SEGMENTS*BEATS];
  logic  [`BCPR_DESC_W-1:0] descs   [      SEGMENTS];
  logic  [            31:0] plan    [      SEGMENTS];
  logic  [            31:0] table0  [         WORDS];
  logic  [            31:0] table1  [         WORDS];
  logic  [            45:0] update  [       UPDATES];

  string                    vectors;

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    $readmemh({vectors, "/bin_data0.hex"}, in0);
    $readmemh({vectors, "/bin_data1.hex"}, in1);
    $readmemh({vectors, "/expect0.hex"}, expect0);
    $readmemh({vectors, "/expect1.hex"}, expect1);
    $readmemh({vectors, "/desc.hex"}, descs);
    $readmemh({vectors, "/segment.hex"}, plan);
    $readmemh({vectors, "/table0.hex"}, table0);
    $readmemh({vectors, "/table1.hex"}, table1);
    $readmemh({vectors, "/update.hex"}, update);
  end

  int cycle = 0;
  int errors = 0;
  int checks = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // TABLE PORT
  task automatic table_access(input bit write, input int index, input logic [31:0] wdata,
                              output logic [31:0] rdata);
    c_req   <= 1'b1;
    c_we    <= write;
    c_addr  <= index[13:0];
    c_wdata <= wdata;
    do @(posedge clk); while (!c_ack);
    rdata = c_rdata;
    c_req   <= 1'b0;
    c_we    <= 1'b0;
    c_addr  <= $urandom;
    c_wdata <= $urandom;
    repeat ($urandom_range(0, 1)) @(posedge clk);
  endtask

  task automatic table_check(input int index, input logic [31:0] expected);
    logic [31:0] value;
    table_access(1'b0, index, '0, value);
    checks++;
    if (value !== expected) begin
      $error("table bank %0d word %0d reads %h, expected %h", tbl_bank, index, value, expected);
      errors++;
    end
  endtask

  // SEGMENT SOURCE
  int last_cycle[SEGMENTS];
  int done_cycle[SEGMENTS];
  bit bank0_free = 1'b0;  // bank 0 tables checked, BANK0_AGAIN may start
  bit updates_done = 1'b0;

  int sent_queue[$];  // segments whose last beat went out, oldest first

  task automatic send_segment(input int number, input int beats_sent = BEATS);
    int gap_pct;
    gap_pct = plan[number][7:0];
    repeat (plan[number][23:8]) @(posedge clk);
    for (int beat = 0; beat < beats_sent; beat++) begin
      while (gap_pct != 0 && $urandom_range(
          0, 99
      ) < gap_pct) begin
        bin_valid <= 1'b0;
        bin_data0 <= {(BIN_BEAT_W / 32 + 1) {$urandom}};
        bin_first <= 1'b0;
        bin_last  <= 1'b0;
        @(posedge clk);
      end
      bin_valid <= 1'b1;
      bin_data0 <= in0[number*BEATS+beat];
      bin_data1 <= in1[number*BEATS+beat];
      bin_first <= (beat == 0);
      bin_last  <= (beat == BEATS - 1);
      if (beat == 0) bin_desc <= descs[number];
      @(posedge clk);
      if (beat == BEATS - 1) begin
        last_cycle[number] = cycle;
        sent_queue.push_back(number);
      end
    end
    bin_valid <= 1'b0;
    bin_first <= 1'b0;
    bin_last  <= 1'b0;
  endtask

  // SLOT READER
  int done_count = 0;
  int read_queue[$];
  int reads_checked = 0;

  always @(posedge clk) begin
    if (rst_n && spec_done) begin
      if (sent_queue.size() == 0) begin
        $error("spec_done without a segment sent");
        errors++;
      end else begin
        automatic int number = sent_queue.pop_front();
        checks++;
        if (spec_desc !== descs[number]) begin
          $error("segment %0d: spec_desc %h, expected %h", number, spec_desc, descs[number]);
          errors++;
        end
        done_cycle[number] = cycle;
        read_queue.push_back(number);
        done_count <= done_count + 1;
      end
    end
  end

  initial begin
    int number;
    int slot;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (read_queue.size() != 0) begin
        number = read_queue.pop_front();
        slot   = descs[number][`BCPR_D_SPEC_SLOT];
        for (int beat = 0; beat < BEATS; beat++) begin
          spec_rd_en   <= 1'b1;
          spec_rd_slot <= slot[1:0];
          spec_rd_addr <= beat[ADDR_W-1:0];
          fork
            automatic int b = beat;
            automatic int n = number;
            begin
              repeat (`BCPR_SPEC_RD_LAT) @(posedge clk);
              #0.1;
              if (spec_rd_data0 !== expect0[n*BEATS+b] || spec_rd_data1 !== expect1[n*BEATS+b])
              begin
                if (errors < 20) begin
                  $error("segment %0d beat %0d: Y0 %h Y1 %h, expected %h %h", n, b, spec_rd_data0,
                         spec_rd_data1, expect0[n*BEATS+b], expect1[n*BEATS+b]);
                end
                errors++;
              end
              reads_checked++;
              checks++;
            end
          join_none
          @(posedge clk);
        end
        spec_rd_en   <= 1'b0;
        spec_rd_addr <= $urandom;
      end
    end
  end

  // SEQUENCE
  initial begin
    logic [31:0] unused;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Full load of both banks, then spot checks
    for (int bank = 0; bank < 2; bank++) begin
      tbl_bank <= bank[0];
      @(posedge clk);
      for (int index = 0; index < WORDS; index++) begin
        table_access(1'b1, index, (bank == 0) ? table0[index] : table1[index], unused);
      end
      for (int probe = 0; probe < 64; probe++) begin
        automatic int index = (probe < 2) ? probe * (WORDS - 1) : $urandom_range(0, WORDS - 1);
        table_check(index, (bank == 0) ? table0[index] : table1[index]);
      end
    end
    $display("tables loaded at cycle %0d", cycle);

    fork
      begin
        for (int number = 0; number < SEGMENTS; number++) begin
          if (number == BANK1_FIRST) wait (updates_done);
          if (number == BANK0_AGAIN) wait (bank0_free);
          send_segment(number);
        end
      end
      begin
        // Bank 1 rewritten while the first segments read bank 0
        tbl_bank <= 1'b1;
        wait (bin_valid);
        for (int index = 0; index < UPDATES; index++) begin
          table_access(1'b1, int'(update[index][45:32]), update[index][31:0], unused);
          table1[update[index][45:32]] = update[index][31:0];
        end
        for (int index = 0; index < UPDATES; index++) begin
          table_check(int'(update[index][45:32]), update[index][31:0]);
        end
        updates_done = 1'b1;
        // Bank 0 read back while the bank 1 segments run
        wait (done_count == BANK1_FIRST);
        tbl_bank <= 1'b0;
        @(posedge clk);
        for (int probe = 0; probe < 64; probe++) begin
          automatic int index = $urandom_range(0, WORDS - 1);
          table_check(index, table0[index]);
        end
        bank0_free = 1'b1;
        wait (done_count == BANK0_AGAIN);
        tbl_bank <= 1'b1;
        @(posedge clk);
        for (int index = 0; index < UPDATES; index++) begin
          table_check(int'(update[index][45:32]), update[index][31:0]);
        end
      end
    join

    wait (done_count == SEGMENTS && read_queue.size() == 0);
    repeat (BEATS + 20) @(posedge clk);

    // Reset in the middle of a segment drops it, and the next one runs clean
    send_segment(1, BEATS / 2 + 3);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    send_segment(2);
    wait (done_count == SEGMENTS + 1 && read_queue.size() == 0);
    repeat (BEATS + 20) @(posedge clk);

    for (int number = 0; number < SEGMENTS; number++) begin
      $display("segment %0d: bin_last to spec_done %0d cycles", number,
               done_cycle[number] - last_cycle[number]);
    end
    if (reads_checked != (SEGMENTS + 1) * BEATS) begin
      $error("%0d slot beats checked, expected %0d", reads_checked, (SEGMENTS + 1) * BEATS);
      errors++;
    end
    $display("tb_fd_mimo LANES %0d: %0d segments and a replay after reset, %0d slot beats read",
             LANES, SEGMENTS, reads_checked);
    $display("fd_mimo: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_fd_mimo LANES %0d: %0d mismatches", LANES, errors);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $fatal(1, "timeout at cycle %0d with %0d of %0d segments done", cycle, done_count, SEGMENTS);
  end

endmodule
