// Protocol and occupancy assertions for bcpr_fifo_pr
module bcpr_fifo_pr_checker #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // OCCUPANCY
  // The FIFO keeps no count of its own, so the checker follows push and pop.
  int count;

  always_ff @(posedge clk) begin
    if (!rst_n) count <= 0;
    else count <= count + int'(push) - int'(pop && out_valid);
  end

  // CALLER RULES
  a_push_not_full :
  assert property (push |-> count < DEPTH)
  else $error("push while full");
  a_pop_valid :
  assert property (pop |-> out_valid)
  else $error("pop while the head is empty");

  a_empty_head :
  assert property (count == 0 |-> !out_valid);

  // HEAD
  // Held entries are compared with ===. An entry can carry unknown bits in
  // simulation, for example a bypassed stage 1 transforming a table bank
  // that was never loaded, and X == X would fail although the head held.
  a_head_hold :
  assert property (out_valid && !pop |=> out_valid && out_data === $past(out_data))
  else $error("head changed without a pop");
  a_push_latency :
  assert property (count == 0 && push |-> ##[1:3] out_valid)
  else $error("pushed entry not at the head within three cycles");

endmodule

bind bcpr_fifo_pr bcpr_fifo_pr_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_pr_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .out_valid(out_valid),
    .out_data (out_data)
);
