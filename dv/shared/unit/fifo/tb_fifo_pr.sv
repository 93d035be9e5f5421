// Unit test of bcpr_fifo_pr against a queue model

module tb_fifo_pr;

`ifndef TB_WIDTH
  `define TB_WIDTH 24
`endif
`ifndef TB_DEPTH
  `define TB_DEPTH 40
`endif

  localparam integer WIDTH = `TB_WIDTH;
  localparam integer DEPTH = `TB_DEPTH;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               push = 1'b0;
  logic [  WIDTH-1:0] push_data = '0;
  logic               pop = 1'b0;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;

  always #5 clk = ~clk;

  bcpr_fifo_pr #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  // SCOREBOARD
  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int pops = 0;
  int pushes = 0;
  int cycle = 0;

  // Push and pop chances in percent, set per phase
  int push_pct;
  int pop_pct;
  bit keep_level;  // pop only while the model holds this many or more
  int level;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (pop) begin
        if (model.size() == 0) begin
          $error("pop with empty model");
          errors++;
        end else begin
          if (out_data !== model[0]) begin
            $error("cycle %0d: head %h, expected %h", cycle, out_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
          pops++;
        end
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      push <= (model.size() != DEPTH) && ($urandom_range(99) < push_pct);
      push_data <= $urandom();
      pop <= out_valid && ($urandom_range(99) < pop_pct) && (!keep_level || model.size() >= level);
    end else begin
      push <= 1'b0;
      pop  <= 1'b0;
    end
  end

  task automatic run_phase(input int cycles, input int push_chance, input int pop_chance);
    push_pct = push_chance;
    pop_pct  = pop_chance;
    repeat (cycles) @(posedge clk);
  endtask

  // THROUGHPUT
  // With entries waiting behind the head, a pop every cycle must find the
  // head valid every cycle.
  task automatic check_streaming(input int cycles);
    int stalls;
    stalls   = 0;
    push_pct = 100;
    pop_pct  = 100;
    repeat (cycles) begin
      @(negedge clk);
      if (model.size() > 8 && !out_valid) stalls++;
    end
    if (stalls != 0) begin
      $error("%0d cycles without a head while streaming", stalls);
      errors++;
    end
  endtask

  // LATENCY FROM EMPTY
  task automatic check_latency(input int trials);
    int wait_cycles;
    push_pct = 0;
    pop_pct  = 100;
    repeat (trials) begin
      while (model.size() != 0 || model.size() != 0) @(posedge clk);
      repeat ($urandom_range(3)) @(posedge clk);
      push_pct = 100;
      @(posedge clk);
      #1 push_pct = 0;
      if (!push) begin
        $error("latency probe did not push");
        errors++;
      end
      wait_cycles = 0;
      while (!out_valid) begin
        @(posedge clk);
        #1 wait_cycles++;
      end
      if (wait_cycles > 3) begin
        $error("head after %0d cycles from an empty FIFO", wait_cycles);
        errors++;
      end
    end
  endtask

  int pops_at_start;
  int seen_pops;

  initial begin
    push_pct = 0;
    pop_pct = 0;
    keep_level = 0;
    level = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;

    run_phase(2000, 50, 50);
    run_phase(2000, 80, 30);
    run_phase(1000, 30, 80);
    run_phase(2000, 95, 95);

    // fill to full, hold, then drain
    run_phase(DEPTH * 4, 100, 0);
    if (model.size() != DEPTH) begin
      $error("not full after filling");
      errors++;
    end
    run_phase(50, 100, 0);
    run_phase(DEPTH * 4, 0, 100);
    if (model.size() != 0 || out_valid) begin
      $error("not empty after draining");
      errors++;
    end

    // back to back from empty and at a standing level
    pops_at_start = pops;
    run_phase(1000, 100, 100);
    seen_pops = pops - pops_at_start;
    // A FIFO shallower than its fill latency cannot stream.
    if (DEPTH >= 8 && seen_pops < 1000 - 8) begin
      $error("%0d pops in 1000 streaming cycles", seen_pops);
      errors++;
    end
    keep_level = 1;
    level = DEPTH / 2;
    run_phase(500, 100, 100);
    check_streaming(2000);
    keep_level = 0;

    // streaming with push gaps
    push_pct = 70;
    pop_pct = 100;
    repeat (3000) begin
      @(negedge clk);
      if (model.size() > 8 && !out_valid) begin
        $error("head missing with %0d entries", model.size());
        errors++;
      end
    end

    check_latency(50);
    run_phase(3000, 60, 60);

    // reset in mid-stream
    run_phase(100, 90, 20);
    @(negedge clk) rst_n <= 1'b0;
    @(posedge clk) model.delete();
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    #1;
    if (model.size() != 0 || out_valid) begin
      $error("not empty after reset");
      errors++;
    end
    run_phase(3000, 50, 50);
    run_phase(DEPTH * 4, 0, 100);

    if (pushes < 8000) begin
      $error("only %0d pushes", pushes);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS tb_fifo_pr WIDTH=%0d DEPTH=%0d pushes=%0d pops=%0d", WIDTH, DEPTH, pushes, pops
      );
    else $fatal(1, "FAIL tb_fifo_pr: %0d errors", errors);
    $finish;
  end

endmodule
