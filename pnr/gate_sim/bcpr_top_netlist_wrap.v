// Stand-in for bcpr_top that simulates its synthesized LANES 1 netlist
`include "bcpr_defines.vh"

module bcpr_top #(
    parameter integer LANES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire s_axis_tvalid,
    output wire s_axis_tready,
    input wire [LANES*8*`BCPR_IN_SAMPLE_W-1:0] s_axis_tdata,
    input wire [`BCPR_TUSER_W-1:0] s_axis_tuser,
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire [LANES*8*`BCPR_OUT_SAMPLE_W-1:0] m_axis_tdata,
    output wire [LANES*8-1:0] m_axis_tuser,
    output wire m_axis_tlast,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`BCPR_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq
);

  // The netlist exists for LANES 1 only
  initial begin
    if (LANES != 1) begin
      $fatal(1, "the netlist is the LANES 1 build, not LANES %0d", LANES);
    end
  end

  bcpr_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

endmodule
