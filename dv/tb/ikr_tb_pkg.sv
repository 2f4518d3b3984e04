// Testbench agents, environment and tests
package ikr_tb_pkg;
  import ikr_pkg::*;
  import ikr_model_pkg::*;

  typedef class ikr_coverage;

  `include "ikr_apb_driver.svh"
  `include "ikr_axi_host.svh"
  `include "ikr_axi_memory.svh"
  `include "ikr_env.svh"
  `include "ikr_slot_monitor.svh"
  `include "ikr_tests.svh"
  `include "ikr_scoreboard.svh"
  `include "ikr_tests_traffic.svh"
  `include "ikr_tests_errors.svh"
  `include "ikr_tests_perf.svh"
  `include "ikr_tests_nak_timer.svh"
  `include "ikr_tests_replay.svh"
  `include "ikr_tests_review.svh"
  `include "ikr_tests_coverage.svh"
  `include "ikr_tests_long.svh"
  `include "ikr_tests_mutant_checks.svh"
  `include "ikr_tests_meet.svh"
  `include "ikr_tests_uc3.svh"
  `include "ikr_tests_round_trip.svh"
  `include "ikr_tests_lanes.svh"
  `include "ikr_tests_lane_perf.svh"
  `include "ikr_tests_lane_time.svh"
  `include "ikr_tests_lane_long.svh"
  `include "ikr_tests_bif.svh"
  `include "ikr_tests_bifurcation.svh"
  `include "ikr_tests_bif_figures.svh"
  `include "ikr_tests_bif_closure.svh"
  `include "ikr_tests_host_checks.svh"
  `include "ikr_tests_link_checks.svh"
  `include "ikr_tests_link_hold.svh"
  `include "ikr_tests_reset_checks.svh"
  `include "ikr_coverage.svh"
endpackage
