// Dispersion table in two banks of lane RAMs, with the register port
`include "bceq_defines.vh"

module bceq_cd_table #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // DATAPATH READ
    input  wire                                       rd_en,
    input  wire                                       rd_bank,
    input  wire [`BCEQ_LOG2_NFFT-$clog2(2*LANES)-1:0] rd_addr,
    output wire [           2*LANES*2*`BCEQ_CD_W-1:0] rd_data,

    // TABLE PORT
    input  wire                       tbl_req,
    input  wire                       tbl_we,
    input  wire                       tbl_bank,
    input  wire [`BCEQ_LOG2_NFFT-1:0] tbl_addr,
    input  wire [               31:0] tbl_wdata,
    output wire                       tbl_ack,
    output wire [               31:0] tbl_rdata
);

  localparam integer POINTS = 2 * LANES;
  localparam integer POINT_BITS = $clog2(POINTS);
  localparam integer LANE_W = (POINT_BITS > 0) ? POINT_BITS : 1;
  localparam integer WORD_W = 2 * `BCEQ_CD_W;
  localparam integer DEPTH = `BCEQ_NFFT / POINTS;
  localparam integer ADDR_W = `BCEQ_LOG2_NFFT - POINT_BITS;
  localparam integer LOG2_NFFT = `BCEQ_LOG2_NFFT;
  localparam integer RAMS = 2 * POINTS;

  // Port states
  localparam [1:0] PORT_IDLE = 2'd0;
  localparam [1:0] PORT_READ = 2'd1;
  localparam [1:0] PORT_DONE = 2'd2;

  // TABLE LAYOUT
  // Bin k sits where the forward core puts it: position p = bitrev(k), so
  // lane p mod POINTS at word p / POINTS of that lane's RAM.
  wire [LOG2_NFFT-1:0] port_position;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < LOG2_NFFT; bit_index = bit_index + 1) begin : g_bitrev
      assign port_position[bit_index] = tbl_addr[LOG2_NFFT-1-bit_index];
    end
  endgenerate

  wire [ADDR_W-1:0] port_word = port_position[LOG2_NFFT-1:POINT_BITS];
  wire [LANE_W-1:0] port_lane;

  generate
    if (POINT_BITS > 0) begin : g_lane_bits
      assign port_lane = port_position[POINT_BITS-1:0];
    end else begin : g_one_lane
      assign port_lane = 1'b0;
    end
  endgenerate

  // PORT SEQUENCE
  // The datapath never waits, so a port access that meets a read of its bank
  // is held back a cycle. The register unit keeps the two banks apart, and
  // the bound checker reports any cycle in which they meet.
  reg  [       1:0] port_state_reg;
  reg               port_bank_reg;
  reg  [LANE_W-1:0] port_lane_reg;
  reg               port_ack_reg;
  reg  [      31:0] port_rdata_reg;

  wire              port_blocked = rd_en && (rd_bank == tbl_bank);
  wire              port_access = (port_state_reg == PORT_IDLE) && tbl_req && !port_blocked;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_state_reg <= PORT_IDLE;
      port_ack_reg   <= 1'b0;
    end else begin
      port_ack_reg <= 1'b0;
      case (port_state_reg)
        PORT_IDLE: begin
          if (port_access) begin
            port_state_reg <= PORT_READ;
          end
        end
        PORT_READ: begin
          port_state_reg <= PORT_DONE;
          port_ack_reg   <= 1'b1;
        end
        default: begin
          port_state_reg <= PORT_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (port_access) begin
      port_bank_reg <= tbl_bank;
      port_lane_reg <= port_lane;
    end
  end

  // RAM PORTS
  // Index bank * POINTS + lane
  reg     [       RAMS-1:0] ram_en;
  reg     [       RAMS-1:0] ram_we;
  reg     [RAMS*ADDR_W-1:0] ram_addr;
  wire    [RAMS*WORD_W-1:0] ram_rdata;

  integer                   ram;
  always @(*) begin
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      ram_en[ram] = 1'b0;
      ram_we[ram] = 1'b0;
      ram_addr[ram*ADDR_W+:ADDR_W] = rd_addr;
      if (rd_en && (rd_bank == (ram >= POINTS))) begin
        ram_en[ram] = 1'b1;
      end else if (port_access && (tbl_bank == (ram >= POINTS)) &&
                   (port_lane == ram[LANE_W-1:0])) begin
        ram_en[ram] = 1'b1;
        ram_we[ram] = tbl_we;
        ram_addr[ram*ADDR_W+:ADDR_W] = port_word;
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < RAMS; index = index + 1) begin : g_ram
      bcpr_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_lane (
          .clk  (clk),
          .en   (ram_en[index]),
          .we   (ram_we[index]),
          .addr (ram_addr[index*ADDR_W+:ADDR_W]),
          .wdata(tbl_wdata),
          .rdata(ram_rdata[index*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // READ SELECT
  reg rd_bank_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  wire [POINTS*WORD_W-1:0] bank0_words = ram_rdata[0+:POINTS*WORD_W];
  wire [POINTS*WORD_W-1:0] bank1_words = ram_rdata[POINTS*WORD_W+:POINTS*WORD_W];
  wire [POINTS*WORD_W-1:0] port_words = port_bank_reg ? bank1_words : bank0_words;

  assign rd_data = rd_bank_reg ? bank1_words : bank0_words;

  always @(posedge clk) begin
    if (port_state_reg == PORT_READ) begin
      port_rdata_reg <= port_words[port_lane_reg*WORD_W+:WORD_W];
    end
  end

  assign tbl_ack   = port_ack_reg;
  assign tbl_rdata = port_rdata_reg;

endmodule
