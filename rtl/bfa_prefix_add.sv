// Parallel-prefix adder with carry in and carry out.
module bfa_prefix_add #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o,
    output logic             carry_o
);

  localparam int unsigned Levels = $clog2(Width);

  // Kogge-Stone tree, so the carry into every bit settles after log2(Width) levels
  logic [  Levels:0][Width-1:0] generate_level;
  logic [Levels-1:0][Width-1:0] propagate_level;
  logic [ Width-1:0]            half_sum;

  assign half_sum = a_i ^ b_i;
  assign generate_level[0] = {
    a_i[Width-1:1] & b_i[Width-1:1], a_i[0] & b_i[0] | half_sum[0] & carry_i
  };
  assign propagate_level[0] = half_sum;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Span = 1 << level;

    assign generate_level[level+1][Span-1:0] = generate_level[level][Span-1:0];
    assign generate_level[level+1][Width-1:Span] = generate_level[level][Width-1:Span]
        | propagate_level[level][Width-1:Span] & generate_level[level][Width-1-Span:0];
    if (level + 1 < Levels) begin : g_propagate
      assign propagate_level[level+1][Span-1:0] = propagate_level[level][Span-1:0];
      assign propagate_level[level+1][Width-1:Span] = propagate_level[level][Width-1:Span]
          & propagate_level[level][Width-1-Span:0];
    end
  end

  assign sum_o   = half_sum ^ {generate_level[Levels][Width-2:0], carry_i};
  assign carry_o = generate_level[Levels][Width-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Width >= 2 && (1 << Levels) == Width)
    else $error("prefix adder width %0d is not a power of two", Width);
  end
`endif

endmodule
