// Two instances on a dual-die package, joined by the testbench's die-to-die adapter
module tb_dual;
  import bfa_pkg::*;
  import bfa_tb_pkg::*;
  import dual_tb_pkg::*;

  localparam bfa_cfg_t Cfg = BfaDualDieCfg;
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumDies = 2;

  // CLOCKS AND TIMEBASE
  // Each die has its own clock, in phase with the other, and the package distributes one timebase

  logic clk_a;
  logic clk_b;
  logic [TimeWidth-1:0] timebase;
  longint unsigned watchdog_cycles = 400000;
  longint unsigned cycles;

  initial begin
    clk_a = 1'b0;
    clk_b = 1'b0;
    forever begin
      #5;
      clk_a = !clk_a;
      clk_b = !clk_b;
    end
  end

  initial begin
    logic [TimeWidth-1:0] start;
    cycles = 0;
    start  = 64'h0000_0000_FFFF_F000;
    void'($value$plusargs("timebase=%h", start));
    timebase = start;
  end

  always @(posedge clk_a) begin
    timebase <= timebase + 1;
    cycles   <= cycles + 1;
    if (cycles == watchdog_cycles) begin
      $error("watchdog: test still running after %0d cycles", watchdog_cycles);
      void'(bfa_report::verdict());
      $finish;
    end
  end

  dual_link_if link (.clk(clk_a));
  assign link.timebase = timebase;

  dual_link_adapter adapter (
      .clk_i(clk_a),
      .link (link)
  );

  // DIES

  for (genvar die = 0; die < NumDies; die++) begin : g_die
    logic clk;
    assign clk = die == 0 ? clk_a : clk_b;

    bfa_unit_bus unit (.clk(clk));
    bfa_coh_bus coh (
        .clk  (clk),
        .rst_n(unit.rst_n)
    );
    bfa_apb_bus apb (
        .clk  (clk),
        .rst_n(unit.rst_n)
    );
    sync_probe_if sync_bus (.clk(clk));

    bfa_axi_req_t [NumPorts-1:0] axi_req;
    bfa_axi_rsp_t [NumPorts-1:0] axi_rsp;

    // One block per port, because Verilator takes no element of an interface array
    // inside a generate block as a virtual interface
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      bfa_axi_bus axi (
          .clk  (clk),
          .rst_n(unit.rst_n)
      );
      assign axi_req[port] = axi.req;
      assign axi.rsp = axi_rsp[port];
    end

    assign unit.timebase   = timebase;
    assign link.rst_n[die] = unit.rst_n;

    // Reset falls after time zero, so that every simulator sees the edge
    initial begin
      unit.rst_n = 1'b1;
      #1 unit.rst_n = 1'b0;
    end

    bfa_top #(
        .Cfg(Cfg)
    ) dut (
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
        .fwd_req_valid_o(link.req_valid_out[die]),
        .fwd_req_ready_i(link.req_ready_in[die]),
        .fwd_req_o      (link.req_out[die]),
        .fwd_req_valid_i(link.req_valid_in[die]),
        .fwd_req_ready_o(link.req_ready_out[die]),
        .fwd_req_i      (link.req_in[die]),
        .fwd_rsp_valid_o(link.rsp_valid_out[die]),
        .fwd_rsp_ready_i(link.rsp_ready_in[die]),
        .fwd_rsp_o      (link.rsp_out[die]),
        .fwd_rsp_valid_i(link.rsp_valid_in[die]),
        .fwd_rsp_ready_o(link.rsp_ready_out[die]),
        .fwd_rsp_i      (link.rsp_in[die]),
        .fwd_wake_o     (link.wake_out[die]),
        .fwd_wake_i     (link.wake_in[die]),
        .link_alive_o   (link.alive_out[die]),
        .link_alive_i   (link.alive_in[die]),
        .link_ready_o   (link.ready_out[die]),
        .link_ready_i   (link.ready_in[die]),
        .apb_req_i      (apb.req),
        .apb_rsp_o      (apb.rsp),
        .timebase_i     (unit.timebase),
        .wake_o         (unit.wake),
        .irq_o          (unit.irq)
    );

    // Observation points that the specification names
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
    assign sync_bus.revoke_valid = 1'b0;
    assign sync_bus.revoke_ready = 1'b0;
    assign sync_bus.revoke_lock = '0;
    assign sync_bus.revoke_node = '0;
`else
    assign sync_bus.lock_valid = dut.u_lock_engine.cmd_valid_i;
    assign sync_bus.lock_ready = dut.u_lock_engine.cmd_ready_o;
    assign sync_bus.lock_cmd = dut.u_lock_engine.cmd_i;
    assign sync_bus.barrier_valid = dut.u_barrier.cmd_valid_i;
    assign sync_bus.barrier_ready = dut.u_barrier.cmd_ready_o;
    assign sync_bus.barrier_cmd = dut.u_barrier.cmd_i;

    assign sync_bus.revoke_valid = dut.u_lock_engine.revoke_valid;
    assign sync_bus.revoke_ready = dut.u_lock_engine.revoke_ready;
    assign sync_bus.revoke_lock = dut.u_lock_engine.revoke.lock;
    assign sync_bus.revoke_node = dut.u_lock_engine.revoke.node;
`endif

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

    dual_link_checker #(
        .Depth     (Cfg.fwd_depth),
        .NumThreads(Cfg.num_threads)
    ) link_checker (
        .clk_i      (clk),
        .rst_ni     (unit.rst_n),
        .req_valid_o(link.req_valid_out[die]),
        .req_ready_i(link.req_ready_in[die]),
        .req_o      (link.req_out[die]),
        .req_valid_i(link.req_valid_in[die]),
        .req_ready_o(link.req_ready_out[die]),
        .rsp_valid_o(link.rsp_valid_out[die]),
        .rsp_ready_i(link.rsp_ready_in[die]),
        .rsp_o      (link.rsp_out[die]),
        .rsp_valid_i(link.rsp_valid_in[die]),
        .rsp_ready_o(link.rsp_ready_out[die]),
        .wake_o     (link.wake_out[die]),
        .alive_o    (link.alive_out[die]),
        .alive_i    (link.alive_in[die]),
        .ready_o    (link.ready_out[die]),
        .ready_i    (link.ready_in[die])
    );
  end

  // TEST

  initial begin
    virtual bfa_axi_bus ports[NumDies][NumPorts];
    virtual bfa_unit_bus unit_buses[NumDies];
    virtual bfa_coh_bus cohs[NumDies];
    virtual bfa_apb_bus apbs[NumDies];
    virtual sync_probe_if probes[NumDies];
    dual_env env;
    dual_test test;
    string name;
    int unsigned latency;

    name = "dual_smoke";
    latency = 3;
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("verbose=%d", bfa_report::verbosity));
    void'($value$plusargs("max_errors=%d", bfa_report::max_errors));
    void'($value$plusargs("link_latency=%d", latency));
    bfa_report::test_name = name;
    link.latency = latency;

    unit_buses[0] = g_die[0].unit;
    unit_buses[1] = g_die[1].unit;
    cohs[0] = g_die[0].coh;
    cohs[1] = g_die[1].coh;
    apbs[0] = g_die[0].apb;
    apbs[1] = g_die[1].apb;
    probes[0] = g_die[0].sync_bus;
    probes[1] = g_die[1].sync_bus;
    ports[0][0] = g_die[0].g_port[0].axi;
    ports[0][1] = g_die[0].g_port[1].axi;
    ports[0][2] = g_die[0].g_port[2].axi;
    ports[0][3] = g_die[0].g_port[3].axi;
    ports[1][0] = g_die[1].g_port[0].axi;
    ports[1][1] = g_die[1].g_port[1].axi;
    ports[1][2] = g_die[1].g_port[2].axi;
    ports[1][3] = g_die[1].g_port[3].axi;
    env = new(unit_buses, ports, cohs, apbs, probes, link);
`ifdef GATE_LEVEL
    env.die[0].ports_only();
    env.die[1].ports_only();
`endif

    test = dual_tests::create(name);
    if (test == null) begin
      $error("no test named %s", name);
      $finish;
    end
    bfa_report::min_checks = test.min_checks;
    test.run(env);
    void'(bfa_report::verdict());
    $finish;
  end

endmodule
