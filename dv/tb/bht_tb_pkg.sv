package bht_tb_pkg;
  import bht_pkg::*;

  `include "model/bht_model.svh"
  `include "env/bht_tb_util.svh"
  `include "env/bht_config.svh"
  `include "env/bht_event.svh"
  `include "env/bht_detector.svh"
  `include "env/bht_event_gen.svh"
  `include "env/bht_link_phy.svh"
  `include "env/bht_apb_master.svh"
  `include "env/bht_out_monitor.svh"
  `include "env/bht_scoreboard.svh"
  `include "env/bht_coverage.svh"
  `include "env/bht_env.svh"
  `include "tests/bht_test.svh"
  `include "tests/model_tests.svh"
  `include "tests/bht_tests.svh"
  `include "tests/dup_tests.svh"
  `include "tests/fit_vertex_tests.svh"
  `include "tests/merger_tests.svh"
  `include "tests/coverage_tests.svh"
  `include "tests/bht_test_list.svh"
endpackage
