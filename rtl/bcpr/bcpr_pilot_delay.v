// Delay line of whole beats on paired rows of a one-port RAM
`include "bcpr_defines.vh"

module bcpr_pilot_delay #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 32  // beats, a power of two
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [$clog2(DEPTH)-1:0] delay,    // odd, 3 to DEPTH - 1
    input  wire [        WIDTH-1:0] in_data,
    output wire [        WIDTH-1:0] out_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer PAIRS = DEPTH / 2;

  reg  [ ADDR_W-1:0] count_reg;
  reg  [  WIDTH-1:0] hold_reg;
  reg  [  WIDTH-1:0] odd_beat_reg;
  // Bit 0 of the read position is always clear, as pairs start at even positions
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ADDR_W-1:0] read_position;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               write_phase;
  wire [ ADDR_W-2:0] ram_addr;
  wire [2*WIDTH-1:0] ram_rdata;

  // FREE-RUNNING POSITION
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {ADDR_W{1'b0}};
    end else begin
      count_reg <= count_reg + 1'b1;
    end
  end

  // PAIR ASSEMBLY
  // Even positions wait in hold_reg and odd positions write the pair, so the
  // RAM port writes on odd cycles and reads on even ones.
  assign write_phase = count_reg[0];

  always @(posedge clk) begin
    if (!write_phase) begin
      hold_reg <= in_data;
    end
  end

  // PAIR READ
  // The pair read on an even cycle returns its even beat on the next cycle
  // and its odd beat on the one after, so an odd delay keeps pairs aligned.
  // That next cycle is a write, which replaces the RAM output, so the odd
  // beat is taken into odd_beat_reg as soon as the pair arrives.
  assign read_position = count_reg + 1'b1 - delay;
  assign ram_addr = write_phase ? count_reg[ADDR_W-1:1] : read_position[ADDR_W-1:1];

  bcpr_ram_sp #(
      .WIDTH(2 * WIDTH),
      .DEPTH(PAIRS)
  ) u_ram (
      .clk  (clk),
      .en   (1'b1),
      .we   (write_phase),
      .addr (ram_addr),
      .wdata({in_data, hold_reg}),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (write_phase) begin
      odd_beat_reg <= ram_rdata[2*WIDTH-1:WIDTH];
    end
  end

  assign out_data = write_phase ? ram_rdata[WIDTH-1:0] : odd_beat_reg;

endmodule
