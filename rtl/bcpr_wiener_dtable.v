// Wiener tap table, two banks of flip-flops read one row per lane every cycle
`include "bcpr_defines.vh"

module bcpr_wiener_dtable #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // DATAPATH READ, TWO CYCLES
    input  wire                             rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                             rd_next,  // rd_en of the next cycle, RAM build only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             rd_bank,
    input  wire [              LANES*5-1:0] rd_rows,
    output wire [LANES*320*`BCPR_TAP_W-1:0] rd_taps,

    // TABLE PORT
    input  wire        tbl_bank,
    input  wire        d_req,
    input  wire        d_we,
    input  wire [13:0] d_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] d_wdata,   // upper bits read back as zero
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        d_ack,
    output wire [31:0] d_rdata
);

  localparam integer TAP_W = `BCPR_TAP_W;
  localparam integer ROW_TAPS = 320;  // c x 40 + c' x 5 + slot
  localparam integer ROW_W = ROW_TAPS * TAP_W;
  localparam integer ROWS = 32;
  localparam integer ROW_PAD_W = 512 * TAP_W;  // every 9-bit position

  // TABLE PORT DECODE
  // Word index r x 512 + c x 64 + c' x 8 + slot
  wire [4:0] word_row = d_addr[13:9];
  wire [2:0] word_comp = d_addr[8:6];
  wire [2:0] word_source = d_addr[5:3];
  wire [2:0] word_slot = d_addr[2:0];

  reg [TAP_W-1:0] rdata_reg;
  reg ack_reg;
  wire accept;

  assign d_ack   = ack_reg;
  assign d_rdata = {{(32 - TAP_W) {1'b0}}, rdata_reg};

  generate
    if (LANES == 1) begin : g_ram
      // ONE-PORT RAM FOR BOTH BANKS
      // The datapath reads a row on every w beat. A table access waits for
      // a cycle in which the datapath reads neither now nor next, reads its
      // row then and, on a write, writes the whole row back on the next
      // cycle, because the RAM has no write mask. The wait is bounded by
      // one window.
      localparam [1:0] ST_IDLE = 2'd0;
      localparam [1:0] ST_WAIT = 2'd1;
      localparam [1:0] ST_MODIFY = 2'd2;
      localparam [1:0] ST_ACK = 2'd3;

      wire [8:0] word_position = {word_comp, 5'd0} + {3'd0, word_comp, 3'd0} +
          {4'd0, word_source, 2'd0} + {6'd0, word_source} + {6'd0, word_slot};

      reg write_reg;
      reg mapped_reg;
      reg bank_reg;
      reg [4:0] row_index_reg;
      reg [8:0] position_reg;
      reg [TAP_W-1:0] wdata_reg;

      always @(posedge clk) begin
        if (accept) begin
          write_reg     <= d_we;
          mapped_reg    <= word_slot < 3'd5;
          bank_reg      <= tbl_bank;
          row_index_reg <= word_row;
          position_reg  <= word_position;
          wdata_reg     <= d_wdata[TAP_W-1:0];
        end
      end

      reg  [          1:0] state_reg;
      wire [    ROW_W-1:0] row_rdata;
      wire [ROW_PAD_W-1:0] row_padded = {{(ROW_PAD_W - ROW_W) {1'b0}}, row_rdata};
      reg  [    ROW_W-1:0] merged;
      wire                 port_free = !rd_en && !rd_next;
      wire                 table_read = (state_reg == ST_WAIT) && port_free;
      wire                 table_write = (state_reg == ST_MODIFY) && write_reg && mapped_reg;

      assign accept = d_req && (state_reg == ST_IDLE) && !ack_reg;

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
          .addr ((table_read || table_write) ? {bank_reg, row_index_reg} : {rd_bank, rd_rows[4:0]}),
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

    end else begin : g_flop
      // FLIP-FLOP ROWS
      // LANES rows are read every cycle, more ports than a RAM has. Each row
      // is a plain register, because an array this large would be taken for
      // a RAM. Reads and writes go through one-hot row and column selects
      // held in registers, so that no binary index fans out to the array.
      localparam integer TABLE_ROWS = 2 * ROWS;
      localparam integer COMPONENTS = 8;
      localparam integer COMP_W = ROW_W / COMPONENTS;
      localparam integer GROUP_ROWS = 8;  // rows sharing one write data copy

      wire    [           TABLE_ROWS*ROW_W-1:0] all_rows;
      wire    [TABLE_ROWS/GROUP_ROWS*TAP_W-1:0] wdata_copies;
      wire    [           TABLE_ROWS*TAP_W-1:0] row_words;
      integer                                   index;

      // PORT SELECTS
      // The port holds its address and data until the acknowledge, so the
      // selects load on every cycle and are used only in the access cycle.
      wire    [                 TABLE_ROWS-1:0] port_row_hit;
      wire    [                   ROW_TAPS-1:0] port_column_hit;

      genvar position;
      for (position = 0; position < ROW_TAPS; position = position + 1) begin : g_column
        localparam integer COMP = position / 40;
        localparam integer SOURCE = (position % 40) / 5;
        localparam integer SLOT = position % 5;

        assign port_column_hit[position] = word_comp == COMP[2:0] && word_source == SOURCE[2:0] &&
            word_slot == SLOT[2:0];
      end

      (* keep = "true" *)reg [TABLE_ROWS-1:0] write_row_reg;
      reg [TABLE_ROWS-1:0] read_row_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_row_reg <= {TABLE_ROWS{1'b0}};
        end else begin
          write_row_reg <= (accept && d_we) ? port_row_hit : {TABLE_ROWS{1'b0}};
        end
      end

      (* keep = "true" *) reg [ROW_TAPS-1:0] column_reg[0:1];  // one copy per bank

      always @(posedge clk) begin
        read_row_reg  <= port_row_hit;
        column_reg[0] <= port_column_hit;
        column_reg[1] <= port_column_hit;
      end

      // WRITE DATA COPIES
      genvar group;
      for (group = 0; group < TABLE_ROWS / GROUP_ROWS; group = group + 1) begin : g_wdata
        (* keep = "true" *) reg [TAP_W-1:0] wdata_copy_reg;

        always @(posedge clk) begin
          wdata_copy_reg <= d_wdata[TAP_W-1:0];
        end

        assign wdata_copies[TAP_W*group+:TAP_W] = wdata_copy_reg;
      end

      // ROWS AND THEIR READ-BACK WORDS
      genvar row;
      for (row = 0; row < TABLE_ROWS; row = row + 1) begin : g_row
        assign port_row_hit[row] = {tbl_bank, word_row} == row;

        reg [ROW_W-1:0] taps_row_reg;
        reg [TAP_W-1:0] row_word;

        always @(posedge clk) begin
          if (write_row_reg[row]) begin
            for (index = 0; index < ROW_TAPS; index = index + 1) begin
              if (column_reg[row/ROWS][index]) begin
                taps_row_reg[TAP_W*index+:TAP_W] <= wdata_copies[TAP_W*(row/GROUP_ROWS)+:TAP_W];
              end
            end
          end
        end

        always @* begin
          row_word = {TAP_W{1'b0}};
          for (index = 0; index < ROW_TAPS; index = index + 1) begin
            row_word = row_word |
                ({TAP_W{column_reg[row/ROWS][index]}} &
                 taps_row_reg[TAP_W*index+:TAP_W]);
          end
        end

        assign all_rows[ROW_W*row+:ROW_W]  = taps_row_reg;
        assign row_words[TAP_W*row+:TAP_W] = row_word;
      end

      reg access_reg;

      assign accept = d_req && !access_reg && !ack_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          access_reg <= 1'b0;
          ack_reg    <= 1'b0;
        end else begin
          access_reg <= accept;
          ack_reg    <= access_reg;
        end
      end

      // Slots 5 to 7 hit no column, so they read as zero.
      reg [TAP_W-1:0] read_word;

      always @* begin
        read_word = {TAP_W{1'b0}};
        for (index = 0; index < TABLE_ROWS; index = index + 1) begin
          read_word = read_word | ({TAP_W{read_row_reg[index]}} & row_words[TAP_W*index+:TAP_W]);
        end
      end

      always @(posedge clk) begin
        if (access_reg) begin
          rdata_reg <= read_word;
        end
      end

      // DATAPATH READ
      // Every lane and component has its own one-hot row select and load
      // enable, each driving 640 bits.
      genvar lane;
      genvar comp;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
          (* keep = "true" *) reg [TABLE_ROWS-1:0] select_reg;
          (* keep = "true" *) reg load_reg;
          reg [COMP_W-1:0] taps_comp_reg;
          reg [COMP_W-1:0] selected;

          always @(posedge clk) begin
            load_reg <= rd_en;
            for (index = 0; index < TABLE_ROWS; index = index + 1) begin
              select_reg[index] <= {rd_bank, rd_rows[5*lane+:5]} == index[5:0];
            end
          end

          always @* begin
            selected = {COMP_W{1'b0}};
            for (index = 0; index < TABLE_ROWS; index = index + 1) begin
              selected = selected |
                  ({COMP_W{select_reg[index]}} & all_rows[ROW_W*index+COMP_W*comp+:COMP_W]);
            end
          end

          always @(posedge clk) begin
            if (load_reg) begin
              taps_comp_reg <= selected;
            end
          end

          assign rd_taps[ROW_W*lane+COMP_W*comp+:COMP_W] = taps_comp_reg;
        end
      end
    end
  endgenerate

endmodule
