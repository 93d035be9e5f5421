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

  // The first few cycles with an unknown output are reported, then only
  // counted, so that the test still runs to its own summary.
  localparam integer REPORT_LIMIT = 5;
  integer unknown_cycles = 0;

  always @(posedge clk) begin
    if (reset_seen_reg) begin
      a_controls_known :
      assert (!$isunknown(
          {s_axis_tready, m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr, irq}
      ))
      else begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= REPORT_LIMIT) begin
          $error("control output unknown: tready %b tvalid %b tlast %b pready %b pslverr %b irq %b",
                 s_axis_tready, m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr, irq);
        end
      end
    end
  end

  final begin
    if (unknown_cycles > REPORT_LIMIT) begin
      $error("control outputs unknown in %0d cycles in all", unknown_cycles);
    end
  end

endmodule

bind bcpr_top bcpr_gate_checker u_gate_checker (.*);
