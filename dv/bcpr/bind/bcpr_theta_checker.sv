// Queue, stream and FIFO assertions for bcpr_theta
`include "bcpr_defines.vh"

module bcpr_theta_checker #(
    parameter integer LANES = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     spec_done,
    input logic                                     spec_rd_en,
    input logic [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] spec_rd_addr,
    input logic                                     spec_release,
    input logic                                     ifft_in_valid,
    input logic                                     ifft_in_last,
    input logic                                     ifft_out_valid,
    input logic                                     ifft_out_first,
    input logic                                     ifft_out_last,
    input logic                                     theta_push,
    input logic                                     theta_pop,
    input logic                                     theta_valid,
    input logic [                              3:0] write_ptr,
    input logic [                              3:0] ifft_ptr,
    input logic [                              3:0] out_ptr,
    input logic [                              3:0] started_ptr,
    input logic [                              3:0] s2_ptr,
    input logic [ $clog2(2*`BCPR_NFFT/LANES+1)-1:0] free_beats,
    input logic                                     store_rd_en,
    input logic [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] store_rd_addr,
    input logic                                     store_release,
    input logic [                             11:0] out_credit,
    input logic                                     s2_start,
    input logic [                             11:0] s2_beats,
    input logic                                     s2_idle,
    input logic                                     y_valid,
    input logic                                     y_first,
    input logic                                     y_last,
    input logic [                             10:0] y_index,
    input logic [                 `BCPR_DESC_W-1:0] y_desc
);

  localparam integer BEAT_ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer THETA_DEPTH = 2 * BEATS;

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_seen);

  // DESCRIPTOR QUEUE
  wire [3:0] queued = write_ptr - s2_ptr;
  wire [3:0] ifft_span = ifft_ptr - s2_ptr;
  wire [3:0] out_span = out_ptr - s2_ptr;
  wire [3:0] started_span = started_ptr - s2_ptr;

  a_queue_bound :
  assert property (queued <= 4'd8)
  else $error("descriptor queue overflow");
  a_queue_order :
  assert property (started_span <= out_span && out_span <= ifft_span && ifft_span <= queued)
  else $error("descriptor pointers out of order");
  a_spec_done_room :
  assert property (spec_done |-> queued < 4'd7)
  else $error("spec_done with the descriptor queue nearly full");

  // SPECTRUM READ
  a_release_at_read_start :
  assert property (spec_release == (spec_rd_en && spec_rd_addr == '0))
  else $error("spec_release not on the first read of a slot");
  a_spec_read_run :
  assert property (spec_rd_en && spec_rd_addr != BEATS - 1 |=> spec_rd_en && spec_rd_addr == $past(
      spec_rd_addr
  ) + 1'b1)
  else $error("spectrum read not one beat per cycle");
  a_ifft_last :
  assert property (ifft_in_last |-> ifft_in_valid);

  // INVERSE FFTS
  a_ifft_block_run :
  assert property (ifft_out_valid && !ifft_out_last |=> ifft_out_valid && !ifft_out_first)
  else $error("inverse FFT block with a gap");

  // THETA FIFO
  // The pop never overtakes the push, so the head is always valid at a pop.
  int theta_count;

  always_ff @(posedge clk) begin
    if (!rst_n) theta_count <= 0;
    else theta_count <= theta_count + int'(theta_push) - int'(theta_pop && theta_valid);
  end

  a_theta_push_room :
  assert property (theta_push |-> theta_count < THETA_DEPTH)
  else $error("theta push while full");
  a_theta_pop_valid :
  assert property (theta_pop |-> theta_valid)
  else $error("theta read overtook its writer");
  a_free_bound :
  assert property (free_beats <= THETA_DEPTH)
  else $error("theta FIFO reservation underflow");

  // STAGE-2 START
  a_start_rule :
  assert property (s2_start |-> $past(
      s2_idle
  ) && !$past(
      y_valid
  ) && !$past(
      y_valid, 2
  ) && $past(
      out_credit
  ) >= s2_beats)
  else $error("stage-2 start against the start rule");
  a_start_beats :
  assert property (s2_start |-> s2_beats != '0);

  // In the first cycle after reset no segment is eligible, so the reset value
  // of the recent-y flag, which only gates that cycle's start, has no effect.
  a_nothing_eligible_after_reset :
  assert property (reset_seen |-> started_ptr == s2_ptr)
  else $error("a segment eligible for stage 2 in the first cycle after reset");

  // STORE READ
  a_store_read_run :
  assert property (store_rd_en && $past(
      store_rd_en
  ) |-> store_rd_addr == $past(
      store_rd_addr
  ) + 1'b1)
  else $error("store read not one beat per cycle");

  int unsigned starts = 0;
  int unsigned releases = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      starts   <= 0;
      releases <= 0;
    end else begin
      starts   <= starts + s2_start;
      releases <= releases + store_release;
    end
  end

  a_release_per_start :
  assert property (releases <= starts && starts <= releases + 1)
  else $error("store_release count does not follow s2_start");

  // Y STREAM
  a_y_first_valid :
  assert property (y_first |-> y_valid);
  a_y_last_valid :
  assert property (y_last |-> y_valid);
  a_y_run :
  assert property (y_valid && !y_last |=> y_valid && !y_first)
  else $error("y stream with a gap");
  a_y_open :
  assert property (y_valid && y_last |=> !y_valid || y_first)
  else $error("y beat after the last beat");
  a_y_index_step :
  assert property (y_valid && !y_last |=> y_index == $past(y_index) + LANES)
  else $error("y_index does not advance by LANES");
  logic y_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      y_seen <= 1'b0;
    end else if (y_first) begin
      y_seen <= 1'b1;
    end
  end

  a_y_desc_held :
  assert property (y_seen && !y_first |-> $stable(y_desc))
  else $error("y_desc changed away from y_first");

endmodule

bind bcpr_theta bcpr_theta_checker #(
    .LANES(LANES)
) u_theta_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .spec_done     (spec_done),
    .spec_rd_en    (spec_rd_en),
    .spec_rd_addr  (spec_rd_addr),
    .spec_release  (spec_release),
    .ifft_in_valid (ifft_in_valid),
    .ifft_in_last  (ifft_in_last),
    .ifft_out_valid(ifft_out_valid),
    .ifft_out_first(ifft_out_first),
    .ifft_out_last (ifft_out_last),
    .theta_push    (u_theta_fifo.push_reg),
    .theta_pop     (theta_pop),
    .theta_valid   (u_theta_fifo.out_valid),
    .write_ptr     (u_ctrl.write_ptr_reg),
    .ifft_ptr      (u_ctrl.ifft_ptr_reg),
    .out_ptr       (u_ctrl.out_ptr_reg),
    .started_ptr   (u_ctrl.started_ptr_reg),
    .s2_ptr        (u_ctrl.s2_ptr_reg),
    .free_beats    (u_ctrl.free_reg),
    .store_rd_en   (store_rd_en),
    .store_rd_addr (store_rd_addr),
    .store_release (store_release),
    .out_credit    (out_credit),
    .s2_start      (s2_start),
    .s2_beats      (s2_beats),
    .s2_idle       (s2_idle),
    .y_valid       (y_valid),
    .y_first       (y_first),
    .y_last        (u_ctrl.y_last),
    .y_index       (y_index),
    .y_desc        (y_desc)
);
