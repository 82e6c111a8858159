// Users extend this to hear of the end of every cycle out of reset, after the model has taken
// the cycle's handshakes
class bfa_cycle_observer extends bfa_axi_observer;
  virtual function void cycle_done(longint cycle);
  endfunction
endclass

class bfa_env;
  localparam int unsigned NumPorts = 4;

  virtual bfa_unit_bus unit;
  bfa_axi_manager axi[NumPorts];
  bfa_apb_driver apb;
  bfa_home home;
  bfa_mem_model model;
  bfa_coverage coverage;
  virtual sync_probe_if probe;
  sync_env sync;  // sync side of the reference model, run in every test
  bfa_cycle_observer cycle_observers[$];

  longint cycle;
  longint first_cycle;  // first cycle after the last reset
  bit held = 1;
  int release_countdown;
  int unsigned resets;
  bit check_memory_at_end = 1;
  int drain_limit = 100000;

  function new(virtual bfa_unit_bus unit_bus, virtual bfa_axi_bus ports[NumPorts],
               virtual bfa_coh_bus coh, virtual bfa_apb_bus apb_bus,
               virtual sync_probe_if sync_probe);
    unit = unit_bus;
    home = new(coh);
    model = new(home);
    coverage = new();
    home.model = model;
    home.coverage = coverage;
    apb = new(apb_bus);
    for (int port = 0; port < NumPorts; port++) begin
      axi[port] = new(ports[port], port);
      axi[port].observers.push_back(model);
      axi[port].observers.push_back(coverage);
    end
    probe = sync_probe;
    sync  = new(this);
  endfunction

  // A netlist has no acceptance probes. The sync model then takes its own lane for them,
  // and the order in which the dispatcher takes the ports goes unchecked.
  function void ports_only();
    model.check_acceptance  = 0;
    sync.model.predict_lane = 1;
  endfunction

  // CYCLE LOOP

  task automatic run();
    fork
      sync.run();
    join_none
    forever begin
      @(posedge unit.clk);
      cycle++;
      if (release_countdown > 0) begin
        release_countdown--;
        if (release_countdown == 0) begin
          unit.rst_n <= 1'b1;
          held = 0;
          first_cycle = cycle + 1;
          model.stamp_origin = first_cycle;
        end
      end
      if (held) continue;

      foreach (axi[port]) axi[port].step(cycle);
      home.step(cycle);
      if (unit.rst_n) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (unit.accept[port]) model.accepted(port, unit.accept_req[port], cycle);
        end
        if (unit.executed) model.executed_count++;
        foreach (cycle_observers[index]) cycle_observers[index].cycle_done(cycle);
      end
    end
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge unit.clk);
  endtask

  function longint timebase();
    return longint'(unit.timebase);
  endfunction

  // RESET

  // Asserts reset at a random point inside a cycle and drops everything in flight. The point is
  // counted from a rising edge so that it never falls on one.
  task automatic assert_reset();
    @(posedge unit.clk);
    repeat ($urandom_range(9, 1)) #1;
    unit.rst_n = 1'b0;
    apb.resets++;
    held = 1;
    foreach (axi[port]) axi[port].flush();
    home.reset();
    model.reset();
    apb.idle();
    resets++;
    bfa_report::note($sformatf("reset asserted in cycle %0d", cycle));
  endtask

  // Deasserts reset at the edge after `cycles` edges. Transactions issued while reset is
  // held are presented in the first cycle after it.
  task automatic release_reset(int cycles = 4);
    release_countdown = cycles < 1 ? 1 : cycles;
    while (held) @(posedge unit.clk);
  endtask

  task automatic reset(int cycles = 4);
    assert_reset();
    release_reset(cycles);
  endtask

  // Enables the interrupt of a random set of error classes, so irq_o is checked in every test
  task automatic enable_errors();
    bit error;
    apb.write(RegErrEnable, 32'($urandom_range(31, 1)), error);
    bfa_report::check(!error, "ErrEnable refused a write");
  endtask

  // Reads the error registers now and then while traffic runs, and sometimes clears them, so
  // the capture windows meet clearing writes. Runs until `polling` drops.
  bit polling;

  task automatic poll_errors(int gap_max = 60);
    bit [ApbAddrWidth-1:0] registers[6] = '{
        RegErrStatus,
        RegErrEnable,
        RegErrCount,
        RegErrInfo,
        RegErrAddrLow,
        RegErrAddrHigh
    };
    polling = 1;
    while (polling) begin
      bit [31:0] data;
      bit error;
      repeat ($urandom_range(gap_max, 1)) @(posedge unit.clk);
      if (!unit.rst_n) continue;
      case ($urandom_range(
          9
      ))
        0: apb.write(RegErrInfo, 32'h8000_0000, error);
        1: apb.write(RegErrStatus, 32'($urandom_range(31)), error);
        2: apb.write(RegErrCount, 32'h0, error);
        default: apb.read(registers[$urandom_range(5)], data, error);
      endcase
    end
  endtask

  // A transfer held through reset is taken at the end of the second cycle after it, the first
  // in which the registered READYs are high
  function bit taken_after_reset(longint handshake);
    return handshake == first_cycle + 1;
  endfunction

  // PAGE ATTRIBUTES

  task automatic set_page_mode(int page, bit through);
    bit [31:0] value;
    bit error;
    bit [ApbAddrWidth-1:0] addr = RegPageBase + ApbAddrWidth'(4 * (page / 32));
    apb.read(addr, value, error);
    value[page%32] = through;
    apb.write(addr, value, error);
    bfa_report::check(!error, $sformatf("page register %04h refused a write", addr));
    model.set_page(page, through, cycle);
  endtask

  task automatic set_all_pages(bit through);
    bit error;
    for (int index = 0; index < 8; index++) begin
      apb.write(RegPageBase + ApbAddrWidth'(4 * index), through ? '1 : '0, error);
      bfa_report::check(!error, "page register refused a write");
    end
    for (int page = 0; page < 256; page++) model.set_page(page, through, cycle);
  endtask

  // TRAFFIC SETTINGS

  function void set_backpressure(int ready_percent, int gap_max);
    foreach (axi[port]) begin
      axi[port].b_ready_percent = ready_percent;
      axi[port].r_ready_percent = ready_percent;
      axi[port].aw_gap_max = gap_max;
      axi[port].w_gap_max = gap_max;
      axi[port].ar_gap_max = gap_max;
    end
  endfunction

  // END OF TEST

  task automatic drain();
    int waited = 0;
    foreach (axi[port]) begin
      while (axi[port].outstanding() != 0 && waited < drain_limit) begin
        @(posedge unit.clk);
        waited++;
      end
    end
    foreach (axi[port]) begin
      bfa_report::check(axi[port].outstanding() == 0, $sformatf(
                        "port %0d: %0d transactions without a response after %0d cycles",
                        port,
                        axi[port].outstanding(),
                        drain_limit
                        ));
      foreach (axi[port].all_open[index])
      if (index < 4) bfa_report::note($sformatf("open: %s", axi[port].all_open[index].describe()));
    end
  endtask

  // Reads every line back through the ports, hands every held line back to the home and
  // compares the home's memory with the model
  task automatic check_memory();
    line_addr_t touched[$];
    line_addr_t held_lines[$];
    bfa_axi_txn reads[$];
    bfa_home_snoop snoops[$];
    int unsigned compared;
    int port = 0;

    home.snoop_per_mille  = 0;
    home.change_per_mille = 0;
    foreach (model.lines[line]) touched.push_back(line);
    foreach (touched[index]) begin
      bfa_axi_txn txn = axi[port].make_read({touched[index], 6'b0}, 4, 3'd4, BurstIncr);
      axi[port].send(txn);
      reads.push_back(txn);
      port = (port + 1) % NumPorts;
    end
    foreach (reads[index]) axi[reads[index].port].wait_done(reads[index]);

    home.held_lines(held_lines);
    foreach (held_lines[index])
      snoops.push_back(home.request_snoop(held_lines[index], SnpInvalidate));
    foreach (snoops[index]) begin
      int waited = 0;
      while (!home.snoop_done(
          snoops[index]
      ) && waited < drain_limit) begin
        @(posedge unit.clk);
        waited++;
      end
    end
    held_lines.delete();
    home.held_lines(held_lines);
    bfa_report::check(held_lines.size() == 0, $sformatf(
                      "%0d lines still held after the final snoops", held_lines.size()));

    foreach (touched[index]) begin
      line_data_t expected;
      line_addr_t line = touched[index];
      if (!model.lines[line].final_state(expected)) begin
        bfa_report::fail(
            $sformatf("line %010h: the reads at the end left the home's changes ambiguous", line));
        continue;
      end
      if (home.peek(line) != expected)
        bfa_report::fail(
            $sformatf("line %010h: home holds %0128h, model %0128h", line, home.peek(line), expected
            ));
      else compared++;
    end
    bfa_report::check(compared == touched.size(), "memory at the end differs from the model");
    bfa_report::note($sformatf("%0d lines compared at the end", compared));
  endtask

  task automatic finish();
    drain();
    if (check_memory_at_end && !held) check_memory();
    drain();
    model.check_write_cleans();
    sync.final_checks();
    bfa_report::figure($sformatf(
                       "traffic: %0d operations, %0d reads and %0d atomics checked, %0d acquires, %0d snoops, %0d home changes, %0d resets",
                       model.operations,
                       model.reads_checked,
                       model.atomics_checked,
                       home.acquires,
                       home.snoops,
                       home.changes,
                       resets
                       ));
  endtask
endclass
