// Fixed level testbench: an inner level and the leaf level, each on its own generated lookup
// stream and on its own stream of update passes
// The stream drivers wait on the reset edge that the design also uses asynchronously
/* verilator lint_off SYNCASYNCNET */
module arl_tb_fixed_level;

  import arl_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic inner_done;
  logic leaf_done;
  int unsigned inner_failures;
  int unsigned leaf_failures;
  logic inner_walk_done;
  logic leaf_walk_done;
  int unsigned inner_walk_failures;
  int unsigned leaf_walk_failures;
  logic scrub_done;
  int unsigned scrub_failures;
  logic inner_park_done;
  logic leaf_park_done;
  int unsigned inner_park_failures;
  int unsigned leaf_park_failures;

  arl_tb_fixed_level_run #(
      .Level      (1),
      .Latency    (FixedLevelLatency),
      .NodeDepth  (32),
      .ActionDepth(128),
      .CycleFile  ("dv/tests/cases/fixed_level_level1_cycles.hex"),
      .PostFile   ("dv/tests/cases/fixed_level_level1_posts.hex")
  ) u_inner (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (inner_done),
      .failures(inner_failures)
  );

  arl_tb_fixed_level_run #(
      .Level      (FixedLevels - 1),
      .Latency    (DeepLevelLatency),
      .NodeDepth  (32),
      .ActionDepth(128),
      .CycleFile  ("dv/tests/cases/fixed_level_level5_cycles.hex"),
      .PostFile   ("dv/tests/cases/fixed_level_level5_posts.hex")
  ) u_leaf (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (leaf_done),
      .failures(leaf_failures)
  );

  arl_tb_fixed_level_walk #(
      .Level      (1),
      .Latency    (FixedLevelLatency),
      .NodeDepth  (32),
      .ActionDepth(128),
      .CycleFile  ("dv/tests/cases/fixed_level_level1_walk_cycles.hex"),
      .PostFile   ("dv/tests/cases/fixed_level_level1_walk_posts.hex")
  ) u_inner_walk (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (inner_walk_done),
      .failures(inner_walk_failures)
  );

  arl_tb_fixed_level_walk #(
      .Level      (FixedLevels - 1),
      .Latency    (DeepLevelLatency),
      .NodeDepth  (32),
      .ActionDepth(128),
      .CycleFile  ("dv/tests/cases/fixed_level_level5_walk_cycles.hex"),
      .PostFile   ("dv/tests/cases/fixed_level_level5_walk_posts.hex")
  ) u_leaf_walk (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (leaf_walk_done),
      .failures(leaf_walk_failures)
  );

  arl_tb_fixed_level_scrub #(
      .Level(2)
  ) u_scrub (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (scrub_done),
      .failures(scrub_failures)
  );

  arl_tb_fixed_level_park #(
      .Level   (1),
      .DeepRead(1'b0)
  ) u_inner_park (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (inner_park_done),
      .failures(inner_park_failures)
  );

  arl_tb_fixed_level_park #(
      .Level   (FixedLevels - 1),
      .DeepRead(1'b1)
  ) u_leaf_park (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (leaf_park_done),
      .failures(leaf_park_failures)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (inner_done && leaf_done && inner_walk_done && leaf_walk_done && scrub_done
          && inner_park_done && leaf_park_done);
    if (inner_failures + leaf_failures + inner_walk_failures + leaf_walk_failures + scrub_failures
        + inner_park_failures + leaf_park_failures != 0) begin
      $fatal(1, "TEST FAILED fixed_level: %0d mismatches",
             inner_failures + leaf_failures + inner_walk_failures + leaf_walk_failures
             + scrub_failures + inner_park_failures + leaf_park_failures);
    end
    $display("TEST PASSED fixed_level");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED fixed_level: watchdog");
  end

endmodule
