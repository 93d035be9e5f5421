module tb_fft;

`ifndef FFT_LANES
  `define FFT_LANES 4
`endif
`ifndef FFT_INVERSE
  `define FFT_INVERSE 0
`endif
`ifndef FFT_LATENCY
  `define FFT_LATENCY 554
`endif
`ifndef FFT_BLOCKS
  `define FFT_BLOCKS 4
`endif

  localparam integer LANES = `FFT_LANES;
  localparam integer INVERSE = `FFT_INVERSE;
  localparam integer W = INVERSE ? 24 : 18;
  localparam integer BLOCKS = `FFT_BLOCKS;
  localparam integer POINTS = 2048;
  localparam integer BEATS = POINTS / LANES;
  localparam integer BEAT_W = LANES * 2 * W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg in_valid = 1'b0;
  reg [BEAT_W-1:0] in_data = {BEAT_W{1'b0}};
  reg in_last = 1'b0;
  wire out_valid;
  wire [BEAT_W-1:0] out_data;
  wire out_first;
  wire out_last;

  always #1 clk = ~clk;

  generate
    if (INVERSE != 0) begin : g_inv
      bcpr_fft_inv #(
          .LANES(LANES),
          .W    (W)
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
    end else begin : g_fwd
      bcpr_fft_fwd #(
          .LANES(LANES),
          .W    (W)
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
    end
  endgenerate

  // LATENCY of the core under test
  localparam integer LATENCY = `FFT_LATENCY;

  reg [2*W-1:0] stimulus[0:BLOCKS*POINTS-1];
  integer gap_percent;
  integer block_gap;
  integer cycle = 0;
  integer in_last_cycle[0:BLOCKS-1];
  integer in_blocks = 0;
  integer out_beats = 0;
  integer out_blocks = 0;
  integer errors = 0;
  integer out_file;
  integer block;
  integer beat;
  integer lane;
  integer idle;
  integer k;

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS
  initial begin
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("BLOCK_GAP=%d", block_gap)) block_gap = 0;
    $readmemh("fft_in.hex", stimulus);
    out_file = $fopen("fft_out.hex", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (block = 0; block < BLOCKS; block = block + 1) begin
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        while (($urandom % 100) < gap_percent) begin
          in_valid <= 1'b0;
          in_last  <= 1'b0;
          @(posedge clk);
        end
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          in_data[2*W*lane+:2*W] <= stimulus[block*POINTS+beat*LANES+lane];
        end
        in_valid <= 1'b1;
        in_last  <= (beat == BEATS - 1);
        @(posedge clk);
      end
      // Each idle cycle drives the inputs once. Driving them idle after every
      // block would put a second nonblocking write into the step of the next
      // block's first beat, and Verilator 5.052 keeps the first of the two.
      if (block_gap > 0) begin
        idle = $urandom % (block_gap + 1);
        repeat (idle) begin
          in_valid <= 1'b0;
          in_last  <= 1'b0;
          @(posedge clk);
        end
      end
    end
    in_valid <= 1'b0;
    in_last  <= 1'b0;
    // the last block must leave on time with no further input
    repeat (LATENCY + 200) @(posedge clk);
    if (out_blocks != BLOCKS) begin
      $error("only %0d of %0d blocks came out", out_blocks, BLOCKS);
      errors = errors + 1;
    end
    $fclose(out_file);
    if (errors == 0)
      $display(
          "fft LANES=%0d inverse=%0d: %0d blocks, latency %0d", LANES, INVERSE, BLOCKS, LATENCY
      );
    else $fatal(1, "fft: %0d errors", errors);
    $finish;
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && in_valid && in_last) begin
      in_last_cycle[in_blocks] = cycle;
      in_blocks = in_blocks + 1;
    end
    if (rst_n && out_valid) begin
      for (k = 0; k < LANES; k = k + 1) begin
        $fdisplay(out_file, "%h", out_data[2*W*k+:2*W]);
      end
      // a block leaves gap-free once its last beat is in
      if (out_beats == 0 && cycle - in_last_cycle[out_blocks] != LATENCY - BEATS + 1) begin
        $error("block %0d: in_last to out_first %0d cycles, expected %0d", out_blocks,
               cycle - in_last_cycle[out_blocks], LATENCY - BEATS + 1);
        errors = errors + 1;
      end
      if (out_first !== (out_beats == 0)) begin
        $error("out_first wrong at beat %0d of block %0d", out_beats, out_blocks);
        errors = errors + 1;
      end
      if (out_last !== (out_beats == BEATS - 1)) begin
        $error("out_last wrong at beat %0d of block %0d", out_beats, out_blocks);
        errors = errors + 1;
      end
      if (out_beats == BEATS - 1) begin
        if (cycle - in_last_cycle[out_blocks] != LATENCY) begin
          $error("block %0d: in_last to out_last %0d cycles, LATENCY %0d", out_blocks,
                 cycle - in_last_cycle[out_blocks], LATENCY);
          errors = errors + 1;
        end
        out_beats  = 0;
        out_blocks = out_blocks + 1;
      end else begin
        out_beats = out_beats + 1;
      end
    end else if (rst_n && (out_first || out_last)) begin
      $error("marker without out_valid");
      errors = errors + 1;
    end
  end

endmodule
