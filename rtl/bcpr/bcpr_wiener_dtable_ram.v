// Wiener tap table of the one-lane build in a one-port RAM
`include "bcpr_defines.vh"

module bcpr_wiener_dtable_ram (
    input wire clk,
    input wire rst_n,

    // DATAPATH READ, TWO CYCLES
    input  wire                       rd_en,
    input  wire                       rd_next,  // rd_en of the next cycle
    input  wire                       rd_bank,
    input  wire [                4:0] rd_row,
    output wire [320*`BCPR_TAP_W-1:0] rd_taps,

    // TABLE PORT
    input  wire                   tbl_bank,
    input  wire                   d_req,
    input  wire                   d_we,
    input  wire [           13:0] d_addr,
    input  wire [`BCPR_TAP_W-1:0] d_wdata,
    output wire                   d_ack,
    output wire [           31:0] d_rdata
);

  localparam integer TAP_W = `BCPR_TAP_W;
  localparam integer ROW_TAPS = 320;  // c x 40 + c' x 5 + slot
  localparam integer ROW_W = ROW_TAPS * TAP_W;
  localparam integer ROWS = 32;
  localparam integer ROW_PAD_W = 512 * TAP_W;  // every 9-bit position

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_MODIFY = 2'd2;
  localparam [1:0] ST_ACK = 2'd3;

  // TABLE PORT DECODE
  // Word index r x 512 + c x 64 + c' x 8 + slot
  wire [4:0] word_row = d_addr[13:9];
  wire [2:0] word_comp = d_addr[8:6];
  wire [2:0] word_source = d_addr[5:3];
  wire [2:0] word_slot = d_addr[2:0];
  wire [8:0] word_position = {word_comp, 5'd0} + {3'd0, word_comp, 3'd0} +
      {4'd0, word_source, 2'd0} + {6'd0, word_source} + {6'd0, word_slot};

  // ONE-PORT RAM FOR BOTH BANKS
  // The datapath reads a row on every w beat. A table access waits for a
  // cycle in which the datapath reads neither now nor next, reads its row
  // then and, on a write, writes the whole row back on the next cycle,
  // because the RAM has no write mask. The wait is bounded by one window.
  reg [1:0] state_reg;
  reg ack_reg;
  reg write_reg;
  reg mapped_reg;
  reg bank_reg;
  reg [4:0] row_index_reg;
  reg [8:0] position_reg;
  reg [TAP_W-1:0] wdata_reg;
  reg [TAP_W-1:0] rdata_reg;

  wire accept = d_req && (state_reg == ST_IDLE) && !ack_reg;

  always @(posedge clk) begin
    if (accept) begin
      write_reg     <= d_we;
      mapped_reg    <= word_slot < 3'd5;
      bank_reg      <= tbl_bank;
      row_index_reg <= word_row;
      position_reg  <= word_position;
      wdata_reg     <= d_wdata;
    end
  end

  wire [    ROW_W-1:0] row_rdata;
  wire [ROW_PAD_W-1:0] row_padded = {{(ROW_PAD_W - ROW_W) {1'b0}}, row_rdata};
  reg  [    ROW_W-1:0] merged;
  wire                 port_free = !rd_en && !rd_next;
  wire                 table_read = (state_reg == ST_WAIT) && port_free;
  wire                 table_write = (state_reg == ST_MODIFY) && write_reg && mapped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      ack_reg   <= 1'b0;
    end else begin
      ack_reg <= state_reg == ST_MODIFY;
      case (state_reg)
        ST_IDLE:   state_reg <= accept ? ST_WAIT : ST_IDLE;
        ST_WAIT:   state_reg <= port_free ? ST_MODIFY : ST_WAIT;
        ST_MODIFY: state_reg <= ST_ACK;
        default:   state_reg <= ST_IDLE;
      endcase
    end
  end

  always @* begin
    merged = row_rdata;
    merged[TAP_W*position_reg+:TAP_W] = wdata_reg;
  end

  always @(posedge clk) begin
    if (state_reg == ST_MODIFY) begin
      rdata_reg <= mapped_reg ? row_padded[TAP_W*position_reg+:TAP_W] : {TAP_W{1'b0}};
    end
  end

  bcpr_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(2 * ROWS)
  ) u_ram (
      .clk  (clk),
      .en   (rd_en || table_read || table_write),
      .we   (table_write),
      .addr ((table_read || table_write) ? {bank_reg, row_index_reg} : {rd_bank, rd_row}),
      .wdata(merged),
      .rdata(row_rdata)
  );

  // The macro output is registered before the multipliers.
  reg             taps_load_reg;
  reg [ROW_W-1:0] taps_reg;

  always @(posedge clk) begin
    taps_load_reg <= rd_en;
    if (taps_load_reg) begin
      taps_reg <= row_rdata;
    end
  end

  assign rd_taps = taps_reg;
  assign d_ack   = ack_reg;
  assign d_rdata = {{(32 - TAP_W) {1'b0}}, rdata_reg};

endmodule
