// Small first-in first-out queue in flops.

module bfa_fifo #(
    parameter int unsigned Depth = 4,
    parameter type         T     = logic [7:0],

    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i, // empties the queue, a push in the same cycle included

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  T                        entries_q       [Depth];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic                    push;
  logic                    pop;

  // HANDSHAKES

  assign push_ready_o = (count_q != Full);
  assign pop_valid_o  = (count_q != '0);
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  assign pop_data_o   = entries_q[read_pointer_q];
  assign count_o      = count_q;

  // STORAGE

  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_pointer_q] <= push_data_i;
    end
  end

  // POINTERS AND COUNT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // Lint sees the disable below as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {flush_i, push_valid_i, pop_ready_i}
  ));

  NoPushWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != Full);

  NoPopWhenEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  logic pop_stalled;
  assign pop_stalled = pop_valid_o && !pop_ready_i;

  PopHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_stalled && !flush_i |=> pop_valid_o);

  PopDataHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_stalled && !flush_i |=> $stable(
      pop_data_o
  ));

  if (2 ** CountWidth > Depth + 1) begin : g_count_check
    CountInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
