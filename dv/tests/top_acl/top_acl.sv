// ACL classification at the top level, beside the route lookup
`define ACL_TB tb_top_tests.h
`ifdef WTN_REDUCED
`define WTN_ACL_SIZE(full, reduced) reduced
`else
`define WTN_ACL_SIZE(full, reduced) full
`endif

module top_acl;
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

  localparam int REPAIR_BOUND = 4096;
  localparam int CROWD_CLASS = `WTN_ACL_SIZE(2, 0);
  localparam int FLIP_BACKGROUND = `WTN_ACL_SIZE(20, 0);

`ifdef WTN_REDUCED
  localparam int TABLES = 4;
  localparam int LOAD_RULES = 40;
  localparam int CHURN_OPS = 300;
  localparam int V4_ROUTES = 6;
  localparam int V6_ROUTES = 2;
`else
  localparam int TABLES = 48;
  localparam int LOAD_RULES = 500;
  localparam int CHURN_OPS = 400;
  localparam int V4_ROUTES = 300;
  localparam int V6_ROUTES = 60;
`endif

  // Plusargs match by prefix, so +top_acl_path would start this test too
  bit active = $test$plusargs("top_acl") && !$test$plusargs("top_acl_path");
  int tie_priority = 1000;

  function automatic string case_name();
    string name;
    name = "random";
    void'($value$plusargs("CASE=%s", name));
    return name;
  endfunction

  // Layouts: the example edge layout at full size, one ACL class on both
  // banks at the reduced size, where route classes can have no bank
  task automatic layout();
`ifdef WTN_REDUCED
    `ACL_TB.acl.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 1, 0, 0, '{0, 1});
`else
    `ACL_TB.model.set_class(0, 16, 32, 24, 2);
    `ACL_TB.model.set_class(4, 24, 64, 32, 2);
    `ACL_TB.own(0, 2, 0);
    `ACL_TB.own(2, 2, 4);
    `ACL_TB.acl.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{4, 5, 6, 7});
    `ACL_TB.acl.set_class(1, FAMILY_V4, 0, 23, 8, 32, 0, 0, 0, '{8, 9});
    `ACL_TB.acl.set_class(2, FAMILY_V4, 0, 32, 0, 32, 1, 0, 0, '{10, 11, 12, 13});
    `ACL_TB.acl.set_class(3, FAMILY_V6, 32, 128, 0, 128, 0, 0, 0, '{14, 15});
`endif
    `ACL_TB.acl_configured = 1;
  endtask

  task automatic check_status_bits();
    logic [31:0] data;
    bit [NUM_ACL_CLASSES-1:0] warn;
    `ACL_TB.read_ok(REG_STATUS, data);
    warn = `ACL_TB.acl.acl_warn_bits();
    if (data[STATUS_ACL_WARN_LSB+:NUM_ACL_CLASSES] != warn)
      `ACL_TB.fail($sformatf("STATUS %08h: acl_density_warn %b, expected %b", data,
                             data[STATUS_ACL_WARN_LSB+:NUM_ACL_CLASSES], warn));
  endtask

  task automatic setup();
    `ACL_TB.max_cycles = 3_000_000;
    `ACL_TB.search_vrf_max = 3;
    `ACL_TB.search_v6_pct = 25;
    `ACL_TB.acl_tables = TABLES;
    `ACL_TB.start();
    layout();
    `ACL_TB.configure();
    check_status_bits();
    for (int n = 0; n < RANGE_CHECKERS; n++) begin
      int lo;
      lo = $urandom_range(60000);
      `ACL_TB.write_checker(POOL_DPORT, n, lo, lo + $urandom_range(2000));
      lo = $urandom_range(60000);
      `ACL_TB.write_checker(POOL_SPORT, n, lo, lo + $urandom_range(2000));
    end
  endtask

  // Rules

  function automatic acl_key_t rule_key(bit family, int table_id, addr_t dst, int dst_len,
                                        addr_t src, int src_len, int proto, int sport_kind,
                                        int sport, int dport_kind, int dport);
    acl_key_t key;
    key = '0;
    key.family = family;
    key.table_id = ACL_ID_BITS'(table_id);
    key.dst = dst;
    key.dst_len = 8'(dst_len);
    key.src = src;
    key.src_len = 8'(src_len);
    key.proto_exact = proto >= 0;
    key.proto = proto >= 0 ? 8'(proto) : 8'd0;
    key.sport_kind = 2'(sport_kind);
    key.sport = 16'(sport);
    key.dport_kind = 2'(dport_kind);
    key.dport = 16'(dport);
    return acl_norm(key);
  endfunction

  function automatic int service_port();
    int ports[5] = '{53, 123, 161, 500, 514};
    return ports[$urandom_range(4)];
  endfunction

  function automatic int random_checker();
    return $urandom_range(RANGE_CHECKERS - 1);
  endfunction

  // Port spec of an IPv6 rule: any, exact or a checker
  function automatic void random_port(output int kind, output int value);
    kind = $urandom_range(2);
    value = kind == SPEC_RANGE ? random_checker() : kind == SPEC_EXACT ? $urandom_range(65535) : 0;
  endfunction

  // The common shapes, numbered as the weights below
  function automatic acl_key_t shape_rule(int shape, int table_id);
    int skind, sport, dkind, dport;
    case (shape)
      // permit tcp any host A eq 22
      0: return rule_key(0, table_id, random_addr(0), V4_BITS, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
      // deny ip P/8 any
      1: return rule_key(0, table_id, '0, 0, random_addr(0), V4_BITS / 4, -1, SPEC_ANY, 0, SPEC_ANY, 0);
      // permit udp any any eq 53 and its neighbours
      2: return rule_key(0, table_id, '0, 0, '0, 0, 17, SPEC_ANY, 0, SPEC_EXACT, service_port());
      // permit icmp any any
      3: return rule_key(0, table_id, '0, 0, '0, 0, 1, SPEC_ANY, 0, SPEC_ANY, 0);
      // permit tcp any D/24 range, a destination checker
      4: return rule_key(0, table_id, random_addr(0), V4_BITS * 3 / 4, '0, 0, 6, SPEC_ANY, 0,
                         SPEC_RANGE, random_checker());
      // permit tcp S any range, both pools
      5: return rule_key(0, table_id, '0, 0, random_addr(0), $urandom_range(V4_BITS / 2), 6,
                         $urandom_range(1) ? SPEC_RANGE : SPEC_ANY, random_checker(), SPEC_RANGE, random_checker());
      // IPv6 at or below /64 on both sides
      6: begin
        random_port(skind, sport);
        random_port(dkind, dport);
        return rule_key(1, table_id, random_addr(1), $urandom_range(V6_HALF, V6_BITS / 4),
                        random_addr(1), $urandom_range(V6_HALF), $urandom_range(1) ? 6 : -1,
                        skind, sport, dkind, dport);
      end
      // IPv6 destination host, source any
      7: return rule_key(1, table_id, random_addr(1), V6_BITS, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT,
                         $urandom_range(1) ? 22 : 443);
      // IPv6 source host, destination any: the ACL overflow store
      default: return rule_key(1, table_id, '0, 0, random_addr(1), V6_BITS, -1, SPEC_ANY, 0,
                               SPEC_ANY, 0);
    endcase
  endfunction

`ifdef WTN_REDUCED
  int weights[9] = '{25, 4, 15, 5, 20, 15, 3, 3, 2};
`else
  int weights[9] = '{20, 10, 10, 3, 15, 10, 15, 15, 2};
`endif

  function automatic int pick_shape();
    int total, draw;
    total = 0;
    foreach (weights[i]) total += weights[i];
    draw = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (draw < weights[i]) return i;
      draw -= weights[i];
    end
    return 0;
  endfunction

  function automatic int random_priority();
    return $urandom_range(99) < 5 ? tie_priority : $urandom_range(65535);
  endfunction

  task automatic insert_random_rule();
    acl_key_t key;
    key = shape_rule(pick_shape(), $urandom_range(TABLES - 1));
    `ACL_TB.acl_insert(key, random_priority(), $urandom);
    `ACL_TB.acl_targets.push_back(key);
  endtask

  task automatic acl_churn_op();
    int draw;
    int index;
    draw = $urandom_range(99);
    if (draw < 40 || `ACL_TB.acl_targets.size() == 0) begin
      insert_random_rule();
      return;
    end
    index = $urandom_range(`ACL_TB.acl_targets.size() - 1);
    if (draw < 70) begin
      `ACL_TB.acl_delete(`ACL_TB.acl_targets[index]);
      if ($urandom_range(1)) `ACL_TB.acl_targets.delete(index);
    end else `ACL_TB.acl_modify(`ACL_TB.acl_targets[index], random_priority(), $urandom);
  endtask

  task automatic insert_random_route();
    if ($urandom_range(4) == 0)
      `ACL_TB.insert(1, $urandom_range(3), $urandom_range(V6_HALF, V6_BITS / 4), random_addr(1),
                     $urandom);
    else
      `ACL_TB.insert(0, $urandom_range(3), $urandom_range(V4_BITS, V4_BITS * 11 / 16),
                     random_addr(0), $urandom);
  endtask

  task automatic route_churn_op();
    key_t key;
    int draw;
    draw = $urandom_range(99);
    if (draw < 40 || `ACL_TB.model.route_list.size() == 0) begin
      insert_random_route();
      return;
    end
    key = `ACL_TB.model.random_route();
    if (draw < 70 && key_len(key) != 0)
      `ACL_TB.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
    else `ACL_TB.modify(key_family(key), key_vrf(key), key_len(key), key_addr(key), $urandom);
  endtask

  task automatic load_routes();
    for (int vrf = 0; vrf < 4; vrf += 2) begin
      `ACL_TB.insert(0, vrf, 0, '0, 100 + vrf);
      `ACL_TB.insert(1, vrf, 0, '0, 200 + vrf);
    end
    for (int i = 0; i < V4_ROUTES; i++) begin
      `ACL_TB.insert(0, $urandom_range(3), $urandom_range(V4_BITS, V4_BITS * 11 / 16),
                     random_addr(0), $urandom);
      if (`ACL_TB.cmd_queue.size() > 8) `ACL_TB.wait_cmds();
    end
    for (int i = 0; i < V6_ROUTES; i++) begin
      `ACL_TB.insert(1, $urandom_range(3), $urandom_range(V6_HALF, V6_BITS / 4), random_addr(1),
                     $urandom);
      if (`ACL_TB.cmd_queue.size() > 8) `ACL_TB.wait_cmds();
    end
    `ACL_TB.wait_cmds();
  endtask

  // ACL_HITS and ACL_ERR_RESULTS against the results seen since the clear;
  // both ends are taken with the engine quiet
  int hits_base;
  int errors_base;

  task automatic clear_counters();
    `ACL_TB.quiesce();
    `ACL_TB.write_ok(REG_CNT_CLEAR, 1);
    hits_base = `ACL_TB.acl_hits_seen;
    errors_base = `ACL_TB.acl_errors_seen;
  endtask

  task automatic check_counters();
    int value;
    `ACL_TB.quiesce();
    `ACL_TB.read_counter(CNT_ACL_HITS, value);
    if (value != `ACL_TB.acl_hits_seen - hits_base)
      `ACL_TB.fail($sformatf("ACL_HITS %0d, results with acl_hit %0d", value,
                             `ACL_TB.acl_hits_seen - hits_base));
    `ACL_TB.read_counter(CNT_ACL_ERR_RESULTS, value);
    if (value != `ACL_TB.acl_errors_seen - errors_base)
      `ACL_TB.fail($sformatf("ACL_ERR_RESULTS %0d, results with acl_error %0d", value,
                             `ACL_TB.acl_errors_seen - errors_base));
  endtask

  // Random rules of the common shapes beside routes, then ACL and route
  // churn under saturating searches
  task automatic run_random();
    int start;
    setup();
    `ACL_TB.acl_traffic = 1;
    `ACL_TB.acl_search_pct = 60;
    `ACL_TB.search_rate = 30;
    load_routes();
    for (int i = 0; i < LOAD_RULES; i++) begin
      insert_random_rule();
      if (`ACL_TB.cmd_queue.size() > 8) `ACL_TB.wait_cmds();
    end
    `ACL_TB.wait_cmds();
    `ACL_TB.quiesce();
    $display("[%0d] loaded %0d rules (%0d in the ACL overflow store for certain, %0d unsure) and %0d routes",
             `ACL_TB.cycle, `ACL_TB.acl.rules.num(), `ACL_TB.acl.ovf_rules, `ACL_TB.acl.unsure_rules,
             `ACL_TB.model.routes.num());
    `ACL_TB.check_acl_occupancy();
    clear_counters();

    // Saturating searches with ACL updates, then with backpressure
    `ACL_TB.search_rate = 100;
    `ACL_TB.measure_accept = 1;
    start = `ACL_TB.cycle;
    for (int i = 0; i < CHURN_OPS; i++) begin
      if ($urandom_range(3) == 0) route_churn_op();
      else acl_churn_op();
      if (`ACL_TB.cmd_queue.size() > 4) `ACL_TB.wait_cmds();
      if (i % 50 == 25)
        `ACL_TB.write_checker($urandom_range(1), random_checker(), $urandom_range(1000),
                              $urandom_range(1000, 20000));
    end
    `ACL_TB.wait_cmds();
    `ACL_TB.measure_accept = 0;
    $display("[%0d] %0d operations under saturating searches in %0d cycles", `ACL_TB.cycle, CHURN_OPS,
             `ACL_TB.cycle - start);
    `ACL_TB.result_ready_pct = 60;
    `ACL_TB.cpl_ready_pct = 50;
    `ACL_TB.cmd_gap_pct = 20;
    for (int i = 0; i < CHURN_OPS / 4; i++) begin
      acl_churn_op();
      if (`ACL_TB.cmd_queue.size() > 4) `ACL_TB.wait_cmds();
    end
    `ACL_TB.wait_cmds();
    `ACL_TB.result_ready_pct = 100;
    `ACL_TB.cpl_ready_pct = 100;
    `ACL_TB.cmd_gap_pct = 0;
    repeat (500) @(posedge `ACL_TB.clk);
    check_counters();
    `ACL_TB.check_acl_occupancy();

    $display("acceptance: at least %0d of 16 cycles in %0d windows with ACL updates running",
             `ACL_TB.accept_window_min, `ACL_TB.accept_windows);
    if (`ACL_TB.accept_windows < 1000)
      `ACL_TB.fail($sformatf("only %0d windows measured", `ACL_TB.accept_windows));
    if (`ACL_TB.accept_window_min < 15) `ACL_TB.fail("fewer than 15 accepts in a 16-cycle window");
    if (`ACL_TB.latency_samples == 0) `ACL_TB.fail("no latency measured");
    if (`ACL_TB.acl_hits_seen < `ACL_TB.acl_results_checked / 10)
      `ACL_TB.fail($sformatf("only %0d ACL hits in %0d results", `ACL_TB.acl_hits_seen,
                             `ACL_TB.acl_results_checked));
  endtask

  // Directed searches

  function automatic tb_search_t packet(acl_key_t key, int dport, int sport, bit l4_valid);
    tb_search_t search;
    search = `ACL_TB.aimed_search(key);
    search.dport = dport;
    search.sport = sport;
    search.l4_valid = l4_valid;
    return search;
  endfunction

  // The answer the model gives must be the one the case intends, so that a
  // model fault cannot hide a design fault; the harness then checks the DUT
  task automatic probe(tb_search_t search, bit hit, int acl_result, int times = 2);
    acl_search_t query;
    acl_answer_t list[$];
    query = '{search.family, ACL_ID_BITS'(search.acl_id), search.addr, search.src, 8'(search.proto),
              16'(search.sport), 16'(search.dport), search.l4_valid};
    if (!search.family) begin
      query.dst &= prefix_mask(V4_BITS);
      query.src &= prefix_mask(V4_BITS);
    end
    `ACL_TB.acl.en_state = `ACL_TB.model.en_state;
    `ACL_TB.acl.answers(query, list);
    if (list.size() != 1 || list[0].acl_hit != hit ||
        (hit && list[0].acl_result != ACL_RESULT_BITS'(acl_result)))
      `ACL_TB.fail($sformatf("model answers %0d results, first %s, for %s; the case expects %s %0d",
                             list.size(), list.size() > 0 ? acl_answer_str(list[0]) : "none",
                             `ACL_TB.acl_search_str(query), hit ? "result" : "miss", acl_result));
    repeat (times) `ACL_TB.acl_search_now(search);
    `ACL_TB.wait_results();
  endtask

  task automatic expect_status(int status);
    cpl_t cpl;
    `ACL_TB.last_cpl(cpl);
    if (cpl.beats[0][59:56] != status)
      `ACL_TB.fail($sformatf("completion status %0d, expected %0d", cpl.beats[0][59:56], status));
  endtask

  task automatic check_register(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] data;
    `ACL_TB.read_ok(addr, data);
    if (data != value) `ACL_TB.fail($sformatf("%s reads %08h, expected %08h", name, data, value));
  endtask

  // An ACL packet with one field broken after it was built
  task automatic send_bad(acl_key_t key, int beat, int msb, int lsb, int value);
    cmd_t cmd;
    acl_cmd_t command;
    command = `ACL_TB.acl_command(OP_ACL_INS, key, 1, 1);
    command.malformed = 1;
    cmd = acl_packet(command, `ACL_TB.next_tag());
    for (int i = lsb; i <= msb; i++) cmd.beats[beat][i] = value[i-lsb];
    `ACL_TB.acl_send_packet(cmd, command);
    expect_status(ST_BAD_COMMAND);
  endtask

  // Rows of the candidate sets of a rule that the backdoor shows holding it
  task automatic find_rule(acl_key_t key, output int bank, output int set, input int skip = -1);
    int c;
    int rows[$];
    acl_rule_t held;
    bank = -1;
    set = -1;
    c = `ACL_TB.acl.class_of(key);
    if (c < 0) return;
    `ACL_TB.acl.candidate_rows(c, key, rows);
    foreach (rows[i]) begin
      bit [ROW_BITS-1:0] row;
      acl_row_t data;
      acl_stored_t stored;
      `ACL_TB.bd_read_row(rows[i] / SETS, rows[i] % SETS, row);
      for (int w = 0; w < WAYS; w++) data[w] = row[w*SLOT_BITS+:SLOT_DATA_BITS];
      if (rows[i] == skip) continue;
      if (acl_row_state(data, stored) != ROW_RULE) continue;
      held = acl_stored_rule(stored);
      if (acl_norm(held.key) == acl_norm(key)) begin
        bank = rows[i] / SETS;
        set = rows[i] % SETS;
        return;
      end
    end
  endtask

  task automatic run_directed();
    acl_key_t key;
    acl_key_t tcp22, tcp_range, tcp_any, tie_a, tie_b, shared, flushed;
    int tables;
    setup();
    `ACL_TB.search_rate = 0;
    check_register(REG_VERSION, 32'h0001_0000, "VERSION");  // 1.1 when ACL classification is complete
    check_register(REG_PARAM2, {16'(ACL_OVF_DEPTH), 8'(RANGE_CHECKERS), 8'(ACL_ID_BITS)}, "PARAM2");
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      check_register(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_CFG_OFF),
                     `ACL_TB.acl.classes[c].enabled ? `ACL_TB.acl.acl_cfg_word(c) : 0, "ACL_CFG");
      check_register(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_LEN_OFF),
                     `ACL_TB.acl.classes[c].enabled ? `ACL_TB.acl.acl_len_word(c) : 0, "ACL_LEN");
    end
    `ACL_TB.write_checker(POOL_DPORT, 0, 1024, 2047);

    // L4-valid 0 matches only rules whose ports are any
    tcp22 = rule_key(0, 1, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
    tcp_range = rule_key(0, 1, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_RANGE, 0);
    tcp_any = rule_key(0, 1, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_ANY, 0);
    `ACL_TB.acl_insert(tcp22, 50, 1);
    `ACL_TB.acl_insert(tcp_range, 40, 2);
    `ACL_TB.acl_insert(tcp_any, 10, 3);
    `ACL_TB.wait_cmds();
    probe(packet(tcp22, 22, 1234, 1), 1, 1);
    probe(packet(tcp22, 22, 1234, 0), 1, 3);
    probe(packet(tcp22, 1500, 80, 1), 1, 2);
    probe(packet(tcp22, 1500, 80, 0), 1, 3);
    probe(packet(tcp22, 2048, 80, 1), 1, 3);

    // EXISTS keeps the stored data, then MODIFY and DELETE, and absent rules
    `ACL_TB.acl_insert(tcp22, 60, 9);
    expect_status(ST_EXISTS);
    probe(packet(tcp22, 22, 1234, 1), 1, 1);
    `ACL_TB.acl_modify(tcp22, 30, 4);
    expect_status(ST_OK);
    probe(packet(tcp22, 22, 1234, 1), 1, 4);
    `ACL_TB.acl_delete(tcp_range);
    expect_status(ST_OK);
    probe(packet(tcp22, 1500, 80, 1), 1, 3);
    `ACL_TB.acl_delete(tcp_range);
    expect_status(ST_NOT_FOUND);
    `ACL_TB.acl_modify(tcp_range, 1, 1);
    expect_status(ST_NOT_FOUND);

    // Equal priorities, either result accepted
    tie_a = rule_key(0, 2, random_addr(0), V4_BITS, '0, 0, 17, SPEC_ANY, 0, SPEC_ANY, 0);
    tie_b = rule_key(0, 2, tie_a.dst, V4_BITS, '0, 0, -1, SPEC_ANY, 0, SPEC_ANY, 0);
    `ACL_TB.acl_insert(tie_a, 77, 5);
    `ACL_TB.acl_insert(tie_b, 77, 6);
    `ACL_TB.wait_cmds();
    repeat (20) `ACL_TB.acl_search_now(packet(tie_a, 53, 53, 1));
    `ACL_TB.wait_results();

    // One rule in many tables, each with its own result
    tables = TABLES < ACL_TABLES ? TABLES : ACL_TABLES;
    shared = rule_key(0, 0, '0, 0, '0, 0, 17, SPEC_ANY, 0, SPEC_EXACT, 53);
    for (int t = 0; t < tables; t++) begin
      shared.table_id = ACL_ID_BITS'(t);
      `ACL_TB.acl_insert(shared, 200, 20 + t);
      if (`ACL_TB.cmd_queue.size() > 8) `ACL_TB.wait_cmds();
    end
    `ACL_TB.wait_cmds();
    for (int t = 0; t < tables; t++) begin
      shared.table_id = ACL_ID_BITS'(t);
      probe(packet(shared, 53, 1000, 1), 1, 20 + t, 1);
    end
    shared.table_id = ACL_ID_BITS'(tables - 1);
    `ACL_TB.acl_delete(shared);
    expect_status(ST_OK);
    probe(packet(shared, 53, 1000, 1), 0, 0);
    shared.table_id = 0;
    probe(packet(shared, 53, 1000, 1), 1, 20);

    // FLUSH_ACL is refused in this release and changes nothing
    flushed = tcp_any;
    `ACL_TB.acl_flush(0, int'(flushed.table_id));
    expect_status(`ACL_TB.acl_flush_built ? ST_OK : ST_BAD_COMMAND);
    if (!`ACL_TB.acl_flush_built) probe(packet(tcp22, 80, 80, 1), 1, 3);

    // Malformed packets change nothing
    key = rule_key(0, 3, random_addr(0), V4_BITS, '0, 0, 6, SPEC_ANY, 0, SPEC_ANY, 0);
    if (ACL_ID_BITS < 16) send_bad(key, 0, 47, 32, ACL_TABLES);
    send_bad(key, 3, 63, 56, V4_BITS + 1);
    send_bad(key, 3, 55, 48, V4_BITS + 1);
    send_bad(key, 3, 37, 36, 2);
    send_bad(key, 3, 35, 34, 3);
    send_bad(key, 3, 33, 32, 3);
    begin
      cmd_t cmd;
      acl_cmd_t command;
      command = `ACL_TB.acl_command(OP_ACL_INS, key, 1, 1);
      command.malformed = 1;
      cmd = acl_packet(command, `ACL_TB.next_tag());
      cmd.beats[3][31:16] = 16'(RANGE_CHECKERS);
      cmd.beats[3][35:34] = SPEC_RANGE;
      `ACL_TB.acl_send_packet(cmd, command);
      expect_status(ST_BAD_COMMAND);
      cmd = acl_packet(command, `ACL_TB.next_tag());
      void'(cmd.beats.pop_back());
      close_packet(cmd);
      `ACL_TB.acl_send_packet(cmd, command);
      expect_status(ST_BAD_COMMAND);
    end
    probe(packet(key, 80, 80, 1), 0, 0);

    // A search in the cycle its rule's set is written: the rule is searched
    // in every cycle while it is inserted, modified and deleted
    search_through_writes(rule_key(0, 0, random_addr(0), V4_BITS, '0, 0, 6, SPEC_ANY, 0,
                                   SPEC_EXACT, 443));
    `ACL_TB.check_acl_occupancy();
  endtask

  int writes_under_search;

  task automatic search_through_writes(acl_key_t key);
    int c;
    int rows[$];
    bit [ROW_BITS-1:0] last[$];
    bit done;
    c = `ACL_TB.acl.class_of(key);
    `ACL_TB.acl.candidate_rows(c, key, rows);
    foreach (rows[i]) begin
      bit [ROW_BITS-1:0] row;
      `ACL_TB.bd_read_row(rows[i] / SETS, rows[i] % SETS, row);
      last.push_back(row);
    end
    done = 0;
    writes_under_search = 0;
    fork
      begin
        for (int i = 0; i < 12; i++) begin
          case (i % 4)
            0: `ACL_TB.acl_insert(key, 300 + i, i);
            1, 2: `ACL_TB.acl_modify(key, 300 + i, i);
            default: `ACL_TB.acl_delete(key);
          endcase
          `ACL_TB.wait_cmds();
        end
        done = 1;
      end
      while (!done) begin
        @(negedge `ACL_TB.clk);
        while (`ACL_TB.search_queue.size() < 4)
          `ACL_TB.acl_search_now(packet(key, 443, $urandom_range(65535), 1));
        foreach (rows[i]) begin
          bit [ROW_BITS-1:0] row;
          `ACL_TB.bd_read_row(rows[i] / SETS, rows[i] % SETS, row);
          if (row != last[i] && `ACL_TB.s_search_valid) writes_under_search++;
          last[i] = row;
        end
      end
    join
    `ACL_TB.wait_results();
    $display("[%0d] %0d writes of the rule's set met a search in flight", `ACL_TB.cycle,
             writes_under_search);
    if (writes_under_search < 9) `ACL_TB.fail("the rule's set was not written under searches");
  endtask

  // DR12: a checker rewritten under saturating searches; every result fits
  // the old or the new range and never a mix of the two
  task automatic run_checker();
    acl_key_t ranged, sranged, fallback;
    int ports[10] = '{1500, 3000, 6050, 1024, 2047, 6000, 6100, 2048, 5999, 0};
    int n;
    bit done;
    setup();
    n = RANGE_CHECKERS - 1;
    ranged = rule_key(0, 0, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_RANGE, n);
    sranged = rule_key(0, 0, '0, 0, '0, 0, 17, SPEC_RANGE, n, SPEC_ANY, 0);
    fallback = rule_key(0, 0, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_ANY, 0);
    `ACL_TB.write_checker(POOL_DPORT, n, 1024, 2047);
    `ACL_TB.write_checker(POOL_SPORT, n, 1024, 2047);
    `ACL_TB.acl_insert(ranged, 100, 1);
    `ACL_TB.acl_insert(sranged, 90, 2);
    `ACL_TB.acl_insert(fallback, 5, 3);
    `ACL_TB.wait_cmds();
    done = 0;
    fork
      begin
        for (int i = 0; i < 60; i++) begin
          repeat ($urandom_range(40)) @(posedge `ACL_TB.clk);
          case (i % 3)
            0: `ACL_TB.write_checker(POOL_DPORT, n, 6000, 6100);
            1: `ACL_TB.write_checker(POOL_DPORT, n, 1024, 2047);
            default: `ACL_TB.write_checker(POOL_SPORT, n, i % 2 ? 6000 : 1024, i % 2 ? 6100 : 2047);
          endcase
          if (i == 30) begin
            `ACL_TB.result_ready_pct = 70;
            check_register(`ACL_TB.checker_addr(POOL_DPORT, n), `ACL_TB.acl.checkers[POOL_DPORT][n],
                           "DST_RANGE");
          end
        end
        `ACL_TB.write_checker(POOL_DPORT, n, 2000, 1000);
        repeat (40) @(posedge `ACL_TB.clk);
        `ACL_TB.write_checker(POOL_DPORT, n, 0, 65535);
        repeat (40) @(posedge `ACL_TB.clk);
        done = 1;
      end
      while (!done) begin
        @(negedge `ACL_TB.clk);
        while (`ACL_TB.search_queue.size() < 4) begin
          tb_search_t search;
          search = packet($urandom_range(1) ? ranged : sranged, ports[$urandom_range(9)],
                          ports[$urandom_range(9)], $urandom_range(19) != 0);
          search.proto = $urandom_range(1) ? 6 : 17;
          `ACL_TB.acl_search_now(search);
        end
      end
    join
    `ACL_TB.result_ready_pct = 100;
    `ACL_TB.wait_results();
    if (`ACL_TB.acl_window_searches < 100)
      `ACL_TB.fail($sformatf("only %0d searches met a checker write", `ACL_TB.acl_window_searches));
    check_register(`ACL_TB.checker_addr(POOL_DPORT, n), 32'hFFFF_0000, "DST_RANGE");
  endtask

  // The ACL overflow store full: rules with no class fill it, then a rule
  // with no class and one whose class has no room complete FULL
  task automatic run_ovf();
    acl_key_t spill[$];
    acl_key_t crowd[$];
    acl_key_t key;
    logic [31:0] count;
    int banks;
    setup();
    `ACL_TB.search_rate = 0;
    for (int i = 0; i < ACL_OVF_DEPTH; i++) begin
`ifdef WTN_REDUCED
      key = rule_key(0, i % TABLES, random_addr(0), $urandom_range(V4_BITS), '0, 0, -1, SPEC_ANY,
                     0, SPEC_EXACT, 1000 + i);
`else
      key = shape_rule(8, i % 4);
`endif
      spill.push_back(key);
      `ACL_TB.acl_insert(key, 1000 + i, i);
      expect_status(ST_OK);
    end
    `ACL_TB.read_ok(REG_ACL_OVF_COUNT, count);
    if (count != ACL_OVF_DEPTH)
      `ACL_TB.fail($sformatf("ACL_OVF_COUNT %0d with the store full, expected %0d", count,
                             ACL_OVF_DEPTH));
    foreach (spill[i]) probe(packet(spill[i], int'(spill[i].dport), 7, 1), 1, i, 1);

    // No class: FULL
`ifdef WTN_REDUCED
    key = rule_key(0, 0, random_addr(0), V4_BITS, '0, 0, -1, SPEC_ANY, 0, SPEC_ANY, 0);
`else
    key = shape_rule(8, 9);
`endif
    `ACL_TB.acl_insert(key, 5, 5);
    expect_status(ST_FULL);
    probe(packet(key, 0, 0, 1), 0, 0);

    // A class rule whose candidate sets are all taken: FULL
    banks = `ACL_TB.acl.classes[CROWD_CLASS].banks.size();
    for (int i = 0; i <= banks; i++) begin
      key = rule_key(0, 1, '0, 0, '0, 0, 17, SPEC_ANY, 0, SPEC_EXACT, 7000 + i);
      crowd.push_back(key);
      `ACL_TB.acl_insert(key, 500 + i, 40 + i);
      expect_status(i < banks ? ST_OK : ST_FULL);
    end
    foreach (crowd[i]) probe(packet(crowd[i], 7000 + i, 1, 1), i < banks, 40 + i, 1);
    `ACL_TB.check_acl_occupancy();

    // Room again after a delete from the store
    `ACL_TB.acl_delete(spill[0]);
    expect_status(ST_OK);
    `ACL_TB.acl_insert(crowd[banks], 500 + banks, 40 + banks);
    expect_status(ST_OK);
    probe(packet(crowd[banks], 7000 + banks, 1, 1), 1, 40 + banks, 1);
    probe(packet(spill[0], int'(spill[0].dport), 7, 1), 0, 0);
    `ACL_TB.read_ok(REG_ACL_OVF_COUNT, count);
    if (count != ACL_OVF_DEPTH)
      `ACL_TB.fail($sformatf("ACL_OVF_COUNT %0d, expected %0d", count, ACL_OVF_DEPTH));
    `ACL_TB.check_acl_occupancy();
  endtask

  // Flips in a rule through the backdoor

  task automatic place_rule(acl_key_t key, int acl_result, output int bank, output int set);
    bit [ROW_BITS-1:0] row;
    acl_row_t data;
    `ACL_TB.acl_insert(key, 900, acl_result);
    expect_status(ST_OK);
    find_rule(key, bank, set);
    if (bank < 0) begin
      `ACL_TB.fail($sformatf("backdoor found no set holding %s", acl_key_str(key)));
      return;
    end
    `ACL_TB.bd_read_row(bank, set, row);
    for (int w = 0; w < WAYS; w++) data[w] = row[w*SLOT_BITS+:SLOT_DATA_BITS];
    `ACL_TB.acl.load_row(bank, set, data);
  endtask

  // Flip bits of one way and keep searching the rule until the row reads
  // back as it was (single flip) or the fault queue has it (double flip)
  task automatic flip(acl_key_t key, int bank, int set, int way, int bits, output int repaired);
    bit [ROW_BITS-1:0] clean, row;
    int first, second, injected;
    `ACL_TB.bd_read_row(bank, set, clean);
    row = clean;
    first = $urandom_range(SLOT_BITS - 1);
    second = (first + 1 + $urandom_range(SLOT_BITS - 2)) % SLOT_BITS;
    row[way*SLOT_BITS+first] ^= 1'b1;
    if (bits > 1) row[way*SLOT_BITS+second] ^= 1'b1;
    `ACL_TB.acl.set_way_fault(bank, set, way, WAY_REPAIRING);
    repeat (RESULT_LATENCY + 4) @(posedge `ACL_TB.clk);
    @(negedge `ACL_TB.clk);
    `ACL_TB.bd_write_row(bank, set, row);
    `ACL_TB.acl.set_way_fault(bank, set, way, bits > 1 ? WAY_UNCORRECTABLE : WAY_CORRECTABLE);
    injected = `ACL_TB.cycle;
    repaired = -1;
    repeat (4) `ACL_TB.acl_search_now(packet(key, int'(key.dport), 1, 1));
    do begin
      bit [ROW_BITS-1:0] now;
      @(negedge `ACL_TB.clk);
      `ACL_TB.bd_read_row(bank, set, now);
      if (bits == 1 && now == clean) repaired = `ACL_TB.cycle;
      if (`ACL_TB.search_queue.size() < 2 && $urandom_range(3) == 0)
        `ACL_TB.acl_search_now(packet(key, int'(key.dport), 1, 1));
    end while (repaired < 0 && `ACL_TB.cycle - injected < (bits > 1 ? 2000 : REPAIR_BOUND + 64));
    if (bits == 1) begin
      if (repaired < 0) begin
        `ACL_TB.fail($sformatf("bank %0d set %0d way %0d not repaired %0d cycles after the flip",
                               bank, set, way, REPAIR_BOUND + 64));
        return;
      end
      repaired -= injected;
      `ACL_TB.acl_fixed = `ACL_TB.cycle;
      `ACL_TB.acl.set_way_fault(bank, set, way, WAY_REPAIRING);
      `ACL_TB.wait_results();
      repeat (RESULT_LATENCY + 4) @(posedge `ACL_TB.clk);
      `ACL_TB.acl.set_way_fault(bank, set, way, WAY_CLEAN);
      `ACL_TB.acl_fixed = -1;
      if (repaired > REPAIR_BOUND)
        `ACL_TB.fail($sformatf("single-bit flip repaired after %0d cycles", repaired));
    end
    `ACL_TB.wait_results();
  endtask

  task automatic run_flip();
    acl_key_t first, second;
    int bank, set, other_bank, other_set, repaired, way;
    logic [31:0] stat, head;
    beat_t data[3];
    setup();
    `ACL_TB.search_rate = 20;
    `ACL_TB.acl_traffic = 1;
    `ACL_TB.acl_search_pct = 50;
    `ACL_TB.write_ok(REG_SCRUB_RATE, 0);
    for (int i = 0; i < FLIP_BACKGROUND; i++) insert_random_rule();
    `ACL_TB.wait_cmds();
    clear_counters();

    // Single-bit flip: acl_error and the right result until repair
    first = rule_key(0, 2, random_addr(0), V4_BITS, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
    place_rule(first, 11, bank, set);
    if (bank < 0) return;
    `ACL_TB.search_rate = 0;
    `ACL_TB.quiesce();
    flip(first, bank, set, $urandom_range(WAYS - 1), 1, repaired);
    $display("[%0d] single-bit flip in bank %0d set %0d repaired %0d cycles after the flip",
             `ACL_TB.cycle, bank, set, repaired);
    probe(packet(first, 22, 1, 1), 1, 11);
    `ACL_TB.read_ok(REG_FAULT_STAT, stat);
    if (stat[4:0] != 0) `ACL_TB.fail($sformatf("FAULT_STAT %08h after a single-bit flip", stat));

    // Double-bit flip: the rule is ignored, flagged, and counts as absent
    second = rule_key(0, 3, random_addr(0), V4_BITS, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
    place_rule(second, 12, bank, set);
    if (bank < 0) return;
    way = $urandom_range(WAYS - 1);
    flip(second, bank, set, way, 2, repaired);
    probe(packet(second, 22, 1, 1), 0, 0);
    begin
      int tries;
      tries = 0;
      do begin
        repeat (32) @(posedge `ACL_TB.clk);
        `ACL_TB.read_ok(REG_FAULT_STAT, stat);
      end while (stat[4:0] == 0 && ++tries < 200);
    end
    `ACL_TB.read_ok(REG_FAULT_HEAD, head);
    if (stat[4:0] != 1 || !head[31] || head[30:29] != FAULT_UNCORR || head[28:24] != bank ||
        head[23:16] != way || head[15:0] != set)
      `ACL_TB.fail($sformatf("FAULT_STAT %08h FAULT_HEAD %08h, expected UNCORR bank %0d set %0d way %0d",
                             stat, head, bank, set, way));
    `ACL_TB.acl_delete(second);
    expect_status(ST_NOT_FOUND);
    `ACL_TB.acl_modify(second, 1, 1);
    expect_status(ST_NOT_FOUND);
    `ACL_TB.acl_insert(second, 901, 13);
    expect_status(ST_OK);
    find_rule(second, other_bank, other_set, bank * SETS + set);
    if (other_bank < 0 && `ACL_TB.acl.class_of(second) >= 0)
      `ACL_TB.fail("the insert after a double-bit flip placed the rule in no other candidate set");
    probe(packet(second, 22, 1, 1), 1, 13);

    // WRITE_SLOT of every way empty frees the set
    data = '{default: '0};
    for (int w = 0; w < WAYS; w++) begin
      `ACL_TB.send(slot_cmd(OP_WRITE_SLOT, 0, bank, set, w, data, `ACL_TB.next_tag()));
      expect_status(ST_OK);
      `ACL_TB.acl.write_way(bank, set, w, '0);
    end
    `ACL_TB.write_ok(REG_FAULT_POP, 1);
    probe(packet(second, 22, 1, 1), 1, 13);
    check_counters();
    `ACL_TB.check_acl_occupancy();
  endtask

  // Reset with ACL traffic in flight, then transfers from the first cycle
  task automatic run_reset();
    logic [31:0] data;
    logic [1:0] resp;
    int release_cycle, first_search, first_cmd;
    acl_key_t key;
    setup();
    `ACL_TB.acl_traffic = 1;
    `ACL_TB.acl_search_pct = 60;
    `ACL_TB.search_rate = 50;
    load_routes();
    for (int i = 0; i < LOAD_RULES / 4; i++) begin
      insert_random_rule();
      if (`ACL_TB.cmd_queue.size() > 8) `ACL_TB.wait_cmds();
    end
    `ACL_TB.wait_cmds();

    for (int round = 0; round < 2; round++) begin
      `ACL_TB.search_rate = 100;
      `ACL_TB.result_ready_pct = round == 0 ? 50 : 20;
      `ACL_TB.cpl_ready_pct = 30;
      `ACL_TB.cmd_gap_pct = round == 0 ? 30 : 70;
      for (int i = 0; i < 20; i++) acl_churn_op();
      repeat (round == 0 ? 300 : 37) @(posedge `ACL_TB.clk);
      `ACL_TB.reset_dut(round == 0 ? 5 : 1);
      release_cycle = `ACL_TB.cycle;
      key = shape_rule(0, 0);
      `ACL_TB.acl_insert(key, 1, 1);
      first_search = -1;
      first_cmd = -1;
      fork
        begin
          `ACL_TB.read32(`ACL_TB.checker_addr(POOL_DPORT, 0), data, resp);
          if (resp != 0 || data != RANGE_RESET)
            `ACL_TB.fail($sformatf("DST_RANGE 0 read right after reset gave %08h resp %0d", data,
                                   resp));
          `ACL_TB.read32(REG_ACL_CLASS_BASE + REG_ACL_CFG_OFF, data, resp);
          if (resp != 0 || data != 0)
            `ACL_TB.fail($sformatf("ACL_CFG 0 after reset reads %08h resp %0d", data, resp));
          `ACL_TB.read32(REG_ACL_OVF_COUNT, data, resp);
          if (resp != 0 || data != 0)
            `ACL_TB.fail($sformatf("ACL_OVF_COUNT after reset reads %08h resp %0d", data, resp));
        end
        while (first_search < 0 || first_cmd < 0) begin
          @(posedge `ACL_TB.clk);
          if (first_search < 0 && `ACL_TB.s_search_valid && `ACL_TB.s_search_ready)
            first_search = `ACL_TB.cycle;
          if (first_cmd < 0 && `ACL_TB.s_cmd_tvalid && `ACL_TB.s_cmd_tready)
            first_cmd = `ACL_TB.cycle;
        end
      join
      if (first_search - release_cycle < SETS || first_cmd - release_cycle < SETS)
        `ACL_TB.fail("s_search or s_cmd accepted before the init sweep could end");
      if (first_search - release_cycle > SETS + 64 || first_cmd - release_cycle > SETS + 64)
        `ACL_TB.fail("s_search or s_cmd not accepted in the first cycles after the init sweep");
      `ACL_TB.wait_cmds();
      `ACL_TB.result_ready_pct = 100;
      `ACL_TB.cpl_ready_pct = 100;
      `ACL_TB.cmd_gap_pct = 0;
      repeat (300) @(posedge `ACL_TB.clk);

      // The rules are gone after the layout is written again
      `ACL_TB.search_rate = 0;
      `ACL_TB.quiesce();
      layout();
      `ACL_TB.configure();
      check_status_bits();
      `ACL_TB.search_rate = 100;
      repeat (500) @(posedge `ACL_TB.clk);
      for (int i = 0; i < LOAD_RULES / 8; i++) begin
        insert_random_rule();
        if (`ACL_TB.cmd_queue.size() > 8) `ACL_TB.wait_cmds();
      end
      `ACL_TB.wait_cmds();
      repeat (1000) @(posedge `ACL_TB.clk);
    end
  endtask

  initial if (active) begin
    case (case_name())
      "random": run_random();
      "directed": run_directed();
      "checker": run_checker();
      "ovf": run_ovf();
      "flip": run_flip();
      "reset": run_reset();
      default: $fatal(1, "TEST FAILED: unknown case %s", case_name());
    endcase
    `ACL_TB.finish();
  end
endmodule

`undef ACL_TB
`undef WTN_ACL_SIZE
