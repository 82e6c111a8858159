// Full-throughput register slice with one skid entry and a registered READY.

module bfa_reg_slice #(
    parameter type T = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    output logic in_ready_next_o,  // in_ready_o of the next cycle
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic in_ready_q;  // low in reset and in the first cycle after it
  logic out_valid_q;
  logic skid_valid_q;
  T     out_data_q;
  T     skid_data_q;

  logic take;
  logic out_free;
  logic skid_valid_d;

  // HANDSHAKES
  assign take = in_valid_i && in_ready_q;
  assign out_free = !out_valid_q || out_ready_i;
  assign skid_valid_d = skid_valid_q ? !out_free : take && !out_free;

  assign in_ready_o = in_ready_q;
  assign in_ready_next_o = !skid_valid_d;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= !skid_valid_d;
      skid_valid_q <= skid_valid_d;
      if (out_free) begin
        out_valid_q <= skid_valid_q || take;
      end
    end
  end

  // DATA
  // The output register is reset so that an idle channel shows known values.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= '0;
    end else if (out_free && (skid_valid_q || take)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !out_free) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));

  SkidOnlyBehindOutput :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);

  ReadyMeansRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_q |-> !skid_valid_q);

  logic out_stalled;
  assign out_stalled = out_valid_q && !out_ready_i;

  OutHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> out_valid_o);

  OutStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_data_o));

  // The prediction is kept in its own reset flops, so a reset between two edges clears both
  logic prediction_valid_q;
  logic prediction_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prediction_valid_q <= 1'b0;
      prediction_q       <= 1'b0;
    end else begin
      prediction_valid_q <= 1'b1;
      prediction_q       <= in_ready_next_o;
    end
  end

  ReadyPredicted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prediction_valid_q |-> in_ready_o == prediction_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
