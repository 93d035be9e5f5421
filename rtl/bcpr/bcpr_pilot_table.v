// Pilot symbol table, two banks of flip-flops with a table-port handshake
`include "bcpr_defines.vh"

module bcpr_pilot_table (
    input wire clk,
    input wire rst_n,

    // DATAPATH READ, TWO CYCLES
    input  wire        rd_bank,
    input  wire [ 7:0] rd_entry,
    output wire [15:0] rd_symbols,

    // TABLE PORT
    input  wire        tbl_bank,
    input  wire        p_req,
    input  wire        p_we,
    input  wire [ 7:0] p_addr,
    input  wire [15:0] p_wdata,
    output wire        p_ack,
    output wire [15:0] p_rdata
);

  localparam integer ENTRIES = `BCPR_PILOT_DEPTH;
  localparam integer SYMBOL_W = 16;

  // One array per bank keeps each within the flip-flop array limit
  reg [SYMBOL_W-1:0] bank0_mem_reg  [0:ENTRIES-1];
  reg [SYMBOL_W-1:0] bank1_mem_reg  [0:ENTRIES-1];

  // DATAPATH READ
  reg                read_bank_reg;
  reg [         7:0] read_entry_reg;
  reg [SYMBOL_W-1:0] symbols_reg;

  always @(posedge clk) begin
    read_bank_reg  <= rd_bank;
    read_entry_reg <= rd_entry;
    symbols_reg    <= read_bank_reg ? bank1_mem_reg[read_entry_reg] : bank0_mem_reg[read_entry_reg];
  end

  assign rd_symbols = symbols_reg;

  // TABLE PORT
  // An access is taken into registers, applied on the next cycle and
  // acknowledged on the one after.
  reg                 access_reg;
  reg                 ack_reg;
  reg                 write_reg;
  reg                 bank_reg;
  reg  [         7:0] entry_reg;
  reg  [SYMBOL_W-1:0] wdata_reg;
  reg  [SYMBOL_W-1:0] rdata_reg;
  wire                accept;

  assign accept = p_req && !access_reg && !ack_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg <= 1'b0;
      ack_reg    <= 1'b0;
    end else begin
      access_reg <= accept;
      ack_reg    <= access_reg;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      write_reg <= p_we;
      bank_reg  <= tbl_bank;
      entry_reg <= p_addr;
      wdata_reg <= p_wdata;
    end
  end

  always @(posedge clk) begin
    if (access_reg && write_reg && !bank_reg) begin
      bank0_mem_reg[entry_reg] <= wdata_reg;
    end
    if (access_reg && write_reg && bank_reg) begin
      bank1_mem_reg[entry_reg] <= wdata_reg;
    end
    if (access_reg) begin
      rdata_reg <= bank_reg ? bank1_mem_reg[entry_reg] : bank0_mem_reg[entry_reg];
    end
  end

  assign p_ack   = ack_reg;
  assign p_rdata = rdata_reg;

endmodule
