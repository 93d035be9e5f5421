// APB4 protocol assertions at the register slave
`timescale 1ns / 1ps
`include "bcpr_defines.vh"
module bcpr_apb_checker #(
    parameter integer ADDR_W = 20
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic              pready,
    input logic              pslverr
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // SLAVE
  a_pready_reset :
  assert property (disable iff (1'b0) !rst_n |=> !pready)
  else $error("PREADY high during reset");
  a_pready_access :
  assert property (pready |-> psel && penable)
  else $error("PREADY outside an access phase");
  a_pslverr_ready :
  assert property (pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  // MASTER
  a_penable_in_transfer :
  assert property (penable |-> psel)
  else $error("PENABLE without PSEL");
  a_setup_to_access :
  assert property (psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");
  a_access_hold :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("access phase changed before PREADY");
  a_access_ends :
  assert property (psel && penable && pready |=> !penable)
  else $error("PENABLE held after the transfer completed");

endmodule

bind bcpr_regs bcpr_apb_checker #(
    .ADDR_W(`BCPR_APB_ADDR_W)
) u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);
