// AXI4-Stream sink ready driver with random and long stalls
`timescale 1ns / 1ps
module bcpr_tb_axis_sink (
    input  logic clk,
    input  logic rst_n,
    output logic tready
);

  int stall_pct;
  int stall_long;
  int long_remaining;
  int long_stalls;
  bit hold_low;  // ready held low by the scenario
  bit held;

  initial begin
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("stall_long=%d", stall_long)) stall_long = 0;
    long_remaining = 0;
    long_stalls = 0;
    hold_low = 1'b0;
    held = 1'b0;
    tready = 1'b0;
  end

  function automatic bit always_ready();
    return (stall_pct == 0) && (stall_long == 0) && !held;
  endfunction

  // READY DRIVER
  // Long stalls last several segment times so that back pressure reaches the input.
  always @(negedge clk) begin
    if (hold_low) begin
      held = 1'b1;
      tready <= 1'b0;
    end else if (long_remaining > 0) begin
      long_remaining--;
      tready <= 1'b0;
    end else if (stall_long != 0 && $urandom_range(2999) == 0) begin
      long_remaining = $urandom_range(4000, 600);
      long_stalls++;
      tready <= 1'b0;
    end else begin
      tready <= ($urandom_range(99) >= stall_pct);
    end
  end

endmodule
