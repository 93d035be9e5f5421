// AXI4-Stream sink ready driver with random and long stalls
`timescale 1ns / 1ps
module tb_axis_sink #(
    parameter bit PLUSARG_SETTINGS = 1'b1,  // stall_pct and stall_long from the command line
    parameter bit OWN_RANDOM       = 1'b0   // seeded generator instead of $urandom
) (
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
  int unsigned random_state;

  // The equalizer testbench sets stall_pct and stall_long at time zero, so
  // without plusarg settings nothing is written here but tready. No variable
  // has a declaration initializer either, because the simulator would then
  // seed the $urandom draws of the ready driver differently.
  initial begin
    if (PLUSARG_SETTINGS) begin
      if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 0;
      if (!$value$plusargs("stall_long=%d", stall_long)) stall_long = 0;
      long_remaining = 0;
      long_stalls = 0;
      hold_low = 1'b0;
      held = 1'b0;
    end
    tready = 1'b0;
  end

  function automatic bit always_ready();
    return (stall_pct == 0) && (stall_long == 0) && !held;
  endfunction

  // OWN GENERATOR
  function automatic int unsigned next_random();
    if (random_state == 0) random_state = 32'h1b87_3593;
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void seed(input int unsigned value);
    random_state = (value * 32'h85eb_ca6b) ^ 32'h1b87_3593;
    if (random_state == 0) random_state = 1;
  endfunction

  // DRAWS
  // The ranges of the two sources differ slightly. Both are kept as they are,
  // so that every seed still gives the stall pattern it always gave.
  function automatic bit long_stall_starts();
    if (OWN_RANDOM) return next_random() % 3000 == 0;
    return $urandom_range(2999) == 0;
  endfunction

  function automatic int long_stall_cycles();
    if (OWN_RANDOM) return 600 + next_random() % 3400;
    return $urandom_range(4000, 600);
  endfunction

  function automatic bit ready_draw();
    if (OWN_RANDOM) return (next_random() % 100) >= stall_pct;
    return $urandom_range(99) >= stall_pct;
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
    end else if (stall_long != 0 && long_stall_starts()) begin
      long_remaining = long_stall_cycles();
      long_stalls++;
      tready <= 1'b0;
    end else begin
      tready <= ready_draw();
    end
  end

endmodule
