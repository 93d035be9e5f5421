// Known control outputs of the netlist from the second clock of reset on
module bcpr_gate_checker (
    input wire clk,
    input wire rst_n,
    input wire s_axis_tready,
    input wire m_axis_tvalid,
    input wire m_axis_tlast,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire irq
);

  // Every register starts at X, so the outputs are judged only once one
  // clock edge of reset has set the control registers.
  reg reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  a_controls_known :
  assert property (@(posedge clk) reset_seen_reg |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr, irq}
  ))
  else
    $error(
        "control output unknown: tready %b tvalid %b tlast %b pready %b pslverr %b irq %b",
        s_axis_tready,
        m_axis_tvalid,
        m_axis_tlast,
        s_apb_pready,
        s_apb_pslverr,
        irq
    );

endmodule

bind bcpr_top bcpr_gate_checker u_gate_checker (.*);
