// Both dies' environments, the link and the package model
class dual_env;
  localparam int unsigned NumDies = 2;
  localparam int unsigned NumPorts = 4;

  bfa_env die[NumDies];
  sync_env sync[NumDies];
  dual_model model;
  dual_coverage coverage;
  virtual dual_link_if link;
  int settle_limit = 20000;

  function new(virtual bfa_unit_bus unit_buses[NumDies],
               virtual bfa_axi_bus ports[NumDies][NumPorts], virtual bfa_coh_bus cohs[NumDies],
               virtual bfa_apb_bus apbs[NumDies], virtual sync_probe_if probes[NumDies],
               virtual dual_link_if link_bus);
    sync_env sides[NumDies];
    link = link_bus;
    for (int index = 0; index < NumDies; index++) begin
      virtual bfa_axi_bus row[NumPorts];
      foreach (row[port]) row[port] = ports[index][port];
      die[index] = new(unit_buses[index], row, cohs[index], apbs[index], probes[index]);
      die[index].model.cfg = BfaDualDieCfg;
      sync[index] = die[index].sync;
      sync[index].cfg = BfaDualDieCfg;
      sync[index].model.cfg = BfaDualDieCfg;
      sides[index] = sync[index];
    end
    model = new(sides, link_bus);
    coverage = new(model);
  endfunction

  // The package model takes a cycle after both dies' sync models have taken it
  task automatic run_model();
    forever begin
      dual_sample_t sample;
      @(posedge link.clk);
      model.sample_link(sample);
      @(negedge link.clk);
      model.step(sample);
      coverage.sample_cycle(sample);
    end
  endtask

  task automatic start();
    bfa_report::check(link.latency >= 1 && link.latency <= dual_model::LinkLatencyMax, $sformatf(
                      "link latency %0d outside 1 to %0d, the largest the configuration allows",
                      link.latency,
                      dual_model::LinkLatencyMax
                      ));
    foreach (die[index]) begin
      die[index].apb.idle();
      foreach (die[index].axi[port]) die[index].axi[port].idle();
      die[index].home.idle();
    end
    fork
      die[0].run();
      die[1].run();
      run_model();
    join_none
    fork
      die[0].release_reset(5);
      die[1].release_reset(5);
    join
    fork
      die[0].enable_errors();
      die[1].enable_errors();
    join
  endtask

  function bit settled();
    return sync[0].model.settled() && sync[1].model.settled() && model.settled();
  endfunction

  task automatic wait_settled();
    int waited = 0;
    while (!settled() && waited < settle_limit) begin
      @(posedge link.clk);
      waited++;
    end
    bfa_report::check(settled(), $sformatf("package still busy after %0d cycles", settle_limit));
    repeat (2) @(posedge link.clk);
  endtask

  // The link is up once both sides see the other's ready
  task automatic wait_link_up(int limit = 2000);
    int waited = 0;
    while (!(model.link_up_now[0] && model.link_up_now[1]) && waited < limit) begin
      @(posedge link.clk);
      waited++;
    end
    bfa_report::check(model.link_up_now[0] && model.link_up_now[1], $sformatf(
                      "link not up at both dies %0d cycles after reset (%0d and %0d)",
                      limit,
                      model.link_up_now[0],
                      model.link_up_now[1]
                      ));
  endtask

  task automatic finish();
    foreach (sync[index]) sync[index].wait_threads_idle();
    wait_settled();
    fork
      die[0].finish();
      die[1].finish();
    join
    model.final_checks();
  endtask
endclass
