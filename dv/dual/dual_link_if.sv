// Link ports of both dies, and the adapter's settings, for the bench classes
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface dual_link_if (
    input logic clk
);
  import bfa_pkg::*;

  localparam int unsigned NumDies = 2;
  localparam int unsigned NumThreads = 128;

  // Each die's own link ports, as bfa_top sees them
  logic req_valid_out[NumDies];
  logic req_ready_in[NumDies];
  bfa_fwd_req_t req_out[NumDies];
  logic req_valid_in[NumDies];
  logic req_ready_out[NumDies];
  bfa_fwd_req_t req_in[NumDies];
  logic rsp_valid_out[NumDies];
  logic rsp_ready_in[NumDies];
  bfa_fwd_rsp_t rsp_out[NumDies];
  logic rsp_valid_in[NumDies];
  logic rsp_ready_out[NumDies];
  bfa_fwd_rsp_t rsp_in[NumDies];
  logic [NumThreads-1:0] wake_out[NumDies];
  logic [NumThreads-1:0] wake_in[NumDies];
  logic alive_out[NumDies];
  logic alive_in[NumDies];
  logic ready_out[NumDies];
  logic ready_in[NumDies];
  logic rst_n[NumDies];
  logic [TimeWidth-1:0] timebase;

  // Adapter settings, written by the tests
  int unsigned latency = 3;
  int unsigned req_ready_percent = 100;
  int unsigned rsp_ready_percent = 100;
  bit rsp_stall[NumDies];  // hold fwd rsp of that home's side
  bit req_stall[NumDies];
endinterface
