`timescale 1ns / 1ps
`include "bceq_defines.vh"

module bceq_tb_axis_source #(
    parameter integer LANES = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  longint                                cycle,
    output logic                                  tvalid,
    input  logic                                  tready,
    output logic   [LANES*4*`BCEQ_IN_SAMPLE_W-1:0] tdata,
    output logic   [            `BCEQ_TUSER_W-1:0] tuser
);

  localparam integer BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam integer SEG_BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer MAX_SEGMENTS = 1024;

  // QUEUED ITEMS
  typedef struct packed {
    bit orphan;
    int idx;
    int beats;
  } item_t;

  logic [BEAT_W-1:0] beats[$];
  item_t items[$];
  // Defaults are given here, not in an initial block, so that the settings
  // the testbench makes at time zero cannot be overwritten.
  int gap_pct = 0;
  int unsigned random_state = 32'h2545_f491;

  // CURRENT BEAT
  bit beat_pending;
  int beat_count;
  bit flush_request;
  longint last_accept_cycle;

  // PER-SEGMENT RECORDS
  int sent_beats[MAX_SEGMENTS];
  int segment_beats[MAX_SEGMENTS];
  longint sos_accept_cycle[MAX_SEGMENTS];
  longint last_beat_cycle[MAX_SEGMENTS];
  bit contiguous[MAX_SEGMENTS];
  bit dropped[MAX_SEGMENTS];
  int last_sos_idx;
  int accepted_beats;
  int orphan_beats;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    clear();
  end

  task automatic clear();
    items.delete();
    beat_pending = 1'b0;
    beat_count = 0;
    flush_request = 1'b0;
    last_accept_cycle = -10;
    accepted_beats = 0;
    orphan_beats = 0;
    last_sos_idx = -1;
    for (int i = 0; i < MAX_SEGMENTS; i++) begin
      sent_beats[i] = 0;
      segment_beats[i] = 0;
      sos_accept_cycle[i] = -1;
      last_beat_cycle[i] = -1;
      contiguous[i] = 1'b0;
      dropped[i] = 1'b0;
    end
  endtask

  // Own generator, so that gaps follow the seed alone and not the simulator
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void seed(input int unsigned value);
    random_state = (value * 32'h9e37_79b9) ^ 32'h2545_f491;
    if (random_state == 0) random_state = 1;
  endfunction

  // CASE INPUT
  task automatic load(input string path);
    int fd;
    string line;
    logic [BEAT_W-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h", word) == 1) beats.push_back(word);
    end
    $fclose(fd);
  endtask

  // SCENARIO ENTRY POINTS
  task automatic push_segment(input int idx, input int count);
    item_t item;
    if (idx < 0 || idx >= MAX_SEGMENTS) $fatal(1, "segment index %0d out of range", idx);
    if (count <= 0 || count > SEG_BEATS) $fatal(1, "segment %0d: %0d beats", idx, count);
    if ((idx + 1) * SEG_BEATS > beats.size())
      $fatal(1, "segment %0d is past the end of input.hex (%0d beats)", idx, beats.size());
    item.orphan = 1'b0;
    item.idx = idx;
    item.beats = count;
    segment_beats[idx] = count;
    sent_beats[idx] = 0;
    sos_accept_cycle[idx] = -1;
    last_beat_cycle[idx] = -1;
    dropped[idx] = 1'b0;
    items.push_back(item);
  endtask

  task automatic push_orphan(input int count);
    item_t item;
    item = '0;
    item.orphan = 1'b1;
    item.idx = -1;
    item.beats = count;
    if (count > 0) items.push_back(item);
  endtask

  task automatic flush();
    flush_request = 1'b1;
  endtask

  function automatic bit busy();
    return (items.size() != 0) || tvalid;
  endfunction

  // The first beat of the item at the head, start beat or orphan, is on the bus
  function automatic bit offering_first();
    return tvalid && beat_pending && items.size() != 0 && beat_count == 0;
  endfunction

  function automatic bit offering_start(input int idx);
    return offering_first() && !items[0].orphan && items[0].idx == idx;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int w = 0; w < BEAT_W / 32; w++) beat[32*w+:32] = next_random();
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
        sent_beats[item.idx]++;
        if (beat_count == 0) begin
          sos_accept_cycle[item.idx] = cycle;
          last_sos_idx = item.idx;
        end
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
      if (items.size() != 0 && (next_random() % 100) >= gap_pct) begin
        item_t item;
        item = items[0];
        if (item.orphan) begin
          tdata <= random_beat();
          tuser <= 1'b0;
        end else begin
          tdata <= beats[item.idx*SEG_BEATS+beat_count];
          tuser <= (beat_count == 0);
          if (beat_count == 0) contiguous[item.idx] = (cycle == last_accept_cycle + 1);
        end
        tvalid <= 1'b1;
        beat_pending = 1'b1;
      end else begin
        tvalid <= 1'b0;
        tdata  <= random_beat();
        tuser  <= 1'(next_random());
      end
    end
  end

endmodule
