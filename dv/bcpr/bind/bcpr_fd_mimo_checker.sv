// Stream, table-port, pairing and bank-conflict assertions for bcpr_fd_mimo
`include "bcpr_defines.vh"

module bcpr_fd_mimo_checker #(
    parameter integer LANES = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        bin_valid,
    input logic        bin_first,
    input logic        bin_last,
    input logic        c_req,
    input logic        c_we,
    input logic [13:0] c_addr,
    input logic [31:0] c_wdata,
    input logic        c_ack,
    input logic        spec_done,

    input logic                                 pair_valid,
    input logic [((LANES == 4) ? 2 : 1)*10-1:0] pair_k,
    input logic [((LANES == 4) ? 2 : 1)*11-1:0] pair_index,
    input logic [                         10:0] pair_first
);

  localparam integer BEATS = `BCPR_NFFT / LANES;
  localparam integer PAIRS = (LANES == 4) ? 2 : 1;

  // A reset cycle is one that samples rst_n low. The disable condition reads
  // rst_n after the edge, so this flag adds the last cycle of a reset.
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // BIN FRAMING
  int beat_count;
  int open_segments;  // first beat seen, slot not yet complete

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count    <= 0;
      open_segments <= 0;
    end else begin
      if (bin_valid) beat_count <= bin_last ? 0 : beat_count + 1;
      open_segments <= open_segments + int'(bin_valid && bin_first) - int'(spec_done);
    end
  end

  a_first_on_boundary :
  assert property (bin_valid && bin_first |-> beat_count == 0)
  else $error("bin_first inside a segment");
  a_first_opens :
  assert property (bin_valid && beat_count == 0 |-> bin_first)
  else $error("segment without bin_first");
  a_last_position :
  assert property (bin_valid |-> bin_last == (beat_count == BEATS - 1))
  else $error("bin_last not on beat %0d", BEATS - 1);

  // Two descriptors are kept, so a third segment must not start before the
  // oldest slot is complete.
  a_context_free :
  assert property (bin_valid && bin_first |-> open_segments < 2)
  else $error("segment started while two are still in flight");
  a_done_pulse :
  assert property (spec_done |=> !spec_done);
  a_done_expected :
  assert property (spec_done |-> open_segments > 0)
  else $error("spec_done without an open segment");

  // TABLE PORT
  a_req_held :
  assert property (c_req && !c_ack |=> c_req && $stable(
      c_we
  ) && $stable(
      c_addr
  ) && $stable(
      c_wdata
  ))
  else $error("table request changed before its acknowledge");
  a_ack_requested :
  assert property (c_ack |-> c_req);
  a_ack_pulse :
  assert property (c_ack |=> !c_ack);

  // LINEAR PHASE INDEX
  // The accumulated index of every lane is its bin times the first sample,
  // modulo 2,048.
  genvar lane;
  generate
    for (lane = 0; lane < PAIRS; lane = lane + 1) begin : g_index
      a_index_exact :
      assert property (pair_valid |->
          pair_index[11*lane+:11] == 11'(22'(pair_k[10*lane+:10]) * 22'(pair_first)))
      else
        $error(
            "lane %0d: index %0d for bin %0d and first sample %0d",
            lane,
            pair_index[11*lane+:11],
            pair_k[10*lane+:10],
            pair_first
        );
    end
  endgenerate

endmodule

module bcpr_fd_pair_checker #(
    parameter integer LANES = 4,
    parameter integer QUEUE_DEPTH = 72,
    parameter integer HOLD_DEPTH = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          hold_valid,
    input logic                          hold_self,
    input logic                          hold_first,
    input logic [$clog2(HOLD_DEPTH)-1:0] hold_addr,
    input logic                          push,
    input logic                          queue_pop
);

  // last reset cycle
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // QUEUE
  int queue_count;

  always_ff @(posedge clk) begin
    if (!rst_n) queue_count <= 0;
    else queue_count <= queue_count + int'(push) - int'(queue_pop);
  end

  a_queue_room :
  assert property (push |-> queue_count < QUEUE_DEPTH)
  else $error("pair queue overflow");

  int peak = 0;  // kept across resets
  always_ff @(posedge clk) begin
    if (rst_n && queue_count > peak) peak <= queue_count;
  end

  final $display("%m: pair queue peak %0d of %0d", peak, QUEUE_DEPTH);

  // HOLD RAM OCCUPANCY
  logic [HOLD_DEPTH-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (hold_valid && !hold_self) begin
      held[hold_addr] <= hold_first;
    end
  end

  a_hold_free :
  assert property (hold_valid && !hold_self && hold_first |-> !held[hold_addr])
  else $error("hold entry %0d overwritten before its partner arrived", hold_addr);
  a_hold_present :
  assert property (hold_valid && !hold_self && !hold_first |-> held[hold_addr])
  else $error("partner read from empty hold entry %0d", hold_addr);

endmodule

module bcpr_fd_ctable_checker #(
    parameter integer LANES = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [   ((LANES == 4) ? 2 : 1)-1:0] rd_en,
    input logic [((LANES == 4) ? 2 : 1)*10-1:0] rd_row,
    input logic                                 rd_bank,
    input logic                                 tbl_bank,
    input logic                                 port_access
);

  // last reset cycle
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // BANK CONFLICTS
  a_banks_apart :
  assert property (port_access && |rd_en |-> rd_bank != tbl_bank)
  else $error("table port and MIMO read on bank %0d together", rd_bank);

  if (LANES == 4) begin : g_quarters
    a_quarters_apart :
    assert property (&rd_en |-> rd_row[9:8] != rd_row[19:18])
    else $error("two C reads on quarter %0d", rd_row[9:8]);
  end

  c_port_during_read :
  cover property (port_access && |rd_en);

endmodule

module bcpr_fd_spec_checker #(
    parameter integer LANES = 4
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               wr_en,
    input logic [              ((LANES == 4) ? 4 : 2)*11-1:0] wr_bin,
    input logic [`BCPR_SPEC_SLOTS*((LANES == 4) ? 4 : 2)-1:0] ram_write,
    input logic                                               rd_en,
    input logic [                                        1:0] rd_slot,
    input logic [          `BCPR_LOG2_NFFT-$clog2(LANES)-1:0] rd_addr
);

  localparam integer BANKS = (LANES == 4) ? 4 : 2;
  localparam integer SLOTS = `BCPR_SPEC_SLOTS;
  localparam integer READ_ADDR_W = `BCPR_LOG2_NFFT - $clog2(LANES);

  // last reset cycle
  logic reset_cycle_reg;

  always @(posedge clk) reset_cycle_reg <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reset_cycle_reg);

  // Writes of one slot and reads of another never share a RAM
  a_slot_exclusive :
  assert property (rd_en |-> rd_slot < `BCPR_SPEC_SLOTS && ram_write[rd_slot*BANKS+:BANKS] == '0)
  else $error("slot %0d read while it is written", rd_slot);
  a_write_one_slot :
  assert property ($countones(ram_write) == 0 || $countones(ram_write) == BANKS)
  else $error("slot writes spread over several slots");

  c_read_during_write :
  cover property (rd_en && ram_write != '0);

  // SLOT OWNERSHIP BY THE READER
  // A slot belongs to the reader from its first read address through its
  // last, and the writer may take it back only after that.
  logic [SLOTS-1:0] reading;
  logic [SLOTS-1:0] reading_now;
  logic [SLOTS-1:0] first_read;
  logic [SLOTS-1:0] last_read;
  logic [SLOTS-1:0] slot_write;
  logic [SLOTS-1:0] released;  // last read seen, no write since
  int release_age[SLOTS];  // cycles since the last read
  int closest_reuse = -1;  // kept across resets

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      first_read[slot]  = rd_en && rd_slot == slot && rd_addr == '0;
      last_read[slot]   = rd_en && rd_slot == slot && rd_addr == {READ_ADDR_W{1'b1}};
      slot_write[slot]  = ram_write[slot*BANKS+:BANKS] != '0;
      reading_now[slot] = reading[slot] || first_read[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading  <= '0;
      released <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (last_read[slot]) begin
          reading[slot]     <= 1'b0;
          released[slot]    <= 1'b1;
          release_age[slot] <= 1;
        end else begin
          if (first_read[slot]) reading[slot] <= 1'b1;
          if (slot_write[slot]) released[slot] <= 1'b0;
          if (released[slot]) release_age[slot] <= release_age[slot] + 1;
        end
        if (released[slot] && slot_write[slot] &&
            (closest_reuse < 0 || release_age[slot] < closest_reuse)) begin
          closest_reuse <= release_age[slot];
        end
      end
    end
  end

  final
    if (closest_reuse >= 0)
      $display(
          "%m: a slot was written again %0d cycles after its last read at the closest",
          closest_reuse
      );

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_no_write_while_read :
    assert property (reading_now[slot] |-> !slot_write[slot])
    else $error("spectrum slot %0d written between its first and last read", slot);

    c_write_after_release :
    cover property (released[slot] && slot_write[slot]);
  end

  function automatic int bank_of(logic [10:0] bin);
    logic [10:0] position;
    for (int i = 0; i < 11; i++) position[i] = bin[10-i];
    return (LANES == 4) ? int'(position[1:0]) : int'(position[0]);
  endfunction

  function automatic logic one_per_bank(logic [BANKS*11-1:0] bin_list);
    logic [BANKS-1:0] seen = '0;
    for (int i = 0; i < BANKS; i++) seen[bank_of(bin_list[i*11+:11])] = 1'b1;
    return &seen;
  endfunction

  a_one_write_per_bank :
  assert property (wr_en |-> one_per_bank(wr_bin))
  else $error("two spectrum writes on one bank");

endmodule

bind bcpr_fd_mimo bcpr_fd_mimo_checker #(
    .LANES(LANES)
) u_fd_mimo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .bin_valid (bin_valid),
    .bin_first (bin_first),
    .bin_last  (bin_last),
    .c_req     (c_req),
    .c_we      (c_we),
    .c_addr    (c_addr),
    .c_wdata   (c_wdata),
    .c_ack     (c_ack),
    .spec_done (spec_done),
    .pair_valid(pair_valid),
    .pair_k    (pair_k),
    .pair_index(pair_index),
    .pair_first(pair_first)
);

bind bcpr_fd_pair bcpr_fd_pair_checker #(
    .LANES      (LANES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .HOLD_DEPTH (HOLD_DEPTH)
) u_fd_pair_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold_valid(hold_valid_reg),
    .hold_self (hold_self_reg),
    .hold_first(hold_first_reg),
    .hold_addr (hold_addr_reg),
    .push      (push_reg),
    .queue_pop (queue_pop)
);

bind bcpr_fd_ctable bcpr_fd_ctable_checker #(
    .LANES(LANES)
) u_fd_ctable_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_en      (rd_en),
    .rd_row     (rd_row),
    .rd_bank    (rd_bank),
    .tbl_bank   (tbl_bank),
    .port_access(port_access)
);

bind bcpr_fd_spec bcpr_fd_spec_checker #(
    .LANES(LANES)
) u_fd_spec_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (wr_en),
    .wr_bin   (wr_bin),
    .ram_write(ram_write_reg),
    .rd_en    (rd_en),
    .rd_slot  (rd_slot),
    .rd_addr  (rd_addr)
);
