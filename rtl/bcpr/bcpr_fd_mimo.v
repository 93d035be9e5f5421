// Frequency-domain MIMO stage from the forward-FFT bins to the spectrum slots
`include "bcpr_defines.vh"

module bcpr_fd_mimo #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // BIN STREAM
    input wire                           bin_valid,
    input wire [LANES*2*`BCPR_FFT_W-1:0] bin_data0,
    input wire [LANES*2*`BCPR_FFT_W-1:0] bin_data1,
    input wire                           bin_first,
    input wire                           bin_last,
    input wire [       `BCPR_DESC_W-1:0] bin_desc,

    // C TABLE PORT
    input  wire        tbl_bank,
    input  wire        c_req,
    input  wire        c_we,
    input  wire [13:0] c_addr,
    input  wire [31:0] c_wdata,
    output wire        c_ack,
    output wire [31:0] c_rdata,

    // SPECTRUM SLOTS
    output wire                                     spec_done,
    output wire [                 `BCPR_DESC_W-1:0] spec_desc,
    input  wire                                     spec_rd_en,
    input  wire [                              1:0] spec_rd_slot,
    input  wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] spec_rd_addr,
    output wire [         LANES*2*`BCPR_IFFT_W-1:0] spec_rd_data0,
    output wire [         LANES*2*`BCPR_IFFT_W-1:0] spec_rd_data1
);

  localparam integer PAIRS = (LANES == 4) ? 2 : 1;
  localparam integer ZBIN_W = 4 * `BCPR_FFT_W;
  localparam integer F_W = 4 * 2 * (`BCPR_FFT_W + 1);
  localparam integer ENTRY_W = 3 * `BCPR_COEF_W + 1;  // C table entry: sum, imag, real
  localparam integer ROW_W = 16 * ENTRY_W;
  localparam integer OUTS = (LANES == 4) ? 4 : 2;  // output subcarriers per cycle
  localparam integer SPECTRA = OUTS / 2;
  localparam integer MAC_ROW_W = OUTS * 4 * ENTRY_W;
  localparam integer T_W = OUTS * 2 * `BCPR_IFFT_W;
  localparam integer REPACK_W = SPECTRA * 2 * `BCPR_IFFT_W;
  localparam integer Y_W = 2 * 2 * `BCPR_IFFT_W;  // Y1 over Y0
  localparam integer BIN_W = `BCPR_LOG2_NFFT;
  localparam integer INDEX_W = 11;  // linear phase table index

  // Pipeline positions after the pair register
  localparam integer AT_MAC = 1;
  localparam integer AT_SHIFT_INDEX = 4;
  localparam integer AT_REPACK = 11;
  localparam integer AT_WRITE = 13;

  // Control bus fields
  localparam integer CTL_K = 0;
  localparam integer CTL_INDEX = PAIRS * 10;
  localparam integer CTL_M = CTL_INDEX + PAIRS * INDEX_W;
  localparam integer CTL_SLOT = CTL_M + 11;
  localparam integer CTL_LAST = CTL_SLOT + 2;
  localparam integer CTL_SEG = CTL_LAST + 1;
  localparam integer CTL_HALF = CTL_SEG + 1;
  localparam integer CTL_W = CTL_HALF + 1;

  // SEGMENT CONTEXT
  // Pairs of a segment are still in flight when the next segment starts, so
  // the descriptors of two segments are kept.
  wire                    in_seg;
  reg  [`BCPR_DESC_W-1:0] context_reg[0:1];

  always @(posedge clk) begin
    if (bin_valid && bin_first) begin
      context_reg[in_seg] <= bin_desc;
    end
  end

  // PAIRING
  wire                     pair_valid;
  wire [     PAIRS*10-1:0] pair_k;
  wire [PAIRS*INDEX_W-1:0] pair_index;
  wire [ PAIRS*ZBIN_W-1:0] pair_zk;
  wire [ PAIRS*ZBIN_W-1:0] pair_zn;
  wire                     pair_seg;
  wire                     pair_last;
  wire                     pair_half;

  bcpr_fd_pair #(
      .LANES(LANES)
  ) u_pair (
      .clk             (clk),
      .rst_n           (rst_n),
      .bin_valid       (bin_valid),
      .bin_data0       (bin_data0),
      .bin_data1       (bin_data1),
      .bin_first       (bin_first),
      .bin_last        (bin_last),
      .bin_first_sample(bin_desc[`BCPR_D_FIRST]),
      .in_seg          (in_seg),
      .pair_valid      (pair_valid),
      .pair_k          (pair_k),
      .pair_index      (pair_index),
      .pair_zk         (pair_zk),
      .pair_zn         (pair_zn),
      .pair_seg        (pair_seg),
      .pair_last       (pair_last),
      .pair_half       (pair_half)
  );

  wire pair_bank = context_reg[pair_seg][`BCPR_D_BANK];
  wire [10:0] pair_first = context_reg[pair_seg][`BCPR_D_FIRST];
  wire [1:0] pair_spec_slot = context_reg[pair_seg][`BCPR_D_SPEC_SLOT];

  // CONTROL PIPELINE
  reg [AT_WRITE:1] valid_pipe_reg;
  reg [CTL_W-1:0] control_pipe_reg[1:AT_WRITE];
  wire [CTL_W-1:0] control_issue = {
    pair_half, pair_seg, pair_last, pair_spec_slot, pair_first, pair_index, pair_k
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {AT_WRITE{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[AT_WRITE-1:1], pair_valid};
    end
  end

  integer stage;
  always @(posedge clk) begin
    control_pipe_reg[1] <= control_issue;
    for (stage = 2; stage <= AT_WRITE; stage = stage + 1) begin
      control_pipe_reg[stage] <= control_pipe_reg[stage-1];
    end
  end

  wire [PAIRS*INDEX_W-1:0] shift_index_all = control_pipe_reg[AT_SHIFT_INDEX][CTL_INDEX+:PAIRS*INDEX_W];
  wire [CTL_W-1:0] control_write = control_pipe_reg[AT_WRITE];

  // C TABLE
  wire [PAIRS*ROW_W-1:0] c_row;

  bcpr_fd_ctable #(
      .LANES(LANES)
  ) u_ctable (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_en   ({PAIRS{pair_valid && !pair_half}}),
      .rd_row  (pair_k),
      .rd_bank (pair_bank),
      .rd_data (c_row),
      .tbl_bank(tbl_bank),
      .c_req   (c_req),
      .c_we    (c_we),
      .c_addr  (c_addr),
      .c_wdata (c_wdata),
      .c_ack   (c_ack),
      .c_rdata (c_rdata)
  );

  // MIMO LANES
  // At LANES 1 a pair takes two cycles and the C row is read once. The first
  // cycle uses the low half straight from the RAM and keeps the high half for
  // the second cycle, because the RAM output is not held once its read cycle
  // has passed.
  wire [PAIRS*2*BIN_W-1:0] write_bin;
  wire [  PAIRS*2*Y_W-1:0] write_data;
  wire                     write_en;

  genvar lane;
  generate
    for (lane = 0; lane < PAIRS; lane = lane + 1) begin : g_lane
      wire [9:0] issue_k = pair_k[lane*10+:10];
      wire [9:0] mac_k = control_pipe_reg[AT_MAC][CTL_K+lane*10+:10];
      wire [INDEX_W-1:0] shift_index = shift_index_all[lane*INDEX_W+:INDEX_W];
      wire [9:0] before_repack_k = control_pipe_reg[AT_REPACK-1][CTL_K+lane*10+:10];
      wire before_repack_odd = control_pipe_reg[AT_REPACK-1][CTL_M];
      wire [9:0] write_k = control_write[CTL_K+lane*10+:10];
      wire [9:0] write_mirror = ~write_k + 1'b1;

      wire [F_W-1:0] f;
      wire [T_W-1:0] t;
      wire [T_W-1:0] t_shift;
      wire [MAC_ROW_W-1:0] mac_row;
      wire [REPACK_W-1:0] yk;
      wire [REPACK_W-1:0] yn;

      if (LANES == 4) begin : g_full_row
        assign mac_row = c_row[lane*ROW_W+:ROW_W];
      end else begin : g_half_row
        wire mac_half = control_pipe_reg[AT_MAC][CTL_HALF];
        reg [MAC_ROW_W-1:0] high_half_reg;

        always @(posedge clk) begin
          if (valid_pipe_reg[AT_MAC] && !mac_half) begin
            high_half_reg <= c_row[ROW_W-1:MAC_ROW_W];
          end
        end

        assign mac_row = mac_half ? high_half_reg : c_row[MAC_ROW_W-1:0];
      end

      bcpr_fd_unpack u_unpack (
          .clk    (clk),
          .zk     (pair_zk[lane*ZBIN_W+:ZBIN_W]),
          .zn     (pair_zn[lane*ZBIN_W+:ZBIN_W]),
          .special(issue_k == 10'd0),
          .f      (f)
      );

      bcpr_fd_mac #(
          .OUTS(OUTS)
      ) u_mac (
          .clk    (clk),
          .c_row  (mac_row),
          .f      (f),
          .special(mac_k == 10'd0),
          .t      (t)
      );

      bcpr_fd_shift #(
          .OUTS(OUTS)
      ) u_shift (
          .clk    (clk),
          .index  (shift_index),
          .t      (t),
          .t_shift(t_shift)
      );

      // The repack flags select the operands of every repack adder, so they
      // are decoded a cycle early and leave registers.
      reg repack_special_reg;
      reg repack_odd_reg;

      always @(posedge clk) begin
        repack_special_reg <= (before_repack_k == 10'd0);
        repack_odd_reg     <= before_repack_odd;
      end

      bcpr_fd_repack #(
          .SPECTRA(SPECTRA)
      ) u_repack (
          .clk    (clk),
          .t_shift(t_shift),
          .special(repack_special_reg),
          .odd    (repack_odd_reg),
          .yk     (yk),
          .yn     (yn)
      );

      // Bin N - k is 1,024 for the shared row 0
      assign write_bin[2*lane*BIN_W+:2*BIN_W] = {1'b1, write_mirror, 1'b0, write_k};

      if (LANES == 4) begin : g_write_both
        assign write_data[2*lane*Y_W+:2*Y_W] = {yn, yk};
      end else begin : g_write_second
        // Y0 waits for Y1 because the slot words have no write mask
        reg [REPACK_W-1:0] y0k_reg;
        reg [REPACK_W-1:0] y0n_reg;

        always @(posedge clk) begin
          if (valid_pipe_reg[AT_WRITE] && !control_write[CTL_HALF]) begin
            y0k_reg <= yk;
            y0n_reg <= yn;
          end
        end

        assign write_data[2*lane*Y_W+:2*Y_W] = {yn, y0n_reg, yk, y0k_reg};
      end
    end
  endgenerate

  assign write_en = valid_pipe_reg[AT_WRITE] && ((LANES == 4) || control_write[CTL_HALF]);

  // SPECTRUM SLOTS
  bcpr_fd_spec #(
      .LANES(LANES)
  ) u_spec (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (write_en),
      .wr_slot (control_write[CTL_SLOT+:2]),
      .wr_bin  (write_bin),
      .wr_data (write_data),
      .rd_en   (spec_rd_en),
      .rd_slot (spec_rd_slot),
      .rd_addr (spec_rd_addr),
      .rd_data0(spec_rd_data0),
      .rd_data1(spec_rd_data1)
  );

  // SLOT COMPLETE
  // The slot RAMs take their writes one cycle after the write stage.
  reg done_pending_reg;
  reg done_seg_reg;
  reg spec_done_reg;
  reg [`BCPR_DESC_W-1:0] spec_desc_reg;

  assign spec_done = spec_done_reg;
  assign spec_desc = spec_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_pending_reg <= 1'b0;
      spec_done_reg    <= 1'b0;
    end else begin
      done_pending_reg <= valid_pipe_reg[AT_WRITE] && control_write[CTL_LAST];
      spec_done_reg    <= done_pending_reg;
    end
  end

  always @(posedge clk) begin
    done_seg_reg <= control_write[CTL_SEG];
    if (done_pending_reg) begin
      spec_desc_reg <= context_reg[done_seg_reg];
    end
  end

endmodule
