`include "bceq_defines.vh"

module tb_dsp;

`ifndef TB_LANES
  `define TB_LANES 1
`endif
`ifndef TB_SEGMENTS
  `define TB_SEGMENTS 6
`endif

  localparam integer LANES = `TB_LANES;
  localparam integer SEGMENTS = `TB_SEGMENTS;
  localparam integer BEATS = `BCEQ_NFFT / (2 * LANES);
  localparam integer IN_BEAT_W = LANES * 4 * `BCEQ_IN_SAMPLE_W;
  localparam integer FFT_BEAT_W = LANES * 4 * 2 * `BCEQ_FFT_W;
  localparam integer SPEC_BEAT_W = LANES * 4 * 2 * `BCEQ_IFFT_W;
  localparam integer EQ_BEAT_W = LANES * 4 * 2 * `BCEQ_X_W;
  localparam integer DESC_W = `BCEQ_DESC_W;
  localparam integer NFFT = `BCEQ_NFFT;
  localparam integer ACK_LIMIT = 4;  // request to acknowledge, cycles

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  // CHAIN
  reg                        fft_in_valid = 1'b0;
  reg  [      IN_BEAT_W-1:0] fft_in_data = {IN_BEAT_W{1'b0}};
  reg                        fft_in_last = 1'b0;
  reg  [         DESC_W-1:0] fft_in_desc = {DESC_W{1'b0}};
  wire                       cd_in_valid;
  wire [     FFT_BEAT_W-1:0] cd_in_data;
  wire                       cd_in_first;
  wire                       cd_in_last;
  wire [         DESC_W-1:0] cd_in_desc;
  wire                       ifft_in_valid;
  wire [    SPEC_BEAT_W-1:0] ifft_in_data;
  wire                       ifft_in_last;
  wire [         DESC_W-1:0] ifft_in_desc;
  wire                       eq_in_valid;
  wire [      EQ_BEAT_W-1:0] eq_in_data;
  wire                       eq_in_first;
  wire                       eq_in_last;
  wire [         DESC_W-1:0] eq_in_desc;
  reg                        cd_tbl_req = 1'b0;
  reg                        cd_tbl_we = 1'b0;
  reg                        cd_tbl_bank = 1'b0;
  reg  [`BCEQ_LOG2_NFFT-1:0] cd_tbl_addr = '0;
  reg  [               31:0] cd_tbl_wdata = 32'd0;
  wire                       cd_tbl_ack;
  wire [               31:0] cd_tbl_rdata;

  bceq_fft #(
      .LANES(LANES)
  ) u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_data (fft_in_data),
      .fft_in_last (fft_in_last),
      .fft_in_desc (fft_in_desc),
      .cd_in_valid (cd_in_valid),
      .cd_in_data  (cd_in_data),
      .cd_in_first (cd_in_first),
      .cd_in_last  (cd_in_last),
      .cd_in_desc  (cd_in_desc)
  );

  bceq_cd #(
      .LANES(LANES)
  ) u_cd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cd_in_valid  (cd_in_valid),
      .cd_in_data   (cd_in_data),
      .cd_in_first  (cd_in_first),
      .cd_in_last   (cd_in_last),
      .cd_in_desc   (cd_in_desc),
      .ifft_in_valid(ifft_in_valid),
      .ifft_in_data (ifft_in_data),
      .ifft_in_last (ifft_in_last),
      .ifft_in_desc (ifft_in_desc),
      .cd_tbl_req   (cd_tbl_req),
      .cd_tbl_we    (cd_tbl_we),
      .cd_tbl_bank  (cd_tbl_bank),
      .cd_tbl_addr  (cd_tbl_addr),
      .cd_tbl_wdata (cd_tbl_wdata),
      .cd_tbl_ack   (cd_tbl_ack),
      .cd_tbl_rdata (cd_tbl_rdata)
  );

  bceq_ifft #(
      .LANES(LANES)
  ) u_ifft (
      .clk          (clk),
      .rst_n        (rst_n),
      .ifft_in_valid(ifft_in_valid),
      .ifft_in_data (ifft_in_data),
      .ifft_in_last (ifft_in_last),
      .ifft_in_desc (ifft_in_desc),
      .eq_in_valid  (eq_in_valid),
      .eq_in_data   (eq_in_data),
      .eq_in_first  (eq_in_first),
      .eq_in_last   (eq_in_last),
      .eq_in_desc   (eq_in_desc)
  );

  // STIMULUS FILES
  // Tables: bank 0, bank 1 as first loaded, bank 1 as rewritten under traffic
  reg     [IN_BEAT_W-1:0] stimulus            [0:SEGMENTS*BEATS-1];
  reg     [   DESC_W-1:0] descs               [      0:SEGMENTS-1];
  reg     [         31:0] tables              [        0:3*NFFT-1];
  integer                 gap_percent;
  integer                 segment_gap;
  integer                 rewrite_from;
  integer                 rewrite_until;
  integer                 reset_at;
  integer                 cycle = 0;
  integer                 errors = 0;
  integer                 out_file;
  integer                 last_file;
  integer                 segment;
  integer                 beat;
  integer                 idle;
  integer                 word;
  integer                 out_segments = 0;
  integer                 table_accesses = 0;
  reg                     rewrite_done = 1'b0;
  reg     [         31:0] read_word;

  always @(posedge clk) cycle <= cycle + 1;

  // TABLE PORT
  // The register unit holds a request until the acknowledge and drops it in
  // the cycle after, as done here.
  task automatic table_access(input reg write, input reg bank, input integer address,
                              input reg [31:0] data, output reg [31:0] result);
    integer waited;
    begin
      cd_tbl_req   <= 1'b1;
      cd_tbl_we    <= write;
      cd_tbl_bank  <= bank;
      cd_tbl_addr  <= address[`BCEQ_LOG2_NFFT-1:0];
      cd_tbl_wdata <= data;
      waited = 0;
      @(posedge clk);
      while (cd_tbl_ack !== 1'b1) begin
        @(posedge clk);
        waited = waited + 1;
        if (waited > 1000)
          $fatal(1, "table access to bank %0d word %0d never answered", bank, address);
      end
      if (waited > ACK_LIMIT) begin
        $error("table access answered after %0d cycles", waited);
        errors = errors + 1;
      end
      result = cd_tbl_rdata;
      cd_tbl_req <= 1'b0;
      cd_tbl_we  <= 1'b0;
      table_accesses = table_accesses + 1;
      @(posedge clk);
    end
  endtask

  task automatic load_bank(input reg bank, input integer offset);
    reg [31:0] unused;
    integer address;
    begin
      for (address = 0; address < NFFT; address = address + 1) begin
        table_access(1'b1, bank, address, tables[offset+address], unused);
      end
    end
  endtask

  task automatic check_bank(input reg bank, input integer offset, input integer step);
    reg [31:0] result;
    integer address;
    begin
      for (
          address = (step > 1) ? $urandom % step : 0; address < NFFT; address = address + step
      ) begin
        table_access(1'b0, bank, address, 32'd0, result);
        if (result !== tables[offset+address]) begin
          $error("bank %0d word %0d read %h, written %h", bank, address, result,
                 tables[offset+address]);
          errors = errors + 1;
        end
      end
    end
  endtask

  // TABLE REWRITE UNDER TRAFFIC
  // Bank 1 is rewritten while only bank 0 or bypassed segments are in the
  // chain. The stimulus keeps bank 1 out of the segments around the rewrite.
  initial begin
    if (!$value$plusargs("REWRITE_FROM=%d", rewrite_from)) rewrite_from = SEGMENTS;
    wait (rst_n === 1'b1);
    if (rewrite_from < SEGMENTS) begin
      wait (segment == rewrite_from);
      load_bank(1'b1, 2 * NFFT);
      check_bank(1'b1, 2 * NFFT, 7);
    end
    rewrite_done = 1'b1;
  end

  // SEGMENTS
  initial begin
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("SEGMENT_GAP=%d", segment_gap)) segment_gap = 0;
    if (!$value$plusargs("REWRITE_UNTIL=%d", rewrite_until)) rewrite_until = SEGMENTS;
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = -1;
    $readmemh("dsp_in.hex", stimulus);
    $readmemh("dsp_desc.hex", descs);
    $readmemh("dsp_table.hex", tables);
    out_file  = $fopen("dsp_out.txt", "w");
    last_file = $fopen("dsp_last.txt", "w");
    segment   = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_bank(1'b0, 0);
    load_bank(1'b1, NFFT);
    check_bank(1'b0, 0, 1);
    check_bank(1'b1, NFFT, 3);
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      if (segment == rewrite_until) wait (rewrite_done === 1'b1);
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        while (($urandom % 100) < gap_percent) begin
          fft_in_valid <= 1'b0;
          fft_in_desc  <= {DESC_W{1'bx}};
          @(posedge clk);
        end
        // a reset in the middle of a segment drops it with everything in flight
        if (segment == reset_at && beat == BEATS / 2) begin
          fft_in_valid <= 1'b0;
          rst_n <= 1'b0;
          $fdisplay(out_file, "reset");
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          break;
        end
        fft_in_valid <= 1'b1;
        fft_in_data  <= stimulus[segment*BEATS+beat];
        fft_in_last  <= (beat == BEATS - 1);
        fft_in_desc  <= descs[segment];
        // ABORTED is final on the last beat only
        if (beat != BEATS - 1) fft_in_desc[`BCEQ_D_ABORTED] <= $urandom % 2;
        @(posedge clk);
      end
      if (segment_gap > 0) begin
        idle = $urandom % (segment_gap + 1);
        repeat (idle) begin
          fft_in_valid <= 1'b0;
          fft_in_last  <= 1'b0;
          @(posedge clk);
        end
      end
    end
    fft_in_valid <= 1'b0;
    fft_in_last  <= 1'b0;
    // idle tail, long enough for the last segment to leave
    repeat (3 * BEATS + 1000) @(posedge clk);
    wait (rewrite_done === 1'b1);
    check_bank(1'b0, 0, 5);
    if (out_segments != SEGMENTS && reset_at < 0) begin
      $error("%0d of %0d segments reached the equalizer input", out_segments, SEGMENTS);
      errors = errors + 1;
    end
    $fclose(out_file);
    $fclose(last_file);
    if (errors == 0)
      $display(
          "dsp LANES=%0d: %0d segments, %0d table accesses recorded",
          LANES,
          SEGMENTS,
          table_accesses
      );
    else $fatal(1, "dsp: %0d errors", errors);
    $finish;
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && fft_in_valid && fft_in_last) begin
      $fdisplay(last_file, "%0d %0d", fft_in_desc[`BCEQ_D_SEQ], cycle);
    end
    if (rst_n && eq_in_valid) begin
      $fdisplay(out_file, "%0d %0d %0d %h %h", cycle, eq_in_first, eq_in_last, eq_in_desc,
                eq_in_data);
      if (eq_in_last) out_segments = out_segments + 1;
    end else if (rst_n && (eq_in_first || eq_in_last)) begin
      $error("span marker without eq_in_valid");
      errors = errors + 1;
    end
  end

endmodule
