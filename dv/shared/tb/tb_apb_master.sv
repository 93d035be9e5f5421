// APB4 master with setup and access phases
`timescale 1ns / 1ps

module tb_apb_master #(
    parameter integer ADDR_W      = 16,
    parameter bit     RANDOM_PROT = 1'b0  // draw pprot for every transfer
) (
    input  logic              clk,
    input  longint            cycle,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [      31:0] pwdata,
    output logic [       3:0] pstrb,
    output logic [       2:0] pprot,
    input  logic [      31:0] prdata,
    input  logic              pready,
    input  logic              pslverr
);

  int                accesses;
  int                max_waits;
  longint            setup_cycle;  // edge that sampled the last setup phase

  // NEXT BUS STATE
  logic              psel_next;
  logic              penable_next;
  logic              pwrite_next;
  logic [ADDR_W-1:0] paddr_next;
  logic [      31:0] pwdata_next;
  logic [       3:0] pstrb_next;
  logic [       2:0] pprot_next;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    psel_next = 1'b0;
    penable_next = 1'b0;
    pwrite_next = 1'b0;
    paddr_next = '0;
    pwdata_next = '0;
    pstrb_next = '0;
    pprot_next = '0;
    accesses = 0;
    max_waits = 0;
    setup_cycle = -1;
  end

  // BUS DRIVER
  // The tasks run in the time step of a rising edge and set only the next
  // bus state, which this process drives at the falling edge. A transfer may
  // start in the step that released an abandoned one, and its blocking writes
  // then simply replace the release. Two nonblocking writes to one port in
  // that step would instead keep the release under Verilator 5.052, which
  // can commit them out of order.
  always @(negedge clk) begin
    psel    <= psel_next;
    penable <= penable_next;
    pwrite  <= pwrite_next;
    paddr   <= paddr_next;
    pwdata  <= pwdata_next;
    pstrb   <= pstrb_next;
    pprot   <= pprot_next;
  end

  // ONE TRANSFER
  // Called in the time step of a rising edge, so that the setup phase
  // occupies the next cycle.
  task automatic access(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    psel_next = 1'b1;
    penable_next = 1'b0;
    pwrite_next = write;
    paddr_next = addr;
    pwdata_next = write ? wdata : 32'($urandom);
    pstrb_next = write ? strb : 4'h0;
    if (RANDOM_PROT) pprot_next = 3'($urandom);
    @(posedge clk);
    setup_cycle = cycle;
    penable_next = 1'b1;
    waits = 0;

    // Completion is sampled at the falling edge, where the slave outputs are
    // settled whatever order the simulator resumes processes in at the rising edge.
    forever begin
      bit done;
      @(negedge clk);
      done  = (pready === 1'b1);
      rdata = prdata;
      err   = (pslverr === 1'b1);
      @(posedge clk);
      if (done) break;
      waits++;
    end
    psel_next = 1'b0;
    penable_next = 1'b0;
    pwdata_next = 32'($urandom);
    paddr_next = ADDR_W'($urandom);
    accesses++;
    if (waits > max_waits) max_waits = waits;

    // One idle cycle between transfers, so that the release above is never
    // overridden in the same time step by the next setup phase.
    @(posedge clk);
  endtask

  // A TRANSFER THAT A RESET INTERRUPTS
  // The setup phase, then the access phase for AFTER - 1 more cycles. It
  // returns with the bus still driven, and done set if the slave completed
  // the transfer meanwhile. No process is left running, so the caller can
  // assert reset and abandon the transfer.
  task automatic start_held(input bit write, input logic [ADDR_W-1:0] addr,
                            input logic [31:0] wdata, input int after, output bit done);
    done = 1'b0;
    psel_next = 1'b1;
    penable_next = 1'b0;
    pwrite_next = write;
    paddr_next = addr;
    pwdata_next = write ? wdata : 32'($urandom);
    pstrb_next = write ? 4'hf : 4'h0;
    if (RANDOM_PROT) pprot_next = 3'($urandom);
    for (int cycle = 0; cycle < after; cycle++) begin
      if (cycle > 0) begin
        @(negedge clk);
        if (pready === 1'b1) done = 1'b1;
      end
      @(posedge clk);
      penable_next = 1'b1;
    end
  endtask

  // Ends an access that a reset interrupted, in the time step of the release
  task automatic abandon();
    psel_next = 1'b0;
    penable_next = 1'b0;
    accesses++;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data, output bit err);
    access(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

endmodule
