class bfa_apb_driver;
  virtual bfa_apb_bus vif;
  bit busy;

  function new(virtual bfa_apb_bus bus);
    vif = bus;
  endfunction

  function void idle();
    bfa_apb_req_t req = '0;
    vif.req <= req;
  endfunction

  int unsigned longest_wait = 0;  // wait states of the slowest transfer
  int unsigned resets = 0;  // counted by the environment as it asserts reset

  // One transfer, with as many wait states as the unit inserts. Returns aborted when reset cut
  // it short.
  task automatic transfer(bit write, bit [ApbAddrWidth-1:0] addr, bit [31:0] wdata,
                          output bit [31:0] rdata, output bit error, output bit aborted,
                          input bit [3:0] strobes = '1);
    bfa_apb_req_t req = '0;
    int unsigned  waits;
    int unsigned  resets_at_start;
    while (busy) @(posedge vif.clk);
    busy = 1;
    aborted = 0;
    error = 0;
    rdata = '0;
    while (!vif.rst_n) @(posedge vif.clk);
    resets_at_start = resets;

    // Setup
    req.paddr = addr;
    req.pwrite = write;
    req.pwdata = wdata;
    req.pstrb = strobes;
    req.psel = 1'b1;
    vif.req <= req;
    @(posedge vif.clk);

    // Access, unless a reset came and went during the setup phase
    if (!vif.rst_n || resets != resets_at_start) aborted = 1;
    req.penable = 1'b1;
    if (!aborted) vif.req <= req;
    waits = 0;
    while (!aborted) begin
      @(posedge vif.clk);
      if (!vif.rst_n || resets != resets_at_start) begin
        aborted = 1;
        break;
      end
      if (vif.rsp.pready) break;
      waits++;
    end
    if (!aborted) begin
      rdata = vif.rsp.prdata;
      error = vif.rsp.pslverr;
      if (waits > longest_wait) longest_wait = waits;
    end
    idle();
    busy = 0;
  endtask

  task automatic write(bit [ApbAddrWidth-1:0] addr, bit [31:0] data, output bit error);
    bit [31:0] unused;
    bit aborted;
    transfer(1, addr, data, unused, error, aborted);
  endtask

  task automatic read(bit [ApbAddrWidth-1:0] addr, output bit [31:0] data, output bit error);
    bit aborted;
    transfer(0, addr, '0, data, error, aborted);
  endtask
endclass
