// Forward 2,048-point FFT, radix-2^4 decimation in frequency, elastic stages
`include "bcpr_shared_defines.vh"

module bcpr_fft_fwd #(
    parameter integer LANES = 4,
    parameter integer W     = `BCPR_FFT_W
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire [LANES*2*W-1:0] in_data,
    // framing follows the beat count, and the bound checker holds in_last to it
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                 in_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 out_valid,
    output wire [LANES*2*W-1:0] out_data,
    output wire                 out_first,
    output wire                 out_last
);

  localparam integer STAGES = `BCPR_LOG2_NFFT;
  localparam integer BEAT_STAGES = $clog2(LANES);
  localparam integer SDF_STAGES = STAGES - BEAT_STAGES;
  localparam integer BEAT_W = LANES * 2 * W;

  // STAGE CHAIN
  wire [STAGES:0] chain_valid;
  wire [STAGES:0] chain_first;
  wire [STAGES:0] chain_last;
  wire [(STAGES+1)*BEAT_W-1:0] chain_data;

  assign chain_valid[0] = in_valid;
  assign chain_data[0+:BEAT_W] = in_data;
  assign chain_first[0] = 1'b0;
  assign chain_last[0] = 1'b0;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      if (stage < SDF_STAGES) begin : g_sdf
        bcpr_fft_dif_stage #(
            .LANES(LANES),
            .W    (W),
            .STAGE(stage)
        ) u_stage (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[stage]),
            .s_data (chain_data[stage*BEAT_W+:BEAT_W]),
            .m_valid(chain_valid[stage+1]),
            .m_data (chain_data[(stage+1)*BEAT_W+:BEAT_W]),
            .m_first(chain_first[stage+1]),
            .m_last (chain_last[stage+1])
        );
      end else begin : g_beat
        bcpr_fft_dif_lanes #(
            .LANES(LANES),
            .W    (W),
            .STAGE(stage)
        ) u_stage (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[stage]),
            .s_data (chain_data[stage*BEAT_W+:BEAT_W]),
            .s_first(chain_first[stage]),
            .s_last (chain_last[stage]),
            .m_valid(chain_valid[stage+1]),
            .m_data (chain_data[(stage+1)*BEAT_W+:BEAT_W]),
            .m_first(chain_first[stage+1]),
            .m_last (chain_last[stage+1])
        );
      end
    end
  endgenerate

  assign out_valid = chain_valid[STAGES];
  assign out_data  = chain_data[STAGES*BEAT_W+:BEAT_W];
  assign out_first = chain_first[STAGES];
  assign out_last  = chain_last[STAGES];

endmodule
