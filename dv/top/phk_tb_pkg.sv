package phk_tb_pkg;
  import phk_pkg::*;

  typedef enum int {
    FAULT_NONE,
    FAULT_DEST_RANGE,
    FAULT_CLASS_RANGE,
    FAULT_LEN_ZERO,
    FAULT_LEN_OVER,
    FAULT_SHORT,
    FAULT_LONG,
    FAULT_KEEP_HOLE,
    FAULT_KEEP_COUNT,
    FAULT_KEEP_SPLIT,
    FAULT_GAP
  } fault_e;

  // outcomes the model allows for one frame
  typedef enum int {
    OUTCOME_DROP,
    OUTCOME_GOOD,
    OUTCOME_ERROR_FREE,
    OUTCOME_ANY
  } outcome_e;

  typedef enum int {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_DEAD
  } sink_mode_e;

  // reset registers between rst_n and the units, so the ports stay idle for as many edges
  // after rst_n is sampled high
  localparam int unsigned RESET_STAGES = 2;

  function automatic void tb_fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  `include "phk_tb_frame.svh"
  `include "phk_tb_generator.svh"
  `include "phk_tb_axis_driver.svh"
  `include "phk_tb_axis_monitor.svh"
  `include "phk_tb_apb_driver.svh"
  `include "phk_tb_model.svh"
  `include "phk_tb_scoreboard.svh"
  `include "phk_tb_env.svh"
endpackage
