// Top-level testbench package

package ebc_tb_pkg;
  import ebc_pkg::ChunkSamples;
  import ebc_ref_pkg::*;

  `include "ebc_tb_regs.svh"
  `include "ebc_tb_util.svh"
  `include "ebc_tb_gateway.svh"
  `include "ebc_tb_cp.svh"
  `include "ebc_tb_apb_monitor.svh"
  `include "ebc_tb_sink.svh"
  `include "ebc_tb_tracker.svh"
  `include "ebc_tb_scoreboard.svh"
  `include "ebc_tb_env.svh"
  `include "ebc_tb_ring_coverage.svh"
  `include "ebc_tb_ring.svh"
  `include "ebc_tb_test_ring.svh"
  `include "ebc_tb_test_ring_random.svh"
  `include "ebc_tb_test_ring_faults.svh"
  `include "ebc_tb_test_ring_reach.svh"
  `include "ebc_tb_test_ring_overflow.svh"
  `include "ebc_tb_test_ring_ram.svh"
  `include "ebc_tb_test_ring_rules.svh"
  `include "ebc_tb_test_beam_drop.svh"
  `include "ebc_tb_test_skip_rate.svh"
  `include "ebc_tb_test_ring_lock.svh"
  `include "ebc_tb_test_ring_relock.svh"
  `include "ebc_tb_test_spectrometer.svh"
  `include "ebc_tb_test_output.svh"
  `include "ebc_tb_test_scrub.svh"
  `include "ebc_tb_test_random.svh"
  `include "ebc_tb_test_release.svh"
  `include "ebc_tb_test_apb.svh"
  `include "ebc_tb_test.svh"
endpackage
