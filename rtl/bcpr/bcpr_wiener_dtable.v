// Wiener tap table in flip-flops, read by row class and rotated to the lanes
`include "bcpr_defines.vh"

module bcpr_wiener_dtable #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // DATAPATH READ, TWO CYCLES
    input  wire                             rd_en,
    input  wire                             rd_bank,
    input  wire [              LANES*5-1:0] rd_rows,
    input  wire [                      4:0] rd_phase,  // phi of the segment
    output wire [LANES*320*`BCPR_TAP_W-1:0] rd_taps,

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
  localparam integer COMPONENTS = 8;
  localparam integer COMP_TAPS = ROW_TAPS / COMPONENTS;
  localparam integer COMP_W = ROW_W / COMPONENTS;
  localparam integer ROWS = 32;  // per bank
  localparam integer CLASSES = LANES;  // rows by offset modulo LANES
  localparam integer LANE_BITS = $clog2(LANES);
  localparam [4:0] LANE_MASK = (1 << LANE_BITS) - 1;  // modulo LANES
  localparam integer CLASS_ROWS = ROWS / CLASSES;  // per bank
  localparam integer GROUP_ROWS = 8;  // rows sharing one write data copy

  // ROW CLASSES
  // The offset of lane j is j - phi modulo LANES for a whole segment, so
  // the rows of one class are read by one lane at a time. Class c holds
  // rows c, c + LANES, ... of both banks, and lane (c + phi) mod LANES
  // picks its row.

  // TABLE PORT DECODE
  // Word index r x 512 + c x 64 + c' x 8 + slot
  wire [4:0] word_row = d_addr[13:9];
  wire [2:0] word_comp = d_addr[8:6];
  wire [2:0] word_source = d_addr[5:3];
  wire [2:0] word_slot = d_addr[2:0];

  reg access_reg;
  reg ack_reg;
  reg [TAP_W-1:0] rdata_reg;

  // A read steers the shadow bank's class selects, which the datapath does
  // not use while the bank rules allow the access. The access still waits
  // for a cycle without a datapath read of that bank.
  wire conflict = rd_en && (rd_bank == tbl_bank);
  wire accept = d_req && !access_reg && !ack_reg && !conflict;
  wire read_accept = accept && !d_we;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg <= 1'b0;
      ack_reg    <= 1'b0;
    end else begin
      access_reg <= accept;
      ack_reg    <= access_reg;
    end
  end

  // WRITE SELECTS
  // The port holds its address and data until the acknowledge, so the
  // column selects load on every cycle and are used only in the access
  // cycle.
  wire [ROW_TAPS-1:0] port_column_hit;

  genvar position;
  generate
    for (position = 0; position < ROW_TAPS; position = position + 1) begin : g_column
      localparam integer COMP = position / COMP_TAPS;
      localparam integer SOURCE = (position % COMP_TAPS) / 5;
      localparam integer SLOT = position % 5;

      assign port_column_hit[position] = word_comp == COMP[2:0] && word_source == SOURCE[2:0] &&
          word_slot == SLOT[2:0];
    end
  endgenerate

  (* keep = "true" *) reg [ROW_TAPS-1:0] column_reg[0:1];  // one copy per bank
  reg [COMP_TAPS-1:0] read_column_reg;
  reg read_bank_reg;

  always @(posedge clk) begin
    column_reg[0]   <= port_column_hit;
    column_reg[1]   <= port_column_hit;
    read_column_reg <= port_column_hit[COMP_TAPS*word_comp+:COMP_TAPS];
    read_bank_reg   <= tbl_bank;
  end

  // WRITE DATA COPIES
  wire [2*ROWS/GROUP_ROWS*TAP_W-1:0] wdata_copies;

  genvar group;
  generate
    for (group = 0; group < 2 * ROWS / GROUP_ROWS; group = group + 1) begin : g_wdata
      (* keep = "true" *) reg [TAP_W-1:0] wdata_copy_reg;

      always @(posedge clk) begin
        wdata_copy_reg <= d_wdata;
      end

      assign wdata_copies[TAP_W*group+:TAP_W] = wdata_copy_reg;
    end
  endgenerate

  // DATAPATH ROW PER CLASS
  // Class c reads the row of lane (c + phi) mod LANES, and lane j takes
  // class (j - phi) mod LANES. A class select hits only the exact row, so a
  // lane whose row is not in its class reads zero taps. A read-back sets
  // the select of its row in the copy of its component only.
  reg     [2*CLASS_ROWS-1:0] class_hit      [0:CLASSES-1];  // bank 1 rows high
  reg     [2*CLASS_ROWS-1:0] port_hit       [0:CLASSES-1];
  reg     [     CLASSES-1:0] lane_class     [  0:LANES-1];  // one-hot
  reg     [             4:0] class_lane_row;
  reg     [             4:0] row_lane;
  reg     [             4:0] lane_offset;
  integer                    class_index;
  integer                    lane_index;
  integer                    row_index;

  always @* begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      row_lane = (class_index[4:0] + rd_phase) & LANE_MASK;
      class_lane_row = rd_rows[5*row_lane+:5];
      for (row_index = 0; row_index < 2 * CLASS_ROWS; row_index = row_index + 1) begin
        class_hit[class_index][row_index] = rd_en && (rd_bank == (row_index >= CLASS_ROWS)) &&
            ({27'd0, class_lane_row} == (row_index % CLASS_ROWS) * CLASSES + class_index);
        port_hit[class_index][row_index] = read_accept && (tbl_bank == (row_index >= CLASS_ROWS)) &&
            ({27'd0, word_row} == (row_index % CLASS_ROWS) * CLASSES + class_index);
      end
    end
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        lane_offset = (lane_index[4:0] - rd_phase) & LANE_MASK;
        lane_class[lane_index][class_index] = lane_offset == class_index[4:0];
      end
    end
  end

  // WRITE ROW SELECTS
  (* keep = "true" *) reg [2*ROWS-1:0] write_row_reg;  // bank x 32 + row

  always @(posedge clk) begin
    if (!rst_n) begin
      write_row_reg <= {(2 * ROWS) {1'b0}};
    end else begin
      for (row_index = 0; row_index < 2 * ROWS; row_index = row_index + 1) begin
        write_row_reg[row_index] <= accept && d_we && ({26'd0, tbl_bank, word_row} == row_index);
      end
    end
  end

  // CLASSES
  // Each class and component has its own select registers, each driving
  // 640 bits, and takes its output from the bank its segment reads.
  wire [  CLASSES*ROW_W-1:0] class_taps;
  wire [2*CLASSES*ROW_W-1:0] bank_taps;  // class x 2 + bank

  genvar class_number;
  genvar bank;
  genvar row;
  genvar comp;
  generate
    for (class_number = 0; class_number < CLASSES; class_number = class_number + 1) begin : g_class
      wire [2*CLASS_ROWS*ROW_W-1:0] rows;  // bank x CLASS_ROWS + row

      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        for (row = 0; row < CLASS_ROWS; row = row + 1) begin : g_row
          localparam integer TABLE_ROW = bank * ROWS + row * CLASSES + class_number;

          reg [ROW_W-1:0] taps_row_reg;
          integer column;

          always @(posedge clk) begin
            if (write_row_reg[TABLE_ROW]) begin
              for (column = 0; column < ROW_TAPS; column = column + 1) begin
                if (column_reg[bank][column]) begin
                  taps_row_reg[TAP_W*column+:TAP_W] <=
                      wdata_copies[TAP_W*(TABLE_ROW/GROUP_ROWS)+:TAP_W];
                end
              end
            end
          end

          assign rows[ROW_W*(CLASS_ROWS*bank+row)+:ROW_W] = taps_row_reg;
        end
      end

      for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
        (* keep = "true" *) reg [2*CLASS_ROWS-1:0] select_reg;
        (* keep = "true" *) reg [1:0] bank_reg;  // bank the datapath reads
        reg [COMP_W-1:0] selected[0:1];
        integer index;

        always @(posedge clk) begin
          select_reg <= class_hit[class_number] |
              (word_comp == comp ? port_hit[class_number] : {(2 * CLASS_ROWS) {1'b0}});
          bank_reg <= {rd_en && rd_bank, rd_en && !rd_bank};
        end

        always @* begin
          selected[0] = {COMP_W{1'b0}};
          selected[1] = {COMP_W{1'b0}};
          for (index = 0; index < CLASS_ROWS; index = index + 1) begin
            selected[0] = selected[0] |
                ({COMP_W{select_reg[index]}} & rows[ROW_W*index+COMP_W*comp+:COMP_W]);
            selected[1] = selected[1] | ({COMP_W{select_reg[CLASS_ROWS+index]}} &
                                         rows[ROW_W*(CLASS_ROWS+index)+COMP_W*comp+:COMP_W]);
          end
        end

        assign bank_taps[ROW_W*(2*class_number)+COMP_W*comp+:COMP_W] = selected[0];
        assign bank_taps[ROW_W*(2*class_number+1)+COMP_W*comp+:COMP_W] = selected[1];
        assign class_taps[ROW_W*class_number+COMP_W*comp+:COMP_W] =
            ({COMP_W{bank_reg[0]}} & selected[0]) | ({COMP_W{bank_reg[1]}} & selected[1]);
      end
    end
  endgenerate

  // LANE ROTATION
  // Every lane and component has its own class select and load enable.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
        (* keep = "true" *) reg [CLASSES-1:0] class_reg;
        (* keep = "true" *) reg load_reg;
        reg [COMP_W-1:0] taps_comp_reg;
        reg [COMP_W-1:0] rotated;
        integer index;

        always @(posedge clk) begin
          class_reg <= lane_class[lane];
          load_reg  <= rd_en;
        end

        always @* begin
          rotated = {COMP_W{1'b0}};
          for (index = 0; index < CLASSES; index = index + 1) begin
            rotated = rotated |
                ({COMP_W{class_reg[index]}} & class_taps[ROW_W*index+COMP_W*comp+:COMP_W]);
          end
        end

        always @(posedge clk) begin
          if (load_reg) begin
            taps_comp_reg <= rotated;
          end
        end

        assign rd_taps[ROW_W*lane+COMP_W*comp+:COMP_W] = taps_comp_reg;
      end
    end
  endgenerate

  // READ-BACK
  // Only the addressed class and component of the shadow bank is selected,
  // so an OR over the classes and components gives its 40 taps.
  reg     [COMP_W-1:0] shadow_taps;
  reg     [COMP_W-1:0] shadow_bank_or[0:1];
  reg     [ TAP_W-1:0] read_word;
  integer              part;

  always @* begin
    shadow_bank_or[0] = {COMP_W{1'b0}};
    shadow_bank_or[1] = {COMP_W{1'b0}};
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      for (part = 0; part < COMPONENTS; part = part + 1) begin
        shadow_bank_or[0] = shadow_bank_or[0] |
            bank_taps[ROW_W*(2*class_index)+COMP_W*part+:COMP_W];
        shadow_bank_or[1] = shadow_bank_or[1] |
            bank_taps[ROW_W*(2*class_index+1)+COMP_W*part+:COMP_W];
      end
    end
    shadow_taps = shadow_bank_or[read_bank_reg];
    read_word   = {TAP_W{1'b0}};
    for (part = 0; part < COMP_TAPS; part = part + 1) begin
      read_word = read_word | ({TAP_W{read_column_reg[part]}} & shadow_taps[TAP_W*part+:TAP_W]);
    end
  end

  always @(posedge clk) begin
    if (access_reg) begin
      rdata_reg <= read_word;
    end
  end

  assign d_ack   = ack_reg;
  assign d_rdata = {{(32 - TAP_W) {1'b0}}, rdata_reg};

endmodule
