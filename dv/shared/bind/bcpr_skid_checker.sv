// Handshake assertions for bcpr_skid
module bcpr_skid_checker #(
    parameter integer WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // UPSTREAM RULE
  a_source_hold :
  assert property (s_valid && !s_ready |=> s_valid && s_data == $past(s_data))
  else $error("source dropped or changed a stalled beat");

  // DOWNSTREAM
  a_master_hold :
  assert property (m_valid && !m_ready |=> m_valid && m_data == $past(m_data))
  else $error("skid output dropped or changed a stalled beat");
  a_ready_after_drain :
  assert property (!s_ready && m_ready |=> s_ready)
  else $error("ready held low while the sink took data");

endmodule

bind bcpr_skid bcpr_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
