// Classes of the top-level testbench.
// Testbench arithmetic mixes int with narrow fields on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tb_pkg;
  import thn_pkg::*;

  `include "lp5x_commands.svh"
  `include "tb_common.svh"
  `include "apb_agent.svh"
  `include "table_builder.svh"
  `include "dram_model.svh"
  `include "phy_model.svh"
  `include "ref_model.svh"
  `include "inband_model.svh"
  `include "scoreboard.svh"
  `include "drift_model.svh"
  `include "ctrl_model.svh"
  `include "coverage.svh"
  `include "tb_env.svh"
  `include "tests.svh"
  `include "tests_train.svh"
  `include "tests_track.svh"
  `include "tests_fsp.svh"
  `include "tests_extra.svh"
  `include "tests_review.svh"
  `include "tests_stress.svh"
  `include "tests_points.svh"
  `include "tests_cover.svh"
  `include "tests_reset.svh"
  `include "tests_errors.svh"
  `include "tests_tracking_rules.svh"
  `include "tests_dmi.svh"
  `include "tests_meet.svh"
  `include "tests_hold.svh"
  `include "tests_walk.svh"
  `include "tests_take.svh"
  `include "tests_apply.svh"
  `include "tests_keep.svh"
  `include "tests_grant.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
