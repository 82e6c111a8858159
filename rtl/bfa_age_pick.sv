// Oldest-first pick among valid requesters by wrapping arrival stamp, ties in index order.
module bfa_age_pick #(
    parameter int unsigned NumInputs  = 4,
    parameter int unsigned StampWidth = 8
) (
    input  logic [NumInputs-1:0]                 valid_i,
    input  logic [NumInputs-1:0][StampWidth-1:0] stamp_i,
    output logic [NumInputs-1:0]                 winner_o
);

  // AGE COMPARE
  // Stamps wrap, so age is judged on the difference. Heads never differ by half the
  // stamp range because the oldest head always leaves first.
  function automatic logic stamp_before(input logic [StampWidth-1:0] first,
                                        input logic [StampWidth-1:0] second);
    logic [StampWidth-1:0] difference;
    difference = second - first;
    return difference != '0 && !difference[StampWidth-1];
  endfunction

  always_comb begin
    for (int candidate = 0; candidate < NumInputs; candidate++) begin
      winner_o[candidate] = valid_i[candidate];
      for (int other = 0; other < NumInputs; other++) begin
        if (other != candidate && valid_i[other]) begin
          if (other < candidate) begin
            if (!stamp_before(stamp_i[candidate], stamp_i[other])) begin
              winner_o[candidate] = 1'b0;
            end
          end else if (stamp_before(stamp_i[other], stamp_i[candidate])) begin
            winner_o[candidate] = 1'b0;
          end
        end
      end
    end
  end

endmodule
