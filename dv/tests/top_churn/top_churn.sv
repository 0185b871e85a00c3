// Route churn at high occupancy under saturating searches
module top_churn;
  import wtn_tb_pkg::*;


  int fill_blocks = 360;
  int fill_routes = 2600;
  int measured_ops = 2000;
  int stressed_ops = 600;

  function automatic addr_t v4_random();
    return random_addr(0);
  endfunction

  // A committed /24 route, or none after a few tries
  function automatic bit pick_leaf(output key_t key);
    for (int i = 0; i < 16; i++) begin
      key = tb_top_tests.h.model.random_route();
      if (key_len(key) == 24) return 1;
    end
    return 0;
  endfunction

  task automatic leaf_op();
    int draw;
    key_t key;
    draw = $urandom_range(99);
    if (draw < 34 || !pick_leaf(key)) tb_top_tests.h.insert(0, $urandom_range(3), 24, v4_random(), $urandom);
    else if (draw < 67) tb_top_tests.h.delete_route(0, key_vrf(key), 24, key_addr(key));
    else tb_top_tests.h.modify(0, key_vrf(key), 24, key_addr(key), $urandom);
  endtask

  task automatic run_ops(int count);
    for (int i = 0; i < count; i++) begin
      leaf_op();
      while (tb_top_tests.h.cmd_queue.size() > 2) @(posedge tb_top_tests.h.clk);
    end
    tb_top_tests.h.wait_cmds();
  endtask

  initial if ($test$plusargs("top_churn")) begin
    int maint_before, maint_after, cycle_before, cycle_after, scrub_before, scrub_after;
    logic [31:0] occupancy;
    void'($value$plusargs("FILL_BLOCKS=%d", fill_blocks));
    void'($value$plusargs("FILL_ROUTES=%d", fill_routes));
    void'($value$plusargs("OPS=%d", measured_ops));
    tb_top_tests.h.max_cycles = 3_000_000;
    tb_top_tests.h.search_v6_pct = 0;
    tb_top_tests.h.search_vrf_max = 3;

    tb_top_tests.h.start();

    // One IPv4 class of two banks, filled mostly by expansion
    tb_top_tests.h.model.set_class(0, 16, 24, 24, 2);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.configure();
    tb_top_tests.h.insert(0, 0, 0, '0, 77);
    for (int i = 0; i < fill_blocks; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), 18, v4_random(), $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 4) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.search_rate = 20;
    for (int i = 0; i < fill_routes; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), 24, v4_random(), $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 4, occupancy);
    $display("[%0d] filled: %0d routes, CLASS_OCC 0 = %0d of %0d slots (%0d%%)", tb_top_tests.h.cycle,
             tb_top_tests.h.model.routes.num(), occupancy, tb_top_tests.h.model.class_capacity(0),
             100 * occupancy / tb_top_tests.h.model.class_capacity(0));
    if (occupancy < 0.74 * tb_top_tests.h.model.class_capacity(0))
      tb_top_tests.h.fail("class occupancy below 75% before the churn");

    // Measured churn: saturating searches, no backpressure
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 80;
    tb_top_tests.h.measure_accept = 1;
    repeat (100) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.read_counter(CNT_MAINT_CMD, maint_before);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, scrub_before);
    cycle_before = tb_top_tests.h.cycle;
    run_ops(measured_ops);
    cycle_after = tb_top_tests.h.cycle;
    tb_top_tests.h.read_counter(CNT_MAINT_CMD, maint_after);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, scrub_after);
    tb_top_tests.h.measure_accept = 0;
    $display("churn: %0d operations, %0.2f maintenance slots and %0.1f cycles per operation",
             measured_ops, real'(maint_after - maint_before) / measured_ops,
             real'(cycle_after - cycle_before) / measured_ops);
    $display("churn: acceptance at least %0d of 16, scrub passes %0d", tb_top_tests.h.accept_window_min,
             scrub_after - scrub_before);
    if (real'(maint_after - maint_before) / measured_ops > 20.0)
      tb_top_tests.h.fail("more than 20 maintenance slots per operation");
    if (real'(cycle_after - cycle_before) / measured_ops > 320.0)
      tb_top_tests.h.fail("more than 320 cycles per operation");
    if (maint_after == maint_before) tb_top_tests.h.fail("MAINT_CMD did not move");
    if (tb_top_tests.h.accept_window_min < 15) tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");

    // Backpressure on both outputs and gaps on s_cmd
    tb_top_tests.h.result_ready_pct = 60;
    tb_top_tests.h.cpl_ready_pct = 50;
    tb_top_tests.h.cmd_gap_pct = 20;
    run_ops(stressed_ops);
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 4, occupancy);
    $display("[%0d] after churn: CLASS_OCC 0 = %0d", tb_top_tests.h.cycle, occupancy);
    tb_top_tests.h.finish();
  end
endmodule
