// Self-checking testbench of the flop FIFO at several depths and entry types.

module tb_bfa_fifo;

  // CONFIGURATIONS

  // Struct entries, default entry of depth one, odd depth, wide entries
  localparam int unsigned Configs = 4;
  localparam int unsigned DepthTable[Configs] = '{4, 1, 5, 8};
  localparam int unsigned WidthTable[Configs] = '{16, 8, 32, 70};

  localparam int unsigned Cycles = 4000;
  localparam int unsigned PhaseCycles = 250;  // fill and drain phases alternate
  localparam int unsigned ResetCycle = 1700;  // reset in mid-traffic
  localparam int unsigned ChecksMin = 3900;  // per configuration
  localparam int unsigned EdgesMin = 100;  // full and empty cycles per configuration
  localparam int unsigned FlushOdds = 64;  // one cycle in this many flushes
  localparam int unsigned FlushesMin = 20;  // flushes with entries queued, per configuration
  localparam int unsigned WatchdogCycles = 6000;
  localparam int unsigned ReportsMax = 10;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } entry_t;

  // CLOCK

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Results
  logic        [Configs-1:0] done;
  int unsigned               checks      [Configs];
  int unsigned               full_cycles [Configs];
  int unsigned               empty_cycles[Configs];
  int unsigned               flushes     [Configs];
  int unsigned               errors      [Configs];

  // DEVICES UNDER TEST

  for (genvar index = 0; index < Configs; index++) begin : g_config
    localparam int unsigned Depth = DepthTable[index];
    localparam int unsigned Width = WidthTable[index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                  rst_n;
    logic                  flush;
    logic                  push_valid;
    logic                  push_ready;
    logic [     Width-1:0] push_data;
    logic                  pop_valid;
    logic                  pop_ready;
    logic [     Width-1:0] pop_data;
    logic [CountWidth-1:0] count;

    if (index == 0) begin : g_struct
      entry_t push_entry;
      entry_t pop_entry;

      assign push_entry = push_data;
      assign pop_data   = pop_entry;

      bfa_fifo #(
          .Depth(Depth),
          .T    (entry_t)
      ) dut (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .flush_i     (flush),
          .push_valid_i(push_valid),
          .push_ready_o(push_ready),
          .push_data_i (push_entry),
          .pop_valid_o (pop_valid),
          .pop_ready_i (pop_ready),
          .pop_data_o  (pop_entry),
          .count_o     (count)
      );
    end else if (index == 1) begin : g_default
      bfa_fifo #(
          .Depth(Depth)
      ) dut (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .flush_i     (flush),
          .push_valid_i(push_valid),
          .push_ready_o(push_ready),
          .push_data_i (push_data),
          .pop_valid_o (pop_valid),
          .pop_ready_i (pop_ready),
          .pop_data_o  (pop_data),
          .count_o     (count)
      );
    end else begin : g_vector
      bfa_fifo #(
          .Depth(Depth),
          .T    (logic [Width-1:0])
      ) dut (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .flush_i     (flush),
          .push_valid_i(push_valid),
          .push_ready_o(push_ready),
          .push_data_i (push_data),
          .pop_valid_o (pop_valid),
          .pop_ready_i (pop_ready),
          .pop_data_o  (pop_data),
          .count_o     (count)
      );
    end

    // Reference queue
    logic [Width-1:0] reference[$];

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word;
      for (int unsigned position = 0; position < Width; position++) word[position] = 1'($urandom());
      return word;
    endfunction

    function automatic void report(int unsigned cycle, string what);
      errors[index]++;
      if (errors[index] <= ReportsMax) begin
        $error("config %0d (depth %0d): cycle %0d %s", index, Depth, cycle, what);
      end
    endfunction

    initial begin : stimulus
      bit fill;
      bit push;
      bit pop;

      done[index] = 1'b0;
      checks[index] = 0;
      full_cycles[index] = 0;
      empty_cycles[index] = 0;
      flushes[index] = 0;
      errors[index] = 0;
      rst_n = 1'b0;
      flush = 1'b0;
      push_valid = 1'b0;
      push_data = '0;
      pop_ready = 1'b0;

      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin

        // Reset with entries queued, then traffic from the first cycle after
        if (cycle == ResetCycle) begin
          push_valid = 1'b0;
          pop_ready = 1'b0;
          flush = 1'b0;
          rst_n = 1'b0;
          reference.delete();
          @(negedge clk);
          if (count != '0 || pop_valid) report(cycle, "not empty in reset");
          @(negedge clk);
          rst_n = 1'b1;
        end

        fill = ((cycle / PhaseCycles) % 2 == 0);
        push_valid = ($urandom_range(0, 3) < (fill ? 3 : 1));
        pop_ready = ($urandom_range(0, 3) < (fill ? 1 : 3));
        push_data = random_word();
        flush = ($urandom_range(0, FlushOdds - 1) == 0);

        // Outputs depend on the queue alone
        checks[index]++;
        if (count != CountWidth'(reference.size())) begin
          report(cycle, $sformatf("count %0d, expected %0d", count, reference.size()));
        end
        if (push_ready !== (reference.size() < Depth)) report(cycle, "push_ready wrong");
        if (pop_valid !== (reference.size() != 0)) report(cycle, "pop_valid wrong");
        if (reference.size() != 0 && pop_data !== reference[0]) begin
          report(cycle, $sformatf("popped %h, expected %h", pop_data, reference[0]));
        end

        if (reference.size() == Depth) full_cycles[index]++;
        if (reference.size() == 0) empty_cycles[index]++;

        // A flush empties the queue and drops a push of its own cycle
        push = push_valid && reference.size() < Depth;
        pop  = pop_ready && reference.size() != 0;
        if (flush) begin
          if (reference.size() != 0) flushes[index]++;
          reference.delete();
        end else begin
          if (pop) void'(reference.pop_front());
          if (push) reference.push_back(push_data);
        end

        @(negedge clk);
      end

      push_valid  = 1'b0;
      pop_ready   = 1'b0;
      flush       = 1'b0;
      done[index] = 1'b1;
    end
  end

  // VERDICT

  initial begin
    int unsigned checks_total;
    int unsigned errors_total;
    bit          short;

    wait (&done);
    @(negedge clk);

    checks_total = 0;
    errors_total = 0;
    short = 1'b0;
    for (int unsigned index = 0; index < Configs; index++) begin
      $display(
          "config %0d: depth %0d width %0d, %0d checks, %0d full, %0d empty, %0d flushes, %0d errors",
          index, DepthTable[index], WidthTable[index], checks[index], full_cycles[index],
          empty_cycles[index], flushes[index], errors[index]);
      checks_total += checks[index];
      errors_total += errors[index];
      if (checks[index] < ChecksMin || full_cycles[index] < EdgesMin ||
          empty_cycles[index] < EdgesMin || flushes[index] < FlushesMin) begin
        short = 1'b1;
      end
    end

    if (errors_total != 0) begin
      $fatal(1, "%0d errors in %0d checks", errors_total, checks_total);
    end else if (short) begin
      $fatal(
          1,
          "too few checks, full or empty cycles or flushes (at least %0d, %0d, %0d and %0d per configuration)",
          ChecksMin, EdgesMin, EdgesMin, FlushesMin);
    end else begin
      $display("%0d checks", checks_total);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
