`include "bcpr_defines.vh"

module tb_int_fft;

`ifndef INT_LANES
  `define INT_LANES 4
`endif
`ifndef BIN_LATENCY
  `define BIN_LATENCY 552
`endif
`ifndef INT_BLOCKS
  `define INT_BLOCKS 3
`endif

  localparam integer LANES = `INT_LANES;
  localparam integer BLOCKS = `INT_BLOCKS;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer IN_BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer FFT_BEAT_W = LANES * 2 * `BCPR_FFT_W;
  localparam integer INT_BEAT_W = LANES * 4 * `BCPR_INT_W;
  localparam integer DESC_W = `BCPR_DESC_W;
  localparam integer INT_LATENCY = 3;
  localparam integer BIN_LATENCY = `BIN_LATENCY;  // fft_in_last to bin_last

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg fft_in_valid = 1'b0;
  reg [IN_BEAT_W-1:0] fft_in_data = {IN_BEAT_W{1'b0}};
  reg fft_in_first = 1'b0;
  reg fft_in_last = 1'b0;
  reg [DESC_W-1:0] fft_in_desc = {DESC_W{1'b0}};
  wire bin_valid;
  wire [FFT_BEAT_W-1:0] bin_data0;
  wire [FFT_BEAT_W-1:0] bin_data1;
  wire bin_first;
  wire bin_last;
  wire [DESC_W-1:0] bin_desc;
  wire int_valid;
  wire [INT_BEAT_W-1:0] int_data;
  wire int_first;
  wire int_last;
  wire [DESC_W-1:0] int_desc;
  wire evt_int_sat;

  always #1 clk = ~clk;

  bcpr_int_fft #(
      .LANES(LANES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_data (fft_in_data),
      .fft_in_first(fft_in_first),
      .fft_in_last (fft_in_last),
      .fft_in_desc (fft_in_desc),
      .bin_valid   (bin_valid),
      .bin_data0   (bin_data0),
      .bin_data1   (bin_data1),
      .bin_first   (bin_first),
      .bin_last    (bin_last),
      .bin_desc    (bin_desc),
      .int_valid   (int_valid),
      .int_data    (int_data),
      .int_first   (int_first),
      .int_last    (int_last),
      .int_desc    (int_desc),
      .evt_int_sat (evt_int_sat)
  );

  reg [IN_BEAT_W-1:0] stimulus[0:BLOCKS*BEATS-1];
  reg [DESC_W-1:0] descs[0:BLOCKS-1];
  integer gap_percent;
  integer cycle = 0;
  integer in_cycles[0:BLOCKS*BEATS-1];
  integer in_beats = 0;
  integer last_cycles[0:BLOCKS-1];
  integer in_blocks = 0;
  integer bin_blocks = 0;
  integer int_beats = 0;
  integer bin_beats = 0;
  integer errors = 0;
  integer int_file;
  integer bin_file;
  integer block;
  integer beat;

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS
  initial begin
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    $readmemh("int_in.hex", stimulus);
    $readmemh("int_desc.hex", descs);
    int_file = $fopen("int_out.txt", "w");
    bin_file = $fopen("bin_out.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (block = 0; block < BLOCKS; block = block + 1) begin
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        while (($urandom % 100) < gap_percent) begin
          fft_in_valid <= 1'b0;
          fft_in_desc  <= {DESC_W{1'bx}};
          @(posedge clk);
        end
        fft_in_valid <= 1'b1;
        fft_in_data  <= stimulus[block*BEATS+beat];
        fft_in_first <= (beat == 0);
        fft_in_last  <= (beat == BEATS - 1);
        fft_in_desc  <= (beat == BEATS - 1) ? descs[block] : {DESC_W{1'bx}};
        @(posedge clk);
      end
    end
    fft_in_valid <= 1'b0;
    fft_in_first <= 1'b0;
    fft_in_last  <= 1'b0;
    repeat (2300) @(posedge clk);
    if (bin_beats != BLOCKS * BEATS || int_beats != BLOCKS * BEATS) begin
      $error("%0d bin beats and %0d int beats, expected %0d", bin_beats, int_beats, BLOCKS * BEATS);
      errors = errors + 1;
    end
    $fclose(int_file);
    $fclose(bin_file);
    if (errors == 0) $display("int_fft LANES=%0d: %0d blocks recorded", LANES, BLOCKS);
    else $fatal(1, "int_fft: %0d errors", errors);
    $finish;
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && fft_in_valid) begin
      in_cycles[in_beats] = cycle;
      in_beats = in_beats + 1;
      if (fft_in_last) begin
        last_cycles[in_blocks] = cycle;
        in_blocks = in_blocks + 1;
      end
    end
    if (rst_n && bin_valid && bin_last) begin
      if (cycle - last_cycles[bin_blocks] != BIN_LATENCY) begin
        $error("block %0d: fft_in_last to bin_last %0d cycles, expected %0d", bin_blocks,
               cycle - last_cycles[bin_blocks], BIN_LATENCY);
        errors = errors + 1;
      end
      bin_blocks = bin_blocks + 1;
    end
    if (rst_n && int_valid) begin
      if (cycle - in_cycles[int_beats] != INT_LATENCY) begin
        $error("int beat %0d after %0d cycles", int_beats, cycle - in_cycles[int_beats]);
        errors = errors + 1;
      end
      $fdisplay(int_file, "%h %0d %0d %0d %h", int_data, int_first, int_last, evt_int_sat,
                int_last ? int_desc : {DESC_W{1'b0}});
      int_beats = int_beats + 1;
    end else if (rst_n && (int_first || int_last || evt_int_sat)) begin
      $error("int marker or event without int_valid");
      errors = errors + 1;
    end
    if (rst_n && bin_valid) begin
      $fdisplay(bin_file, "%h %h %0d %0d %h", bin_data0, bin_data1, bin_first, bin_last,
                bin_first ? bin_desc : {DESC_W{1'b0}});
      bin_beats = bin_beats + 1;
    end else if (rst_n && (bin_first || bin_last)) begin
      $error("bin marker without bin_valid");
      errors = errors + 1;
    end
  end

endmodule
