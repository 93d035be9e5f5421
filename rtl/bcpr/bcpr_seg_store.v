// Five-slot segment store, one RAM per slot, with the rotation read port
`include "bcpr_defines.vh"

module bcpr_seg_store #(
    parameter integer LANES = 4
) (
    input wire clk,

    // WRITER
    input wire                                     wr_en,
    input wire [                              2:0] wr_slot,
    input wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] wr_addr,
    input wire [    LANES*8*`BCPR_IN_SAMPLE_W-1:0] wr_data,

    // ROTATION READER
    input  wire                                     rd_en,
    input  wire [                              2:0] rd_slot,
    input  wire [`BCPR_LOG2_NFFT-$clog2(LANES)-1:0] rd_addr,
    output wire [    LANES*8*`BCPR_IN_SAMPLE_W-1:0] rd_data
);

  localparam integer BEAT_W = LANES * 8 * `BCPR_IN_SAMPLE_W;
  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer SLOTS = `BCPR_STORE_SLOTS;
  // RAM read plus the registered slot mux
  localparam integer CORE_LAT = 2;
  localparam integer EXTRA_LAT = `BCPR_STORE_RD_LAT - CORE_LAT;

  // SLOT RAMS
  // The writer and the reader never own the same slot, so each RAM sees at
  // most one of them in a cycle.
  wire [SLOTS*BEAT_W-1:0] slot_rdata;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire write_here = wr_en && (wr_slot == slot);
      wire read_here = rd_en && (rd_slot == slot);

      bcpr_ram_sp #(
          .WIDTH(BEAT_W),
          .DEPTH(BEATS)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? wr_addr : rd_addr),
          .wdata(wr_data),
          .rdata(slot_rdata[slot*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // READ SLOT MUX
  reg     [       2:0] rd_slot_reg;
  reg     [BEAT_W-1:0] rd_pick;
  reg     [BEAT_W-1:0] rd_data_reg;
  integer              pick;

  always @(*) begin
    rd_pick = {BEAT_W{1'b0}};
    for (pick = 0; pick < SLOTS; pick = pick + 1) begin
      if (rd_slot_reg == pick[2:0]) begin
        rd_pick = slot_rdata[pick*BEAT_W+:BEAT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_slot_reg <= rd_slot;
    end
    rd_data_reg <= rd_pick;
  end

  // LATENCY PAD
  generate
    if (EXTRA_LAT > 0) begin : g_pad
      reg [BEAT_W-1:0] delay_reg[0:EXTRA_LAT-1];
      integer stage;
      always @(posedge clk) begin
        delay_reg[0] <= rd_data_reg;
        for (stage = 1; stage < EXTRA_LAT; stage = stage + 1) begin
          delay_reg[stage] <= delay_reg[stage-1];
        end
      end
      assign rd_data = delay_reg[EXTRA_LAT-1];
    end else begin : g_direct
      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
