package dual_tb_pkg;
  import bfa_pkg::*;
  import bfa_tb_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */

  typedef class dual_model;

  `include "dual_model.svh"
  `include "dual_coverage.svh"
  `include "dual_env.svh"
  `include "dual_tests.svh"

endpackage
