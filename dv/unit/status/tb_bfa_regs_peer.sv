// Directed testbench of the link registers, the peer status range and the PEER error class.

// The configuration outputs are left open, and read data that a step does not check is dropped
/* verilator lint_off PINCONNECTEMPTY */
/* verilator lint_off UNUSEDSIGNAL */
module tb_bfa_regs_peer;
  import bfa_pkg::*;

  localparam int unsigned NumDuts = 2;
  localparam int unsigned DualDie = 0;
  localparam int unsigned SingleDie = 1;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned ReportsMax = 10;

  localparam int unsigned NumThreads = BfaDualDieCfg.num_threads;
  localparam int unsigned PeerThreads = BfaDualDieCfg.peer_threads;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // STATUS WORDS
  // Stand-ins for the thread status: the thread number is registered and its word shown
  // one cycle later, as the real read ports do.
  bfa_status_t    [   NumThreads-1:0]                    own_words;
  bfa_status_t    [  PeerThreads-1:0]                    peer_words;

  // DUTS
  // One register block at the dual-die configuration and one at the single-die default
  bfa_apb_req_t   [      NumDuts-1:0]                    apb_req;
  bfa_apb_rsp_t   [      NumDuts-1:0]                    apb_rsp;
  logic           [      NumDuts-1:0][ThreadIdWidth-1:0] read_thread;
  logic           [      NumDuts-1:0][ThreadIdWidth-1:0] read_thread_q;
  logic                                                  peer_alive;
  logic                                                  peer_ready;
  logic                                                  ready;
  logic                                                  link_up;
  logic                                                  peer_down;
  logic                                                  cleanup;
  logic           [      NumDuts-1:0][NumErrSources-1:0] error_valid;
  bfa_err_event_t [NumErrSources-1:0]                    error_event;
  logic           [      NumDuts-1:0]                    link_error_valid;
  bfa_err_event_t                                        link_error;
  logic           [      NumDuts-1:0]                    irq;

  always @(posedge clk) begin
    read_thread_q <= read_thread;
  end

  bfa_regs #(
      .Cfg(BfaDualDieCfg)
  ) u_dual (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .apb_req_i              (apb_req[DualDie]),
      .apb_rsp_o              (apb_rsp[DualDie]),
      .lock_cfg_o             (),
      .lock_busy_i            ('0),
      .lock_count_i           ('0),
      .count_load_valid_o     (),
      .count_load_lock_o      (),
      .count_load_value_o     (),
      .page_write_through_o   (),
      .barrier_cfg_o          (),
      .barrier_busy_i         ('0),
      .barrier_state_i        ('0),
      .release_write_valid_o  (),
      .release_write_index_o  (),
      .release_write_time_o   (),
      .release_time_i         ('0),
      .status_read_thread_o   (read_thread[DualDie]),
      .status_read_word_i     (own_words[read_thread_q[DualDie]]),
      .peer_status_read_word_i(peer_words[read_thread_q[DualDie]]),
      .peer_alive_i           (peer_alive),
      .peer_ready_i           (peer_ready),
      .ready_i                (ready),
      .link_up_i              (link_up),
      .peer_down_i            (peer_down),
      .cleanup_i              (cleanup),
      .error_valid_i          (error_valid[DualDie]),
      .error_i                (error_event),
      .link_error_valid_i     (link_error_valid[DualDie]),
      .link_error_i           (link_error),
      .irq_o                  (irq[DualDie])
  );

  bfa_regs #(
      .Cfg(BfaDefaultCfg)
  ) u_single (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .apb_req_i              (apb_req[SingleDie]),
      .apb_rsp_o              (apb_rsp[SingleDie]),
      .lock_cfg_o             (),
      .lock_busy_i            ('0),
      .lock_count_i           ('0),
      .count_load_valid_o     (),
      .count_load_lock_o      (),
      .count_load_value_o     (),
      .page_write_through_o   (),
      .barrier_cfg_o          (),
      .barrier_busy_i         ('0),
      .barrier_state_i        ('0),
      .release_write_valid_o  (),
      .release_write_index_o  (),
      .release_write_time_o   (),
      .release_time_i         ('0),
      .status_read_thread_o   (read_thread[SingleDie]),
      .status_read_word_i     (own_words[read_thread_q[SingleDie]]),
      .peer_status_read_word_i(peer_words[read_thread_q[SingleDie]]),
      .peer_alive_i           (peer_alive),
      .peer_ready_i           (peer_ready),
      .ready_i                (ready),
      .link_up_i              (link_up),
      .peer_down_i            (peer_down),
      .cleanup_i              (cleanup),
      .error_valid_i          (error_valid[SingleDie]),
      .error_i                (error_event),
      .link_error_valid_i     (link_error_valid[SingleDie]),
      .link_error_i           (link_error),
      .irq_o                  (irq[SingleDie])
  );

  // REPORTS
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(logic ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= ReportsMax) begin
        $error("t=%0t: %s", $time, text);
      end
    end
  endfunction

  // APB
  // Setup, then access until PREADY, then one idle cycle
  task automatic apb(input int unsigned dut, input logic write, input logic [15:0] address,
                     input logic [31:0] data, output logic [31:0] read_data, output logic refused);
    @(negedge clk);
    apb_req[dut] = '0;
    apb_req[dut].psel = 1'b1;
    apb_req[dut].pwrite = write;
    apb_req[dut].paddr = address;
    apb_req[dut].pwdata = data;
    apb_req[dut].pstrb = 4'hF;
    @(negedge clk);
    apb_req[dut].penable = 1'b1;
    do @(negedge clk); while (!apb_rsp[dut].pready);
    read_data = apb_rsp[dut].prdata;
    refused   = apb_rsp[dut].pslverr;
    @(negedge clk);
    apb_req[dut] = '0;
  endtask

  task automatic expect_read(input int unsigned dut, input logic [15:0] address,
                             input logic [31:0] expected);
    logic [31:0] data;
    logic        refused;
    apb(dut, 1'b0, address, '0, data, refused);
    check(!refused && data == expected, $sformatf(
          "die %0d read of %h gave %h (refused %b), expected %h",
          dut,
          address,
          data,
          refused,
          expected
          ));
  endtask

  // A refused access is captured with class CONFIG, its code and its address
  task automatic expect_refusal(input int unsigned dut, input logic write,
                                input logic [15:0] address, input logic [3:0] code);
    logic [31:0] data;
    logic        refused;
    apb(dut, 1'b1, RegErrInfo, 32'h8000_0000, data, refused);
    apb(dut, write, address, 32'hFFFF_FFFF, data, refused);
    check(refused && data == '0, $sformatf(
          "die %0d %s of %h not refused", dut, write ? "write" : "read", address));
    expect_read(dut, RegErrInfo, {1'b1, 7'd0, 8'd0, 4'd0, code, 5'd0, ErrClassConfig});
    expect_read(dut, RegErrAddrLow, 32'(address));
  endtask

  // ERROR EVENTS
  function automatic bfa_err_event_t error_of(input bfa_err_class_e error_class,
                                              input logic [3:0] code, input logic [7:0] source,
                                              input logic [AddrWidth-1:0] address);
    bfa_err_event_t event_info;
    event_info.err_class = error_class;
    event_info.code = code;
    event_info.source = source;
    event_info.addr = address;
    return event_info;
  endfunction

  // Shows one cycle of events at the given sources of both blocks
  task automatic pulse_errors(input logic [NumErrSources-1:0] sources, input logic link);
    @(negedge clk);
    error_valid = {NumDuts{sources}};
    link_error_valid = {NumDuts{link}};
    @(negedge clk);
    error_valid = '0;
    link_error_valid = '0;
  endtask

  // TESTS
  task automatic peer_status_range();
    for (int step = 0; step < 40; step++) begin
      int unsigned thread = step < 2 ? step * (PeerThreads - 1) : $urandom_range(PeerThreads - 1);
      expect_read(DualDie, 16'(RegPeerStatusBase + 4 * thread), peer_words[thread]);
      expect_read(DualDie, 16'(RegStatusBase + 4 * thread), own_words[thread]);
    end
    expect_refusal(DualDie, 1'b1, 16'(RegPeerStatusBase + 4 * 7), ConfigErrReadOnly);
    expect_refusal(DualDie, 1'b1, 16'(RegPeerStatusBase + 4 * (PeerThreads - 1)),
                   ConfigErrReadOnly);
    expect_refusal(DualDie, 1'b0, 16'(RegPeerStatusBase + 2), ConfigErrUnmapped);
    expect_refusal(DualDie, 1'b0, RegLinkStatus + 16'h4, ConfigErrUnmapped);

    // A single die keeps the peer range, the link register and its errors unmapped
    expect_refusal(SingleDie, 1'b0, RegPeerStatusBase, ConfigErrUnmapped);
    expect_refusal(SingleDie, 1'b0, 16'(RegPeerStatusBase + 4 * (PeerThreads - 1)),
                   ConfigErrUnmapped);
    expect_refusal(SingleDie, 1'b0, RegLinkStatus, ConfigErrUnmapped);
    expect_refusal(SingleDie, 1'b1, RegLinkStatus, ConfigErrUnmapped);
    expect_read(SingleDie, 16'(RegStatusBase + 4 * 9), own_words[9]);
  endtask

  task automatic link_status();
    for (int value = 0; value < 64; value++) begin
      @(negedge clk);
      {cleanup, peer_down, link_up, ready, peer_ready, peer_alive} = 6'(value);
      expect_read(DualDie, RegLinkStatus, 32'(value));
    end
    expect_refusal(DualDie, 1'b1, RegLinkStatus, ConfigErrReadOnly);
  endtask

  task automatic peer_class();
    logic [31:0] data;
    logic        refused;

    for (int dut = 0; dut < NumDuts; dut++) begin
      apb(dut, 1'b1, RegErrInfo, 32'h8000_0000, data, refused);
      apb(dut, 1'b1, RegErrStatus, 32'hFFFF_FFFF, data, refused);
      apb(dut, 1'b1, RegErrCount, 32'h0, data, refused);
    end

    // Enable and status gain bit 5 with a peer die, and stay five bits wide without one
    apb(DualDie, 1'b1, RegErrEnable, 32'hFFFF_FFFF, data, refused);
    check(!refused, "ErrEnable write refused");
    expect_read(DualDie, RegErrEnable, 32'h3F);
    apb(SingleDie, 1'b1, RegErrEnable, 32'hFFFF_FFFF, data, refused);
    expect_read(SingleDie, RegErrEnable, 32'h1F);
    apb(DualDie, 1'b1, RegErrEnable, 32'h20, data, refused);
    apb(SingleDie, 1'b1, RegErrEnable, 32'h20, data, refused);
    expect_read(SingleDie, RegErrEnable, 32'h0);

    // A link clean-up event sets PEER, raises the interrupt and fills the record
    link_error = error_of(ErrClassPeer, 4'(SyncErrPeerReset), 8'd77, 44'h0AB_CDEF_0123);
    pulse_errors('0, 1'b1);
    expect_read(DualDie, RegErrStatus, 32'h20);
    check(irq[DualDie], "PEER error without the interrupt");
    expect_read(DualDie, RegErrInfo, {
                1'b1, 7'd0, 8'd77, 4'd0, 4'(SyncErrPeerReset), 5'd0, ErrClassPeer});
    expect_read(DualDie, RegErrAddrLow, 32'hCDEF_0123);
    expect_read(DualDie, RegErrAddrHigh, 32'h0AB);
    expect_read(DualDie, RegErrCount, 32'd1);

    // The single die ignores its link error input
    expect_read(SingleDie, RegErrStatus, 32'h0);
    expect_read(SingleDie, RegErrCount, 32'd0);
    apb(SingleDie, 1'b0, RegErrInfo, '0, data, refused);
    check(!data[31], "single die captured its link error input");
    check(!irq[SingleDie], "single die raised the interrupt");

    // Writing ones clears the class, and the interrupt with it
    apb(DualDie, 1'b1, RegErrStatus, 32'h20, data, refused);
    expect_read(DualDie, RegErrStatus, 32'h0);
    check(!irq[DualDie], "interrupt still raised after the clear");
  endtask

  // In one cycle the barrier unit's error and a refused write are both captured ahead of the
  // link clean-up
  task automatic capture_order();
    logic [31:0] data;
    logic        refused;

    for (int dut = 0; dut < NumDuts; dut++) begin
      apb(dut, 1'b1, RegErrInfo, 32'h8000_0000, data, refused);
      apb(dut, 1'b1, RegErrStatus, 32'hFFFF_FFFF, data, refused);
      apb(dut, 1'b1, RegErrCount, 32'h0, data, refused);
    end
    error_event = '0;
    error_event[ErrSourceBarrier] = error_of(ErrClassSync, 4'(SyncErrBarrierSense), 8'd3, 44'd5);
    link_error = error_of(ErrClassPeer, 4'(SyncErrPeerReset), 8'd0, 44'd0);
    pulse_errors(NumErrSources'(1) << ErrSourceBarrier, 1'b1);
    expect_read(DualDie, RegErrInfo, {
                1'b1, 7'd0, 8'd3, 4'd0, 4'(SyncErrBarrierSense), 5'd0, ErrClassSync});
    expect_read(DualDie, RegErrStatus, 32'h24);
    expect_read(DualDie, RegErrCount, 32'd2);
    expect_read(SingleDie, RegErrCount, 32'd1);

    // A link clean-up in the PSLVERR cycle of a refused write
    apb(DualDie, 1'b1, RegErrInfo, 32'h8000_0000, data, refused);
    fork
      apb(DualDie, 1'b1, RegLinkStatus, 32'h1, data, refused);
      begin
        // PSLVERR shows from the third falling edge of the transfer
        repeat (3) @(negedge clk);
        link_error_valid[DualDie] = 1'b1;
        @(negedge clk);
        link_error_valid[DualDie] = 1'b0;
      end
    join
    check(refused, "write of the link status not refused");
    expect_read(DualDie, RegErrInfo, {
                1'b1, 7'd0, 8'd0, 4'd0, ConfigErrReadOnly, 5'd0, ErrClassConfig});
    expect_read(DualDie, RegErrAddrLow, 32'(RegLinkStatus));
    expect_read(DualDie, RegErrStatus, 32'h2C);
    expect_read(DualDie, RegErrCount, 32'd4);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    apb_req = '0;
    error_valid = '0;
    error_event = '0;
    link_error_valid = '0;
    link_error = '0;
    {cleanup, peer_down, link_up, ready, peer_ready, peer_alive} = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      own_words[thread] = bfa_status_t'($urandom);
    end
    for (int thread = 0; thread < PeerThreads; thread++) begin
      peer_words[thread] = bfa_status_t'($urandom);
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    peer_status_range();
    link_status();
    peer_class();
    capture_order();

    $display("checks %0d", checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PINCONNECTEMPTY */
