// Whether the lock table's others-left value that m053 changes is ever read.
module bfa_m053_check (
    input logic clk_i,
    input logic rst_ni
);

  // The faulty value counts every visitor on the lock as other readers left, so it differs from
  // the real one exactly when a visitor is on the lock and no other reader is left.
  logic differs;
  logic loaded_q;

  assign differs = u_lock_engine.u_lock_table.s1_here &&
      u_lock_engine.u_lock_table.release_reader_i && !u_lock_engine.u_lock_table.s1_same_node &&
      !u_lock_engine.u_lock_table.row_others_left && |u_lock_engine.u_lock_table.visitor_here;

  // S1 takes the value with each accepted command and keeps it until the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (u_lock_engine.accept) begin
      loaded_q <= differs;
    end
  end

  a_m053_unread :
  assert property (@(posedge clk_i) !rst_ni || !loaded_q || !u_lock_engine.release_reader);

endmodule

bind bfa_lock_formal bfa_m053_check u_m053_check (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
