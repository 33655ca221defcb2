// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
package tb_env_pkg;

  import thb_pkg::*;
  import tb_pkg::*;
  import tb_rules_pkg::*;
  import tb_order_pkg::*;

  // tests live in a class because one of the simulators copies module tasks into every
  // caller, which made the generated model too large to compile
  class tb_env;
    virtual tb_if vif;
    int id_count;
    int id_width;
    int queue_depth;

    `include "tb_env_axi.svh"
    `include "tb_apb.svh"
    `include "tb_tests.svh"
    `include "tb_tests_order.svh"
    `include "tb_tests_sched.svh"
    `include "tb_smoke.svh"
    `include "tb_targets.svh"
    `include "tb_tests_stream.svh"
    `include "tb_tests_cover.svh"
    `include "tb_tests_bounds.svh"
    `include "tb_tests_refresh_sched.svh"
    `include "tb_tests_limits.svh"
    `include "tb_tests_refresh_stop.svh"
    `include "tb_tests_exits.svh"
  endclass

  tb_env env = new();

endpackage
