// Checks of one die's link ports, as the adapter relies on them
module dual_link_checker
  import bfa_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned NumThreads = 128
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          req_valid_o,
    input logic                          req_ready_i,
    input bfa_fwd_req_t                  req_o,
    input logic                          req_valid_i,
    input logic                          req_ready_o,
    input logic                          rsp_valid_o,
    input logic                          rsp_ready_i,
    input bfa_fwd_rsp_t                  rsp_o,
    input logic                          rsp_valid_i,
    input logic                          rsp_ready_o,
    input logic         [NumThreads-1:0] wake_o,
    input logic                          alive_o,
    input logic                          alive_i,
    input logic                          ready_o,
    input logic                          ready_i
);

  // OUTSTANDING FORWARDS
  // As requester, commands and reads sent less answers taken. As home, commands and reads
  // taken less answers sent, which is the fill of the answer FIFO. Both restart when the
  // peer's alive falls, because the adapter then drops whatever is in flight.
  int unsigned sent;
  int unsigned taken;
  logic        req_out_fire;
  logic        rsp_in_fire;
  logic        req_in_fire;
  logic        rsp_out_fire;

  assign req_out_fire = req_valid_o === 1'b1 && req_ready_i;
  assign rsp_in_fire  = rsp_valid_i && rsp_ready_o === 1'b1;
  assign req_in_fire  = req_valid_i && req_ready_o === 1'b1;
  assign rsp_out_fire = rsp_valid_o === 1'b1 && rsp_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent  <= 0;
      taken <= 0;
    end else if (!alive_i) begin
      sent  <= 0;
      taken <= 0;
    end else begin
      sent  <= sent + int'(req_out_fire) - int'(rsp_in_fire && sent != 0);
      taken <= taken + int'(req_in_fire) - int'(rsp_out_fire && taken != 0);
    end
  end

  // Cycles since reset, the first cycle after it being zero
  int unsigned out_of_reset;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset <= 0;
    else if (out_of_reset < 2) out_of_reset <= out_of_reset + 1;
  end

  // CHECKS
  link_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_o, req_ready_o, rsp_valid_o, rsp_ready_o, wake_o, alive_o, ready_o}
  ))
  else $error("link outputs unknown out of reset");

  link_quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |->
                   !req_valid_o && !req_ready_o && !rsp_valid_o && !rsp_ready_o && !alive_o && !ready_o)
  else $error("link valid, ready or level not low in reset");

  link_ready_alive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> alive_o)
  else $error("link ready high without alive");

  // A message still offered when the link goes down is withdrawn, and the link stays up in the
  // next cycle only while both readies are high
  req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i && ready_o && ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("fwd req dropped or changed before ready");

  rsp_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i && ready_o && ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("fwd rsp dropped or changed before ready");

  link_takes_all_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_of_reset >= 1 |-> req_ready_o && rsp_ready_o)
  else $error("fwd req or fwd rsp ready low after the first cycle out of reset");

  req_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> int'(req_o.tag) < Depth)
  else $error("fwd req tag %0d beyond the forward table", req_o.tag);

  requester_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent <= Depth)
  else $error("%0d forwards outstanding, the forward table has %0d entries", sent, Depth);

  answer_fifo_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken <= Depth)
  else $error("%0d answers owed, the answer FIFO holds %0d", taken, Depth);

  answer_without_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_out_fire |-> taken != 0)
  else $error("fwd rsp sent with no forwarded command or read open");

endmodule
