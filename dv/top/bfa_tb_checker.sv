// The checker watches only the handshake, ID and reset fields of each bus, and keeps its counts
// with blocking updates because a response and a request of one ID can meet in a cycle
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module bfa_tb_checker
  import bfa_pkg::*;
  import bfa_tb_pkg::bfa_report;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input bfa_axi_req_t [  3:0] axi_req_i,
    input bfa_axi_rsp_t [  3:0] axi_rsp_i,
    input logic                 coh_req_valid_i,
    input logic                 coh_req_ready_i,
    input bfa_coh_req_t         coh_req_i,
    input logic                 coh_rsp_valid_i,
    input logic                 coh_rsp_ready_i,
    input bfa_coh_rsp_t         coh_rsp_i,
    input logic                 coh_snp_valid_i,
    input logic                 coh_snp_ready_i,
    input bfa_coh_snp_t         coh_snp_i,
    input logic                 coh_ack_valid_i,
    input logic                 coh_ack_ready_i,
    input bfa_coh_ack_t         coh_ack_i,
    input bfa_apb_req_t         apb_req_i,
    input bfa_apb_rsp_t         apb_rsp_i,
    input logic         [127:0] wake_i,
    input logic                 irq_i,
    input logic         [  3:0] accept_i
);

  // AXI HANDSHAKES
  for (genvar port = 0; port < 4; port++) begin : g_port
    // Unit outputs
    b_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i[port].b_valid && !axi_req_i[port].b_ready |=> axi_rsp_i[port].b_valid && $stable(
        axi_rsp_i[port].b
    ))
    else bfa_report::fail($sformatf("port %0d: B changed or dropped before BREADY", port));
    r_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i[port].r_valid && !axi_req_i[port].r_ready |=> axi_rsp_i[port].r_valid && $stable(
        axi_rsp_i[port].r
    ))
    else bfa_report::fail($sformatf("port %0d: R changed or dropped before RREADY", port));
    reset_quiet_a :
    assert property (@(posedge clk_i) !rst_ni |-> !(axi_rsp_i[port].aw_ready || axi_rsp_i[port].w_ready || axi_rsp_i[port].b_valid || axi_rsp_i[port].ar_ready || axi_rsp_i[port].r_valid))
    else bfa_report::fail($sformatf("port %0d: READY or VALID high in reset", port));

    // Bench outputs
    aw_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i[port].aw_valid && !axi_rsp_i[port].aw_ready |=> axi_req_i[port].aw_valid && $stable(
        axi_req_i[port].aw
    ))
    else bfa_report::fail($sformatf("port %0d: bench broke the AW handshake", port));
    w_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i[port].w_valid && !axi_rsp_i[port].w_ready |=> axi_req_i[port].w_valid && $stable(
        axi_req_i[port].w
    ))
    else bfa_report::fail($sformatf("port %0d: bench broke the W handshake", port));
    ar_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i[port].ar_valid && !axi_rsp_i[port].ar_ready |=> axi_req_i[port].ar_valid && $stable(
        axi_req_i[port].ar
    ))
    else bfa_report::fail($sformatf("port %0d: bench broke the AR handshake", port));
  end

  // COHERENCE HANDSHAKES
  coh_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_req_valid_i && !coh_req_ready_i |=> coh_req_valid_i && $stable(
      coh_req_i
  ))
  else bfa_report::fail($sformatf("coherence req changed or dropped before ready"));
  coh_ack_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_ack_valid_i && !coh_ack_ready_i |=> coh_ack_valid_i && $stable(
      coh_ack_i
  ))
  else bfa_report::fail($sformatf("coherence ack changed or dropped before ready"));
  coh_rsp_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_rsp_valid_i && !coh_rsp_ready_i |=> coh_rsp_valid_i && $stable(
      coh_rsp_i
  ))
  else bfa_report::fail($sformatf("bench broke the DATA_UNIQUE handshake"));
  coh_snp_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_snp_valid_i && !coh_snp_ready_i |=> coh_snp_valid_i && $stable(
      coh_snp_i
  ))
  else bfa_report::fail($sformatf("bench broke the snoop handshake"));
  coh_reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !(coh_req_valid_i || coh_rsp_ready_i || coh_snp_ready_i || coh_ack_valid_i))
  else bfa_report::fail($sformatf("coherence READY or VALID high in reset"));

  // APB, INTERRUPT AND WAKE LINES
  apb_reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_i.pready && !irq_i)
  else bfa_report::fail($sformatf("PREADY or irq_o high in reset"));

  wake_reset_a :
  assert property (@(posedge clk_i) !rst_ni || $rose(rst_ni) |-> &wake_i)
  else bfa_report::fail($sformatf("wake_o not all ones in reset or in the first cycle after it"));

  // READY AFTER RESET AND APB WAIT STATE
  // The address and coherence READYs are registered, so they are low in the first cycle after
  // reset and high in the second. Every APB access phase lasts exactly two cycles. These checks
  // are procedural because the simulators differ on sequence operators.
  int unsigned cycles_up;  // edges with rst_ni high since the last reset
  int unsigned apb_waits;
  logic        any_ready;
  logic        all_ready;

  always_comb begin
    any_ready = coh_rsp_ready_i || coh_snp_ready_i;
    all_ready = coh_rsp_ready_i && coh_snp_ready_i;
    for (int port = 0; port < 4; port++) begin
      any_ready |= axi_rsp_i[port].aw_ready || axi_rsp_i[port].ar_ready;
      all_ready &= axi_rsp_i[port].aw_ready && axi_rsp_i[port].ar_ready;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_up <= 0;
      apb_waits <= 0;
    end else begin
      if (cycles_up == 0 && any_ready)
        bfa_report::fail(
            "AWREADY, ARREADY or a coherence rsp or snp READY high in the first cycle after reset");
      if (cycles_up == 1 && !all_ready)
        bfa_report::fail(
            "AWREADY, ARREADY and the coherence rsp and snp READYs not all high in the second cycle after reset");
      if (cycles_up == 2 && !coh_rsp_ready_i)
        bfa_report::fail("coh_rsp_ready_o low after the second cycle after reset");
      if (cycles_up < 2) cycles_up <= cycles_up + 1;

      if (apb_req_i.psel && apb_req_i.penable) begin
        if (apb_waits == 0 && apb_rsp_i.pready)
          bfa_report::fail("APB transfer completed without its wait state");
        if (apb_waits != 0 && !apb_rsp_i.pready)
          bfa_report::fail("APB access phase with more than one wait state");
        apb_waits <= apb_rsp_i.pready ? 0 : apb_waits + 1;
      end else begin
        apb_waits <= 0;
      end
    end
  end

  // RESPONSES WITHOUT A TRANSACTION
  // Every B needs a write whose AW was taken and not yet answered, and every R beat a read or an
  // atomic with read data. The check is on VALID, so a response held by a low READY is caught
  // too, and it runs from the first cycle after reset.
  int unsigned writes_open[4][256];
  int unsigned reads_open[4][256];
  logic [3:0] b_held;
  logic [3:0] r_held;

  function automatic logic atomic_with_data(logic [5:0] atop);
    return atop[5:4] == AtopLoad || atop == AtopSwap || atop == AtopCompare;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (writes_open[port, id]) begin
        writes_open[port][id] = 0;
        reads_open[port][id]  = 0;
      end
      b_held <= '0;
      r_held <= '0;
    end else begin
      for (int port = 0; port < 4; port++) begin
        bfa_axi_req_t req;
        bfa_axi_rsp_t rsp;
        req = axi_req_i[port];
        rsp = axi_rsp_i[port];

        // Checks, against the transactions taken before this cycle
        if (rsp.b_valid && !b_held[port] && writes_open[port][rsp.b.id] == 0)
          bfa_report::fail($sformatf(
                           "port %0d: B with ID %02h and no write outstanding", port, rsp.b.id));
        if (rsp.r_valid && !r_held[port] && reads_open[port][rsp.r.id] == 0)
          bfa_report::fail($sformatf(
                           "port %0d: R with ID %02h and no read outstanding", port, rsp.r.id));
        b_held[port] <= rsp.b_valid && !req.b_ready;
        r_held[port] <= rsp.r_valid && !req.r_ready;

        // Handshakes of this cycle
        if (req.aw_valid && rsp.aw_ready) begin
          writes_open[port][req.aw.id]++;
          if (atomic_with_data(req.aw.atop)) reads_open[port][req.aw.id]++;
        end
        if (req.ar_valid && rsp.ar_ready) reads_open[port][req.ar.id]++;
        if (rsp.b_valid && req.b_ready && writes_open[port][rsp.b.id] != 0)
          writes_open[port][rsp.b.id]--;
        if (rsp.r_valid && req.r_ready && rsp.r.last && reads_open[port][rsp.r.id] != 0)
          reads_open[port][rsp.r.id]--;
      end
    end
  end

  // W AFTER AW
  // A port takes W beats only after their AW, and WREADY comes from a register, so every W
  // handshake needs a beat owed by an AW taken in an earlier cycle. In particular no W is taken
  // in the first two cycles after reset, because no AW can be taken before the end of the second.
  int unsigned beats_owed[4];

  // The stimulus that lets this check fail: a W beat offered while no AW owes one, alone or in
  // the cycle of its own AW handshake
  int w_offer;
  covergroup w_offer_cg;
    w_offer_cp: coverpoint w_offer {bins ahead_of_aw = {1}; bins with_aw = {2};}
  endgroup
  w_offer_cg w_offer_cover = new();

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (beats_owed[port]) beats_owed[port] = 0;
    end else begin
      for (int port = 0; port < 4; port++) begin
        if (axi_req_i[port].w_valid && beats_owed[port] == 0) begin
          w_offer = axi_req_i[port].aw_valid && axi_rsp_i[port].aw_ready ? 2 : 1;
          w_offer_cover.sample();
        end
        if (axi_req_i[port].w_valid && axi_rsp_i[port].w_ready) begin
          if (beats_owed[port] == 0)
            bfa_report::fail($sformatf("port %0d: W beat taken before its AW", port));
          else beats_owed[port]--;
        end
        if (axi_req_i[port].aw_valid && axi_rsp_i[port].aw_ready)
          beats_owed[port] += int'(axi_req_i[port].aw.len) + 1;
      end
    end
  end

  // DISPATCHER
  one_acceptance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(accept_i))
  else bfa_report::fail($sformatf("dispatcher accepted more than one operation in a cycle"));

endmodule
