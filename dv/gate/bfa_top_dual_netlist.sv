// The dual-die netlist under the name and parameter of the RTL top, for the benches that build on it.
module bfa_top
  import bfa_pkg::*;
#(
    parameter bfa_cfg_t Cfg = BfaDualDieCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI5 subordinate ports
    input  bfa_axi_req_t [Cfg.num_ports-1:0] axi_req_i,
    output bfa_axi_rsp_t [Cfg.num_ports-1:0] axi_rsp_o,

    // Coherence port
    output logic         coh_req_valid_o,
    input  logic         coh_req_ready_i,
    output bfa_coh_req_t coh_req_o,
    input  logic         coh_rsp_valid_i,
    output logic         coh_rsp_ready_o,
    input  bfa_coh_rsp_t coh_rsp_i,
    input  logic         coh_snp_valid_i,
    output logic         coh_snp_ready_o,
    input  bfa_coh_snp_t coh_snp_i,
    output logic         coh_ack_valid_o,
    input  logic         coh_ack_ready_i,
    output bfa_coh_ack_t coh_ack_o,

    // Die-to-die link
    output logic                                                 fwd_req_valid_o,
    input  logic                                                 fwd_req_ready_i,
    output bfa_fwd_req_t                                         fwd_req_o,
    input  logic                                                 fwd_req_valid_i,
    output logic                                                 fwd_req_ready_o,
    input  bfa_fwd_req_t                                         fwd_req_i,
    output logic                                                 fwd_rsp_valid_o,
    input  logic                                                 fwd_rsp_ready_i,
    output bfa_fwd_rsp_t                                         fwd_rsp_o,
    input  logic                                                 fwd_rsp_valid_i,
    output logic                                                 fwd_rsp_ready_o,
    input  bfa_fwd_rsp_t                                         fwd_rsp_i,
    output logic         [peer_wake_width(Cfg.peer_threads)-1:0] fwd_wake_o,
    input  logic         [                  Cfg.num_threads-1:0] fwd_wake_i,
    output logic                                                 link_alive_o,
    input  logic                                                 link_alive_i,
    output logic                                                 link_ready_o,
    input  logic                                                 link_ready_i,

    // Configuration
    input  bfa_apb_req_t apb_req_i,
    output bfa_apb_rsp_t apb_rsp_o,

    input  logic [      TimeWidth-1:0] timebase_i,
    output logic [Cfg.num_threads-1:0] wake_o,
    output logic                       irq_o
);

  // PARAMETER CHECKS
  // The netlist was synthesized at one configuration and has no parameters of its own
  if (Cfg != BfaDualDieCfg) begin : g_wrong_cfg
    $error("the dual-die netlist holds BfaDualDieCfg only");
  end

  bfa_dual_die_top u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_req_i      (axi_req_i),
      .axi_rsp_o      (axi_rsp_o),
      .coh_req_valid_o(coh_req_valid_o),
      .coh_req_ready_i(coh_req_ready_i),
      .coh_req_o      (coh_req_o),
      .coh_rsp_valid_i(coh_rsp_valid_i),
      .coh_rsp_ready_o(coh_rsp_ready_o),
      .coh_rsp_i      (coh_rsp_i),
      .coh_snp_valid_i(coh_snp_valid_i),
      .coh_snp_ready_o(coh_snp_ready_o),
      .coh_snp_i      (coh_snp_i),
      .coh_ack_valid_o(coh_ack_valid_o),
      .coh_ack_ready_i(coh_ack_ready_i),
      .coh_ack_o      (coh_ack_o),
      .fwd_req_valid_o(fwd_req_valid_o),
      .fwd_req_ready_i(fwd_req_ready_i),
      .fwd_req_o      (fwd_req_o),
      .fwd_req_valid_i(fwd_req_valid_i),
      .fwd_req_ready_o(fwd_req_ready_o),
      .fwd_req_i      (fwd_req_i),
      .fwd_rsp_valid_o(fwd_rsp_valid_o),
      .fwd_rsp_ready_i(fwd_rsp_ready_i),
      .fwd_rsp_o      (fwd_rsp_o),
      .fwd_rsp_valid_i(fwd_rsp_valid_i),
      .fwd_rsp_ready_o(fwd_rsp_ready_o),
      .fwd_rsp_i      (fwd_rsp_i),
      .fwd_wake_o     (fwd_wake_o),
      .fwd_wake_i     (fwd_wake_i),
      .link_alive_o   (link_alive_o),
      .link_alive_i   (link_alive_i),
      .link_ready_o   (link_ready_o),
      .link_ready_i   (link_ready_i),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .timebase_i     (timebase_i),
      .wake_o         (wake_o),
      .irq_o          (irq_o)
  );

endmodule
