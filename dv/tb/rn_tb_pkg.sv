package rn_tb_pkg;
  import rn_pkg::*;

  `include "rn_ref.svh"
  `include "rn_items.svh"
  `include "rn_knobs.svh"
  `include "rn_book.svh"
  `include "rn_ref_model.svh"
  `include "rn_generator.svh"
  `include "rn_rename.svh"
  `include "rn_rob.svh"
  `include "rn_frontend.svh"
  `include "rn_lsu.svh"
  `include "rn_env.svh"
  `include "rn_tests.svh"
  `include "rn_tests_load.svh"
  `include "rn_tests_ecc.svh"
  `include "rn_tests_flush.svh"
  `include "rn_tests_corr.svh"
  `include "rn_tests_scrub.svh"
  `include "rn_tests_stress.svh"
  `include "rn_tests_kill.svh"
  `include "rn_tests_smt_base.svh"
endpackage
