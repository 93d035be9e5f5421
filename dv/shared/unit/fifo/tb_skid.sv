// Unit test of bcpr_skid: order, no loss, and one beat a cycle with the sink ready
module tb_skid;

  localparam integer WIDTH = 16;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             s_valid = 1'b0;
  logic             s_ready;
  logic [WIDTH-1:0] s_data = '0;
  logic             m_valid;
  logic             m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;

  always #5 clk = ~clk;

  bcpr_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  logic [WIDTH-1:0] next_in = '0;
  logic [WIDTH-1:0] next_out = '0;
  int valid_pct = 100;
  int ready_pct = 100;
  int errors = 0;
  int taken = 0;

  // COUNTING SOURCE AND SINK
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_valid && s_ready) next_in = next_in + 1'b1;
      if (m_valid && m_ready) begin
        if (m_data !== next_out) begin
          $error("beat %h, expected %h", m_data, next_out);
          errors++;
        end
        next_out <= next_out + 1'b1;
        taken++;
      end
      if (!s_valid || s_ready) begin
        s_valid <= ($urandom_range(99) < valid_pct);
        s_data  <= next_in;
      end
    end
    m_ready <= ($urandom_range(99) < ready_pct);
  end

  int taken_at_start;

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;

    valid_pct = 100;
    ready_pct = 100;
    repeat (10) @(posedge clk);
    taken_at_start = taken;
    repeat (1000) @(posedge clk);
    if (taken - taken_at_start != 1000) begin
      $error("%0d beats in 1000 cycles", taken - taken_at_start);
      errors++;
    end

    valid_pct = 60;
    ready_pct = 60;
    repeat (5000) @(posedge clk);
    valid_pct = 100;
    ready_pct = 30;
    repeat (5000) @(posedge clk);
    valid_pct = 30;
    ready_pct = 100;
    repeat (5000) @(posedge clk);

    if (taken < 5000) begin
      $error("only %0d beats", taken);
      errors++;
    end
    if (errors == 0) $display("PASS tb_skid beats=%0d", taken);
    else $fatal(1, "FAIL tb_skid: %0d errors", errors);
    $finish;
  end

endmodule
