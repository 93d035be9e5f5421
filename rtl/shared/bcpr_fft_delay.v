// Elastic delay memory of one FFT stage
`include "bcpr_shared_defines.vh"

module bcpr_fft_delay #(
    parameter integer WIDTH = 38,
    parameter integer DEPTH = 256
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head
);

  localparam integer USE_RAM = (WIDTH * DEPTH > 4096) ? 1 : 0;

  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire head_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (USE_RAM != 0) begin : g_ram
      // MACRO FIFO
      // The push is registered here, which keeps the caller's adder out of
      // the macro input path. The one-cycle delay is harmless because an
      // entry is never read sooner than a half-span after it is written.

      reg             push_reg;
      reg [WIDTH-1:0] push_data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          push_reg <= 1'b0;
        end else begin
          push_reg <= push;
        end
      end

      always @(posedge clk) begin
        push_data_reg <= push_data;
      end

      bcpr_fifo_pr #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (push_reg),
          .push_data(push_data_reg),
          .pop      (pop),
          .out_valid(head_valid),
          .out_data (head)
      );
    end else if (DEPTH == 1) begin : g_single
      // ONE ENTRY
      reg [WIDTH-1:0] entry_reg;
      reg             full_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          full_reg <= 1'b0;
        end else if (push != pop) begin
          full_reg <= push;
        end
      end

      always @(posedge clk) begin
        if (push) begin
          entry_reg <= push_data;
        end
      end

      assign head_valid = full_reg;
      assign head = entry_reg;
    end else begin : g_flops
      // FLIP-FLOP RING
      localparam integer PTR_W = $clog2(DEPTH);
      localparam integer LAST_INT = DEPTH - 1;
      localparam [PTR_W-1:0] LAST_PTR = LAST_INT[PTR_W-1:0];

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [PTR_W:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {(PTR_W + 1) {1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          if (push && !pop) begin
            count_reg <= count_reg + 1'b1;
          end else if (pop && !push) begin
            count_reg <= count_reg - 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= push_data;
        end
      end

      assign head_valid = |count_reg;
      assign head = mem_reg[rd_ptr_reg];
    end
  endgenerate

endmodule
