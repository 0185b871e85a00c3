// Reset in mid-traffic and transfers in the first cycles after it
module top_reset;
  import wtn_tb_pkg::*;

  int first_search_ready;
  int first_cmd_ready;
  int reset_release;

  // Route lengths drawn by the loads
`ifdef WTN_REDUCED
  localparam int V4_MIN = 2;
  localparam int V6_MIN = 2;
  localparam int V6_MAX = 8;
  localparam int V6_LONG = 4;
`else
  localparam int V4_MIN = 16;
  localparam int V6_MIN = 24;
  localparam int V6_MAX = 64;
  localparam int V6_LONG = 48;
`endif

  task automatic layout();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 2, 8, 5, 1);
    tb_top_tests.h.model.set_class(4, 2, 4, 4, 1);
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 4);
`else
    tb_top_tests.h.model.set_class(0, 16, 24, 24, 2);
    tb_top_tests.h.model.set_class(1, 25, 32, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
`endif
  endtask

  task automatic load(int count);
    tb_top_tests.h.insert(0, 0, 0, '0, 10);
    tb_top_tests.h.insert(1, 0, 0, '0, 11);
    for (int i = 0; i < count; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), $urandom_range(V4_MIN, V4_BITS), random_addr(0),
                            $urandom);
      if (i % 4 == 0)
        tb_top_tests.h.insert(1, $urandom_range(3), $urandom_range(V6_MIN, V6_MAX), random_addr(1),
                              $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
  endtask

  // Keep a command and a search offered from the first cycle after reset
  // and note when each is first accepted
  task automatic reset_with_traffic(int length);
    logic [31:0] id;
    logic [1:0] resp;
    tb_top_tests.h.reset_dut(length);
    reset_release = tb_top_tests.h.cycle;
    tb_top_tests.h.insert(0, 1, V4_BITS * 3 / 4, random_addr(0), 5);
    tb_top_tests.h.search_rate = 100;
    first_search_ready = -1;
    first_cmd_ready = -1;
    fork
      begin
        tb_top_tests.h.read32(REG_ID, id, resp);
        if (resp != 0 || id != ID_VALUE)
          tb_top_tests.h.fail($sformatf("ID read right after reset gave %08h resp %0d", id, resp));
        if (tb_top_tests.h.cycle - reset_release > 8)
          tb_top_tests.h.fail($sformatf("s_axil read after reset took %0d cycles", tb_top_tests.h.cycle - reset_release));
      end
      begin
        while (first_search_ready < 0 || first_cmd_ready < 0) begin
          @(posedge tb_top_tests.h.clk);
          if (first_search_ready < 0 && tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready)
            first_search_ready = tb_top_tests.h.cycle;
          if (first_cmd_ready < 0 && tb_top_tests.h.s_cmd_tvalid && tb_top_tests.h.s_cmd_tready) first_cmd_ready = tb_top_tests.h.cycle;
        end
      end
    join
    $display("[%0d] after reset: first search accepted %0d cycles and first command beat %0d cycles after release",
             tb_top_tests.h.cycle, first_search_ready - reset_release, first_cmd_ready - reset_release);
    if (first_search_ready - reset_release < SETS || first_cmd_ready - reset_release < SETS)
      tb_top_tests.h.fail("s_search or s_cmd accepted before the init sweep could end");
    if (first_search_ready - reset_release > SETS + 64 || first_cmd_ready - reset_release > SETS + 64)
      tb_top_tests.h.fail("s_search or s_cmd not accepted in the first cycles after the init sweep");
    tb_top_tests.h.wait_cmds();
  endtask

  initial if ($test$plusargs("top_reset")) begin
    tb_top_tests.h.max_cycles = 1_500_000;
    tb_top_tests.h.search_vrf_max = 3;
    tb_top_tests.h.search_v6_pct = 25;
    tb_top_tests.h.start();
    layout();
    tb_top_tests.h.configure();
    tb_top_tests.h.search_rate = 50;
    load(300);

    // Reset with searches and commands in flight and the outputs stalled
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.result_ready_pct = 50;
    tb_top_tests.h.cpl_ready_pct = 30;
    tb_top_tests.h.cmd_gap_pct = 30;
    for (int i = 0; i < 40; i++) tb_top_tests.h.insert(0, 2, V4_BITS * 3 / 4, random_addr(0), i);
    repeat (300) @(posedge tb_top_tests.h.clk);
    reset_with_traffic(5);

    // After reset the engine is disabled and the table is empty
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
    tb_top_tests.h.cmd_gap_pct = 0;
    repeat (500) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    layout();
    tb_top_tests.h.configure();
    tb_top_tests.h.search_rate = 60;
    repeat (200) @(posedge tb_top_tests.h.clk);
    load(200);
    tb_top_tests.h.wait_cmds();

    // Reset in the middle of a command packet and of a result burst
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.cmd_gap_pct = 70;
    tb_top_tests.h.result_ready_pct = 20;
    for (int i = 0; i < 10; i++) tb_top_tests.h.insert(1, 3, V6_LONG, random_addr(1), i);
    repeat (37) @(posedge tb_top_tests.h.clk);
    reset_with_traffic(1);
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cmd_gap_pct = 0;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    layout();
    tb_top_tests.h.configure();
    load(100);
    tb_top_tests.h.search_rate = 100;
    repeat (2000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.finish();
  end
endmodule
