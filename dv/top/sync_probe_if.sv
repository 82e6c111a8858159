// Driven by the top level and read by the sync classes through a virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface sync_probe_if (
    input logic clk
);
  import bfa_pkg::*;

  logic                            rst_n;
  logic          [  TimeWidth-1:0] timebase;
  logic          [          127:0] wake;
  logic                            irq;
  bfa_apb_req_t                    apb_req;
  bfa_apb_rsp_t                    apb_rsp;

  // Inputs of the lock engine and the barrier unit, the acceptance points
  logic                            lock_valid;
  logic                            lock_ready;
  bfa_sync_cmd_t                   lock_cmd;
  logic                            barrier_valid;
  logic                            barrier_ready;
  bfa_sync_cmd_t                   barrier_cmd;

  // Revoke slot of a home clean-up, on a dual die only
  logic                            revoke_valid;
  logic                            revoke_ready;
  logic          [LockIdWidth-1:0] revoke_lock;
  logic          [NodeIdWidth-1:0] revoke_node;

  // Timebase of the first cycle after the last reset, kept because the classes may start
  // after that cycle has gone by
  logic                            rst_seen;
  logic          [  TimeWidth-1:0] reset_end_q;
  logic          [  TimeWidth-1:0] reset_end;

  always @(posedge clk) begin
    if (rst_n && !rst_seen) reset_end_q <= timebase;
    rst_seen <= rst_n;
  end

  assign reset_end = rst_n && !rst_seen ? timebase : reset_end_q;
endinterface
