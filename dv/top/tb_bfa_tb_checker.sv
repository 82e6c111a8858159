// Shows that the bench's protocol checker flags responses that no transaction asked for, and
// READYs and APB wait states off their specified cycles
module tb_bfa_tb_checker;
  import bfa_pkg::*;
  import bfa_tb_pkg::bfa_report;

  logic                 clk;
  logic                 rst_n;
  bfa_axi_req_t [  3:0] axi_req;
  bfa_axi_rsp_t [  3:0] axi_rsp;
  bfa_apb_req_t         apb_req;
  bfa_apb_rsp_t         apb_rsp;
  logic         [127:0] wake;
  logic                 coh_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bfa_tb_checker protocol_checker (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_req_i      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .coh_req_valid_i(1'b0),
      .coh_req_ready_i(1'b0),
      .coh_req_i      ('0),
      .coh_rsp_valid_i(1'b0),
      .coh_rsp_ready_i(coh_ready),
      .coh_rsp_i      ('0),
      .coh_snp_valid_i(1'b0),
      .coh_snp_ready_i(coh_ready),
      .coh_snp_i      ('0),
      .coh_ack_valid_i(1'b0),
      .coh_ack_ready_i(1'b0),
      .coh_ack_i      ('0),
      .apb_req_i      (apb_req),
      .apb_rsp_i      (apb_rsp),
      .wake_i         (wake),
      .irq_i          (1'b0),
      .accept_i       (4'b0)
  );

  // STIMULUS

  // Quiet buses, with the address and coherence READYs set as given
  task automatic quiet(bit ready);
    foreach (axi_req[port]) begin
      axi_req[port] = '0;
      axi_rsp[port] = '0;
      axi_req[port].b_ready = rst_n;
      axi_req[port].r_ready = rst_n;
      axi_rsp[port].aw_ready = ready;
      axi_rsp[port].ar_ready = ready;
    end
    coh_ready = ready;
  endtask

  // Leaves the bench in the first cycle after reset, with every READY still low
  task automatic reset_to_first_cycle();
    @(negedge clk);
    rst_n = 1'b0;
    quiet(0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset with the READYs rising at the end of the first cycle, as a unit's registered ones do
  task automatic apply_reset();
    reset_to_first_cycle();
    @(negedge clk);
    quiet(1);
  endtask

  // One APB transfer with the given number of wait states
  task automatic apb_transfer(int unsigned waits);
    apb_req = '0;
    apb_req.psel = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    repeat (waits) @(negedge clk);
    apb_rsp.pready = 1'b1;
    @(negedge clk);
    apb_req = '0;
    apb_rsp = '0;
  endtask

  int unsigned mark;  // failures reported before the case under test

  // Lets one more edge pass and checks how many failures the checker reported since the mark
  task automatic expect_flags(string what, int unsigned expected);
    int unsigned count;
    @(negedge clk);
    count = bfa_report::captured - mark;
    bfa_report::capture = 0;
    bfa_report::check(count == expected, $sformatf(
                      "%s: checker reported %0d failures, expected %0d (last: %s)",
                      what,
                      count,
                      expected,
                      bfa_report::last_captured
                      ));
    bfa_report::capture = 1;
    mark = bfa_report::captured;
  endtask

  task automatic write_address(int port, bit [IdWidth-1:0] id, bit [5:0] atop);
    axi_req[port].aw_valid = 1'b1;
    axi_req[port].aw.id = id;
    axi_req[port].aw.atop = atop;
    @(negedge clk);
    axi_req[port].aw_valid = 1'b0;
  endtask

  task automatic write_beat(int port);
    axi_req[port].w_valid = 1'b1;
    axi_rsp[port].w_ready = 1'b1;
    @(negedge clk);
    axi_req[port].w_valid = 1'b0;
    axi_rsp[port].w_ready = 1'b0;
  endtask

  task automatic read_address(int port, bit [IdWidth-1:0] id);
    axi_req[port].ar_valid = 1'b1;
    axi_req[port].ar.id = id;
    @(negedge clk);
    axi_req[port].ar_valid = 1'b0;
  endtask

  task automatic write_response(int port, bit [IdWidth-1:0] id);
    axi_rsp[port].b_valid = 1'b1;
    axi_rsp[port].b.id = id;
    @(negedge clk);
    axi_rsp[port].b_valid = 1'b0;
  endtask

  task automatic read_beat(int port, bit [IdWidth-1:0] id, bit last);
    axi_rsp[port].r_valid = 1'b1;
    axi_rsp[port].r.id = id;
    axi_rsp[port].r.last = last;
    @(negedge clk);
    axi_rsp[port].r_valid = 1'b0;
  endtask

  // TEST

  initial begin
    bfa_report::test_name = "tb_checker";
    bfa_report::min_checks = 10;
    rst_n = 1'b1;
    wake = '1;
    apb_req = '0;
    apb_rsp = '0;
    quiet(0);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    bfa_report::capture = 1;
    mark = bfa_report::captured;

    // A B in the first cycle after reset, as from a response slot left full by reset
    axi_rsp[0].b_valid = 1'b1;
    @(negedge clk);
    axi_rsp[0].b_valid = 1'b0;
    quiet(1);
    expect_flags("B in the first cycle after reset", 1);

    // READYs low in the first cycle after reset and high from the second
    apply_reset();
    expect_flags("READYs rising at the end of the first cycle", 0);
    reset_to_first_cycle();
    axi_rsp[1].aw_ready = 1'b1;
    @(negedge clk);
    quiet(1);
    expect_flags("AWREADY high in the first cycle", 1);
    reset_to_first_cycle();
    coh_ready = 1'b1;
    @(negedge clk);
    quiet(1);
    expect_flags("coherence READYs high in the first cycle", 1);
    reset_to_first_cycle();
    @(negedge clk);
    quiet(1);
    axi_rsp[3].ar_ready = 1'b0;
    @(negedge clk);
    axi_rsp[3].ar_ready = 1'b1;
    expect_flags("ARREADY low in the second cycle", 1);
    reset_to_first_cycle();
    @(negedge clk);
    quiet(1);
    coh_ready = 1'b0;
    @(negedge clk);
    coh_ready = 1'b1;
    expect_flags("coherence READYs low in the second cycle", 1);

    // APB transfers with one wait state pass, with none or two they do not
    apb_transfer(1);
    apb_transfer(1);
    expect_flags("APB transfers with one wait state", 0);
    apb_transfer(0);
    expect_flags("APB transfer without a wait state", 1);
    apb_transfer(2);
    expect_flags("APB transfer with two wait states", 1);

    // An R held by a low RREADY for three cycles is one failure
    apply_reset();
    @(negedge clk);
    mark = bfa_report::captured;
    axi_req[2].r_ready = 1'b0;
    axi_rsp[2].r_valid = 1'b1;
    axi_rsp[2].r.id = 8'h05;
    axi_rsp[2].r.last = 1'b1;
    repeat (3) @(negedge clk);
    axi_req[2].r_ready = 1'b1;
    @(negedge clk);
    axi_rsp[2].r_valid = 1'b0;
    expect_flags("R held under a low RREADY", 1);

    // A write and its B pass, a second B for it does not
    write_address(1, 8'h07, 6'h00);
    write_response(1, 8'h07);
    expect_flags("B of an open write", 0);
    write_response(1, 8'h07);
    expect_flags("second B of one write", 1);

    // A B whose ID is not the open write's
    write_address(1, 8'h11, 6'h00);
    write_response(1, 8'h12);
    expect_flags("B with another ID", 1);
    write_response(1, 8'h11);
    expect_flags("B of the write left open", 0);

    // A read burst of two beats passes, a third beat does not
    read_address(3, 8'h03);
    read_beat(3, 8'h03, 1'b0);
    read_beat(3, 8'h03, 1'b1);
    expect_flags("beats of an open read", 0);
    read_beat(3, 8'h03, 1'b1);
    expect_flags("R beat after the burst ended", 1);

    // An AtomicLoad answers with B and R, a plain write with B only
    write_address(0, 8'h09, {AtopLoad, 4'h0});
    read_beat(0, 8'h09, 1'b1);
    write_response(0, 8'h09);
    expect_flags("B and R of an AtomicLoad", 0);
    write_address(0, 8'h0A, 6'h00);
    read_beat(0, 8'h0A, 1'b1);
    write_response(0, 8'h0A);
    expect_flags("R of a plain write", 1);

    // W beats only after their AW: a beat with none owed fails, as does one taken in the cycle
    // of its own AW, and one owed by an earlier AW passes
    apply_reset();
    @(negedge clk);
    mark = bfa_report::captured;
    write_beat(2);
    expect_flags("W beat before any AW", 1);
    write_address(2, 8'h04, 6'h00);
    write_beat(2);
    expect_flags("W beat after its AW", 0);
    axi_rsp[2].w_ready = 1'b1;
    axi_req[2].w_valid = 1'b1;
    write_address(2, 8'h05, 6'h00);
    axi_rsp[2].w_ready = 1'b0;
    axi_req[2].w_valid = 1'b0;
    expect_flags("W beat in the cycle of its AW", 1);

    bfa_report::capture = 0;
    void'(bfa_report::verdict());
    $finish;
  end

endmodule
