// Inverse FFT core with input gaps, idle tails and back-to-back blocks

module tb_fft_inv;

`ifndef FFT_LANES
  `define FFT_LANES 4
`endif
`ifndef FFT_LATENCY
  `define FFT_LATENCY 558
`endif
`ifndef FFT_BLOCKS
  `define FFT_BLOCKS 4
`endif
`ifndef FFT_TRANSFORMS
  `define FFT_TRANSFORMS 1
`endif

  localparam int LANES = `FFT_LANES;
  localparam int W = 24;
  localparam int BLOCKS = `FFT_BLOCKS;
  localparam int POINTS = 2048;
  localparam int BEATS = POINTS / LANES;
  localparam int TRANSFORMS = `FFT_TRANSFORMS;
  localparam int POINT_W = TRANSFORMS * 2 * W;  // one point of every transform
  localparam int BEAT_W = TRANSFORMS * LANES * 2 * W;
  localparam int LATENCY = `FFT_LATENCY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [BEAT_W-1:0] in_data = '0;
  logic in_last = 1'b0;
  logic out_valid;
  logic [BEAT_W-1:0] out_data;
  logic out_first;
  logic out_last;

  always #1 clk = ~clk;

  bcpr_fft_inv #(
      .LANES     (LANES),
      .W         (W),
      .TRANSFORMS(TRANSFORMS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_last  (in_last),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_first(out_first),
      .out_last (out_last)
  );

  logic [POINT_W-1:0] stimulus[BLOCKS*POINTS];
  int gap_percent;
  int block_gap;
  int cycle = 0;
  int in_last_cycle[BLOCKS];
  int in_blocks = 0;
  int out_beats = 0;
  int out_blocks = 0;
  int errors = 0;
  int out_file;

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS
  // +GAP is the percent chance of an idle cycle before each beat, +BLOCK_GAP
  // the longest idle run between blocks. The last block is followed by
  // silence, so it must drain on its own.
  initial begin
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("BLOCK_GAP=%d", block_gap)) block_gap = 0;
    $readmemh("fft_in.hex", stimulus);
    out_file = $fopen("fft_out.hex", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int block = 0; block < BLOCKS; block++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        while (($urandom % 100) < gap_percent) begin
          in_valid <= 1'b0;
          in_last  <= 1'b0;
          in_data  <= 'x;
          @(posedge clk);
        end
        for (int lane = 0; lane < LANES; lane++) begin
          for (int transform = 0; transform < TRANSFORMS; transform++) begin
            in_data[2*W*(transform*LANES+lane)+:2*W] <=
                stimulus[block*POINTS+beat*LANES+lane][2*W*transform+:2*W];
          end
        end
        in_valid <= 1'b1;
        in_last  <= (beat == BEATS - 1);
        @(posedge clk);
      end
      // Each idle cycle drives the inputs once. Driving them idle after every
      // block would put a second nonblocking write into the step of the next
      // block's first beat, and Verilator 5.052 keeps the first of the two.
      if (block_gap > 0) begin
        repeat ($urandom % (block_gap + 1)) begin
          in_valid <= 1'b0;
          in_last  <= 1'b0;
          in_data  <= 'x;
          @(posedge clk);
        end
      end
    end
    in_valid <= 1'b0;
    in_last  <= 1'b0;
    in_data  <= 'x;
    repeat (LATENCY + 200) @(posedge clk);
    if (out_blocks != BLOCKS) begin
      $error("only %0d of %0d blocks came out", out_blocks, BLOCKS);
      errors++;
    end
    $fclose(out_file);
    if (errors != 0) $fatal(1, "fft_inv: %0d errors", errors);
    $display("fft_inv LANES=%0d TRANSFORMS=%0d: %0d blocks, latency %0d", LANES, TRANSFORMS,
             BLOCKS, LATENCY);
    $finish;
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && in_valid && in_last) begin
      in_last_cycle[in_blocks] = cycle;
      in_blocks++;
    end
    if (rst_n && out_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic logic [POINT_W-1:0] point;
        for (int transform = 0; transform < TRANSFORMS; transform++) begin
          point[2*W*transform+:2*W] = out_data[2*W*(transform*LANES+lane)+:2*W];
        end
        if ($isunknown(point)) begin
          $error("unknown output at beat %0d of block %0d", out_beats, out_blocks);
          errors++;
        end
        $fdisplay(out_file, "%h", point);
      end
      // a block leaves gap-free once its last beat is in
      if (out_beats == 0 && cycle - in_last_cycle[out_blocks] != LATENCY - BEATS + 1) begin
        $error("block %0d: in_last to out_first %0d cycles, expected %0d", out_blocks,
               cycle - in_last_cycle[out_blocks], LATENCY - BEATS + 1);
        errors++;
      end
      if (out_first !== (out_beats == 0)) begin
        $error("out_first wrong at beat %0d of block %0d", out_beats, out_blocks);
        errors++;
      end
      if (out_last !== (out_beats == BEATS - 1)) begin
        $error("out_last wrong at beat %0d of block %0d", out_beats, out_blocks);
        errors++;
      end
      if (out_beats == BEATS - 1) begin
        if (cycle - in_last_cycle[out_blocks] != LATENCY) begin
          $error("block %0d: in_last to out_last %0d cycles, expected %0d", out_blocks,
                 cycle - in_last_cycle[out_blocks], LATENCY);
          errors++;
        end
        out_beats = 0;
        out_blocks++;
      end else begin
        out_beats++;
      end
    end else if (rst_n && (out_first || out_last)) begin
      $error("marker without out_valid");
      errors++;
    end
  end

endmodule
