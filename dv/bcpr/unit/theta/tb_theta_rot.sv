// Sine/cosine and rotation against the reference vectors
`timescale 1ns / 1ps

module tb_theta_rot;

  localparam int VECTORS = 12 * 4096;
  localparam int COS_LATENCY = 5;  // angle on the input to cos_out
  localparam int Y_LATENCY = COS_LATENCY + 4;

  logic clk = 1'b0;
  always #1.125 clk = ~clk;

  logic [11:0] angle;
  logic [19:0] x_data;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;
  logic [23:0] y_data;

  bcpr_theta_sincos u_sincos (
      .clk    (clk),
      .angle  (angle),
      .cos_out(cos_value),
      .sin_out(sin_value)
  );

  bcpr_theta_rot u_rot (
      .clk   (clk),
      .x_data(x_data),
      .cos_in(cos_value),
      .sin_in(sin_value),
      .y_data(y_data)
  );

  logic [11:0] vec_angle[VECTORS];
  logic [19:0] vec_x[VECTORS];
  logic [15:0] vec_cos[VECTORS];
  logic [15:0] vec_sin[VECTORS];
  logic [23:0] vec_y[VECTORS];

  int passed = 0;
  int failed = 0;

  initial begin
    string path;
    int fd;
    int code;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int i = 0; i < VECTORS; i++) begin
      code =
          $fscanf(fd, "%h %h %h %h %h\n", vec_angle[i], vec_x[i], vec_cos[i], vec_sin[i], vec_y[i]);
      if (code != 5) $fatal(1, "short vector file at line %0d", i + 1);
    end
    $fclose(fd);
  end

  // STIMULUS
  // Sample i is driven in the cycle its cosine and sine reach the rotation.
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    angle <= (cycle < VECTORS) ? vec_angle[cycle] : 12'd0;
    x_data <= (cycle >= COS_LATENCY && cycle - COS_LATENCY < VECTORS) ? vec_x[cycle-COS_LATENCY] :
        20'd0;
  end

  // CHECKS
  always @(negedge clk) begin
    automatic int cos_index = cycle - 1 - COS_LATENCY;
    automatic int y_index = cycle - 1 - Y_LATENCY;
    if (cos_index >= 0 && cos_index < VECTORS) begin
      if (cos_value !== vec_cos[cos_index] || sin_value !== vec_sin[cos_index]) begin
        failed++;
        $error("angle %0d: cos %0d sin %0d, expected %0d %0d", vec_angle[cos_index], cos_value,
               sin_value, $signed(vec_cos[cos_index]), $signed(vec_sin[cos_index]));
      end else begin
        passed++;
      end
    end
    if (y_index >= 0 && y_index < VECTORS) begin
      if (y_data !== vec_y[y_index]) begin
        failed++;
        $error("vector %0d angle %0d x %h: y %h, expected %h", y_index, vec_angle[y_index],
               vec_x[y_index], y_data, vec_y[y_index]);
      end else begin
        passed++;
      end
    end
    if (y_index == VECTORS) begin
      $display("sincos and rotation: %0d passed, %0d failed", passed, failed);
      if (failed != 0 || passed != 2 * VECTORS) $fatal(1, "rotation test failed");
      $finish;
    end
  end

endmodule
