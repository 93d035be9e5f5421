// C coefficient table in two banks of row-quarter RAMs
`include "bcpr_defines.vh"

module bcpr_fd_ctable #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // MIMO ROW READS
    input  wire [                      ((LANES == 4) ? 2 : 1)-1:0] rd_en,
    input  wire [                   ((LANES == 4) ? 2 : 1)*10-1:0] rd_row,
    input  wire                                                    rd_bank,
    output wire [((LANES == 4) ? 2 : 1)*16*(3*`BCPR_COEF_W+1)-1:0] rd_data,

    // TABLE PORT
    input  wire        tbl_bank,
    input  wire        c_req,
    input  wire        c_we,
    input  wire [13:0] c_addr,
    input  wire [31:0] c_wdata,
    output wire        c_ack,
    output wire [31:0] c_rdata
);

  localparam integer PAIRS = (LANES == 4) ? 2 : 1;
  localparam integer CW = `BCPR_COEF_W;
  localparam integer ENTRY_W = 3 * CW + 1;
  localparam integer ROW_W = 16 * ENTRY_W;
  localparam integer ROWS = 1024;
  localparam integer QUARTERS = (LANES == 4) ? 4 : 1;
  localparam integer QUARTER_W = (QUARTERS > 1) ? 2 : 1;
  localparam integer QUARTER_ROWS = ROWS / QUARTERS;
  localparam integer QADDR_W = $clog2(QUARTER_ROWS);
  localparam integer RAMS = 2 * QUARTERS;

  // Port states
  localparam [1:0] PORT_IDLE = 2'd0;
  localparam [1:0] PORT_FETCH = 2'd1;
  localparam [1:0] PORT_WRITE = 2'd2;
  localparam [1:0] PORT_DONE = 2'd3;

  // TABLE PORT SEQUENCE
  // The macros have no write mask, so a word write reads its row, merges the
  // word and writes the row back.
  reg  [          1:0] port_state_reg;
  reg  [    ROW_W-1:0] merge_row_reg;

  wire [          9:0] port_row = c_addr[13:4];
  wire [          3:0] port_word = c_addr[3:0];
  wire [QUARTER_W-1:0] port_quarter;
  wire [  QADDR_W-1:0] port_qaddr = port_row[QADDR_W-1:0];
  wire                 port_read = (port_state_reg == PORT_IDLE) && c_req;
  wire                 port_write = (port_state_reg == PORT_WRITE);
  wire                 port_access = port_read || port_write;
  wire [    ROW_W-1:0] port_row_data;

  reg                  c_ack_reg;
  reg  [         31:0] c_rdata_reg;

  assign c_ack   = c_ack_reg;
  assign c_rdata = c_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_state_reg <= PORT_IDLE;
      c_ack_reg      <= 1'b0;
    end else begin
      c_ack_reg <= 1'b0;
      case (port_state_reg)
        PORT_IDLE: begin
          if (c_req) begin
            port_state_reg <= PORT_FETCH;
          end
        end
        PORT_FETCH: begin
          if (c_we) begin
            port_state_reg <= PORT_WRITE;
          end else begin
            port_state_reg <= PORT_DONE;
            c_ack_reg      <= 1'b1;
          end
        end
        PORT_WRITE: begin
          port_state_reg <= PORT_DONE;
          c_ack_reg      <= 1'b1;
        end
        default: begin
          port_state_reg <= PORT_IDLE;
        end
      endcase
    end
  end

  // ENTRY FORMAT
  // An entry holds what the three-multiplication product reads: c_re, c_im
  // and c_re + c_im. Row 0 keeps c1024 as c_re and c0 as c_im with a zero
  // sum, the form the MAC expects for bins 0 and 1,024. A read returns the
  // entry's two halves, swapped back for row 0, so it gives the word written.
  wire                      port_row_zero = (port_row == 10'd0);
  wire signed [     CW-1:0] write_real = c_wdata[CW-1:0];
  wire signed [     CW-1:0] write_imag = c_wdata[2*CW-1:CW];
  wire signed [       CW:0] write_real_wide = {write_real[CW-1], write_real};
  wire signed [       CW:0] write_imag_wide = {write_imag[CW-1], write_imag};
  wire        [ENTRY_W-1:0] write_entry;

  assign write_entry = port_row_zero ? {{(CW + 1) {1'b0}}, write_real, write_imag} :
      {write_real_wide + write_imag_wide, write_imag, write_real};

  wire [2*CW-1:0] read_halves = port_row_data[port_word*ENTRY_W+:2*CW];

  integer word;
  always @(posedge clk) begin
    if (port_state_reg == PORT_FETCH) begin
      c_rdata_reg <= port_row_zero ? {read_halves[CW-1:0], read_halves[2*CW-1:CW]} : read_halves;
      for (word = 0; word < 16; word = word + 1) begin
        merge_row_reg[word*ENTRY_W+:ENTRY_W] <= (port_word == word[3:0]) ? write_entry :
            port_row_data[word*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // RAM PORTS
  // Index bank * QUARTERS + quarter. The MIMO never reads the bank that the
  // table port may access, so the two never meet on one RAM.
  wire [     RAMS*ROW_W-1:0] ram_rdata;
  reg  [           RAMS-1:0] ram_en;
  reg  [           RAMS-1:0] ram_we;
  reg  [   RAMS*QADDR_W-1:0] ram_addr;

  // Row quarters of the MIMO reads
  wire [PAIRS*QUARTER_W-1:0] rd_quarter;

  genvar lane;
  generate
    if (QUARTERS > 1) begin : g_quarters
      assign port_quarter = port_row[9:10-QUARTER_W];
      for (lane = 0; lane < PAIRS; lane = lane + 1) begin : g_lane
        assign rd_quarter[lane*QUARTER_W+:QUARTER_W] = rd_row[lane*10+10-QUARTER_W+:QUARTER_W];
      end
    end else begin : g_whole
      assign port_quarter = 1'b0;
      assign rd_quarter   = {PAIRS{1'b0}};
    end
  endgenerate

  integer ram;
  integer pair;
  reg [QUARTER_W-1:0] quarter;
  always @(*) begin
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      quarter = (QUARTERS > 1) ? ram[QUARTER_W-1:0] : {QUARTER_W{1'b0}};
      ram_en[ram] = 1'b0;
      ram_we[ram] = 1'b0;
      ram_addr[ram*QADDR_W+:QADDR_W] = {QADDR_W{1'b0}};
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        if (rd_en[pair] && (rd_bank == (ram >= QUARTERS)) &&
            (rd_quarter[pair*QUARTER_W+:QUARTER_W] == quarter)) begin
          ram_en[ram] = 1'b1;
          ram_addr[ram*QADDR_W+:QADDR_W] = rd_row[pair*10+:QADDR_W];
        end
      end
      if (port_access && (tbl_bank == (ram >= QUARTERS)) && (port_quarter == quarter)) begin
        ram_en[ram] = 1'b1;
        ram_we[ram] = port_write;
        ram_addr[ram*QADDR_W+:QADDR_W] = port_qaddr;
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < RAMS; index = index + 1) begin : g_ram
      bcpr_ram_sp #(
          .WIDTH(ROW_W),
          .DEPTH(QUARTER_ROWS)
      ) u_rows (
          .clk  (clk),
          .en   (ram_en[index]),
          .we   (ram_we[index]),
          .addr (ram_addr[index*QADDR_W+:QADDR_W]),
          .wdata(merge_row_reg),
          .rdata(ram_rdata[index*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // READ SELECT
  // Each select follows its RAM, which holds its output until the next read
  reg             port_select_bank_reg;
  reg [PAIRS-1:0] rd_bank_reg;

  always @(posedge clk) begin
    if (port_read) begin
      port_select_bank_reg <= tbl_bank;
    end
  end

  wire [QUARTERS*ROW_W-1:0] bank0_rows = ram_rdata[0+:QUARTERS*ROW_W];
  wire [QUARTERS*ROW_W-1:0] bank1_rows = ram_rdata[QUARTERS*ROW_W+:QUARTERS*ROW_W];
  wire [QUARTERS*ROW_W-1:0] port_rows = port_select_bank_reg ? bank1_rows : bank0_rows;

  generate
    for (lane = 0; lane < PAIRS; lane = lane + 1) begin : g_bank
      always @(posedge clk) begin
        if (rd_en[lane]) begin
          rd_bank_reg[lane] <= rd_bank;
        end
      end
    end

    if (QUARTERS > 1) begin : g_quarter_select
      reg [QUARTER_W-1:0] port_select_quarter_reg;

      always @(posedge clk) begin
        if (port_read) begin
          port_select_quarter_reg <= port_quarter;
        end
      end

      assign port_row_data = port_rows[port_select_quarter_reg*ROW_W+:ROW_W];

      for (lane = 0; lane < PAIRS; lane = lane + 1) begin : g_lane
        reg [QUARTER_W-1:0] rd_quarter_reg;

        always @(posedge clk) begin
          if (rd_en[lane]) begin
            rd_quarter_reg <= rd_quarter[lane*QUARTER_W+:QUARTER_W];
          end
        end

        wire [QUARTERS*ROW_W-1:0] lane_rows = rd_bank_reg[lane] ? bank1_rows : bank0_rows;

        assign rd_data[lane*ROW_W+:ROW_W] = lane_rows[rd_quarter_reg*ROW_W+:ROW_W];
      end
    end else begin : g_bank_select
      assign port_row_data = port_rows;
      assign rd_data = rd_bank_reg[0] ? bank1_rows : bank0_rows;
    end
  endgenerate

endmodule
