// Oldest-first pick among input heads by arrival stamp, ties in input order.
module bfa_arrival_arbiter #(
    parameter int unsigned NumInputs = 4,
    parameter type payload_t = logic [7:0],
    parameter int unsigned StampWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [NumInputs-1:0]                 in_valid_i,
    output logic     [NumInputs-1:0]                 in_ready_o,
    input  payload_t [NumInputs-1:0]                 in_payload_i,
    input  logic     [NumInputs-1:0][StampWidth-1:0] in_stamp_i,

    output logic     out_valid_o,
    input  logic     out_ready_i,
    output payload_t out_payload_o
);

  // AGE PICK
  logic [NumInputs-1:0] winner;

  bfa_age_pick #(
      .NumInputs (NumInputs),
      .StampWidth(StampWidth)
  ) u_pick (
      .valid_i (in_valid_i),
      .stamp_i (in_stamp_i),
      .winner_o(winner)
  );

  // OUTPUT REGISTER
  logic     out_valid_q;
  payload_t out_payload_q;
  logic     load;
  payload_t winner_payload;

  assign load = !out_valid_q || out_ready_i;
  assign in_ready_o = load ? winner : '0;

  always_comb begin
    winner_payload = '0;
    for (int candidate = 0; candidate < NumInputs; candidate++) begin
      if (winner[candidate]) begin
        winner_payload = in_payload_i[candidate];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= |in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && |in_valid_i) begin
      out_payload_q <= winner_payload;
    end
  end

  assign out_valid_o   = out_valid_q;
  assign out_payload_o = out_payload_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(winner));

  a_winner_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |in_valid_i |-> |winner);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_payload_o
  ));
`endif

endmodule
