// Show-ahead FIFO on paired rows of a one-port RAM
`include "bcpr_shared_defines.vh"

module bcpr_fifo_pr #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    input wire             push,
    input wire [WIDTH-1:0] push_data,

    input  wire             pop,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer ROWS = (DEPTH < 4) ? 2 : (DEPTH + 1) / 2;
  localparam integer ROW_ADDR_W = $clog2(ROWS);
  // Six head entries cover a row in flight, a row landing and a read slot lost
  // to a write, so the head does not run dry while entries wait in the RAM.
  localparam integer HEAD_SLOTS = 6;
  localparam integer HEAD_IDX_W = 3;
  localparam integer HEAD_CNT_W = 3;
  localparam integer LAST_ROW_INT = ROWS - 1;
  localparam integer LAST_SLOT_INT = HEAD_SLOTS - 1;
  localparam [ROW_ADDR_W-1:0] LAST_ROW = LAST_ROW_INT[ROW_ADDR_W-1:0];
  localparam [HEAD_IDX_W-1:0] LAST_SLOT = LAST_SLOT_INT[HEAD_IDX_W-1:0];
  localparam [HEAD_CNT_W+1:0] HEAD_LIMIT = HEAD_SLOTS[HEAD_CNT_W+1:0];

  // WRITE SIDE
  // Even entries wait in the half register, and the odd push writes the row.
  reg  [     WIDTH-1:0] half_reg;
  reg  [ROW_ADDR_W-1:0] write_row_reg;
  reg                   write_odd_reg;

  wire                  ram_write = push && write_odd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_row_reg <= {ROW_ADDR_W{1'b0}};
      write_odd_reg <= 1'b0;
    end else if (push) begin
      write_odd_reg <= !write_odd_reg;
      if (write_odd_reg) begin
        write_row_reg <= (write_row_reg == LAST_ROW) ? {ROW_ADDR_W{1'b0}} : write_row_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push && !write_odd_reg) begin
      half_reg <= push_data;
    end
  end

  // FETCH SIDE
  reg [ROW_ADDR_W-1:0] fetch_row_reg;
  reg fetch_odd_reg;
  reg [COUNT_W-1:0] unfetched_reg;  // pushed, not yet fetched
  reg [HEAD_CNT_W-1:0] head_count_reg;
  reg [1:0] arrive_count_reg;  // entries on the RAM read data
  reg arrive_odd_reg;

  wire [HEAD_CNT_W+1:0] head_reserved = {2'b00, head_count_reg} + {3'b000, arrive_count_reg};
  wire [1:0] row_entries = fetch_odd_reg ? 2'd1 : 2'd2;

  // A row is complete once its odd entry has been pushed.
  wire row_ready = (unfetched_reg >= 2) || (fetch_odd_reg && (unfetched_reg != 0));
  wire fetch_ram = row_ready && !ram_write && (head_reserved + {3'b000, row_entries} <= HEAD_LIMIT);

  // An unpaired even entry is copied from the half register. It waits while
  // a row lands so that the head queue takes at most two entries a cycle.
  wire                  fetch_half = !fetch_odd_reg && (unfetched_reg == 1) &&
      (arrive_count_reg == 0) && ({2'b00, head_count_reg} < HEAD_LIMIT);

  wire [1:0] fetch_count = fetch_ram ? row_entries : {1'b0, fetch_half};

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_row_reg <= {ROW_ADDR_W{1'b0}};
      fetch_odd_reg <= 1'b0;
      unfetched_reg <= {COUNT_W{1'b0}};
      arrive_count_reg <= 2'd0;
      arrive_odd_reg <= 1'b0;
    end else begin
      unfetched_reg <= unfetched_reg + {{(COUNT_W - 1) {1'b0}}, push} -
          {{(COUNT_W - 2) {1'b0}}, fetch_count};
      arrive_count_reg <= fetch_ram ? row_entries : 2'd0;
      arrive_odd_reg <= fetch_odd_reg;
      if (fetch_ram) begin
        fetch_row_reg <= (fetch_row_reg == LAST_ROW) ? {ROW_ADDR_W{1'b0}} : fetch_row_reg + 1'b1;
        fetch_odd_reg <= 1'b0;
      end else if (fetch_half) begin
        fetch_odd_reg <= 1'b1;
      end
    end
  end

  // ROW RAM
  wire [2*WIDTH-1:0] ram_rdata;

  bcpr_ram_sp #(
      .WIDTH(2 * WIDTH),
      .DEPTH(ROWS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || fetch_ram),
      .we   (ram_write),
      .addr (ram_write ? write_row_reg : fetch_row_reg),
      .wdata({push_data, half_reg}),
      .rdata(ram_rdata)
  );

  // HEAD QUEUE
  reg [WIDTH-1:0] head_data_reg[0:HEAD_SLOTS-1];
  reg [HEAD_IDX_W-1:0] head_rd_reg;
  reg [HEAD_IDX_W-1:0] head_wr_reg;

  wire [1:0] insert_count = fetch_half ? 2'd1 : arrive_count_reg;
  wire [     WIDTH-1:0] insert_first = fetch_half ? half_reg :
      arrive_odd_reg ? ram_rdata[2*WIDTH-1:WIDTH] : ram_rdata[WIDTH-1:0];
  wire [WIDTH-1:0] insert_second = ram_rdata[2*WIDTH-1:WIDTH];
  wire [HEAD_IDX_W-1:0] head_wr_second = (head_wr_reg == LAST_SLOT) ? {HEAD_IDX_W{1'b0}} :
      head_wr_reg + 1'b1;
  wire [HEAD_IDX_W-1:0] head_wr_third = (head_wr_second == LAST_SLOT) ? {HEAD_IDX_W{1'b0}} :
      head_wr_second + 1'b1;
  wire head_pop = pop && (head_count_reg != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_rd_reg <= {HEAD_IDX_W{1'b0}};
      head_wr_reg <= {HEAD_IDX_W{1'b0}};
      head_count_reg <= {HEAD_CNT_W{1'b0}};
    end else begin
      head_count_reg <= head_count_reg + insert_count - head_pop;
      if (insert_count == 2'd1) begin
        head_wr_reg <= head_wr_second;
      end else if (insert_count == 2'd2) begin
        head_wr_reg <= head_wr_third;
      end
      if (head_pop) begin
        head_rd_reg <= (head_rd_reg == LAST_SLOT) ? {HEAD_IDX_W{1'b0}} : head_rd_reg + 1'b1;
      end
    end
  end

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < HEAD_SLOTS; slot = slot + 1) begin
      if (insert_count != 2'd0 && head_wr_reg == slot[HEAD_IDX_W-1:0]) begin
        head_data_reg[slot] <= insert_first;
      end
      if (insert_count == 2'd2 && head_wr_second == slot[HEAD_IDX_W-1:0]) begin
        head_data_reg[slot] <= insert_second;
      end
    end
  end

  reg     [WIDTH-1:0] head_pick;
  integer             pick;

  always @(*) begin
    head_pick = {WIDTH{1'b0}};
    for (pick = 0; pick < HEAD_SLOTS; pick = pick + 1) begin
      if (head_rd_reg == pick[HEAD_IDX_W-1:0]) begin
        head_pick = head_data_reg[pick];
      end
    end
  end

  assign out_valid = (head_count_reg != 0);
  assign out_data  = head_pick;

endmodule
