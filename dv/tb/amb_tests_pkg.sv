// Test classes of the top-level testbench, created by name.
package amb_tests_pkg;
  import amb_pkg::*;
  import amb_tb_pkg::*;

  `include "access_tests.svh"
  `include "status_poll_tests.svh"
`ifdef AMB_MARCH_TESTS
  `include "march_tests.svh"
`endif
  `include "sched_tests.svh"
  `include "repair_tests.svh"
  `include "online_tests.svh"
`ifdef AMB_MARCH_TESTS
  `include "count_tests.svh"
`endif
  `include "fuse_tests.svh"
  `include "status_strap_tests.svh"
`ifdef AMB_MARCH_TESTS
  `include "cover_tests.svh"
  `include "tap_reset_tests.svh"
  `include "tap_audit_tests.svh"
  `include "ecc_tests.svh"
  `include "scrub_base.svh"
  `include "scrub_tests.svh"
  `include "scrub_race_tests.svh"
  `include "scrub_demand_tests.svh"
  `include "scrub_steal_tests.svh"
  `include "network_tests.svh"
  `include "status_start_tests.svh"
`endif

endpackage
