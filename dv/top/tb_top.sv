module tb_top;
  import bfa_pkg::*;
  import bfa_tb_pkg::*;

  localparam int unsigned NumPorts = 4;

  // CLOCK, RESET AND TIMEBASE

  logic clk;
  longint unsigned watchdog_cycles = 400000;
  longint unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bfa_unit_bus unit (.clk(clk));

  initial begin
    logic [TimeWidth-1:0] start;
    cycles = 0;
    start  = 64'h0000_0000_FFFF_F000;
    void'($value$plusargs("timebase=%h", start));
    unit.timebase = start;

    // Falls after time zero, so that every simulator sees the edge of the asynchronous reset
    unit.rst_n = 1'b1;
    #1 unit.rst_n = 1'b0;
  end

  // The timebase runs through reset, as the cores' does
  always @(posedge clk) begin
    unit.timebase <= unit.timebase + 1;
    cycles <= cycles + 1;
    if (cycles == watchdog_cycles) begin
      $error("watchdog: test still running after %0d cycles", watchdog_cycles);
      void'(bfa_report::verdict());
      $finish;
    end
  end

  // PORTS

  bfa_axi_bus axi[NumPorts] (
      .clk  (clk),
      .rst_n(unit.rst_n)
  );
  bfa_coh_bus coh (
      .clk  (clk),
      .rst_n(unit.rst_n)
  );
  bfa_apb_bus apb (
      .clk  (clk),
      .rst_n(unit.rst_n)
  );

  bfa_axi_req_t [NumPorts-1:0] axi_req;
  bfa_axi_rsp_t [NumPorts-1:0] axi_rsp;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign axi_req[port] = axi[port].req;
    assign axi[port].rsp = axi_rsp[port];
  end

  // DEVICE UNDER TEST
  logic link_valid_out;
  logic link_ready_out;
  logic link_level_out;
  logic fwd_req_valid;
  logic fwd_req_ready;
  logic fwd_rsp_valid;
  logic fwd_rsp_ready;
  logic fwd_wake;
  logic link_alive;
  logic link_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  bfa_fwd_req_t fwd_req;
  bfa_fwd_rsp_t fwd_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // The default configuration, so that a netlist, which has no parameters, fits here too
  bfa_top dut (
      .clk_i          (clk),
      .rst_ni         (unit.rst_n),
      .axi_req_i      (axi_req),
      .axi_rsp_o      (axi_rsp),
      .coh_req_valid_o(coh.req_valid),
      .coh_req_ready_i(coh.req_ready),
      .coh_req_o      (coh.req),
      .coh_rsp_valid_i(coh.rsp_valid),
      .coh_rsp_ready_o(coh.rsp_ready),
      .coh_rsp_i      (coh.rsp),
      .coh_snp_valid_i(coh.snp_valid),
      .coh_snp_ready_o(coh.snp_ready),
      .coh_snp_i      (coh.snp),
      .coh_ack_valid_o(coh.ack_valid),
      .coh_ack_ready_i(coh.ack_ready),
      .coh_ack_o      (coh.ack),
      .fwd_req_valid_o(fwd_req_valid),
      .fwd_req_ready_i(1'b1),
      .fwd_req_o      (fwd_req),
      .fwd_req_valid_i(1'b0),
      .fwd_req_ready_o(fwd_req_ready),
      .fwd_req_i      ('0),
      .fwd_rsp_valid_o(fwd_rsp_valid),
      .fwd_rsp_ready_i(1'b1),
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
      .apb_req_i      (apb.req),
      .apb_rsp_o      (apb.rsp),
      .timebase_i     (unit.timebase),
      .wake_o         (unit.wake),
      .irq_o          (unit.irq)
  );

  // A single-die build drives nothing onto the link
  assign link_valid_out = fwd_req_valid || fwd_rsp_valid || fwd_wake;
  assign link_ready_out = fwd_req_ready || fwd_rsp_ready;
  assign link_level_out = link_alive || link_ready;

  a_link_inert :
  assert property (@(posedge clk) !link_valid_out && !link_ready_out && !link_level_out);

  // Observation points of the memory pipeline that the specification names
`ifdef GATE_LEVEL
  // A netlist keeps no internal names, so the probes rest and the models work from the ports
  assign unit.accept = '0;
  assign unit.accept_req = '{default: '0};
  assign unit.offer = '0;
  assign unit.ready = '0;
  assign unit.executed = 1'b0;
  assign unit.executed_tag = '0;
  assign unit.snoop_taken = 1'b0;
`else
  for (genvar port = 0; port < NumPorts; port++) begin : g_accept
    assign unit.accept[port] = dut.u_mem_pipe.req_valid_i[port] && dut.u_mem_pipe.req_ready_o[port];
    assign unit.accept_req[port] = dut.u_mem_pipe.req_i[port];
    assign unit.offer[port] = dut.u_mem_pipe.req_valid_i[port];
    assign unit.ready[port] = dut.u_mem_pipe.req_ready_o[port];
  end
  assign unit.executed = dut.u_mem_pipe.resp_valid_o;
  assign unit.executed_tag = dut.u_mem_pipe.resp_o.tag;
  assign unit.snoop_taken = dut.u_mem_pipe.snoop_valid_i && dut.u_mem_pipe.snoop_ready_o;
`endif

  // Acceptance points of the sync lane, and what the sync model samples with them
  sync_probe_if sync_bus (.clk(clk));

  assign sync_bus.rst_n = unit.rst_n;
  assign sync_bus.timebase = unit.timebase;
  assign sync_bus.wake = unit.wake;
  assign sync_bus.irq = unit.irq;
  assign sync_bus.apb_req = apb.req;
  assign sync_bus.apb_rsp = apb.rsp;
`ifdef GATE_LEVEL
  assign sync_bus.lock_valid = 1'b0;
  assign sync_bus.lock_ready = 1'b0;
  assign sync_bus.lock_cmd = '0;
  assign sync_bus.barrier_valid = 1'b0;
  assign sync_bus.barrier_ready = 1'b0;
  assign sync_bus.barrier_cmd = '0;
`else
  assign sync_bus.lock_valid = dut.u_lock_engine.cmd_valid_i;
  assign sync_bus.lock_ready = dut.u_lock_engine.cmd_ready_o;
  assign sync_bus.lock_cmd = dut.u_lock_engine.cmd_i;
  assign sync_bus.barrier_valid = dut.u_barrier.cmd_valid_i;
  assign sync_bus.barrier_ready = dut.u_barrier.cmd_ready_o;
  assign sync_bus.barrier_cmd = dut.u_barrier.cmd_i;
`endif
  assign sync_bus.revoke_valid = 1'b0;
  assign sync_bus.revoke_ready = 1'b0;
  assign sync_bus.revoke_lock  = '0;
  assign sync_bus.revoke_node  = '0;

  bfa_tb_checker protocol_checker (
      .clk_i          (clk),
      .rst_ni         (unit.rst_n),
      .axi_req_i      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .coh_req_valid_i(coh.req_valid),
      .coh_req_ready_i(coh.req_ready),
      .coh_req_i      (coh.req),
      .coh_rsp_valid_i(coh.rsp_valid),
      .coh_rsp_ready_i(coh.rsp_ready),
      .coh_rsp_i      (coh.rsp),
      .coh_snp_valid_i(coh.snp_valid),
      .coh_snp_ready_i(coh.snp_ready),
      .coh_snp_i      (coh.snp),
      .coh_ack_valid_i(coh.ack_valid),
      .coh_ack_ready_i(coh.ack_ready),
      .coh_ack_i      (coh.ack),
      .apb_req_i      (apb.req),
      .apb_rsp_i      (apb.rsp),
      .wake_i         (unit.wake),
      .irq_i          (unit.irq),
      .accept_i       (unit.accept)
  );

  // TEST

  initial begin
    virtual bfa_axi_bus ports[NumPorts];
    bfa_env env;
    bfa_test test;
    string name;

    name = "mem_smoke";
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("verbose=%d", bfa_report::verbosity));
    void'($value$plusargs("max_errors=%d", bfa_report::max_errors));
    bfa_report::test_name = name;

    ports[0] = axi[0];
    ports[1] = axi[1];
    ports[2] = axi[2];
    ports[3] = axi[3];
    env = new(unit, ports, coh, apb, sync_bus);
`ifdef GATE_LEVEL
    env.ports_only();
`endif
    env.apb.idle();
    foreach (env.axi[port]) env.axi[port].idle();
    env.home.idle();

    test = bfa_mem_tests::create(name);
    if (test == null) test = sync_tests::create(name);
    if (test == null) test = bfa_directed_tests::create(name);
    if (test == null) test = bfa_coverage_tests::create(name);
    if (test == null) test = bfa_spec_tests::create(name);
    if (test == null) test = bfa_pick_tests::create(name);
    if (test == null) test = sync_stress_tests::create(name);
    if (test == null) test = sync_cv_tests::create(name);
    if (test == null) test = bfa_storm_tests::create(name);
    if (test == null) test = sync_cv_random_tests::create(name);
    if (test == null) test = sync_cv_edge_tests::create(name);
    if (test == null) test = sync_traffic_walk_tests::create(name);
    if (test == null) test = sync_peer_bit_tests::create(name);
    if (test == null) begin
      $error("no test named %s", name);
      $finish;
    end
    bfa_report::min_checks = test.min_checks;

    fork
      env.run();
    join_none
    env.release_reset(5);
    env.enable_errors();
    test.run(env);
    void'(bfa_report::verdict());
    $finish;
  end

endmodule
