// Checks of the sync lane at the acceptance points, bound into the top level
module sync_probe
  import bfa_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          irq_i,
    input logic          lock_valid_i,
    input logic          lock_ready_i,
    input bfa_sync_cmd_t lock_cmd_i,
    input logic          barrier_valid_i,
    input logic          barrier_ready_i,
    input bfa_sync_cmd_t barrier_cmd_i
);

  // SYNC LANE
  logic          lane_quiet;
  logic          lock_held;
  logic          barrier_held;
  logic          lock_kept;
  logic          barrier_kept;
  bfa_sync_cmd_t lock_cmd_q;
  bfa_sync_cmd_t barrier_cmd_q;

  always @(posedge clk_i) begin
    lock_cmd_q <= lock_cmd_i;
    barrier_cmd_q <= barrier_cmd_i;
  end

  assign lane_quiet = !(lock_valid_i || barrier_valid_i);
  assign lock_held = lock_valid_i && !lock_ready_i;
  assign barrier_held = barrier_valid_i && !barrier_ready_i;
  assign lock_kept = lock_valid_i && lock_cmd_i == lock_cmd_q;
  assign barrier_kept = barrier_valid_i && barrier_cmd_i == barrier_cmd_q;

  lane_one_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lock_valid_i && barrier_valid_i))
  else $error("sync lane presented a command to the lock engine and the barrier unit at once");

  lock_held_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_held |=> lock_kept)
  else $error("held lock command left or changed before acceptance");

  barrier_held_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) barrier_held |=> barrier_kept)
  else $error("held ARRIVE left or changed before acceptance");

  lock_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_valid_i |-> lock_cmd_i.kind != SyncArrive)
  else $error("ARRIVE presented to the lock engine");

  barrier_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) barrier_valid_i |-> barrier_cmd_i.kind == SyncArrive)
  else $error("lock command presented to the barrier unit");

  // AFTER RESET
  // The sync lane needs two cycles from a data handshake, so nothing reaches the lock
  // engine or the barrier unit in the first two cycles after reset.
  quiet_after_reset_a :
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> lane_quiet ##1 lane_quiet)
  else $error("sync command presented in the first two cycles after reset");

  irq_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !irq_i)
  else $error("irq_o high in reset");

endmodule

bind bfa_top sync_probe u_sync_probe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .irq_i          (irq_o),
    .lock_valid_i   (u_lock_engine.cmd_valid_i),
    .lock_ready_i   (u_lock_engine.cmd_ready_o),
    .lock_cmd_i     (u_lock_engine.cmd_i),
    .barrier_valid_i(u_barrier.cmd_valid_i),
    .barrier_ready_i(u_barrier.cmd_ready_o),
    .barrier_cmd_i  (u_barrier.cmd_i)
);
