// Per-bin product with the dispersion table
`include "bceq_defines.vh"

module bceq_cd #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // BINS
    input wire                             cd_in_valid,
    input wire [LANES*4*2*`BCEQ_FFT_W-1:0] cd_in_data,
    input wire                             cd_in_first,
    input wire                             cd_in_last,
    input wire [         `BCEQ_DESC_W-1:0] cd_in_desc,

    // FILTERED BINS
    output wire                              ifft_in_valid,
    output wire [LANES*4*2*`BCEQ_IFFT_W-1:0] ifft_in_data,
    output wire                              ifft_in_last,
    output wire [          `BCEQ_DESC_W-1:0] ifft_in_desc,

    // TABLE PORT
    input  wire                       cd_tbl_req,
    input  wire                       cd_tbl_we,
    input  wire                       cd_tbl_bank,
    input  wire [`BCEQ_LOG2_NFFT-1:0] cd_tbl_addr,
    input  wire [               31:0] cd_tbl_wdata,
    output wire                       cd_tbl_ack,
    output wire [               31:0] cd_tbl_rdata
);

  localparam integer POINTS = 2 * LANES;  // bins per beat of each polarization
  localparam integer BINS = 2 * POINTS;
  localparam integer FFT_W = `BCEQ_FFT_W;
  localparam integer IFFT_W = `BCEQ_IFFT_W;
  localparam integer CD_W = `BCEQ_CD_W;
  localparam integer SHIFT = `BCEQ_CD_SHIFT;
  localparam integer PRODUCT_W = FFT_W + CD_W + 1;
  localparam integer FLOOR_W = PRODUCT_W - SHIFT;
  localparam integer ROUND_W = FLOOR_W + 1;
  localparam integer ADDR_W = `BCEQ_LOG2_NFFT - $clog2(POINTS);
  localparam integer DESC_W = `BCEQ_DESC_W;
  localparam integer BIN_BEAT_W = BINS * 2 * FFT_W;
  localparam [CD_W-1:0] UNITY = `BCEQ_CD_ONE;

  // Stages: table read, coefficient, the product's three, rounding and
  // saturation
  localparam integer PRODUCT_LATENCY = 3;
  localparam integer LATENCY = 2 + PRODUCT_LATENCY + 2;

  // MARKER PIPELINE
  // The first marker stops a stage short, where it loads the descriptor.
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY-2:0] first_pipe_reg;
  reg [LATENCY-1:0] last_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      first_pipe_reg <= {(LATENCY - 1) {1'b0}};
      last_pipe_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], cd_in_valid};
      first_pipe_reg <= {first_pipe_reg[LATENCY-3:0], cd_in_valid && cd_in_first};
      last_pipe_reg  <= {last_pipe_reg[LATENCY-2:0], cd_in_valid && cd_in_last};
    end
  end

  // TABLE READ
  // The read leaves with the beat, so its coefficients meet it in the next
  // cycle.
  reg  [       ADDR_W-1:0] next_beat_reg;
  wire [       ADDR_W-1:0] read_addr = cd_in_first ? {ADDR_W{1'b0}} : next_beat_reg;
  wire                     apply = cd_in_desc[`BCEQ_D_CD_EN] && cd_in_desc[`BCEQ_D_BANK_VALID];
  wire [POINTS*2*CD_W-1:0] table_data;
  reg                      read_apply_reg;
  reg  [   BIN_BEAT_W-1:0] read_data_reg;
  reg  [       DESC_W-1:0] read_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_beat_reg <= {ADDR_W{1'b0}};
    end else if (cd_in_valid) begin
      next_beat_reg <= read_addr + 1'b1;
    end
  end

  bceq_cd_table #(
      .LANES(LANES)
  ) u_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en    (cd_in_valid && apply),
      .rd_bank  (cd_in_desc[`BCEQ_D_BANK]),
      .rd_addr  (read_addr),
      .rd_data  (table_data),
      .tbl_req  (cd_tbl_req),
      .tbl_we   (cd_tbl_we),
      .tbl_bank (cd_tbl_bank),
      .tbl_addr (cd_tbl_addr),
      .tbl_wdata(cd_tbl_wdata),
      .tbl_ack  (cd_tbl_ack),
      .tbl_rdata(cd_tbl_rdata)
  );

  always @(posedge clk) begin
    read_apply_reg <= apply;
    read_data_reg  <= cd_in_data;
    if (cd_in_valid) begin
      read_desc_reg <= cd_in_desc;
    end
  end

  // COEFFICIENTS
  // A bypassed segment takes (16,384, 0) through the same product. The sum
  // and difference for the three-multiplication product are formed here, so
  // every operand of the product comes from a register.
  wire [  POINTS*2*CD_W-1:0] coef = read_apply_reg ? table_data : {POINTS{{CD_W{1'b0}}, UNITY}};
  reg  [    POINTS*CD_W-1:0] coef_re_reg;
  reg  [POINTS*(CD_W+1)-1:0] coef_sum_reg;
  reg  [POINTS*(CD_W+1)-1:0] coef_dif_reg;
  reg  [     BIN_BEAT_W-1:0] coef_data_reg;

  genvar lane;
  generate
    for (lane = 0; lane < POINTS; lane = lane + 1) begin : g_coef
      wire [CD_W-1:0] h_re = coef[2*CD_W*lane+:CD_W];
      wire [CD_W-1:0] h_im = coef[2*CD_W*lane+CD_W+:CD_W];

      always @(posedge clk) begin
        coef_re_reg[CD_W*lane+:CD_W] <= h_re;
        coef_sum_reg[(CD_W+1)*lane+:CD_W+1] <= {h_re[CD_W-1], h_re} + {h_im[CD_W-1], h_im};
        coef_dif_reg[(CD_W+1)*lane+:CD_W+1] <= {h_im[CD_W-1], h_im} - {h_re[CD_W-1], h_re};
      end
    end
  endgenerate

  always @(posedge clk) begin
    coef_data_reg <= read_data_reg;
  end

  // PRODUCTS, ROUNDING AND SATURATION
  reg [BINS*2*IFFT_W-1:0] out_data_reg;

  genvar bin;
  genvar part;
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
      localparam integer LANE = bin % POINTS;

      wire signed [PRODUCT_W-1:0] product_re;
      wire signed [PRODUCT_W-1:0] product_im;

      bcpr_cmul3 #(
          .A_W   (FFT_W),
          .B_W   (CD_W),
          .BS_W  (CD_W + 1),
          .IN_REG(0),
          .P_W   (PRODUCT_W)
      ) u_product (
          .clk  (clk),
          .a_re (coef_data_reg[2*FFT_W*bin+:FFT_W]),
          .a_im (coef_data_reg[2*FFT_W*bin+FFT_W+:FFT_W]),
          .b_re (coef_re_reg[CD_W*LANE+:CD_W]),
          .b_sum(coef_sum_reg[(CD_W+1)*LANE+:CD_W+1]),
          .b_dif(coef_dif_reg[(CD_W+1)*LANE+:CD_W+1]),
          .p_re (product_re),
          .p_im (product_im)
      );

      // ties to even, then the range check on the registered sum
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [PRODUCT_W-1:0] value = (part == 0) ? product_re : product_im;
        wire [FLOOR_W-1:0] floor_part = value[PRODUCT_W-1:SHIFT];
        wire round_up = value[SHIFT-1] && ((|value[SHIFT-2:0]) || floor_part[0]);
        reg [ROUND_W-1:0] rounded_reg;

        always @(posedge clk) begin
          rounded_reg <= {floor_part[FLOOR_W-1], floor_part} + {{(ROUND_W - 1) {1'b0}}, round_up};
        end

        wire [ROUND_W-IFFT_W:0] top_bits = rounded_reg[ROUND_W-1:IFFT_W-1];
        wire in_range = (&top_bits) || !(|top_bits);
        wire negative = rounded_reg[ROUND_W-1];

        always @(posedge clk) begin
          out_data_reg[IFFT_W*(2*bin+part)+:IFFT_W] <= in_range ? rounded_reg[IFFT_W-1:0] :
              {negative, {(IFFT_W - 1) {!negative}}};
        end
      end
    end
  endgenerate

  // DESCRIPTOR
  // A block is far longer than the pipeline, so the read stage still holds
  // the block's descriptor when its first bin reaches the output.
  reg [DESC_W-1:0] out_desc_reg;

  always @(posedge clk) begin
    if (first_pipe_reg[LATENCY-2]) begin
      out_desc_reg <= read_desc_reg;
    end
  end

  assign ifft_in_valid = valid_pipe_reg[LATENCY-1];
  assign ifft_in_data  = out_data_reg;
  assign ifft_in_last  = last_pipe_reg[LATENCY-1];
  assign ifft_in_desc  = out_desc_reg;

endmodule
