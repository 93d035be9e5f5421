module tb_twiddle_rom;

  localparam integer POINTS = 2048;

  reg clk = 1'b0;
  reg [10:0] addr = 11'd0;
  wire signed [15:0] wr;
  wire signed [15:0] wi;
  wire signed [15:0] ws;
  wire signed [15:0] wd;
  reg [63:0] expected[0:POINTS-1];
  integer q;
  integer errors = 0;

  always #1 clk = ~clk;

  bcpr_twiddle_rom u_dut (
      .clk (clk),
      .addr(addr),
      .wr  (wr),
      .wi  (wi),
      .ws  (ws),
      .wd  (wd)
  );

  initial begin
    $readmemh("twiddle_expected.hex", expected);
    for (q = 0; q < POINTS; q = q + 1) begin
      @(negedge clk);
      addr = q[10:0];
      @(negedge clk);
      if ({wr, wi, ws, wd} !== expected[q]) begin
        errors = errors + 1;
        if (errors < 10)
          $error("q=%0d got (%0d, %0d, %0d, %0d) expected %h", q, wr, wi, ws, wd, expected[q]);
      end
    end
    if (errors == 0) $display("twiddle ROM: %0d addresses match", POINTS);
    else $fatal(1, "twiddle ROM: %0d mismatches", errors);
    $finish;
  end

endmodule
