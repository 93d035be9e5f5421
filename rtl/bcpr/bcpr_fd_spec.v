// Spectrum slots banked by bit-reversed bin
`include "bcpr_defines.vh"

module bcpr_fd_spec #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // PAIR WRITES, ONE SLOT PER CYCLE
    input wire                                              wr_en,
    input wire [                                       1:0] wr_slot,
    input wire [((LANES == 4) ? 4 : 2)*`BCPR_LOG2_NFFT-1:0] wr_bin,
    input wire [ ((LANES == 4) ? 4 : 2)*4*`BCPR_IFFT_W-1:0] wr_data,  // Y1 over Y0

    // BEAT READS
    input  wire                                     rd_en,
    input  wire [                              1:0] rd_slot,
    input  wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] rd_addr,
    output wire [         LANES*2*`BCPR_IFFT_W-1:0] rd_data0,
    output wire [         LANES*2*`BCPR_IFFT_W-1:0] rd_data1
);

  localparam integer SLOTS = `BCPR_SPEC_SLOTS;
  localparam integer BANKS = (LANES == 4) ? 4 : 2;
  localparam integer BANK_W = $clog2(BANKS);
  localparam integer BANK_DEPTH = `BCPR_NFFT / BANKS;
  localparam integer BANK_ADDR_W = `BCPR_LOG2_NFFT - BANK_W;
  localparam integer BIN_W = `BCPR_LOG2_NFFT;
  localparam integer Y_W = 2 * `BCPR_IFFT_W;
  localparam integer WORD_W = 2 * Y_W;
  localparam integer READ_ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);

  function [BIN_W-1:0] reverse_bin;
    input [BIN_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < BIN_W; bit_index = bit_index + 1) begin
        reverse_bin[bit_index] = value[BIN_W-1-bit_index];
      end
    end
  endfunction

  // WRITE ROUTING
  // The pair order puts exactly one bin in every bank each cycle, so each
  // bank takes the address and data of the one source that selects it.
  reg     [            BANKS-1:0] bank_wr;
  reg     [BANKS*BANK_ADDR_W-1:0] bank_wr_addr;
  reg     [     BANKS*WORD_W-1:0] bank_wr_data;

  integer                         bank;
  integer                         source;
  reg     [            BIN_W-1:0] position;
  reg                             hit;
  always @(*) begin
    bank_wr      = {BANKS{1'b0}};
    bank_wr_addr = {(BANKS * BANK_ADDR_W) {1'b0}};
    bank_wr_data = {(BANKS * WORD_W) {1'b0}};
    for (source = 0; source < BANKS; source = source + 1) begin
      position = reverse_bin(wr_bin[source*BIN_W+:BIN_W]);
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        hit = (position[BANK_W-1:0] == bank[BANK_W-1:0]);
        bank_wr[bank] = bank_wr[bank] | (wr_en & hit);
        bank_wr_addr[bank*BANK_ADDR_W+:BANK_ADDR_W] = bank_wr_addr[bank*BANK_ADDR_W+:BANK_ADDR_W] |
            ({BANK_ADDR_W{hit}} & position[BIN_W-1:BANK_W]);
        bank_wr_data[bank*WORD_W+:WORD_W] = bank_wr_data[bank*WORD_W+:WORD_W] |
            ({WORD_W{hit}} & wr_data[source*WORD_W+:WORD_W]);
      end
    end
  end

  // READ ADDRESS
  wire [      BANKS-1:0] bank_rd;
  wire [BANK_ADDR_W-1:0] bank_rd_addr;

  generate
    if (LANES == 4) begin : g_read4
      assign bank_rd      = {BANKS{rd_en}};
      assign bank_rd_addr = rd_addr;
    end else begin : g_read1
      assign bank_rd      = {rd_en && rd_addr[0], rd_en && !rd_addr[0]};
      assign bank_rd_addr = rd_addr[READ_ADDR_W-1:1];
    end
  endgenerate

  // WRITE REGISTER
  reg     [      SLOTS*BANKS-1:0] ram_write_reg;  // slot * BANKS + bank
  reg     [BANKS*BANK_ADDR_W-1:0] write_addr_reg;
  reg     [     BANKS*WORD_W-1:0] write_data_reg;

  integer                         slot_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      ram_write_reg <= {(SLOTS * BANKS) {1'b0}};
    end else begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        ram_write_reg[slot_index*BANKS+:BANKS] <= (wr_slot == slot_index[1:0]) ? bank_wr :
            {BANKS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    write_addr_reg <= bank_wr_addr;
    write_data_reg <= bank_wr_data;
  end

  // SLOT RAMS
  wire [SLOTS*BANKS*WORD_W-1:0] ram_rdata;

  genvar slot;
  genvar bank_index;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
        wire write = ram_write_reg[slot*BANKS+bank_index];
        wire read = bank_rd[bank_index] && (rd_slot == slot);

        bcpr_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(BANK_DEPTH)
        ) u_bins (
            .clk  (clk),
            .en   (write || read),
            .we   (write),
            .addr (write ? write_addr_reg[bank_index*BANK_ADDR_W+:BANK_ADDR_W] : bank_rd_addr),
            .wdata(write_data_reg[bank_index*WORD_W+:WORD_W]),
            .rdata(ram_rdata[(slot*BANKS+bank_index)*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // READ DATA
  reg [1:0] read_slot_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      read_slot_reg <= rd_slot;
    end
  end

  reg [BANKS*WORD_W-1:0] slot_words;

  always @(*) begin
    slot_words = ram_rdata[0+:BANKS*WORD_W];
    for (slot_index = 1; slot_index < SLOTS; slot_index = slot_index + 1) begin
      if (read_slot_reg == slot_index[1:0]) begin
        slot_words = ram_rdata[slot_index*BANKS*WORD_W+:BANKS*WORD_W];
      end
    end
  end

  reg [LANES*Y_W-1:0] rd_data0_reg;
  reg [LANES*Y_W-1:0] rd_data1_reg;

  genvar lane;
  generate
    if (LANES == 4) begin : g_data4
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [WORD_W-1:0] word = slot_words[lane*WORD_W+:WORD_W];

        always @(posedge clk) begin
          rd_data0_reg[lane*Y_W+:Y_W] <= word[Y_W-1:0];
          rd_data1_reg[lane*Y_W+:Y_W] <= word[WORD_W-1:Y_W];
        end
      end
    end else begin : g_data1
      reg read_bank_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          read_bank_reg <= rd_addr[0];
        end
      end

      wire [WORD_W-1:0] word = read_bank_reg ? slot_words[WORD_W+:WORD_W] : slot_words[0+:WORD_W];

      always @(posedge clk) begin
        rd_data0_reg <= word[Y_W-1:0];
        rd_data1_reg <= word[WORD_W-1:Y_W];
      end
    end
  endgenerate

  assign rd_data0 = rd_data0_reg;
  assign rd_data1 = rd_data1_reg;

endmodule
