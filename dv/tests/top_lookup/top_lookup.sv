// Line-rate lookup on a table with a realistic length mix
module top_lookup;
  import wtn_tb_pkg::*;

  string v4_path = "dv/tests/cases/v4_length_mix.txt";
  string v6_path = "dv/tests/cases/v6_length_mix.txt";
  int v4_routes = 2000;
  int v6_routes = 400;
  int churn_ops = 300;
  localparam int VRF_MAX = 3;

  initial if ($test$plusargs("top_lookup")) begin
    length_mix mix4;
    length_mix mix6;
    void'($value$plusargs("V4_MIX=%s", v4_path));
    void'($value$plusargs("V6_MIX=%s", v6_path));
    void'($value$plusargs("V4_ROUTES=%d", v4_routes));
    void'($value$plusargs("V6_ROUTES=%d", v6_routes));
    void'($value$plusargs("CHURN_OPS=%d", churn_ops));
    mix4 = new(v4_path);
    mix6 = new(v6_path);
    tb_top_tests.h.max_cycles = 1_500_000;

    tb_top_tests.h.start();

    // Class layout; the reduced table has one bank per family, and IPv6
    // routes above /4 and IPv4 /1 routes go to the overflow store
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 2, 8, 5, 1);
    tb_top_tests.h.model.set_class(4, 2, 4, 4, 1);
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 4);
`else
    tb_top_tests.h.model.set_class(0, 8, 19, 19, 2);
    tb_top_tests.h.model.set_class(1, 20, 23, 20, 2);
    tb_top_tests.h.model.set_class(2, 24, 24, 24, 2);
    tb_top_tests.h.model.set_class(3, 25, 32, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 4);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 2, 2);
    tb_top_tests.h.own(6, 2, 3);
    tb_top_tests.h.own(8, 3, 4);
    tb_top_tests.h.own(11, 4, 5);
`endif
    tb_top_tests.h.configure();

    // Defaults in half the VRFs, routes under light search load
    tb_top_tests.h.search_rate = 30;
    tb_top_tests.h.search_vrf_max = VRF_MAX + 2;
    tb_top_tests.h.search_v6_pct = 20;
    for (int vrf = 0; vrf <= VRF_MAX; vrf += 2) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, 1000 + vrf);
      tb_top_tests.h.insert(1, vrf, 0, '0, 2000 + vrf);
    end
    for (int i = 0; i < v4_routes; i++) begin
      tb_top_tests.h.send(tb_top_tests.h.random_insert(0, mix4, VRF_MAX));
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    for (int i = 0; i < v6_routes; i++) begin
      tb_top_tests.h.send(tb_top_tests.h.random_insert(1, mix6, VRF_MAX));
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
    $display("[%0d] loaded %0d routes", tb_top_tests.h.cycle, tb_top_tests.h.model.routes.num());

    // Saturating searches while updates run
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 80;
    tb_top_tests.h.measure_accept = 1;
    for (int i = 0; i < churn_ops; i++) begin
      tb_top_tests.h.churn_op(mix4, mix6, VRF_MAX, 40, 30);
      if (tb_top_tests.h.cmd_queue.size() > 4) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
    repeat (2000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.measure_accept = 0;

    // Misses and defaults
    tb_top_tests.h.search_hit_pct = 20;
    repeat (5000) @(posedge tb_top_tests.h.clk);

    $display("acceptance: at least %0d of 16 cycles in %0d windows of saturating load",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_windows < 1000) tb_top_tests.h.fail($sformatf("only %0d windows measured", tb_top_tests.h.accept_windows));
    if (tb_top_tests.h.accept_window_min < 15) tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");
    if (tb_top_tests.h.latency_samples == 0) tb_top_tests.h.fail("no latency measured");
    tb_top_tests.h.finish();
  end
endmodule
