// Formal harness for bceq_out with a credit-respecting producer and a watched beat
`include "bceq_defines.vh"

module bceq_out_formal #(
    parameter integer LANES = 1
) (
    input logic clk,
    input logic rst_n,

    // PRODUCER, FREE
    input logic                                  credit_take,
    input logic [                 `BCEQ_LEN_W-1:0] credit_beats,
    input logic                                  out_in_valid,
    input logic [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] out_in_payload,
    input logic                                  out_in_last,

    // SINK, FREE
    input logic m_axis_tready,

    // WATCHED BEAT, CHOSEN ONCE
    input logic                                  watch_pick,
    input logic [LANES*2*`BCEQ_OUT_SAMPLE_W-1:0] watch_data,
    input logic                                  watch_last
);

  localparam integer BEAT_W = LANES * 2 * `BCEQ_OUT_SAMPLE_W;
  localparam integer FIFO_DEPTH = `BCEQ_OUT_SYMBOLS / LANES;
  localparam integer CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam integer OWED_W = CREDIT_W + 1;
  localparam [OWED_W-1:0] DEPTH_BEATS = FIFO_DEPTH[OWED_W-1:0];
  localparam integer DRAIN_CYCLES = FIFO_DEPTH + 6;  // a full FIFO and the pipeline empty
  localparam integer DRAIN_W = $clog2(DRAIN_CYCLES + 2);
  localparam [DRAIN_W-1:0] DRAIN_LIMIT = DRAIN_CYCLES[DRAIN_W-1:0];

  // WATCH STATES
  localparam [1:0] W_WAIT = 2'd0;
  localparam [1:0] W_INSIDE = 2'd1;
  localparam [1:0] W_GONE = 2'd2;

  logic [   CREDIT_W-1:0] credit_avail;
  logic                   seg_out;
  logic                   m_axis_tvalid;
  logic [     BEAT_W-1:0] m_axis_tdata;
  logic                   m_axis_tlast;

  // FIFO OCCUPANCY
  // The FIFO keeps no count of its own, so the harness follows push and pop.
  logic [OWED_W-1:0] fifo_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_reg <= {OWED_W{1'b0}};
    end else begin
      fifo_count_reg <= fifo_count_reg + OWED_W'(dut.push_reg) - OWED_W'(dut.u_fifo.head_pop);
    end
  end

  logic [     OWED_W-1:0] owed_reg;  // beats reserved and not yet written
  logic [     OWED_W-1:0] inside_reg;  // beats written and not yet left
  logic [     OWED_W-1:0] ahead_reg;  // beats to leave before the watched one
  logic [            1:0] watch_reg;

  wire                    watched_in = out_in_valid && watch_pick && (watch_reg == W_WAIT);
  wire  [     BEAT_W-1:0] out_in_data = watched_in ? watch_data : {out_in_payload[BEAT_W-1:1], 1'b0};

  bceq_out #(
      .LANES   (LANES),
      .CREDIT_W(CREDIT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_in_valid (out_in_valid),
      .out_in_data  (out_in_data),
      .out_in_last  (watched_in ? watch_last : out_in_last),
      .credit_avail (credit_avail),
      .credit_take  (credit_take),
      .credit_beats (credit_beats),
      .seg_out      (seg_out),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  wire leave = m_axis_tvalid && m_axis_tready;
  wire [OWED_W-1:0] take_beats = credit_take ? OWED_W'(credit_beats) : {OWED_W{1'b0}};

  // PRODUCER AND WATCH MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg   <= {OWED_W{1'b0}};
      inside_reg <= {OWED_W{1'b0}};
      ahead_reg  <= {OWED_W{1'b0}};
      watch_reg  <= W_WAIT;
    end else begin
      owed_reg   <= owed_reg + take_beats - OWED_W'(out_in_valid);
      inside_reg <= inside_reg + OWED_W'(out_in_valid) - OWED_W'(leave);
      if (watched_in) begin
        watch_reg <= W_INSIDE;
        ahead_reg <= inside_reg - OWED_W'(leave);
      end else if (watch_reg == W_INSIDE && leave) begin
        if (ahead_reg == {OWED_W{1'b0}}) begin
          watch_reg <= W_GONE;
        end else begin
          ahead_reg <= ahead_reg - 1'b1;
        end
      end
    end
  end

  // HISTORY
  logic past_valid_reg = 1'b0;
  logic past_seg_out_reg;  // a window end leaving, seen as seg_out a cycle later
  logic [BEAT_W-1:0] past_watch_data_reg;
  logic past_watch_last_reg;
  logic [DRAIN_W-1:0] drain_reg;  // cycles without a new beat and with the sink ready

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_watch_data_reg <= watch_data;
    past_watch_last_reg <= watch_last;
    past_seg_out_reg <= rst_n && leave && m_axis_tlast;
    if (!rst_n || out_in_valid || !m_axis_tready) begin
      drain_reg <= {DRAIN_W{1'b0}};
    end else if (drain_reg != {DRAIN_W{1'b1}}) begin
      drain_reg <= drain_reg + 1'b1;
    end
  end

`ifdef CHECK_WATCH
  // ORDER OF THE BEATS INSIDE
  // Every storage place of the FIFO and skid is given its place in the
  // leaving order, so that the induction sees where the watched beat is.
  localparam integer ENTRY_W = BEAT_W + 1;
  localparam integer ROWS = (FIFO_DEPTH < 4) ? 2 : (FIFO_DEPTH + 1) / 2;
  localparam integer SLOTS = 2 * ROWS;
  localparam integer HEAD_SLOTS = 6;
  localparam integer POS_W = OWED_W + 2;

  wire [POS_W-1:0] main_count = POS_W'(dut.u_skid.main_valid_reg) +
      POS_W'(dut.u_skid.skid_valid_reg);
  wire [POS_W-1:0] head_base = main_count;
  wire [POS_W-1:0] arrive_base = head_base + POS_W'(dut.u_fifo.head_count_reg);
  wire [POS_W-1:0] ram_base = arrive_base + POS_W'(dut.u_fifo.arrive_count_reg);
  wire [POS_W-1:0] unfetched = POS_W'(dut.u_fifo.unfetched_reg);
  wire [POS_W-1:0] write_slot = POS_W'({dut.u_fifo.write_row_reg, dut.u_fifo.write_odd_reg});
  wire [POS_W-1:0] fetch_slot = POS_W'({dut.u_fifo.fetch_row_reg, dut.u_fifo.fetch_odd_reg});
  wire [2*ENTRY_W-1:0] ram_rdata = dut.u_fifo.u_ram.g_flop.rdata_reg;
  wire watching = watch_reg == W_INSIDE;
  wire [POS_W-1:0] watch_pos = POS_W'(ahead_reg);
  wire [ENTRY_W-1:0] watch_entry = {watch_last, watch_data};

  function automatic [POS_W-1:0] wrap(input [POS_W-1:0] value, input integer size);
    wrap = (value >= POS_W'(size)) ? value - POS_W'(size) : value;
  endfunction

  // A place is right when it holds the watched beat exactly at the watched
  // position and an untagged beat elsewhere.
  function automatic place_ok(input valid, input [POS_W-1:0] pos, input [ENTRY_W-1:0] entry);
    if (!valid) place_ok = 1'b1;
    else if (watching && pos == watch_pos) place_ok = entry == watch_entry;
    else place_ok = !entry[0];
  endfunction

  logic               head_ok;
  logic               ram_ok;
  logic [POS_W-1:0]   offset;
  logic [ENTRY_W-1:0] row_entry;
  integer             place;

  always @(*) begin
    head_ok = 1'b1;
    for (place = 0; place < HEAD_SLOTS; place = place + 1) begin
      offset = wrap(POS_W'(place) + POS_W'(HEAD_SLOTS) - POS_W'(dut.u_fifo.head_rd_reg),
                    HEAD_SLOTS);
      head_ok = head_ok && place_ok(offset < POS_W'(dut.u_fifo.head_count_reg),
                                    head_base + offset, dut.u_fifo.head_data_reg[place]);
    end
    ram_ok = 1'b1;
    for (place = 0; place < SLOTS; place = place + 1) begin
      offset = wrap(POS_W'(place) + POS_W'(SLOTS) - fetch_slot, SLOTS);
      row_entry = (place % 2 == 1) ? dut.u_fifo.u_ram.g_flop.mem_reg[place/2][2*ENTRY_W-1:ENTRY_W] :
          dut.u_fifo.u_ram.g_flop.mem_reg[place/2][ENTRY_W-1:0];
      // The even entry of a row still being written waits in the half register
      if (!(dut.u_fifo.write_odd_reg && POS_W'(place) + 1'b1 == write_slot)) begin
        ram_ok = ram_ok && place_ok(offset < unfetched, ram_base + offset, row_entry);
      end
    end
  end

  wire [POS_W-1:0] half_offset = wrap(write_slot + POS_W'(SLOTS) - 1'b1 - fetch_slot, SLOTS);
  wire half_ok = place_ok(dut.u_fifo.write_odd_reg && half_offset < unfetched,
                          ram_base + half_offset, dut.u_fifo.half_reg);
  wire arrive_ok = (dut.u_fifo.arrive_count_reg == 2'd2) ?
      place_ok(1'b1, arrive_base, ram_rdata[ENTRY_W-1:0]) &&
      place_ok(1'b1, arrive_base + 1'b1, ram_rdata[2*ENTRY_W-1:ENTRY_W]) :
      place_ok(dut.u_fifo.arrive_count_reg == 2'd1, arrive_base, ram_rdata[2*ENTRY_W-1:ENTRY_W]);
  wire skid_ok = place_ok(dut.u_skid.main_valid_reg, POS_W'(0), dut.u_skid.main_data_reg) &&
      place_ok(dut.u_skid.skid_valid_reg, POS_W'(1), dut.u_skid.skid_data_reg);
  wire push_ok = place_ok(dut.push_reg, ram_base + unfetched, dut.push_entry_reg);
`endif

  // ENVIRONMENT
  always @(*) begin
    assume (rst_n == past_valid_reg);

    if (past_valid_reg) begin
      assume (watch_data == past_watch_data_reg);
      assume (watch_last == past_watch_last_reg);
    end
    assume (watch_data[0]);

    // Admissions charge one to FIFO_DEPTH beats, never more than the credits
    if (credit_take) begin
      assume (credit_beats != {`BCEQ_LEN_W{1'b0}});
      assume (OWED_W'(credit_beats) <= OWED_W'(credit_avail));
    end
    assume (OWED_W'(credit_beats) <= DEPTH_BEATS);

    // Beats only for reserved windows
    if (!rst_n || owed_reg == {OWED_W{1'b0}}) assume (!out_in_valid);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
`ifdef CHECK_CREDIT
      // Credits stay within the FIFO and the FIFO never overflows
      a_credit_bound : assert (credit_avail <= CREDIT_W'(FIFO_DEPTH));
      a_fifo_room : assert (!(dut.push_reg && fifo_count_reg == DEPTH_BEATS));
      if (credit_take) begin
        a_credit_charge : assert (CREDIT_W'(credit_beats) <= credit_avail);
      end

      // Every reserved beat is owed, on its way, in the FIFO or in the skid
      a_credit_sum :
      assert (OWED_W'(credit_avail) + owed_reg + OWED_W'(dut.push_reg) +
              fifo_count_reg + OWED_W'(dut.u_skid.main_valid_reg) +
              OWED_W'(dut.u_skid.skid_valid_reg) == DEPTH_BEATS);
      a_fifo_split :
      assert (fifo_count_reg == OWED_W'(dut.u_fifo.unfetched_reg) +
              OWED_W'(dut.u_fifo.arrive_count_reg) + OWED_W'(dut.u_fifo.head_count_reg));
      a_owed_bound : assert (owed_reg <= DEPTH_BEATS);
      a_skid_order : assert (dut.u_skid.main_valid_reg || !dut.u_skid.skid_valid_reg);
`endif

`ifdef CHECK_WATCH
      // Only the watched beat carries bit 0, and it leaves once, after exactly
      // the beats that were inside before it, with its data and TLAST
      if (leave) begin
        a_not_invented : assert (inside_reg != {OWED_W{1'b0}});
        a_watch_place :
        assert (m_axis_tdata[0] == (watch_reg == W_INSIDE && ahead_reg == {OWED_W{1'b0}}));
        if (watch_reg == W_INSIDE && ahead_reg == {OWED_W{1'b0}}) begin
          a_watch_data : assert (m_axis_tdata == watch_data);
          a_watch_last : assert (m_axis_tlast == watch_last);
        end
      end
      a_last_gated : assert (m_axis_tvalid || !m_axis_tlast);
      a_seg_out : assert (seg_out == past_seg_out_reg);

      // Induction invariants: the count of beats inside, the pointers, and
      // every place holding what its position says
      a_inside : assert (OWED_W'(ram_base + unfetched) + OWED_W'(dut.push_reg) == inside_reg);
      a_watch_inside : assert (!watching || ahead_reg < inside_reg);
      a_head_count : assert (dut.u_fifo.head_count_reg + dut.u_fifo.arrive_count_reg <= 6);
      a_head_ptr :
      assert (wrap(POS_W'(dut.u_fifo.head_wr_reg) + POS_W'(HEAD_SLOTS) -
                   POS_W'(dut.u_fifo.head_rd_reg), HEAD_SLOTS) ==
              wrap(POS_W'(dut.u_fifo.head_count_reg), HEAD_SLOTS));
      a_head_slots : assert (dut.u_fifo.head_rd_reg < 6 && dut.u_fifo.head_wr_reg < 6);
      a_arrive : assert (dut.u_fifo.arrive_count_reg != 2'd3 &&
                         (dut.u_fifo.arrive_count_reg == 2'd1) == (dut.u_fifo.arrive_odd_reg &&
                         dut.u_fifo.arrive_count_reg != 2'd0));
      a_write_ptr :
      assert (wrap(write_slot + POS_W'(SLOTS) - fetch_slot, SLOTS) == wrap(unfetched, SLOTS));
      a_count : assert (fifo_count_reg == OWED_W'(ram_base + unfetched - head_base));
      a_inside_bound : assert (inside_reg + owed_reg <= DEPTH_BEATS);
      a_inside_sum : assert (OWED_W'(credit_avail) + owed_reg + inside_reg == DEPTH_BEATS);
      a_head_places : assert (head_ok);
      a_ram_places : assert (ram_ok);
      a_half_place : assert (half_ok);
      a_arrive_places : assert (arrive_ok);
      a_skid_places : assert (skid_ok);
      a_push_place : assert (push_ok);
`endif

`ifdef CHECK_DRAIN
      // With the sink ready and no new beats, every beat inside has left
      a_drain_bound : assert (inside_reg <= DEPTH_BEATS);
      if (drain_reg >= DRAIN_LIMIT) begin
        a_drained : assert (inside_reg == {OWED_W{1'b0}} && !m_axis_tvalid);
      end
`endif
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_watch_late : cover (leave && m_axis_tdata[0] && m_axis_tlast && ahead_reg == 0 &&
                            watch_reg == W_INSIDE && fifo_count_reg > 2);
      c_full : cover (fifo_count_reg == OWED_W'(FIFO_DEPTH - 2) && credit_avail == 0);
      c_stall_full : cover (!m_axis_tready && m_axis_tvalid && credit_avail == 0 &&
                            owed_reg == 0);
    end
  end

endmodule
