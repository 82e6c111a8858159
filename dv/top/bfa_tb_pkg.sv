package bfa_tb_pkg;
  import bfa_pkg::*;

  // Class members are set and read through handles, which the lint does not follow, and
  // each included file holds a group of classes named for its subject
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */

  typedef bit [LineWidth-1:0] line_data_t;
  typedef bit [LineBytes-1:0] line_mask_t;
  typedef bit [LineAddrWidth-1:0] line_addr_t;
  typedef bit [DataWidth-1:0] beat_data_t;
  typedef bit [StrbWidth-1:0] beat_strb_t;

  typedef class bfa_axi_txn;
  typedef class bfa_axi_manager;
  typedef class bfa_home;
  typedef class bfa_mem_model;
  typedef class bfa_env;
  typedef class sync_env;

  // A conditional between two string literals is sized as a vector by some tools and padded
  function automatic string choose(bit condition, string when_true, string when_false);
    if (condition) return when_true;
    return when_false;
  endfunction

  `include "bfa_tb_report.svh"
  `include "bfa_tb_axi.svh"
  `include "bfa_tb_apb.svh"
  `include "bfa_tb_mem_op.svh"
  `include "bfa_tb_model.svh"
  `include "bfa_tb_home.svh"
  `include "bfa_tb_coverage.svh"
  `include "sync_coverage.svh"
  `include "sync_model.svh"
  `include "sync_scoreboard.svh"
  `include "sync_thread.svh"
  `include "sync_env.svh"
  `include "bfa_tb_env.svh"
  `include "bfa_mem_tests.svh"
  `include "sync_tests.svh"
  `include "bfa_coverage_tests.svh"
  `include "bfa_directed_tests.svh"
  `include "bfa_spec_tests.svh"
  `include "bfa_pick_tests.svh"
  `include "sync_stress_tests.svh"
  `include "sync_cv_tests.svh"
  `include "bfa_storm_tests.svh"
  `include "sync_cv_random_tests.svh"
  `include "sync_cv_edge_tests.svh"
  `include "sync_traffic_walk_tests.svh"
  `include "sync_peer_bit_tests.svh"

endpackage
