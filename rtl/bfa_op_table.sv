// Operation table: queued operations linked per tracker entry, operands in a RAM.
module bfa_op_table
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation in K
    output logic                            free_valid_o,
    output logic            [OpIdWidth-1:0] free_entry_o,
    input  logic                            write_valid_i,
    input  bfa_op_control_t                 write_control_i,
    input  bfa_operands_t                   write_operands_i,
    input  logic                            link_valid_i,
    input  logic            [OpIdWidth-1:0] link_from_i,

    // Heads of the fill and replay candidates at I
    input  logic [          1:0][     OpIdWidth-1:0] head_entry_i,
    output logic [          1:0][     OpIdWidth-1:0] head_next_o,
    output logic [          1:0][WordIndexWidth-1:0] head_next_word_o,
    output logic [          1:0]                     head_next_writes_o,
    input  logic                                     pop_valid_i,
    input  logic [OpIdWidth-1:0]                     pop_entry_i,

    // Read in R: control at once, operands in X1
    input  logic                            read_valid_i,
    input  logic            [OpIdWidth-1:0] read_entry_i,
    output bfa_op_control_t                 read_control_o,
    output bfa_operands_t                   operands_o
);

  localparam int unsigned NumOps = Cfg.num_ops;
  localparam int unsigned OpBits = $clog2(NumOps);
  localparam int unsigned OperandWidth = $bits(bfa_operands_t);

  // ENTRIES
  // Each link also keeps the word and write bit of the entry it points to, so a head
  // lookup is one read instead of two in a row.
  logic            [NumOps-1:0]                     free_q;
  bfa_op_control_t                                  control_q      [NumOps];
  logic            [NumOps-1:0][     OpIdWidth-1:0] next_q;
  logic            [NumOps-1:0][WordIndexWidth-1:0] next_word_q;
  logic            [NumOps-1:0]                     next_writes_q;

  // FREE ENTRY
  // The lowest free entry is found a cycle ahead, from the vector after this cycle's
  // allocation. The pop arrives late, so it is registered apart, offered in the next
  // cycle and compared with that pick.
  logic                                             kept_found_q;
  logic            [OpBits-1:0]                     kept_index_q;
  logic                                             popped_q;
  logic            [OpBits-1:0]                     popped_index_q;
  logic            [OpBits-1:0]                     free_index;
  logic                                             took_popped;
  logic            [OpBits-1:0]                     pop_index;
  logic                                             kept_found;
  logic            [OpBits-1:0]                     kept_index;

  assign pop_index = pop_entry_i[OpBits-1:0];
  assign free_valid_o = kept_found_q || popped_q;
  assign free_index = took_popped ? popped_index_q : kept_index_q;
  assign free_entry_o = OpIdWidth'(free_index);

  // Every outcome of this cycle's allocation is searched from registers alone, and the
  // allocation and the pick between the pop and the kept entry only select at the end.
  logic              kept_found_popped;
  logic [OpBits-1:0] kept_index_popped;
  logic              kept_found_kept;
  logic [OpBits-1:0] kept_index_kept;
  logic [NumOps-1:0] free_but_popped;
  logic [NumOps-1:0] free_but_kept;

  assign took_popped = popped_q && (!kept_found_q || popped_index_q < kept_index_q);

  always_comb begin
    free_but_popped = free_q;
    free_but_popped[popped_index_q] = 1'b0;
    free_but_kept = free_q;
    free_but_kept[kept_index_q] = 1'b0;
  end

  // A plain loop here becomes a chain of one mux per entry, so the lowest set bit is
  // found by a tree of pairs instead, one index bit per level.
  localparam int unsigned TreeWidth = 2 ** OpBits;

  typedef struct packed {
    logic              found;
    logic [OpBits-1:0] index;
  } lowest_t;

  function automatic lowest_t lowest_set(input logic [NumOps-1:0] bits);
    logic [TreeWidth-1:0]             found;
    logic [TreeWidth-1:0][OpBits-1:0] index;
    found = TreeWidth'(bits);
    index = '0;
    for (int level = 0; level < OpBits; level++) begin
      for (int node = 0; node < (TreeWidth >> (level + 1)); node++) begin
        if (found[2*node]) begin
          index[node] = index[2*node];
        end else begin
          index[node] = index[2*node+1];
          index[node][level] = 1'b1;
        end
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], index: found[0] ? index[0] : '0};
  endfunction

  assign {kept_found_popped, kept_index_popped} = lowest_set(free_but_popped);
  assign {kept_found_kept, kept_index_kept} = lowest_set(free_but_kept);
  assign {kept_found, kept_index} = lowest_set(free_q);

  // HEAD LOOKUP
  // The entry behind each candidate head becomes the new head if that candidate pops.
  for (genvar port = 0; port < 2; port++) begin : g_head
    logic [OpBits-1:0] head_index;

    assign head_index               = head_entry_i[port][OpBits-1:0];
    assign head_next_o[port]        = next_q[head_index];
    assign head_next_word_o[port]   = next_word_q[head_index];
    assign head_next_writes_o[port] = next_writes_q[head_index];
  end

  logic [OpBits-1:0] read_index;

  assign read_index     = read_entry_i[OpBits-1:0];
  assign read_control_o = control_q[read_index];

  // FREE VECTOR
  // An entry freed at I is read in R. If K takes it again in that cycle, the control
  // flops and the RAM still return the old contents, since both are written at the edge.
  logic [OpBits-1:0] link_index;

  assign link_index = link_from_i[OpBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q         <= '1;
      kept_found_q   <= 1'b1;
      kept_index_q   <= '0;
      popped_q       <= 1'b0;
      popped_index_q <= '0;
      next_q         <= '0;
      next_word_q    <= '0;
      next_writes_q  <= '0;
    end else begin
      if (!write_valid_i) begin
        kept_found_q <= kept_found;
        kept_index_q <= kept_index;
      end else if (took_popped) begin
        kept_found_q <= kept_found_popped;
        kept_index_q <= kept_index_popped;
      end else begin
        kept_found_q <= kept_found_kept;
        kept_index_q <= kept_index_kept;
      end
      popped_q       <= pop_valid_i;
      popped_index_q <= pop_index;
      // A pop frees its entry a cycle late, from registers. Until then only the popped
      // offer above can hand it out, and an allocation of it wins.
      if (popped_q) begin
        free_q[popped_index_q] <= 1'b1;
      end
      if (write_valid_i) begin
        free_q[free_index] <= 1'b0;
      end
      if (link_valid_i) begin
        next_q[link_index]        <= free_entry_o;
        next_word_q[link_index]   <= write_control_i.word;
        next_writes_q[link_index] <= kind_writes(write_control_i.kind);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumOps; entry++) begin
        control_q[entry] <= '0;
      end
    end else if (write_valid_i) begin
      control_q[free_index] <= write_control_i;
    end
  end

  // OPERAND RAM
  bfa_ram_1r1w #(
      .Depth    (NumOps),
      .Width    (OperandWidth),
      .MaskWidth(1)
  ) u_operands (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ren_i  (read_valid_i),
      .raddr_i(read_index),
      .rdata_o(operands_o),
      .wen_i  (write_valid_i),
      .waddr_i(free_index),
      .wdata_i(write_operands_i),
      .wmask_i(1'b1)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_indexes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!link_valid_i || 32'(link_from_i) < NumOps) && (!pop_valid_i || 32'(pop_entry_i) < NumOps)
      && (!read_valid_i || 32'(read_entry_i) < NumOps));

  // The offer is a free entry, or the one popped in the previous cycle. An entry freed a
  // cycle late shows up in the search only from the next cycle.
  a_free_pick_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o |-> free_q[free_index] || popped_q && free_index == popped_index_q);

  a_free_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_valid_o |-> (free_q & ~$past(
      free_q
  )) == free_q);

  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> free_valid_o);

  a_pop_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> !free_q[pop_index]);

  a_link_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_valid_i |-> write_valid_i && !free_q[link_index]);

  a_read_follows_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> $past(
      pop_valid_i
  ) && $past(
      pop_index
  ) == read_index);
`endif

endmodule
