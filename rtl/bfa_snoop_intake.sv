// Snoop buffer of the coherence port, with the check that drops a second snoop to a line.
module bfa_snoop_intake
  import bfa_pkg::*;
#(
    parameter int unsigned OpenDepth = 8  // snoops that can hold an ack entry at once
) (
    input logic clk_i,
    input logic rst_ni,

    // Home node
    input  logic         snp_valid_i,
    output logic         snp_ready_o,
    input  bfa_coh_snp_t snp_i,

    // Buffer head
    output logic         head_pass_o,  // the head goes on to the pipeline
    input  logic         head_load_i,
    output bfa_coh_snp_t head_o,

    // Answers that leave on ack
    input logic                    close_valid_i,
    input logic [SnoopIdWidth-1:0] close_snoop_i,

    output logic           error_valid_o,
    output bfa_err_event_t error_o
);

  if (OpenDepth < 1) begin : g_bad_config
    $error("bfa_snoop_intake needs at least one open entry");
  end

  // BUFFER
  // Entry 0 is the head and entry 1 the younger one behind it. A snoop is checked in the
  // cycle after its handshake, while it is fresh, and the result stays with it.
  logic               ready_q;  // low in reset and in the first cycle after it
  logic               taken_q;  // a snoop was taken in the previous cycle
  logic         [1:0] valid_q;
  logic         [1:0] second_q;
  bfa_coh_snp_t [1:0] entry_q;

  logic               take;
  logic               fresh_head;
  logic               fresh_behind;
  logic               head_second;
  logic               pop;
  logic               head_free;
  logic         [1:0] valid_d;

  // Matches of each entry against the open snoops
  logic               head_match;
  logic               behind_match;

  assign take = snp_valid_i && ready_q;

  // A snoop taken into an empty head stays there for its check, because the one ahead of it
  // in that cycle had left. Otherwise it went behind the head.
  assign fresh_behind = taken_q && valid_q[1];
  assign fresh_head = taken_q && !valid_q[1];

  assign head_second = fresh_head ? head_match : second_q[0];
  assign head_pass_o = valid_q[0] && !head_second;
  assign pop = valid_q[0] && (head_load_i || head_second);
  assign head_free = !valid_q[0] || pop;

  assign valid_d[0] = head_free ? valid_q[1] || take : 1'b1;
  assign valid_d[1] = valid_q[1] ? !head_free : take && !head_free;

  assign snp_ready_o = ready_q;
  assign head_o = entry_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      taken_q  <= 1'b0;
      valid_q  <= '0;
      second_q <= '0;
    end else begin
      ready_q <= !valid_d[1];
      taken_q <= take;
      valid_q <= valid_d;

      if (!head_free) begin
        second_q[0] <= head_second;
      end else if (valid_q[1]) begin
        second_q[0] <= fresh_behind ? behind_match : second_q[1];
      end else begin
        second_q[0] <= 1'b0;
      end
      second_q[1] <= valid_q[1] && !head_free && (fresh_behind ? behind_match : second_q[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      if (head_free && valid_q[1]) begin
        entry_q[0] <= entry_q[1];
      end else if (head_free && take) begin
        entry_q[0] <= snp_i;
      end
      if (take && !head_free) begin
        entry_q[1] <= snp_i;
      end
    end
  end

  // OPEN SNOOPS
  // A snoop that went on to the pipeline stays open until its answer leaves on ack. These and
  // the buffered snoops not marked second are all the open ones.
  logic [OpenDepth-1:0]                    open_valid_q;
  logic [OpenDepth-1:0][ SnoopIdWidth-1:0] open_snoop_q;
  logic [OpenDepth-1:0][LineAddrWidth-1:0] open_line_q;
  logic [OpenDepth-1:0]                    open_free;
  logic [OpenDepth-1:0]                    open_take;
  logic [OpenDepth-1:0]                    close_hits;
  logic [OpenDepth-1:0]                    close_one;

  assign open_free = ~open_valid_q & (open_valid_q + 1'b1);
  assign open_take = head_load_i ? open_free : '0;

  always_comb begin
    for (int entry = 0; entry < OpenDepth; entry++) begin
      close_hits[entry] = open_valid_q[entry] && open_snoop_q[entry] == close_snoop_i;
    end
  end

  // The home must not reuse the number of an open snoop. If it does, one answer closes one entry.
  assign close_one = close_valid_i ? close_hits & (~close_hits + 1'b1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= '0;
      open_snoop_q <= '0;
      open_line_q  <= '0;
    end else begin
      open_valid_q <= (open_valid_q & ~close_one) | open_take;
      for (int entry = 0; entry < OpenDepth; entry++) begin
        if (open_take[entry]) begin
          open_snoop_q[entry] <= entry_q[0].snoop;
          open_line_q[entry]  <= entry_q[0].line;
        end
      end
    end
  end

  // SECOND SNOOP CHECK
  // Only a fresh snoop is compared, from its buffer register, so the snoop input reaches
  // nothing but the buffer. A snoop whose line is open is dropped without an answer.
  always_comb begin
    head_match   = 1'b0;
    behind_match = valid_q[0] && !second_q[0] && entry_q[0].line == entry_q[1].line;
    for (int entry = 0; entry < OpenDepth; entry++) begin
      if (open_valid_q[entry] && open_line_q[entry] == entry_q[0].line) begin
        head_match = 1'b1;
      end
      if (open_valid_q[entry] && open_line_q[entry] == entry_q[1].line) begin
        behind_match = 1'b1;
      end
    end
  end

  // ERROR EVENT
  logic                               error_valid_q;
  bfa_err_event_t                     error_q;
  logic           [ SnoopIdWidth-1:0] fresh_snoop;
  logic           [LineAddrWidth-1:0] fresh_line;
  logic                               fresh_second;

  assign fresh_snoop  = fresh_behind ? entry_q[1].snoop : entry_q[0].snoop;
  assign fresh_line   = fresh_behind ? entry_q[1].line : entry_q[0].line;
  assign fresh_second = fresh_behind ? behind_match : fresh_head && head_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else begin
      error_valid_q <= fresh_second;
      if (fresh_second) begin
        error_q.err_class <= ErrClassProtocol;
        error_q.code      <= ProtocolErrSecondSnoop;
        error_q.source    <= 8'(fresh_snoop);
        error_q.addr      <= {fresh_line, LineOffsetWidth'(0)};
      end
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_o = error_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !snp_ready_o && !head_pass_o && !error_valid_o);

  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {snp_valid_i, head_load_i, close_valid_i}
  ));

  a_load_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_load_i |-> head_pass_o);

  a_ready_means_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_ready_o |-> !valid_q[1]);

  a_behind_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> valid_q[0]);

  a_open_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_load_i |-> open_free != '0);

  a_close_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_i |-> close_hits != '0);

  // At most one open snoop per line
  logic open_lines_distinct;

  always_comb begin
    open_lines_distinct = 1'b1;
    for (int first = 0; first < OpenDepth; first++) begin
      for (int other = first + 1; other < OpenDepth; other++) begin
        if (open_valid_q[first] && open_valid_q[other] &&
            open_line_q[first] == open_line_q[other]) begin
          open_lines_distinct = 1'b0;
        end
      end
    end
  end

  a_one_open_snoop_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_lines_distinct);

  a_passed_head_not_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_load_i |-> !head_match);
`endif

endmodule
