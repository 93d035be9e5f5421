// Latency, framing and table port assertions for bceq_cd
`include "bceq_defines.vh"

module bceq_cd_checker #(
    parameter integer LANES   = 4,
    parameter integer LATENCY = 7
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cd_in_valid,
    input logic                       cd_in_first,
    input logic                       cd_in_last,
    input logic [   `BCEQ_DESC_W-1:0] cd_in_desc,
    input logic                       ifft_in_valid,
    input logic                       ifft_in_last,
    input logic [   `BCEQ_DESC_W-1:0] ifft_in_desc,
    input logic                       rd_en,
    input logic                       rd_bank,
    input logic                       cd_tbl_req,
    input logic                       cd_tbl_we,
    input logic                       cd_tbl_bank,
    input logic [`BCEQ_LOG2_NFFT-1:0] cd_tbl_addr,
    input logic [               31:0] cd_tbl_wdata,
    input logic                       cd_tbl_ack
);

  localparam integer BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer BEAT_W = $clog2(BEATS);
  localparam integer ACK_LIMIT = 4;

  // last reset cycle
  logic reset_seen;

  always @(posedge clk) reset_seen <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_seen);

  // FIXED LATENCY
  // The flags keep the properties from looking back past a reset.
  logic [LATENCY-1:0] running;

  always @(posedge clk) begin
    if (!rst_n) running <= '0;
    else running <= {running[LATENCY-2:0], 1'b1};
  end

  a_latency_valid :
  assert property (running[LATENCY-1] |-> ifft_in_valid == $past(cd_in_valid, LATENCY))
  else $error("ifft_in_valid not %0d cycles after cd_in_valid", LATENCY);
  a_latency_last :
  assert property (running[LATENCY-1] |-> ifft_in_last == $past(cd_in_valid && cd_in_last, LATENCY))
  else $error("ifft_in_last not %0d cycles after cd_in_last", LATENCY);
  a_desc_passed :
  assert property (running[LATENCY-1] && ifft_in_valid && out_count == '0 |-> ifft_in_desc == $past(
      cd_in_desc, LATENCY
  ))
  else $error("ifft_in_desc is not the descriptor of its block");

  // OUTPUT FRAMING
  logic [BEAT_W-1:0] out_count;

  always @(posedge clk) begin
    if (!rst_n) out_count <= '0;
    else if (ifft_in_valid) out_count <= out_count + 1'b1;
  end

  a_out_markers_valid :
  assert property (ifft_in_last |-> ifft_in_valid)
  else $error("marker without ifft_in_valid");
  a_out_last_framing :
  assert property (ifft_in_valid |-> (ifft_in_last == (&out_count)))
  else $error("ifft_in_last off the block boundary");
  a_out_gap_free :
  assert property (ifft_in_valid && !ifft_in_last |=> ifft_in_valid)
  else $error("gap inside a filtered block");
  a_out_desc_stable :
  assert property (ifft_in_valid && !ifft_in_last |=> $stable(ifft_in_desc))
  else $error("ifft_in_desc changed inside a block");

  // TABLE PORT
  logic [3:0] waiting;

  always @(posedge clk) begin
    if (!rst_n || !cd_tbl_req || cd_tbl_ack) waiting <= '0;
    else if (waiting != 4'hF) waiting <= waiting + 1'b1;
  end

  a_ack_single :
  assert property (cd_tbl_ack |=> !cd_tbl_ack)
  else $error("cd_tbl_ack longer than one cycle");
  a_ack_requested :
  assert property (cd_tbl_ack |-> cd_tbl_req)
  else $error("cd_tbl_ack without a request");
  a_ack_in_time :
  assert property (cd_tbl_req |-> waiting <= ACK_LIMIT)
  else $error("table access not answered within %0d cycles", ACK_LIMIT);
  a_request_held :
  assert property (cd_tbl_req && !cd_tbl_ack |=> cd_tbl_req && $stable(
      {cd_tbl_we, cd_tbl_bank, cd_tbl_addr, cd_tbl_wdata}
  ))
  else $error("table request changed before its acknowledge");
  // the register unit keeps the port off the banks that segments in flight use
  a_bank_apart :
  assert property (!(cd_tbl_req && rd_en && rd_bank == cd_tbl_bank))
  else $error("datapath read of bank %0d during a table access to it", rd_bank);

endmodule

bind bceq_cd bceq_cd_checker #(
    .LANES  (LANES),
    .LATENCY(LATENCY)
) u_bceq_cd_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cd_in_valid  (cd_in_valid),
    .cd_in_first  (cd_in_first),
    .cd_in_last   (cd_in_last),
    .cd_in_desc   (cd_in_desc),
    .ifft_in_valid(ifft_in_valid),
    .ifft_in_last (ifft_in_last),
    .ifft_in_desc (ifft_in_desc),
    .rd_en        (cd_in_valid && apply),
    .rd_bank      (cd_in_desc[`BCEQ_D_BANK]),
    .cd_tbl_req   (cd_tbl_req),
    .cd_tbl_we    (cd_tbl_we),
    .cd_tbl_bank  (cd_tbl_bank),
    .cd_tbl_addr  (cd_tbl_addr),
    .cd_tbl_wdata (cd_tbl_wdata),
    .cd_tbl_ack   (cd_tbl_ack)
);
