// Inverse 2,048-point FFT, radix-2^4 decimation in time, elastic stages
`include "bcpr_shared_defines.vh"

module bcpr_fft_inv #(
    parameter integer LANES      = 4,
    parameter integer W          = `BCPR_IFFT_W,
    parameter integer TRANSFORMS = 1              // transforms run in lockstep
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            in_valid,
    input  wire [TRANSFORMS*LANES*2*W-1:0] in_data,
    // read by the shared core checker only, framing follows the beat count
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                            in_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            out_valid,
    output wire [TRANSFORMS*LANES*2*W-1:0] out_data,
    output wire                            out_first,
    output wire                            out_last
);

  localparam integer STAGES = `BCPR_LOG2_NFFT;
  localparam integer LANE_STAGES = $clog2(LANES);
  localparam integer UNITS = STAGES + (STAGES - 1) / 4;  // with the twiddles before stages 4 and 8
  localparam integer BEAT_W = TRANSFORMS * LANES * 2 * W;
  localparam integer BLOCK_BEAT_W = STAGES - LANE_STAGES;

  // UNIT CHAIN
  // Stage s takes link s, plus one after each twiddle before it.
  wire [UNITS:0] chain_valid;
  wire [(UNITS+1)*BEAT_W-1:0] chain_data;

  assign chain_valid[0] = in_valid;
  assign chain_data[0+:BEAT_W] = in_data;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer GROUP = 4 * (stage / 4);
      localparam integer PHASE = stage - GROUP;
      localparam integer LINK = stage + GROUP / 4;

      if (PHASE == 0 && GROUP > 0) begin : g_twiddle
        bcpr_fft_inv_twiddle #(
            .LANES     (LANES),
            .W         (W),
            .GROUP     (GROUP),
            .DIGITS    ((STAGES - GROUP < 4) ? STAGES - GROUP : 4),
            .TRANSFORMS(TRANSFORMS)
        ) u_twiddle (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[LINK-1]),
            .s_data (chain_data[(LINK-1)*BEAT_W+:BEAT_W]),
            .m_valid(chain_valid[LINK]),
            .m_data (chain_data[LINK*BEAT_W+:BEAT_W])
        );
      end

      if (stage < LANE_STAGES) begin : g_lanes
        bcpr_fft_dit_lanes #(
            .LANES     (LANES),
            .W         (W),
            .STAGE     (stage),
            .TRANSFORMS(TRANSFORMS)
        ) u_stage (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[LINK]),
            .s_data (chain_data[LINK*BEAT_W+:BEAT_W]),
            .m_valid(chain_valid[LINK+1]),
            .m_data (chain_data[(LINK+1)*BEAT_W+:BEAT_W])
        );
      end else if (PHASE >= 2) begin : g_rotate
        bcpr_fft_dit_rotate #(
            .LANES     (LANES),
            .W         (W),
            .STAGE     (stage),
            .DIGITS    (PHASE),
            .TRANSFORMS(TRANSFORMS)
        ) u_stage (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[LINK]),
            .s_data (chain_data[LINK*BEAT_W+:BEAT_W]),
            .m_valid(chain_valid[LINK+1]),
            .m_data (chain_data[(LINK+1)*BEAT_W+:BEAT_W])
        );
      end else begin : g_sdf
        bcpr_fft_dit_stage #(
            .LANES     (LANES),
            .W         (W),
            .STAGE     (stage),
            .ROTATE    (PHASE),
            .TRANSFORMS(TRANSFORMS)
        ) u_stage (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[LINK]),
            .s_data (chain_data[LINK*BEAT_W+:BEAT_W]),
            .m_valid(chain_valid[LINK+1]),
            .m_data (chain_data[(LINK+1)*BEAT_W+:BEAT_W])
        );
      end
    end
  endgenerate

  // OUTPUT FRAMING
  reg [BLOCK_BEAT_W-1:0] out_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat_reg <= {BLOCK_BEAT_W{1'b0}};
    end else if (out_valid) begin
      out_beat_reg <= out_beat_reg + 1'b1;
    end
  end

  assign out_valid = chain_valid[UNITS];
  assign out_data  = chain_data[UNITS*BEAT_W+:BEAT_W];
  assign out_first = out_valid && (out_beat_reg == {BLOCK_BEAT_W{1'b0}});
  assign out_last  = out_valid && (&out_beat_reg);

endmodule
