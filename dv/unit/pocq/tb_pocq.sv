// Tracker testbench top: the default build and two smaller trackers side by side.
module tb_pocq;

  import jun_pkg::*;

  localparam jun_cfg_t CFG_DEPTH_64 = JUN_CFG_DEFAULT;

  localparam jun_cfg_t CFG_DEPTH_16 = '{
      rn_count: 16,
      tracker_depth: 16,
      sf_sets: 256,
      sf_ways: 16,
      sf_banks: 4,
      sf_victim_depth: 4,
      slc_sets: 64,
      slc_ways: 16,
      slc_tag_banks: 2,
      slc_data_banks: 4,
      evict_depth: 2,
      sn_slots: 32,
      link_depth: 8,
      excl_entries: 32,
      error_records: 8,
      hn_node_id: 32,
      sn_node_id: 48,
      init_sets: 0
  };

  // One tag bank, so every pass in P2 holds the pick back
  localparam jun_cfg_t CFG_DEPTH_8 = '{
      rn_count: 4,
      tracker_depth: 8,
      sf_sets: 64,
      sf_ways: 8,
      sf_banks: 2,
      sf_victim_depth: 2,
      slc_sets: 32,
      slc_ways: 4,
      slc_tag_banks: 1,
      slc_data_banks: 4,
      evict_depth: 4,
      sn_slots: 32,
      link_depth: 8,
      excl_entries: 32,
      error_records: 8,
      hn_node_id: 32,
      sn_node_id: 48,
      init_sets: 0
  };

  localparam int unsigned ENVS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 60000;

  logic clk;
  int unsigned seed;
  logic [ENVS-1:0] done;
  int unsigned errors[ENVS];
  int unsigned checks[ENVS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  tb_pocq_env #(
      .CFG           (CFG_DEPTH_64),
      .ENV_ID        (0),
      .TRAFFIC_CYCLES(10000)
  ) u_env_64 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_pocq_env #(
      .CFG           (CFG_DEPTH_16),
      .ENV_ID        (1),
      .TRAFFIC_CYCLES(10000)
  ) u_env_16 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_pocq_env #(
      .CFG           (CFG_DEPTH_8),
      .ENV_ID        (2),
      .TRAFFIC_CYCLES(10000)
  ) u_env_8 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // WATCHDOG AND VERDICT
  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: %0d cycles without the end of every run, done %b", WATCHDOG_CYCLES,
               done);
      end
    join_any
    disable fork;
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < ENVS; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    $display("seed %0d: %0d checks, %0d failed", seed, total_checks, total_errors);
    if (total_errors != 0 || total_checks == 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
