// Rotating priority pick: the first request at or after the pointer, wrapping around.
module bfa_rotate_pick #(
    parameter  int unsigned Width      = 32,
    localparam int unsigned IndexWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] request_i,
    input  logic [IndexWidth-1:0] pointer_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o
);

  // Bit n is set when some bit below n is set. The spans double, so the depth is log2(Width)
  // and a wide pick does not turn into a priority chain.
  function automatic logic [Width-1:0] set_below(input logic [Width-1:0] vector);
    logic [Width-1:0] below;
    below = vector << 1;
    for (int span = 1; span < Width; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  function automatic logic [IndexWidth-1:0] encode(input logic [Width-1:0] hit);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int position = 0; position < Width; position++) begin
      if (hit[position]) begin
        index = index | IndexWidth'(position);
      end
    end
    return index;
  endfunction

  // AHEAD OF THE POINTER AND FROM THE BOTTOM
  logic [Width-1:0] ahead_request;
  logic [Width-1:0] ahead_hit;
  logic [Width-1:0] first_hit;
  logic             ahead_found;

  always_comb begin
    for (int position = 0; position < Width; position++) begin
      ahead_request[position] = request_i[position] && IndexWidth'(position) >= pointer_i;
    end
  end

  assign ahead_hit   = ahead_request & ~set_below(ahead_request);
  assign first_hit   = request_i & ~set_below(request_i);
  assign ahead_found = |ahead_request;
  assign found_o     = |request_i;
  assign index_o     = ahead_found ? encode(ahead_hit) : encode(first_hit);

endmodule
