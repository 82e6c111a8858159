// Checks that every control output is known after reset, from a start with every register unknown.
module tb_reset_x;
  import bfa_pkg::*;

`ifdef BFA_DUAL_DIE
  localparam bfa_cfg_t Cfg = BfaDualDieCfg;
`else
  localparam bfa_cfg_t Cfg = BfaDefaultCfg;
`endif
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumThreads = Cfg.num_threads;
  localparam int unsigned PeerWakes = peer_wake_width(Cfg.peer_threads);
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 500;

  logic clk;
  logic rst_n;
  logic [TimeWidth-1:0] timebase;

  // Only the handshakes of the outputs are checked, not their payloads
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_axi_req_t [NumPorts-1:0] axi_req;
  bfa_axi_rsp_t [NumPorts-1:0] axi_rsp;
  logic coh_req_valid;
  bfa_coh_req_t coh_req;
  logic coh_rsp_ready;
  logic coh_snp_ready;
  logic coh_ack_valid;
  bfa_coh_ack_t coh_ack;
  bfa_apb_req_t apb_req;
  bfa_apb_rsp_t apb_rsp;
  bfa_fwd_req_t fwd_req;
  bfa_fwd_rsp_t fwd_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PeerWakes-1:0] fwd_wake;
  logic fwd_req_valid;
  logic fwd_req_ready;
  logic fwd_rsp_valid;
  logic fwd_rsp_ready;
  logic link_alive;
  logic link_ready;
  logic [NumThreads-1:0] wake;
  logic irq;

  // IDLE INPUTS
  // Payloads are zero, not unknown, so that a known output cannot come from the
  // inputs being tidy while the handshakes are off.
  assign axi_req = '0;
  assign apb_req = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) timebase <= timebase + 1;

  // DEVICE UNDER TEST
  // A netlist has no parameters, so the single-die top is built without them as the
  // dual-die one is built with them.
  if (Cfg.peer_threads == 0) begin : g_single
    bfa_top dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .axi_req_i      (axi_req),
        .axi_rsp_o      (axi_rsp),
        .coh_req_valid_o(coh_req_valid),
        .coh_req_ready_i(1'b0),
        .coh_req_o      (coh_req),
        .coh_rsp_valid_i(1'b0),
        .coh_rsp_ready_o(coh_rsp_ready),
        .coh_rsp_i      ('0),
        .coh_snp_valid_i(1'b0),
        .coh_snp_ready_o(coh_snp_ready),
        .coh_snp_i      ('0),
        .coh_ack_valid_o(coh_ack_valid),
        .coh_ack_ready_i(1'b0),
        .coh_ack_o      (coh_ack),
        .fwd_req_valid_o(fwd_req_valid),
        .fwd_req_ready_i(1'b0),
        .fwd_req_o      (fwd_req),
        .fwd_req_valid_i(1'b0),
        .fwd_req_ready_o(fwd_req_ready),
        .fwd_req_i      ('0),
        .fwd_rsp_valid_o(fwd_rsp_valid),
        .fwd_rsp_ready_i(1'b0),
        .fwd_rsp_o      (fwd_rsp),
        .fwd_rsp_valid_i(1'b0),
        .fwd_rsp_ready_o(fwd_rsp_ready),
        .fwd_rsp_i      ('0),
        .fwd_wake_o     (fwd_wake),
        .fwd_wake_i     ('0),
        .link_alive_o   (link_alive),
        .link_alive_i   (1'b0),
        .link_ready_o   (link_ready),
        .link_ready_i   (1'b0),
        .apb_req_i      (apb_req),
        .apb_rsp_o      (apb_rsp),
        .timebase_i     (timebase),
        .wake_o         (wake),
        .irq_o          (irq)
    );
  end else begin : g_dual
    bfa_top #(
        .Cfg(Cfg)
    ) dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .axi_req_i      (axi_req),
        .axi_rsp_o      (axi_rsp),
        .coh_req_valid_o(coh_req_valid),
        .coh_req_ready_i(1'b0),
        .coh_req_o      (coh_req),
        .coh_rsp_valid_i(1'b0),
        .coh_rsp_ready_o(coh_rsp_ready),
        .coh_rsp_i      ('0),
        .coh_snp_valid_i(1'b0),
        .coh_snp_ready_o(coh_snp_ready),
        .coh_snp_i      ('0),
        .coh_ack_valid_o(coh_ack_valid),
        .coh_ack_ready_i(1'b0),
        .coh_ack_o      (coh_ack),
        .fwd_req_valid_o(fwd_req_valid),
        .fwd_req_ready_i(1'b0),
        .fwd_req_o      (fwd_req),
        .fwd_req_valid_i(1'b0),
        .fwd_req_ready_o(fwd_req_ready),
        .fwd_req_i      ('0),
        .fwd_rsp_valid_o(fwd_rsp_valid),
        .fwd_rsp_ready_i(1'b0),
        .fwd_rsp_o      (fwd_rsp),
        .fwd_rsp_valid_i(1'b0),
        .fwd_rsp_ready_o(fwd_rsp_ready),
        .fwd_rsp_i      ('0),
        .fwd_wake_o     (fwd_wake),
        .fwd_wake_i     ('0),
        .link_alive_o   (link_alive),
        .link_alive_i   (1'b0),
        .link_ready_o   (link_ready),
        .link_ready_i   (1'b0),
        .apb_req_i      (apb_req),
        .apb_rsp_o      (apb_rsp),
        .timebase_i     (timebase),
        .wake_o         (wake),
        .irq_o          (irq)
    );
  end

  // CONTROL OUTPUTS

  function automatic string unknown_controls();
    string names = "";
    for (int port = 0; port < NumPorts; port++) begin
      if ($isunknown(axi_rsp[port].aw_ready)) names = {names, $sformatf(" aw_ready[%0d]", port)};
      if ($isunknown(axi_rsp[port].w_ready)) names = {names, $sformatf(" w_ready[%0d]", port)};
      if ($isunknown(axi_rsp[port].b_valid)) names = {names, $sformatf(" b_valid[%0d]", port)};
      if ($isunknown(axi_rsp[port].ar_ready)) names = {names, $sformatf(" ar_ready[%0d]", port)};
      if ($isunknown(axi_rsp[port].r_valid)) names = {names, $sformatf(" r_valid[%0d]", port)};
    end
    if ($isunknown(coh_req_valid)) names = {names, " coh_req_valid"};
    if (coh_req_valid === 1'b1 && $isunknown(coh_req.evict_valid))
      names = {names, " coh_req.evict_valid"};
    if ($isunknown(coh_rsp_ready)) names = {names, " coh_rsp_ready"};
    if ($isunknown(coh_snp_ready)) names = {names, " coh_snp_ready"};
    if ($isunknown(coh_ack_valid)) names = {names, " coh_ack_valid"};
    if ($isunknown(fwd_req_valid)) names = {names, " fwd_req_valid"};
    if ($isunknown(fwd_req_ready)) names = {names, " fwd_req_ready"};
    if ($isunknown(fwd_rsp_valid)) names = {names, " fwd_rsp_valid"};
    if ($isunknown(fwd_rsp_ready)) names = {names, " fwd_rsp_ready"};
    if ($isunknown(link_alive)) names = {names, " link_alive"};
    if ($isunknown(link_ready)) names = {names, " link_ready"};
    if (Cfg.peer_threads != 0 && $isunknown(fwd_wake))
      names = {names, $sformatf(" fwd_wake (%0d bits)", $countbits(fwd_wake, 'x, 'z))};
    if ($isunknown(apb_rsp.pready)) names = {names, " pready"};
    if ($isunknown(apb_rsp.pslverr)) names = {names, " pslverr"};
    if ($isunknown(wake)) names = {names, $sformatf(" wake (%0d bits)", $countbits(wake, 'x, 'z))};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  // TEST
  // Reset falls after time zero so that the asynchronous clear sees an edge, and
  // rises between clock edges. The outputs are sampled just before each rising
  // edge, from the first edge after reset on.
  initial begin
    int failed_cycles;
    failed_cycles = 0;
    timebase = 64'h0000_0000_0000_1000;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      string names;
      @(negedge clk);
      #4;
      names = unknown_controls();
      if (names != "") begin
        failed_cycles++;
        if (failed_cycles <= 10) $error("cycle %0d after reset: unknown%s", cycle, names);
      end
    end

    if (failed_cycles != 0) begin
      $error("%0d of %0d cycles after reset had unknown control outputs", failed_cycles,
             CheckCycles);
      $display("TEST FAILED");
    end else begin
      $display("%0d cycles after reset checked, every control output known", CheckCycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
