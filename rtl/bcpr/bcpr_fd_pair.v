// Pairing of bins k and N - k for the MIMO lanes
`include "bcpr_defines.vh"

module bcpr_fd_pair #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // BIN STREAM
    input  wire                           bin_valid,
    input  wire [LANES*2*`BCPR_FFT_W-1:0] bin_data0,
    input  wire [LANES*2*`BCPR_FFT_W-1:0] bin_data1,
    input  wire                           bin_first,
    input  wire                           bin_last,
    input  wire [                   10:0] bin_first_sample,
    output wire                           in_seg,

    // PAIRS TO THE MIMO LANES
    output wire                                            pair_valid,
    output wire [           ((LANES == 4) ? 2 : 1)*10-1:0] pair_k,
    output wire [           ((LANES == 4) ? 2 : 1)*11-1:0] pair_index,
    output wire [((LANES == 4) ? 2 : 1)*4*`BCPR_FFT_W-1:0] pair_zk,
    output wire [((LANES == 4) ? 2 : 1)*4*`BCPR_FFT_W-1:0] pair_zn,
    output wire                                            pair_seg,
    output wire                                            pair_last,
    output wire                                            pair_half
);

  localparam integer PAIRS = (LANES == 4) ? 2 : 1;
  localparam integer COMPLEX_W = 2 * `BCPR_FFT_W;
  localparam integer BIN_W = 2 * COMPLEX_W;  // Z1 over Z0
  localparam integer BEAT_W = LANES * BIN_W;
  localparam integer KEY_W = `BCPR_LOG2_NFFT - $clog2(LANES);
  localparam integer HOLD_ADDR_W = KEY_W - 2;
  localparam integer HOLD_DEPTH = 1 << HOLD_ADDR_W;
  localparam integer QUEUE_DEPTH = (LANES == 4) ? 72 : 264;
  localparam [KEY_W-1:0] HALF_KEY = {1'b1, {(KEY_W - 1) {1'b0}}};
  localparam integer INDEX_W = 11;  // linear phase table index, modulo 2,048
  localparam integer WRAP_W = INDEX_W - KEY_W;

  // ITEM FIELDS
  // A LANES 1 item carries the C row of its lower key only, which is below
  // 1,024, and neither the upper key nor the self flag.
  localparam integer ROW_KEY_W = (LANES == 4) ? KEY_W : KEY_W - 1;
  localparam integer ITEM_LO = 0;  // beat whose key is below one half
  localparam integer ITEM_HI = BEAT_W;
  localparam integer ITEM_KEY_LO = 2 * BEAT_W;
  localparam integer ITEM_KEY_HI = ITEM_KEY_LO + ROW_KEY_W;  // LANES 4 only
  localparam integer ITEM_SELF = ITEM_KEY_HI + KEY_W;  // LANES 4 only
  localparam integer ITEM_INDEX = (LANES == 4) ? ITEM_SELF + 1 : ITEM_KEY_HI;
  localparam integer ITEM_WRAP = ITEM_INDEX + INDEX_W;  // LANES 4 only
  localparam integer ITEM_LAST = (LANES == 4) ? ITEM_WRAP + WRAP_W : ITEM_WRAP;
  localparam integer ITEM_SEG = ITEM_LAST + 1;
  localparam integer ITEM_W = ITEM_SEG + 1;

  function [KEY_W-1:0] reverse_key;
    input [KEY_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < KEY_W; bit_index = bit_index + 1) begin
        reverse_key[bit_index] = value[KEY_W-1-bit_index];
      end
    end
  endfunction

  // INPUT REGISTER AND BEAT COUNT
  reg  [ KEY_W-1:0] beat_count_reg;
  reg               in_seg_reg;
  reg               in_valid_reg;
  reg               in_last_reg;
  reg  [ KEY_W-1:0] in_beat_reg;
  reg               in_beat_seg_reg;
  reg  [BEAT_W-1:0] in_data_reg;

  wire [ KEY_W-1:0] beat_index = bin_first ? {KEY_W{1'b0}} : beat_count_reg;
  wire [BEAT_W-1:0] beat_packed;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack
      assign beat_packed[lane*BIN_W+:BIN_W] = {
        bin_data1[lane*COMPLEX_W+:COMPLEX_W], bin_data0[lane*COMPLEX_W+:COMPLEX_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= {KEY_W{1'b0}};
      in_seg_reg     <= 1'b0;
      in_valid_reg   <= 1'b0;
    end else begin
      in_valid_reg <= bin_valid;
      if (bin_valid) begin
        beat_count_reg <= beat_index + 1'b1;
        if (bin_last) begin
          in_seg_reg <= !in_seg_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    in_last_reg <= bin_last;
    in_beat_reg <= beat_index;
    in_beat_seg_reg <= in_seg_reg;
    in_data_reg <= beat_packed;
  end

  assign in_seg = in_seg_reg;

  // LINEAR PHASE INDEX
  // The index of a beat is its key times the segment's first sample m,
  // modulo 2,048. The keys arrive in bit-reversed order, and a count step
  // that clears t trailing ones adds 3 * 2^(KEY_W-1-t) - 2^KEY_W to the key,
  // so the index steps by 3m shifted left by KEY_W - 1 - t, less the wrap
  // m 2^KEY_W. The first beat of a segment has key 0.
  reg  [INDEX_W-1:0] sample_triple_reg;  // 3m of the arriving segment
  reg  [INDEX_W-1:0] next_index_reg;  // index of the next beat
  reg  [INDEX_W-1:0] index_step;
  reg  [INDEX_W-1:0] key_wrap_reg;
  reg  [INDEX_W-1:0] key_index_reg;
  wire [INDEX_W-1:0] in_wrap;

  wire [  KEY_W-1:0] beat_step = ~in_beat_reg & (in_beat_reg + 1'b1);  // lowest clear bit
  wire [INDEX_W-1:0] in_index = (in_beat_reg == {KEY_W{1'b0}}) ? {INDEX_W{1'b0}} : next_index_reg;

  always @(posedge clk) begin
    if (bin_valid && bin_first) begin
      sample_triple_reg <= bin_first_sample + {bin_first_sample[INDEX_W-2:0], 1'b0};
    end
  end

  // The wrap is zero at LANES 1.
  generate
    if (KEY_W < INDEX_W) begin : g_wrap
      reg [WRAP_W-1:0] wrap_reg;

      always @(posedge clk) begin
        if (bin_valid && bin_first) begin
          wrap_reg <= bin_first_sample[WRAP_W-1:0];
        end
      end

      assign in_wrap = {wrap_reg, {KEY_W{1'b0}}};
    end else begin : g_no_wrap
      assign in_wrap = {INDEX_W{1'b0}};
    end
  endgenerate

  integer step_bit;
  always @(*) begin
    index_step = {INDEX_W{1'b0}};
    for (step_bit = 0; step_bit < KEY_W; step_bit = step_bit + 1) begin
      if (beat_step[step_bit]) begin
        index_step = index_step | (sample_triple_reg << (KEY_W - 1 - step_bit));
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      next_index_reg <= in_index + index_step - in_wrap;
    end
  end

  always @(posedge clk) begin
    key_wrap_reg  <= in_wrap;
    key_index_reg <= in_index;
  end

  // PARTNER KEY
  // At LANES 1 bins 0 and 1,024 are paired, because they share C row 0.
  reg               key_valid_reg;
  reg               key_last_reg;
  reg               key_seg_reg;
  reg  [ KEY_W-1:0] key_beat_reg;
  reg  [ KEY_W-1:0] key_reg;
  reg  [ KEY_W-1:0] key_partner_reg;
  reg  [BEAT_W-1:0] key_data_reg;

  wire [ KEY_W-1:0] key = reverse_key(in_beat_reg);
  wire              key_shared_row = (LANES == 1) && (key[KEY_W-2:0] == {(KEY_W - 1) {1'b0}});
  wire [ KEY_W-1:0] key_partner = key_shared_row ? (key ^ HALF_KEY) : (~key + 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      key_valid_reg <= 1'b0;
    end else begin
      key_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    key_last_reg    <= in_last_reg;
    key_seg_reg     <= in_beat_seg_reg;
    key_beat_reg    <= in_beat_reg;
    key_reg         <= key;
    key_partner_reg <= key_partner;
    key_data_reg    <= in_data_reg;
  end

  // ARRIVAL ORDER AND HOLD ADDRESS
  // Both halves of a segment close their own pairs, so the key's low bit is
  // dropped from the hold address.
  reg hold_valid_reg;
  reg hold_first_reg;
  reg hold_self_reg;
  reg hold_last_reg;
  reg hold_seg_reg;
  reg [ROW_KEY_W-1:0] hold_key_lo_reg;
  reg [INDEX_W-1:0] hold_index_lo_reg;
  reg hold_current_lo_reg;
  reg [HOLD_ADDR_W-1:0] hold_addr_reg;
  reg [BEAT_W-1:0] hold_data_reg;

  wire [KEY_W-1:0] partner_beat = reverse_key(key_partner_reg);
  wire current_lo = !key_reg[KEY_W-1];
  wire [  ROW_KEY_W-1:0] key_lo = current_lo ? key_reg[ROW_KEY_W-1:0] :
      key_partner_reg[ROW_KEY_W-1:0];

  // The partner of key j is 2^KEY_W - j, whose index is m 2^KEY_W less that
  // of j. A LANES 1 key of 1,024 pairs with key 0 instead.
  wire key_row_shared = (LANES == 1) && (key_reg[KEY_W-2:0] == {(KEY_W - 1) {1'b0}});
  wire [    INDEX_W-1:0] index_lo = current_lo ? key_index_reg :
      key_row_shared ? {INDEX_W{1'b0}} : key_wrap_reg - key_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= key_valid_reg;
    end
  end

  always @(posedge clk) begin
    hold_first_reg      <= key_beat_reg < partner_beat;
    hold_self_reg       <= key_beat_reg == partner_beat;
    hold_last_reg       <= key_last_reg;
    hold_seg_reg        <= key_seg_reg;
    hold_key_lo_reg     <= key_lo;
    hold_index_lo_reg   <= index_lo;
    hold_current_lo_reg <= current_lo;
    hold_addr_reg       <= key_lo[KEY_W-2:1];
    hold_data_reg       <= key_data_reg;
  end

  // HOLD RAM
  // A beat is either the first of its pair, written here, or the second,
  // which reads its partner back, so one port carries every access.
  wire [BEAT_W-1:0] held_beat;

  bcpr_ram_sp #(
      .WIDTH(BEAT_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk  (clk),
      .en   (hold_valid_reg && !hold_self_reg),
      .we   (hold_first_reg),
      .addr (hold_addr_reg),
      .wdata(hold_data_reg),
      .rdata(held_beat)
  );

  // ITEM ASSEMBLY
  reg                 match_valid_reg;
  reg                 match_self_reg;
  reg                 match_last_reg;
  reg                 match_seg_reg;
  reg                 match_current_lo_reg;
  reg [ROW_KEY_W-1:0] match_key_lo_reg;
  reg [  INDEX_W-1:0] match_index_lo_reg;
  reg [   BEAT_W-1:0] match_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      match_valid_reg <= 1'b0;
    end else begin
      match_valid_reg <= hold_valid_reg && !hold_first_reg;
    end
  end

  always @(posedge clk) begin
    match_self_reg       <= hold_self_reg;
    match_last_reg       <= hold_last_reg;
    match_seg_reg        <= hold_seg_reg;
    match_current_lo_reg <= hold_current_lo_reg;
    match_key_lo_reg     <= hold_key_lo_reg;
    match_index_lo_reg   <= hold_index_lo_reg;
    match_data_reg       <= hold_data_reg;
  end

  reg push_reg;
  reg [ITEM_W-1:0] push_item_reg;

  wire [BEAT_W-1:0] partner_data = match_self_reg ? match_data_reg : held_beat;
  wire [BEAT_W-1:0] item_beat_hi = match_current_lo_reg ? partner_data : match_data_reg;
  wire [BEAT_W-1:0] item_beat_lo = match_current_lo_reg ? match_data_reg : partner_data;
  wire [ITEM_W-1:0] item;

  generate
    if (LANES == 4) begin : g_item4
      wire [ KEY_W-1:0] key_hi = current_lo ? key_partner_reg : key_reg;
      reg  [ KEY_W-1:0] hold_key_hi_reg;
      reg  [ KEY_W-1:0] match_key_hi_reg;
      reg  [WRAP_W-1:0] hold_wrap_reg;
      reg  [WRAP_W-1:0] match_wrap_reg;

      always @(posedge clk) begin
        hold_key_hi_reg  <= key_hi;
        match_key_hi_reg <= hold_key_hi_reg;
        hold_wrap_reg    <= key_wrap_reg[INDEX_W-1:KEY_W];
        match_wrap_reg   <= hold_wrap_reg;
      end

      assign item = {
        match_seg_reg,
        match_last_reg,
        match_wrap_reg,
        match_index_lo_reg,
        match_self_reg,
        match_key_hi_reg,
        match_key_lo_reg,
        item_beat_hi,
        item_beat_lo
      };
    end else begin : g_item1
      assign item = {
        match_seg_reg,
        match_last_reg,
        match_index_lo_reg,
        match_key_lo_reg,
        item_beat_hi,
        item_beat_lo
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= match_valid_reg;
    end
  end

  always @(posedge clk) begin
    push_item_reg <= item;
  end

  // PAIR QUEUE
  wire              queue_valid;
  wire [ITEM_W-1:0] queue_item;
  wire              queue_pop;

  bcpr_fifo_pr #(
      .WIDTH(ITEM_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_reg),
      .push_data(push_item_reg),
      .pop      (queue_pop),
      .out_valid(queue_valid),
      .out_data (queue_item)
  );

  // DISPATCH
  wire [       BEAT_W-1:0] beat_lo = queue_item[ITEM_LO+:BEAT_W];
  wire [       BEAT_W-1:0] beat_hi = queue_item[ITEM_HI+:BEAT_W];
  wire [    ROW_KEY_W-1:0] key_item_lo = queue_item[ITEM_KEY_LO+:ROW_KEY_W];
  wire [      INDEX_W-1:0] index_item_lo = queue_item[ITEM_INDEX+:INDEX_W];
  wire                     item_last = queue_item[ITEM_LAST];
  wire                     item_seg = queue_item[ITEM_SEG];

  // A LANES 4 item takes two cycles unless its beat is its own partner. A
  // LANES 1 item is issued twice, for outputs 0 and 1, then 2 and 3.
  reg                      phase_reg;  // second issue of the item
  wire                     item_done;

  reg  [     PAIRS*10-1:0] issue_k;
  reg  [PAIRS*INDEX_W-1:0] issue_index;
  reg  [  PAIRS*BIN_W-1:0] issue_zk;
  reg  [  PAIRS*BIN_W-1:0] issue_zn;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else if (queue_valid) begin
      phase_reg <= !item_done;
    end
  end

  generate
    if (LANES == 4) begin : g_issue4
      // Lanes of a beat with key j hold bins j, j + 1,024, j + 512 and
      // j + 1,536. Lane 0 of the MIMO always writes spectrum bank 0 and lane
      // 1 bank 2, and every cycle reads two different C quarters.
      wire [KEY_W-1:0] key_item_hi = queue_item[ITEM_KEY_HI+:KEY_W];
      wire item_self = queue_item[ITEM_SELF];
      wire zero_key = (key_item_lo == {KEY_W{1'b0}});
      wire [BIN_W-1:0] lo_lane0 = beat_lo[0*BIN_W+:BIN_W];
      wire [BIN_W-1:0] lo_lane1 = beat_lo[1*BIN_W+:BIN_W];
      wire [BIN_W-1:0] lo_lane2 = beat_lo[2*BIN_W+:BIN_W];
      wire [BIN_W-1:0] lo_lane3 = beat_lo[3*BIN_W+:BIN_W];
      wire [BIN_W-1:0] hi_lane0 = beat_hi[0*BIN_W+:BIN_W];
      wire [BIN_W-1:0] hi_lane1 = beat_hi[1*BIN_W+:BIN_W];
      wire [BIN_W-1:0] hi_lane2 = beat_hi[2*BIN_W+:BIN_W];
      wire [BIN_W-1:0] hi_lane3 = beat_hi[3*BIN_W+:BIN_W];

      // Lane 1 bins are 2^KEY_W above their keys.
      wire [INDEX_W-1:0] wrap_item = {queue_item[ITEM_WRAP+:WRAP_W], {KEY_W{1'b0}}};
      wire [INDEX_W-1:0] index_item_hi = zero_key ? {INDEX_W{1'b0}} : wrap_item - index_item_lo;

      always @(*) begin
        if (!phase_reg) begin
          issue_k     = {1'b1, key_item_hi, 1'b0, key_item_lo};
          issue_index = {wrap_item + index_item_hi, index_item_lo};
          issue_zk    = {hi_lane2, lo_lane0};
          issue_zn    = zero_key ? {lo_lane3, lo_lane1} : {lo_lane1, hi_lane3};
        end else begin
          issue_k     = {1'b1, key_item_lo, 1'b0, key_item_hi};
          issue_index = {wrap_item + index_item_lo, index_item_hi};
          issue_zk    = {lo_lane2, hi_lane0};
          issue_zn    = {hi_lane1, lo_lane3};
        end
      end

      assign item_done = item_self || phase_reg;
    end else begin : g_issue1
      always @(*) begin
        issue_k     = key_item_lo;
        issue_index = index_item_lo;
        issue_zk    = beat_lo;
        issue_zn    = beat_hi;
      end

      assign item_done = phase_reg;
    end
  endgenerate

  assign queue_pop = queue_valid && item_done;

  // PAIR OUTPUT
  reg                         pair_valid_reg;
  reg [         PAIRS*10-1:0] pair_k_reg;
  reg [    PAIRS*INDEX_W-1:0] pair_index_reg;
  reg [PAIRS*2*COMPLEX_W-1:0] pair_zk_reg;
  reg [PAIRS*2*COMPLEX_W-1:0] pair_zn_reg;
  reg                         pair_seg_reg;
  reg                         pair_last_reg;
  reg                         pair_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= queue_valid;
    end
  end

  always @(posedge clk) begin
    pair_k_reg    <= issue_k;
    pair_index_reg <= issue_index;
    pair_zk_reg   <= issue_zk;
    pair_zn_reg   <= issue_zn;
    pair_seg_reg  <= item_seg;
    pair_last_reg <= item_last && item_done;
    pair_half_reg <= (LANES == 1) && phase_reg;
  end

  assign pair_valid = pair_valid_reg;
  assign pair_k     = pair_k_reg;
  assign pair_index = pair_index_reg;
  assign pair_zk    = pair_zk_reg;
  assign pair_zn    = pair_zn_reg;
  assign pair_seg   = pair_seg_reg;
  assign pair_last  = pair_last_reg;
  assign pair_half  = pair_half_reg;

endmodule
