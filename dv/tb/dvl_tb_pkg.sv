`include "dvl_defs.vh"

package dvl_tb_pkg;

  `include "dvl_tb_types.sv"

  `include "ref/dvl_ref_model.sv"
  `include "ref/dvl_pt_builder.sv"
  `include "ref/dvl_scoreboard.sv"
  `include "ref/dvl_addr_monitor.sv"
  `include "ref/dvl_op_gen.sv"

  `include "env/dvl_env.sv"
  `include "env/dvl_random_cover.sv"

  `include "tests/dvl_test_base.sv"
  `include "tests/dvl_tests.sv"
  `include "tests/dvl_tests_cases.sv"
  `include "tests/dvl_tests_perf.sv"
  `include "tests/dvl_tests_mixed.sv"
  `include "tests/dvl_tests_fault.sv"
  `include "tests/dvl_tests_check.sv"
  `include "tests/dvl_tests_random.sv"
  `include "tests/dvl_tests_order.sv"
  `include "tests/dvl_tests_ldal.sv"
  `include "tests/dvl_tests_xlate.sv"
  `include "tests/dvl_tests_store.sv"
  `include "tests/dvl_tests_precise.sv"
  `include "tests/dvl_tests_share.sv"
  `include "tests/dvl_tests_crowd.sv"
  `include "tests/dvl_test_list.sv"

  // set by the testbench top before the first clock edge
  dvl_env g_env;

endpackage
