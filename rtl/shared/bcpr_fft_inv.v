// Inverse 2,048-point FFT, radix-2^3 decimation in time, elastic stages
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
  localparam integer UNITS = STAGES + 3;  // with the twiddles before stages 2, 5 and 8
  localparam integer BEAT_W = TRANSFORMS * LANES * 2 * W;
  localparam integer BLOCK_BEAT_W = STAGES - LANE_STAGES;

  // UNIT CHAIN
  // Stage s takes link s + (s + 1) / 3, and a twiddle sits in the link
  // before stages 2, 5 and 8.
  wire [UNITS:0] chain_valid;
  wire [(UNITS+1)*BEAT_W-1:0] chain_data;

  assign chain_valid[0] = in_valid;
  assign chain_data[0+:BEAT_W] = in_data;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer LINK = stage + (stage + 1) / 3;
      // from stage 2 on, the place in the group of three: 0 plain, 1 j, 2 W8
      localparam integer ROLE = (stage + 1) % 3;
      localparam integer ROTATE = (stage == 1 || (stage > 1 && ROLE == 1)) ? 1 : 0;

      if (stage % 3 == 2) begin : g_twiddle
        bcpr_fft_inv_twiddle #(
            .LANES     (LANES),
            .W         (W),
            .GROUP     (stage),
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
            .HALF      (1 << stage),
            .TRANSFORMS(TRANSFORMS)
        ) u_stage (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(chain_valid[LINK]),
            .s_data (chain_data[LINK*BEAT_W+:BEAT_W]),
            .m_valid(chain_valid[LINK+1]),
            .m_data (chain_data[(LINK+1)*BEAT_W+:BEAT_W])
        );
      end else if (ROLE == 2 && stage > 1) begin : g_w8
        bcpr_fft_dit_w8 #(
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
      end else begin : g_sdf
        bcpr_fft_dit_stage #(
            .LANES     (LANES),
            .W         (W),
            .STAGE     (stage),
            .ROTATE    (ROTATE),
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
