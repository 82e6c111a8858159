// Line store: tags and states of the held lines, victim choice and the line RAM.
module bfa_line_store
  import bfa_pkg::*;
  import bfa_mem_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T
    input  logic [LineAddrWidth-1:0] lookup_line_i,
    output logic [Cfg.num_lines-1:0] lookup_match_o,

    // Slot state
    output logic     [Cfg.num_lines-1:0]                    valid_o,       // held and not evicting
    output logic     [Cfg.num_lines-1:0]                    unique_o,
    output logic     [Cfg.num_lines-1:0]                    dirty_o,
    output logic     [Cfg.num_lines-1:0]                    evicting_o,
    output logic     [Cfg.num_lines-1:0]                    snoop_o,
    output logic     [Cfg.num_lines-1:0]                    tracked_o,
    output logic     [Cfg.num_lines-1:0][LineAddrWidth-1:0] tag_o,
    output bfa_snp_e [Cfg.num_lines-1:0]                    snoop_kind_o,
    output logic     [Cfg.num_lines-1:0][ SnoopIdWidth-1:0] snoop_id_o,

    // Victim choice
    input  logic [Cfg.num_lines-1:0] inflight_i,
    input  logic [Cfg.num_lines-1:0] exclude_i,
    output logic                     victim_valid_o,
    output logic [  SlotIdWidth-1:0] victim_slot_o,

    // Updates from K
    input logic                        reserve_valid_i,
    input logic     [ SlotIdWidth-1:0] reserve_slot_i,
    input logic                        victim_take_i,
    input logic                        snoop_mark_valid_i,
    input logic     [ SlotIdWidth-1:0] snoop_mark_slot_i,
    input bfa_snp_e                    snoop_mark_kind_i,
    input logic     [SnoopIdWidth-1:0] snoop_mark_id_i,
    input logic                        snoop_drop_valid_i,
    input logic     [ SlotIdWidth-1:0] snoop_drop_slot_i,

    // Updates from I
    input logic                     acquire_issue_i,
    input logic                     fill_issue_i,
    input logic                     snoop_read_i,
    input logic [  SlotIdWidth-1:0] acquire_slot_i,
    input logic [  SlotIdWidth-1:0] fill_slot_i,
    input logic [  SlotIdWidth-1:0] snoop_slot_i,
    input logic [LineAddrWidth-1:0] acquire_line_i,
    input logic [Cfg.num_lines-1:0] release_i,

    // Updates from W
    input logic                   dirty_set_i,
    input logic [SlotIdWidth-1:0] dirty_slot_i,

    // Line RAM: read in R with data in X1, write in W
    input  logic                   read_valid_i,
    input  logic [SlotIdWidth-1:0] read_slot_i,
    output logic [  LineWidth-1:0] read_data_o,
    input  logic                   write_valid_i,
    input  logic [SlotIdWidth-1:0] write_slot_i,
    input  logic [  LineWidth-1:0] write_data_i,
    input  logic [  LineBytes-1:0] write_mask_i
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned SlotBits = $clog2(NumLines);

  // SLOT STATE
  // An evicting slot keeps its old tag and state until its tracker's request issues,
  // so a lookup of the old line still finds it and waits for the eviction.
  bfa_line_state_e                                   state_q      [NumLines];
  logic            [NumLines-1:0]                    dirty_q;
  logic            [NumLines-1:0]                    evicting_q;
  logic            [NumLines-1:0]                    snoop_q;
  bfa_snp_e        [NumLines-1:0]                    snoop_kind_q;
  logic            [NumLines-1:0][ SnoopIdWidth-1:0] snoop_id_q;
  logic            [NumLines-1:0]                    tracked_q;
  logic            [NumLines-1:0][LineAddrWidth-1:0] tag_q;
  logic            [SlotBits-1:0]                    pointer_q;

  // LOOKUP
  for (genvar slot = 0; slot < NumLines; slot++) begin : g_lookup
    assign lookup_match_o[slot] = state_q[slot] != LineInvalid && tag_q[slot] == lookup_line_i;
    assign valid_o[slot]        = state_q[slot] != LineInvalid && !evicting_q[slot];
    assign unique_o[slot]       = state_q[slot] == LineUnique;
  end

  assign dirty_o      = dirty_q;
  assign evicting_o   = evicting_q;
  assign snoop_o      = snoop_q;
  assign snoop_kind_o = snoop_kind_q;
  assign snoop_id_o   = snoop_id_q;
  assign tracked_o    = tracked_q;
  assign tag_o        = tag_q;

  // VICTIM CHOICE
  logic [NumLines-1:0] eligible;
  logic [SlotBits-1:0] victim_index;

  assign eligible = ~tracked_q & ~inflight_i & ~snoop_q & ~evicting_q & ~exclude_i;

  bfa_rotate_pick #(
      .Width(NumLines)
  ) u_victim_pick (
      .request_i(eligible),
      .pointer_i(pointer_q),
      .found_o  (victim_valid_o),
      .index_o  (victim_index)
  );

  assign victim_slot_o = SlotIdWidth'(victim_index);

  // SLOT UPDATE
  logic [SlotBits-1:0] reserve_index;
  logic [SlotBits-1:0] mark_index;
  logic [SlotBits-1:0] drop_index;
  logic [SlotBits-1:0] acquire_index;
  logic [SlotBits-1:0] fill_index;
  logic [SlotBits-1:0] snoop_index;
  logic [SlotBits-1:0] dirty_index;

  assign reserve_index = reserve_slot_i[SlotBits-1:0];
  assign mark_index    = snoop_mark_slot_i[SlotBits-1:0];
  assign drop_index    = snoop_drop_slot_i[SlotBits-1:0];
  assign acquire_index = acquire_slot_i[SlotBits-1:0];
  assign fill_index    = fill_slot_i[SlotBits-1:0];
  assign snoop_index   = snoop_slot_i[SlotBits-1:0];
  assign dirty_index   = dirty_slot_i[SlotBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q      <= '0;
      evicting_q   <= '0;
      snoop_q      <= '0;
      snoop_kind_q <= {NumLines{SnpInvalidate}};
      snoop_id_q   <= '0;
      tracked_q    <= '0;
      pointer_q    <= '0;
      for (int slot = 0; slot < NumLines; slot++) begin
        state_q[slot] <= LineInvalid;
      end
    end else begin
      // Release, a cycle after the tracker entry's. A reservation in K wins.
      for (int slot = 0; slot < NumLines; slot++) begin
        if (release_i[slot]) begin
          tracked_q[slot] <= 1'b0;
        end
      end

      // K
      if (reserve_valid_i) begin
        tracked_q[reserve_index] <= 1'b1;
      end
      if (victim_take_i) begin
        tracked_q[victim_index] <= 1'b1;
        pointer_q <= victim_index + 1'b1;
        if (state_q[victim_index] == LineUnique) begin
          evicting_q[victim_index] <= 1'b1;
        end else begin
          state_q[victim_index] <= LineInvalid;
        end
      end
      if (snoop_mark_valid_i) begin
        snoop_q[mark_index]      <= 1'b1;
        snoop_kind_q[mark_index] <= snoop_mark_kind_i;
        snoop_id_q[mark_index]   <= snoop_mark_id_i;
      end
      if (snoop_drop_valid_i) begin
        state_q[drop_index] <= LineInvalid;
        dirty_q[drop_index] <= 1'b0;
      end

      // I
      if (acquire_issue_i && evicting_q[acquire_index]) begin
        evicting_q[acquire_index] <= 1'b0;
        state_q[acquire_index]    <= LineInvalid;
        dirty_q[acquire_index]    <= 1'b0;
      end
      if (snoop_read_i) begin
        snoop_q[snoop_index] <= 1'b0;
        dirty_q[snoop_index] <= 1'b0;
        state_q[snoop_index] <= snoop_kind_q[snoop_index] == SnpShared ? LineShared : LineInvalid;
      end
      if (fill_issue_i) begin
        state_q[fill_index] <= LineUnique;
        dirty_q[fill_index] <= 1'b0;
      end

      // W
      if (dirty_set_i) begin
        dirty_q[dirty_index] <= 1'b1;
      end
    end
  end

  // The tracker's line takes over the tag when its request issues
  always_ff @(posedge clk_i) begin
    if (acquire_issue_i) begin
      tag_q[acquire_index] <= acquire_line_i;
    end
  end

  // LINE RAM
  bfa_ram_1r1w #(
      .Depth    (NumLines),
      .Width    (LineWidth),
      .MaskWidth(LineBytes)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ren_i  (read_valid_i),
      .raddr_i(read_slot_i[SlotBits-1:0]),
      .rdata_o(read_data_o),
      .wen_i  (write_valid_i),
      .waddr_i(write_slot_i[SlotBits-1:0]),
      .wdata_i(write_data_i),
      .wmask_i(write_mask_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic one_slot_per_line();
    for (int first = 0; first < NumLines; first++) begin
      for (int second = first + 1; second < NumLines; second++) begin
        if (state_q[first] != LineInvalid && state_q[second] != LineInvalid
            && tag_q[first] == tag_q[second]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic evicting_consistent();
    for (int slot = 0; slot < NumLines; slot++) begin
      if (evicting_q[slot] && !(tracked_q[slot] && state_q[slot] == LineUnique)) begin
        return 1'b0;
      end
      if (snoop_q[slot] && state_q[slot] != LineUnique) begin
        return 1'b0;
      end
      if (dirty_q[slot] && state_q[slot] != LineUnique) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_one_valid_slot_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_slot_per_line());

  a_slot_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evicting_consistent());

  a_indexes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!reserve_valid_i || 32'(reserve_slot_i) < NumLines)
      && (!snoop_mark_valid_i || 32'(snoop_mark_slot_i) < NumLines)
      && (!snoop_drop_valid_i || 32'(snoop_drop_slot_i) < NumLines)
      && (!acquire_issue_i || 32'(acquire_slot_i) < NumLines)
      && (!fill_issue_i || 32'(fill_slot_i) < NumLines)
      && (!snoop_read_i || 32'(snoop_slot_i) < NumLines)
      && (!dirty_set_i || 32'(dirty_slot_i) < NumLines)
      && (!read_valid_i || 32'(read_slot_i) < NumLines)
      && (!write_valid_i || 32'(write_slot_i) < NumLines));

  a_victim_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_take_i |-> victim_valid_o);

  a_reserve_untracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_valid_i |-> !tracked_q[reserve_index] && valid_o[reserve_index]);

  a_mark_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_mark_valid_i |-> unique_o[mark_index] && !snoop_q[mark_index]);

  a_snoop_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_read_i |-> snoop_q[snoop_index] && !inflight_i[snoop_index]);

  a_release_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_i & ~tracked_q) == '0);

  a_dirty_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dirty_set_i |-> state_q[dirty_index] == LineUnique);

  a_lookup_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match_o));
`endif

endmodule
