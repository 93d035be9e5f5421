// AXI4-Stream source that packs case symbols into input beats with random gaps
`timescale 1ns / 1ps
`include "bcpr_defines.vh"

module bcpr_tb_axis_source #(
    parameter integer LANES = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  longint                                 cycle,
    output logic                                   tvalid,
    input  logic                                   tready,
    output logic   [LANES*8*`BCPR_IN_SAMPLE_W-1:0] tdata,
    output logic   [            `BCPR_TUSER_W-1:0] tuser
);

  localparam integer SYMBOL_W = 8 * `BCPR_IN_SAMPLE_W;
  localparam integer MAX_SEGMENTS = 4096;

  // QUEUED ITEMS
  typedef struct packed {
    bit orphan;
    int idx;
    int pindex;
    int phase;
    int beats;
    int first_line;
  } item_t;

  logic [SYMBOL_W-1:0] symbols[$];
  item_t items[$];
  int next_line;
  int gap_pct;

  // CURRENT BEAT
  bit beat_pending;
  int beat_count;
  bit flush_request;
  longint last_accept_cycle;

  // PER-SEGMENT RECORDS, INDEXED BY SEGMENT IDX
  int sent_symbols[MAX_SEGMENTS];
  int segment_symbols[MAX_SEGMENTS];
  longint sos_accept_cycle[MAX_SEGMENTS];
  longint last_beat_cycle[MAX_SEGMENTS];
  bit contiguous[MAX_SEGMENTS];
  bit dropped[MAX_SEGMENTS];
  int accepted_beats;
  int orphan_beats;

  initial begin
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    beat_pending = 1'b0;
    beat_count = 0;
    next_line = 0;
    flush_request = 1'b0;
    last_accept_cycle = -10;
    accepted_beats = 0;
    orphan_beats = 0;
    for (int i = 0; i < MAX_SEGMENTS; i++) begin
      sent_symbols[i] = 0;
      segment_symbols[i] = 0;
      sos_accept_cycle[i] = -1;
      last_beat_cycle[i] = -1;
      contiguous[i] = 1'b0;
      dropped[i] = 1'b0;
    end
  end

  // CASE INPUT
  task automatic load(input string path);
    int fd;
    int code;
    string line;
    logic [SYMBOL_W-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      code = $sscanf(line, "%h", word);
      if (code == 1) symbols.push_back(word);
    end
    $fclose(fd);
  endtask

  // SCENARIO ENTRY POINTS
  task automatic push_segment(input int idx, input int pindex, input int phase, input int nsym);
    item_t item;
    if (idx < 0 || idx >= MAX_SEGMENTS) $fatal(1, "segment index %0d out of range", idx);
    if (nsym % LANES != 0 || nsym <= 0 || nsym > `BCPR_NFFT)
      $fatal(1, "segment %0d: %0d symbols do not fill whole beats", idx, nsym);
    if (next_line + nsym > symbols.size())
      $fatal(
          1,
          "segment %0d needs lines %0d to %0d of input.hex, which has %0d",
          idx,
          next_line,
          next_line + nsym - 1,
          symbols.size()
      );
    item.orphan = 1'b0;
    item.idx = idx;
    item.pindex = pindex;
    item.phase = phase;
    item.beats = nsym / LANES;
    item.first_line = next_line;
    next_line += nsym;
    segment_symbols[idx] = nsym;
    sent_symbols[idx] = 0;
    items.push_back(item);
  endtask

  task automatic push_orphan(input int nbeats);
    item_t item;
    item = '0;
    item.orphan = 1'b1;
    item.idx = -1;
    item.beats = nbeats;
    if (nbeats > 0) items.push_back(item);
  endtask

  task automatic flush();
    flush_request = 1'b1;
  endtask

  function automatic bit busy();
    return (items.size() != 0) || tvalid;
  endfunction

  // The start beat of segment idx is on the bus
  function automatic bit offering_start(input int idx);
    return tvalid && beat_pending && items.size() != 0 && !items[0].orphan && items[0].idx == idx &&
        beat_count == 0;
  endfunction

  function automatic logic [LANES*8*`BCPR_IN_SAMPLE_W-1:0] random_beat();
    logic [LANES*8*`BCPR_IN_SAMPLE_W-1:0] beat;
    for (int w = 0; w < (LANES * 8 * `BCPR_IN_SAMPLE_W + 31) / 32; w++) begin
      for (int b = 0; b < 32; b++) begin
        if (32 * w + b < LANES * 8 * `BCPR_IN_SAMPLE_W) beat[32*w+b] = 1'($urandom);
      end
    end
    return beat;
  endfunction

  // HANDSHAKE
  always @(posedge clk) begin
    if (rst_n && tvalid && tready && beat_pending && items.size() != 0) begin
      item_t item;
      item = items[0];
      beat_pending = 1'b0;
      accepted_beats++;
      last_accept_cycle = cycle;
      if (item.orphan) begin
        orphan_beats++;
      end else begin
        sent_symbols[item.idx] += LANES;
        if (beat_count == 0) sos_accept_cycle[item.idx] = cycle;
        if (beat_count == item.beats - 1) last_beat_cycle[item.idx] = cycle;
      end
      beat_count++;
      if (beat_count == item.beats) begin
        void'(items.pop_front());
        beat_count = 0;
      end
    end
  end

  // BEAT DRIVER
  always @(negedge clk) begin
    if (flush_request) begin
      for (int i = 0; i < items.size(); i++) begin
        if (!items[i].orphan) dropped[items[i].idx] = 1'b1;
      end
      items.delete();
      beat_count = 0;
      beat_pending = 1'b0;
      flush_request = 1'b0;
    end

    if (!rst_n) begin
      tvalid <= 1'b0;
      beat_pending = 1'b0;
    end else if (!beat_pending) begin
      if (items.size() != 0 && $urandom_range(99) >= gap_pct) begin
        item_t item;
        logic [LANES*8*`BCPR_IN_SAMPLE_W-1:0] beat;
        logic [`BCPR_TUSER_W-1:0] user;
        item = items[0];
        user = `BCPR_TUSER_W'($urandom);
        user[`BCPR_TU_SOS] = 1'b0;
        if (item.orphan) begin
          beat = random_beat();
        end else begin
          for (int lane = 0; lane < LANES; lane++) begin
            beat[lane*SYMBOL_W+:SYMBOL_W] = symbols[item.first_line+beat_count*LANES+lane];
          end
          if (beat_count == 0) begin
            user[`BCPR_TU_SOS] = 1'b1;
            user[`BCPR_TU_PINDEX] = 8'(item.pindex);
            user[`BCPR_TU_PHASE] = 5'(item.phase);
            contiguous[item.idx] = (cycle == last_accept_cycle + 1);
          end
        end
        tvalid <= 1'b1;
        tdata  <= beat;
        tuser  <= user;
        beat_pending = 1'b1;
      end else begin
        tvalid <= 1'b0;
        tdata  <= random_beat();
        tuser  <= `BCPR_TUSER_W'($urandom);
      end
    end
  end

endmodule
