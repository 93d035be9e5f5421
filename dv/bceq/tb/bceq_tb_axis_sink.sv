`timescale 1ns / 1ps
module bceq_tb_axis_sink (
    input  logic clk,
    input  logic rst_n,
    output logic tready
);

  // Defaults are given here, not in an initial block, so that the settings
  // the testbench makes at time zero cannot be overwritten.
  int stall_pct = 0;
  int stall_long = 0;
  int long_remaining = 0;
  int long_stalls = 0;
  bit hold_low = 1'b0;  // held low by the scenario
  bit held = 1'b0;
  int unsigned random_state = 32'h1b87_3593;

  initial tready = 1'b0;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void seed(input int unsigned value);
    random_state = (value * 32'h85eb_ca6b) ^ 32'h1b87_3593;
    if (random_state == 0) random_state = 1;
  endfunction

  function automatic bit always_ready();
    return (stall_pct == 0) && (stall_long == 0) && !held;
  endfunction

  // READY DRIVER
  // Long stalls last several segment times, so that back pressure reaches the input.
  always @(negedge clk) begin
    if (hold_low) begin
      held = 1'b1;
      tready <= 1'b0;
    end else if (long_remaining > 0) begin
      long_remaining--;
      tready <= 1'b0;
    end else if (stall_long != 0 && next_random() % 3000 == 0) begin
      long_remaining = 600 + next_random() % 3400;
      long_stalls++;
      tready <= 1'b0;
    end else begin
      tready <= (next_random() % 100) >= stall_pct;
    end
  end

endmodule
