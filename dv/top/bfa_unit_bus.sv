// Driven and read by the bench classes through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface bfa_unit_bus (
    input logic clk
);
  import bfa_pkg::*;

  logic                         rst_n;
  logic         [TimeWidth-1:0] timebase;
  logic         [        127:0] wake;
  logic                         irq;
  logic         [          3:0] accept;  // dispatcher acceptance, per port
  logic         [          3:0] offer;  // port heads offered to the dispatcher
  logic         [          3:0] ready;  // dispatcher ready, per port
  bfa_mem_req_t                 accept_req                                                [4];
  logic                         executed;  // one operation in its W stage
  bfa_mem_tag_t                 executed_tag;
  logic                         snoop_taken;  // snoop taken at the pipeline's snoop input
endinterface
