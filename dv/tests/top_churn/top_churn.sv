// Route churn at 75% class occupancy under saturating searches
module top_churn;
  import wtn_tb_pkg::*;

  // One IPv4 class of two banks; its shorter lengths are expanded
`ifdef WTN_REDUCED
  localparam int CLASS_MIN = 2;
  localparam int CLASS_MAX = 8;
  localparam int CLASS_P = 5;
  localparam int SAMPLE_EVERY = 2;
  string mix_path = "dv/tests/cases/v4_length_mix_reduced.txt";
`else
  localparam int CLASS_MIN = 16;
  localparam int CLASS_MAX = 32;
  localparam int CLASS_P = 20;
  localparam int SAMPLE_EVERY = 16;
  string mix_path = "dv/tests/cases/v4_length_mix.txt";
`endif
  localparam int CLASS_BANKS = 2;
  localparam int VRF_MAX = VRFS > 4 ? 3 : VRFS - 1;
  localparam real TARGET_OCC = 0.75;
  localparam int MODIFY_PCT = 20;

  int measured_ops = 2000;
  int stressed_ops = 600;
  int occ_band_pct = 5;

  length_mix mix;
  int target_slots;

  // Maintenance cycles the interface specification allows for the ops sent
  longint maint_bound = 0;

  int occ_samples = 0;
  int occ_min = 1 << 30;
  int occ_max = 0;
  longint occ_sum = 0;

  // Occupancy steering: the last CLASS_OCC reading, moved on by the model's
  // changes since then. The model alone would count routes that went to the
  // overflow store as class slots.
  int occ_reading = 0;
  int model_at_reading = 0;

  // Keep only the lengths the class holds
  function automatic void restrict_mix(length_mix source);
    int lengths[$];
    int weights[$];
    foreach (source.lengths[i]) begin
      if (source.lengths[i] < CLASS_MIN || source.lengths[i] > CLASS_MAX) continue;
      lengths.push_back(source.lengths[i]);
      weights.push_back(source.weights[i]);
    end
    source.lengths = lengths;
    source.weights = weights;
    source.total = 0;
    foreach (weights[i]) source.total += weights[i];
    if (source.total == 0) $fatal(1, "TEST FAILED: no length of %s falls in the class", mix_path);
  endfunction

  function automatic int copies_of(int len);
    return tb_top_tests.h.model.copies(0, len);
  endfunction

  function automatic bit in_flight(key_t key);
    if (tb_top_tests.h.cmd_busy &&
        make_key(0, tb_top_tests.h.cmd_current.vrf, tb_top_tests.h.cmd_current.len,
                 tb_top_tests.h.cmd_current.addr) == key)
      return 1;
    foreach (tb_top_tests.h.cmd_queue[i])
      if (make_key(0, tb_top_tests.h.cmd_queue[i].vrf, tb_top_tests.h.cmd_queue[i].len,
                   tb_top_tests.h.cmd_queue[i].addr) == key)
        return 1;
    foreach (tb_top_tests.h.model.pending[i])
      if (make_key(0, tb_top_tests.h.model.pending[i].vrf, tb_top_tests.h.model.pending[i].len,
                   tb_top_tests.h.model.pending[i].addr) == key)
        return 1;
    return 0;
  endfunction

  // A committed route of the class with no command in flight, or none after a few tries
  function automatic bit pick_route(output key_t key);
    for (int i = 0; i < 32; i++) begin
      key = tb_top_tests.h.model.random_route();
      if (key_len(key) >= CLASS_MIN && !in_flight(key)) return 1;
    end
    return 0;
  endfunction

  function automatic int occ_estimate();
    return occ_reading + tb_top_tests.h.model.class_slots[0] - model_at_reading;
  endfunction

  // Searches inside the route of the command just sent, so that some land
  // while it is in flight
  task automatic search_route(int vrf, int len, addr_t addr);
    if (tb_top_tests.h.search_rate == 0) return;
    repeat (2) tb_top_tests.h.search_now(0, vrf, addr_in(addr, len, 0));
  endtask

  task automatic send_insert();
    int len, n, vrf;
    addr_t addr;
    len = mix.pick();
    n = copies_of(len);
    maint_bound += n > 1 ? 21 * n : 20;
    vrf = $urandom_range(VRF_MAX);
    addr = random_addr(0);
    tb_top_tests.h.insert(0, vrf, len, addr, $urandom);
    search_route(vrf, len, addr);
  endtask

  // Insert below the target occupancy, delete above it, with some modifies
  task automatic churn_op();
    key_t key;
    int n;
    if (occ_estimate() < target_slots || !pick_route(key)) begin
      send_insert();
      return;
    end
    n = copies_of(key_len(key));
    maint_bound += 2 * (n > 0 ? n : 1) + 1;
    if ($urandom_range(99) < MODIFY_PCT)
      tb_top_tests.h.modify(0, key_vrf(key), key_len(key), key_addr(key), $urandom);
    else tb_top_tests.h.delete_route(0, key_vrf(key), key_len(key), key_addr(key));
    search_route(key_vrf(key), key_len(key), key_addr(key));
  endtask

  task automatic read_occupancy();
    logic [31:0] occupancy;
    model_at_reading = tb_top_tests.h.model.class_slots[0];
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 4, occupancy);
    occ_reading = occupancy;
  endtask

  task automatic sample_occupancy();
    read_occupancy();
    occ_samples++;
    occ_sum += occ_reading;
    if (occ_reading < occ_min) occ_min = occ_reading;
    if (occ_reading > occ_max) occ_max = occ_reading;
  endtask

  task automatic run_ops(int count);
    for (int i = 0; i < count; i++) begin
      churn_op();
      if (i % SAMPLE_EVERY == SAMPLE_EVERY - 1) sample_occupancy();
      while (tb_top_tests.h.cmd_queue.size() > 2) @(posedge tb_top_tests.h.clk);
    end
    tb_top_tests.h.wait_cmds();
  endtask

  function automatic real percent(longint slots);
    return 100.0 * slots / tb_top_tests.h.model.class_capacity(0);
  endfunction

  initial if ($test$plusargs("top_churn")) begin
    int maint_before, maint_after, cycle_before, cycle_after, scrub_before, scrub_after;
    int counted;
    real maint_per_op, cycles_per_op;
    logic [31:0] occupancy, overflow;
    void'($value$plusargs("MIX=%s", mix_path));
    void'($value$plusargs("OPS=%d", measured_ops));
    void'($value$plusargs("STRESSED_OPS=%d", stressed_ops));
    void'($value$plusargs("OCC_BAND=%d", occ_band_pct));
    mix = new(mix_path);
    restrict_mix(mix);
    tb_top_tests.h.max_cycles = 2_000_000 + 200 * (measured_ops + stressed_ops);
    tb_top_tests.h.search_v6_pct = 0;
    tb_top_tests.h.search_vrf_max = VRF_MAX;

    tb_top_tests.h.start();
    tb_top_tests.h.model.set_class(0, CLASS_MIN, CLASS_MAX, CLASS_P, CLASS_BANKS);
    tb_top_tests.h.own(0, CLASS_BANKS, 0);
    tb_top_tests.h.configure();
    target_slots = int'(TARGET_OCC * tb_top_tests.h.model.class_capacity(0));

    // Fill to the target under light search load
    tb_top_tests.h.insert(0, 0, 0, '0, 77);
    tb_top_tests.h.search_rate = 20;
    for (int i = 0; occ_estimate() < target_slots; i++) begin
      send_insert();
      if (i % SAMPLE_EVERY == SAMPLE_EVERY - 1) read_occupancy();
      while (tb_top_tests.h.cmd_queue.size() > 2) @(posedge tb_top_tests.h.clk);
    end
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 4, occupancy);
    tb_top_tests.h.read_ok(REG_OVF_COUNT, overflow);
    $display("[%0d] filled: %0d routes, CLASS_OCC 0 = %0d of %0d slots (%0.1f%%), OVF_COUNT %0d",
             tb_top_tests.h.cycle, tb_top_tests.h.model.routes.num(), occupancy,
             tb_top_tests.h.model.class_capacity(0), percent(occupancy), overflow);

    // Measured churn: saturating searches, no backpressure
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 80;
    tb_top_tests.h.measure_accept = 1;
    repeat (100) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.read_counter(CNT_MAINT_CMD, maint_before);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, scrub_before);
    maint_bound = 0;
    cycle_before = tb_top_tests.h.cycle;
    run_ops(measured_ops);
    cycle_after = tb_top_tests.h.cycle;
    tb_top_tests.h.read_counter(CNT_MAINT_CMD, maint_after);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, scrub_after);
    tb_top_tests.h.read_ok(REG_OVF_COUNT, overflow);
    tb_top_tests.h.measure_accept = 0;
    maint_per_op = real'(maint_after - maint_before) / measured_ops;
    cycles_per_op = real'(cycle_after - cycle_before) / measured_ops;
    $display("churn: %0d operations, %0.2f maintenance cycles and %0.1f cycles per operation",
             measured_ops, maint_per_op, cycles_per_op);
    $display("churn: MAINT_CMD %0d, bound of the interface specification %0d",
             maint_after - maint_before, maint_bound);
    $display("churn: CLASS_OCC %0.1f%% to %0.1f%%, mean %0.1f%% over %0d samples, target %0.1f%%",
             percent(occ_min), percent(occ_max), percent(occ_sum / (occ_samples ? occ_samples : 1)),
             occ_samples, percent(target_slots));
    $display("churn: acceptance at least %0d of 16 in %0d windows, scrub passes %0d, OVF_COUNT %0d",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows,
             scrub_after - scrub_before, overflow);
    if (maint_after == maint_before) tb_top_tests.h.fail("MAINT_CMD did not move");
    if (maint_after - maint_before > maint_bound)
      tb_top_tests.h.fail("MAINT_CMD above the bound of the interface specification");
    if (maint_per_op > 20.0) tb_top_tests.h.fail("more than 20 maintenance cycles per operation");
    if (cycles_per_op > 320.0) tb_top_tests.h.fail("more than 320 cycles per operation");
    if (tb_top_tests.h.accept_window_min < 15)
      tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");

    // The tiny class swings by a quarter with one expanded route, so only
    // its mean is held to the band
    if (occ_samples == 0 ||
        percent(occ_sum / occ_samples) < 100.0 * TARGET_OCC - occ_band_pct ||
        percent(occ_sum / occ_samples) > 100.0 * TARGET_OCC + occ_band_pct)
      tb_top_tests.h.fail($sformatf("mean CLASS_OCC outside %0.0f%% +/- %0d%%", 100.0 * TARGET_OCC,
                                    occ_band_pct));
`ifndef WTN_REDUCED
    if (percent(occ_min) < 100.0 * TARGET_OCC - occ_band_pct ||
        percent(occ_max) > 100.0 * TARGET_OCC + occ_band_pct)
      tb_top_tests.h.fail($sformatf("CLASS_OCC left %0.0f%% +/- %0d%% during the churn",
                                    100.0 * TARGET_OCC, occ_band_pct));
`endif

    // Backpressure on both outputs and gaps on s_cmd
    tb_top_tests.h.result_ready_pct = 60;
    tb_top_tests.h.cpl_ready_pct = 50;
    tb_top_tests.h.cmd_gap_pct = 20;
    run_ops(stressed_ops);
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
    tb_top_tests.h.cmd_gap_pct = 0;

    // Every committed route searched once, and the occupancy against the RAM
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    foreach (tb_top_tests.h.model.route_list[i]) begin
      key_t key;
      key = tb_top_tests.h.model.route_list[i];
      tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), key_len(key), 0));
    end
    tb_top_tests.h.wait_results();
    tb_top_tests.h.count_class_slots(0, counted);
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 4, occupancy);
    $display("[%0d] after churn: %0d routes, CLASS_OCC 0 = %0d, backdoor count %0d",
             tb_top_tests.h.cycle, tb_top_tests.h.model.routes.num(), occupancy, counted);
    if (occupancy != counted)
      tb_top_tests.h.fail($sformatf("CLASS_OCC %0d, backdoor count %0d", occupancy, counted));
    tb_top_tests.h.finish();
  end
endmodule
