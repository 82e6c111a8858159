// Die-to-die adapter of the testbench: each direction in order after a fixed latency
// The queues are bench state, updated with blocking assignments before the next cycle's values
// are driven from them
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module dual_link_adapter (
    input logic        clk_i,
          dual_link_if link
);
  import bfa_pkg::*;

  localparam int unsigned NumDies = 2;
  localparam int unsigned NumThreads = 128;

  typedef struct {
    bfa_fwd_req_t payload;
    longint       due;
  } req_item_t;

  typedef struct {
    bfa_fwd_rsp_t payload;
    longint       due;
  } rsp_item_t;

  typedef struct {
    logic [NumThreads-1:0] wake;
    logic                  alive;
    logic                  ready;
    longint                due;
  } line_item_t;

  // Indexed by the receiving die
  req_item_t   req_queue        [NumDies][$];
  rsp_item_t   rsp_queue        [NumDies][$];
  line_item_t  line_queue       [NumDies][$];
  longint      cycle;
  int unsigned dropped_messages;

  initial begin
    cycle = 0;
    dropped_messages = 0;
    for (int die = 0; die < NumDies; die++) begin
      link.req_valid_in[die] = 1'b0;
      link.req_in[die] = '0;
      link.req_ready_in[die] = 1'b0;
      link.rsp_valid_in[die] = 1'b0;
      link.rsp_in[die] = '0;
      link.rsp_ready_in[die] = 1'b0;
      link.wake_in[die] = '0;
      link.alive_in[die] = 1'b0;
      link.ready_in[die] = 1'b0;
    end
  end

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(posedge clk_i) begin
    automatic bit up = link.alive_out[0] === 1'b1 && link.alive_out[1] === 1'b1;
    automatic longint latency = longint'(link.latency);

    // HANDSHAKES OF THE CYCLE THAT ENDS
    for (int source = 0; source < NumDies; source++) begin
      automatic int target = NumDies - 1 - source;
      if (link.req_valid_out[source] === 1'b1 && link.req_ready_in[source])
        req_queue[target].push_back('{payload: link.req_out[source], due: cycle + latency});
      if (link.req_valid_in[target] && link.req_ready_out[target] === 1'b1)
        void'(req_queue[target].pop_front());
      if (link.rsp_valid_out[source] === 1'b1 && link.rsp_ready_in[source])
        rsp_queue[target].push_back('{payload: link.rsp_out[source], due: cycle + latency});
      if (link.rsp_valid_in[target] && link.rsp_ready_out[target] === 1'b1)
        void'(rsp_queue[target].pop_front());
      line_queue[target].push_back(
          '{wake: link.alive_out[source] === 1'b1 ? link.wake_out[source] : '0,
          alive: link.alive_out[source] === 1'b1, ready: link.ready_out[source] === 1'b1,
          due: cycle + latency});
    end

    // Everything in flight is lost while either side is in reset
    if (!up) begin
      for (int die = 0; die < NumDies; die++) begin
        dropped_messages += req_queue[die].size() + rsp_queue[die].size();
        req_queue[die].delete();
        rsp_queue[die].delete();
        for (int index = 0; index < line_queue[die].size(); index++)
        line_queue[die][index].wake = '0;
      end
    end
    cycle++;

    // NEXT CYCLE
    for (int target = 0; target < NumDies; target++) begin
      automatic int source = NumDies - 1 - target;
      automatic bit req_due = req_queue[target].size() != 0 && req_queue[target][0].due <= cycle;
      automatic bit rsp_due = rsp_queue[target].size() != 0 && rsp_queue[target][0].due <= cycle;
      link.req_valid_in[target] <= req_due;
      link.req_in[target] <= req_due ? req_queue[target][0].payload : '0;
      link.rsp_valid_in[target] <= rsp_due;
      link.rsp_in[target] <= rsp_due ? rsp_queue[target][0].payload : '0;
      if (line_queue[target].size() != 0 && line_queue[target][0].due <= cycle) begin
        automatic line_item_t item = line_queue[target].pop_front();
        link.wake_in[target]  <= up ? item.wake : '0;
        link.alive_in[target] <= item.alive;
        link.ready_in[target] <= item.ready;
      end else begin
        link.wake_in[target] <= '0;
      end
      link.req_ready_in[source] <= up && !link.req_stall[source] && draw(link.req_ready_percent);
      link.rsp_ready_in[source] <= up && !link.rsp_stall[source] && draw(link.rsp_ready_percent);
    end
  end

endmodule
