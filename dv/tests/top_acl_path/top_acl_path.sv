// ACL lookups beside every search, on rules written into the ACL banks by WRITE_SLOT
module top_acl_path;
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

  localparam int VRF_MAX = 3;
  localparam int TABLE_MAX = (ACL_TABLES < 4) ? ACL_TABLES - 1 : 3;
  localparam int CHECKERS_USED = (RANGE_CHECKERS < 4) ? RANGE_CHECKERS : 4;
  localparam int REPAIR_BOUND = 4096;

  // Checker ranges of the rewrite, as in the design review case
  localparam int OLD_LO = 1024;
  localparam int OLD_HI = 2047;
  localparam int NEW_LO = 6000;
  localparam int NEW_HI = 6100;

  bit active = $test$plusargs("top_acl_path");

  // Rules the test has written into the banks, with their place
  typedef struct {
    acl_rule_t rule;
    int acl_class;
    int bank;
    int set;
  } placed_t;

  placed_t placed[$];

  // Rules named by the checker rewrite
  int range_rules[$];

  // Rules that no class takes, put in the ACL overflow store by ACL_INSERT
  acl_rule_t ovf_rules[$];

  int tie_rule = -1;

  // ACL fields

  function automatic int port_near(int pool, int n);
    bit [31:0] bounds;
    int lo, hi;
    bounds = tb_top_tests.h.acl.checkers[pool][n];
    lo = int'(bounds[15:0]);
    hi = int'(bounds[31:16]);
    case ($urandom_range(5))
      0: return (lo + 65535) % 65536;
      1: return (hi + 1) % 65536;
      2: return lo;
      3: return hi;
      default: if (lo <= hi) return $urandom_range(hi, lo);
    endcase
    return $urandom_range(65535);
  endfunction

  function automatic int random_port();
    int common[8] = '{22, 53, 80, 443, 1024, 2047, 6000, 6100};
    if ($urandom_range(1) != 0) return common[$urandom_range(7)];
    return $urandom_range(65535);
  endfunction

  // A port that meets the spec most of the time
  function automatic int port_for(int kind, int value, int pool);
    if (kind == int'(SPEC_EXACT)) return ($urandom_range(9) == 0) ? (value + 1) % 65536 : value;
    if (kind == int'(SPEC_RANGE) && value < RANGE_CHECKERS) return port_near(pool, value);
    return random_port();
  endfunction

  function automatic int random_proto();
    int common[4] = '{1, 6, 17, 6};
    if ($urandom_range(3) != 0) return common[$urandom_range(3)];
    return $urandom_range(255);
  endfunction

  function automatic tb_search_t aim(acl_rule_t rule);
    tb_search_t search;
    acl_key_t key;
    key = rule.key;
    search.family = key.family;
    search.vrf = $urandom_range(VRF_MAX);
    search.addr = addr_in(key.dst, int'(key.dst_len), key.family);
    search.src = addr_in(key.src, int'(key.src_len), key.family);
    search.proto = key.proto_exact && $urandom_range(9) != 0 ? int'(key.proto) : random_proto();
    search.sport = port_for(int'(key.sport_kind), int'(key.sport), POOL_SPORT);
    search.dport = port_for(int'(key.dport_kind), int'(key.dport), POOL_DPORT);
    search.l4_valid = (key.sport_kind != SPEC_ANY || key.dport_kind != SPEC_ANY) ?
        $urandom_range(9) != 0 : $urandom_range(1) != 0;
    search.acl_id = int'(key.table_id);
    return search;
  endfunction

  function automatic tb_search_t random_search();
    tb_search_t search;
    search.family = $urandom_range(4) == 0;
    search.vrf = $urandom_range(VRF_MAX);
    search.addr = random_addr(search.family);
    search.src = random_addr(search.family);
    search.proto = random_proto();
    search.sport = random_port();
    search.dport = random_port();
    search.l4_valid = $urandom_range(4) != 0;
    search.acl_id = $urandom_range(TABLE_MAX);
    return search;
  endfunction

  // Rules

  function automatic int pick(int choices[$]);
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic int random_priority();
    if ($urandom_range(3) == 0) return $urandom_range(65535);
    return pick('{10, 20, 30, 40, 50});
  endfunction

  // A port spec: kind any, exact or a checker of the pool
  function automatic void random_spec(output bit [1:0] kind, output bit [15:0] value);
    int draw;
    draw = $urandom_range(9);
    kind = draw < 5 ? SPEC_ANY : draw < 8 ? SPEC_EXACT : SPEC_RANGE;
    value = kind == SPEC_EXACT ? 16'(pick('{22, 53, 80, 443})) :
        kind == SPEC_RANGE ? 16'($urandom_range(CHECKERS_USED - 1)) : 16'd0;
  endfunction

  // A rule that meets the ranges and flags of class c
  function automatic acl_rule_t random_rule(int c);
    acl_key_t key;
    acl_class_t cls;
    int dst_len, src_len;
    cls = tb_top_tests.h.acl.classes[c];
    do begin
      dst_len = $urandom_range(cls.dst_max, cls.dst_min);
      src_len = $urandom_range(cls.src_max, cls.src_min);
      if ($urandom_range(1) != 0) dst_len = cls.dst_min;
      if ($urandom_range(1) != 0) src_len = cls.src_min;
      key = '0;
      key.family = cls.family;
      key.table_id = ACL_ID_BITS'($urandom_range(TABLE_MAX));
      key.dst_len = 8'(dst_len);
      key.src_len = 8'(src_len);
      key.dst = random_addr(cls.family);
      key.src = random_addr(cls.family);
    end while (!acl_storable(key));
    key.proto_exact = cls.exact_proto || $urandom_range(2) == 0;
    key.proto = 8'(random_proto());
    random_spec(key.sport_kind, key.sport);
    random_spec(key.dport_kind, key.dport);
    return acl_rule(key, random_priority(), $urandom);
  endfunction

  // Write a rule way by way into a free candidate set of class c. No search
  // is in flight while rules are written, so the model takes the set at once.
  task automatic place(acl_rule_t rule, int c, output bit done);
    int rows[$];
    acl_row_t words;
    placed_t entry;
    done = 0;
    tb_top_tests.h.acl.candidate_rows(c, rule.key, rows);
    rows.shuffle();
    foreach (rows[i]) begin
      int bank, set;
      bank = rows[i] / SETS;
      set = rows[i] % SETS;
      if (tb_top_tests.h.acl.row_state(bank, set) != ROW_FREE) continue;
      words = acl_row(rule);
      for (int w = 0; w < WAYS; w++)
        tb_top_tests.h.send(slot_cmd(int'(OP_WRITE_SLOT), 1'b0, bank, set, w, '{words[w], 0, 0},
                                     tb_top_tests.h.next_tag()));
      tb_top_tests.h.acl.write_row(bank, set, words);
      entry = '{rule, c, bank, set};
      placed.push_back(entry);
      done = 1;
      return;
    end
  endtask

  task automatic load_rules(int per_class);
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      int tries;
      int count;
      if (!tb_top_tests.h.acl.classes[c].enabled) continue;
      count = 0;
      tries = 0;
      while (count < per_class && tries < 4 * per_class) begin
        bit done;
        place(random_rule(c), c, done);
        count += done;
        tries++;
        if (tb_top_tests.h.cmd_queue.size() > 16) tb_top_tests.h.wait_cmds();
      end
    end
    tb_top_tests.h.wait_cmds();
    $display("[%0d] %0d rules written into the ACL banks", tb_top_tests.h.cycle, placed.size());
  endtask

  // A rule of class c that every destination and source of the class meets,
  // with checker n of the pool on one port and a priority above the random
  // rules of its table, for the rewrite
  task automatic place_range_rule(int c, int pool, int n, int table_id);
    acl_key_t key;
    bit done;
    key = '0;
    key.family = tb_top_tests.h.acl.classes[c].family;
    key.table_id = ACL_ID_BITS'(table_id);
    key.dst_len = 8'(tb_top_tests.h.acl.classes[c].dst_min);
    key.src_len = 8'(tb_top_tests.h.acl.classes[c].src_min);
    key.dst = random_addr(key.family);
    key.src = random_addr(key.family);
    key.proto_exact = 1;
    key.proto = 8'd6;
    if (pool == POOL_SPORT) begin
      key.sport_kind = SPEC_RANGE;
      key.sport = 16'(n);
    end else begin
      key.dport_kind = SPEC_RANGE;
      key.dport = 16'(n);
    end
    place(acl_rule(key, 60000 + placed.size(), $urandom), c, done);
    if (!done) tb_top_tests.h.fail($sformatf("no free set for the range rule of class %0d", c));
    else range_rules.push_back(placed.size() - 1);
  endtask

  // Two rules of one table and priority in two classes, both met by a
  // search of the first with protocol 6
  task automatic place_tie(int other_class);
    acl_key_t key;
    bit done;
    key = '0;
    key.family = tb_top_tests.h.acl.classes[0].family;
    key.table_id = ACL_ID_BITS'(TABLE_MAX);
    key.dst_len = 8'(tb_top_tests.h.acl.classes[0].dst_min);
    key.src_len = 8'(tb_top_tests.h.acl.classes[0].src_min);
    key.dst = random_addr(key.family);
    key.src = random_addr(key.family);
    place(acl_rule(key, 64000, 1), 0, done);
    if (!done) tb_top_tests.h.fail("no free set for the first tied rule");
    tie_rule = placed.size() - 1;
    key.dst_len = 8'(tb_top_tests.h.acl.classes[other_class].dst_min);
    key.src_len = 8'(tb_top_tests.h.acl.classes[other_class].src_min);
    key.proto_exact = 1;
    key.proto = 8'd6;
    place(acl_rule(key, 64000, 2), other_class, done);
    if (!done) tb_top_tests.h.fail("no free set for the second tied rule");
  endtask

  // ACL_INSERT of a rule that no class takes, which goes to the ACL
  // overflow store while it has room
  task automatic insert_unclassed(acl_rule_t rule);
    if (tb_top_tests.h.acl.class_of(rule.key) >= 0 || tb_top_tests.h.acl.present(rule.key)) return;
    tb_top_tests.h.acl_insert(rule.key, int'(rule.acl_priority), int'(rule.acl_result));
    tb_top_tests.h.wait_cmds();
    ovf_rules.push_back(rule);
  endtask

  // A third rule of the tie, in the ACL overflow store: any destination,
  // any source and any protocol, which no class of the layouts takes
  task automatic place_tie_overflow();
    acl_key_t key;
    key = '0;
    key.family = tb_top_tests.h.acl.classes[0].family;
    key.table_id = ACL_ID_BITS'(TABLE_MAX);
    insert_unclassed(acl_rule(key, 64000, 3));
  endtask

  task automatic load_unclassed(int count);
    for (int i = 0; i < 4 * count && ovf_rules.size() < count; i++) begin
      acl_key_t key;
      key = '0;
      key.family = FAMILY_V4;
      key.table_id = ACL_ID_BITS'($urandom_range(TABLE_MAX));
      key.dst_len = 8'($urandom_range(tb_top_tests.h.acl.classes[0].dst_min - 1));
      key.dst = random_addr(0);
      key.src_len = 8'($urandom_range(3));
      key.src = random_addr(0);
      random_spec(key.sport_kind, key.sport);
      random_spec(key.dport_kind, key.dport);
      insert_unclassed(acl_rule(key, random_priority(), $urandom));
    end
    $display("[%0d] %0d rules in the ACL overflow store", tb_top_tests.h.cycle, ovf_rules.size());
  endtask

  // Searches

  task automatic queue_search(tb_search_t search);
    while (tb_top_tests.h.search_queue.size() > 6) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.acl_search_now(search);
  endtask

  // Searches of the written rules, of the overflow rules and at random,
  // queued ahead so that they arrive back to back
  task automatic run_searches(int count, int aimed_pct);
    for (int i = 0; i < count; i++) begin
      if (ovf_rules.size() > 0 && $urandom_range(99) < aimed_pct / 5)
        queue_search(aim(ovf_rules[$urandom_range(ovf_rules.size() - 1)]));
      else if (placed.size() > 0 && $urandom_range(99) < aimed_pct)
        queue_search(aim(placed[$urandom_range(placed.size() - 1)].rule));
      else queue_search(random_search());
    end
  endtask

  task automatic run_tie_searches(int count);
    for (int i = 0; i < count; i++) begin
      tb_search_t search;
      search = aim(placed[tie_rule].rule);
      search.proto = 6;
      queue_search(search);
    end
  endtask

  task automatic run_range_searches(int count);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(3) != 0)
        queue_search(aim(placed[range_rules[$urandom_range(range_rules.size() - 1)]].rule));
      else queue_search(aim(placed[$urandom_range(placed.size() - 1)].rule));
    end
  endtask

  task automatic drain();
    tb_top_tests.h.wait_results();
    repeat (20) @(posedge tb_top_tests.h.clk);
  endtask

  // Memory errors, with no search in flight around the flip

  // A single-bit flip in one way of a written rule: a search of the rule
  // sees acl_error and the corrected rule, and none does after the repair
  task automatic ecc_single(int index);
    bit [ROW_BITS-1:0] clean, flipped, now;
    placed_t entry;
    int way, position, waited;
    entry = placed[index];
    way = $urandom_range(WAYS - 1);
    position = $urandom_range(SLOT_PAYLOAD_BITS - 1);
    drain();
    tb_top_tests.h.bd_read_row(entry.bank, entry.set, clean);
    flipped = clean;
    flipped[way*SLOT_BITS+position] ^= 1'b1;
    tb_top_tests.h.bd_write_row(entry.bank, entry.set, flipped);
    tb_top_tests.h.acl.set_way_fault(entry.bank, entry.set, way, WAY_CORRECTABLE);
    queue_search(aim(entry.rule));
    drain();
    tb_top_tests.h.acl.set_way_fault(entry.bank, entry.set, way, WAY_REPAIRING);
    waited = 0;
    do begin
      repeat (8) @(posedge tb_top_tests.h.clk);
      waited += 8;
      tb_top_tests.h.bd_read_row(entry.bank, entry.set, now);
    end while (now != clean && waited < 2 * REPAIR_BOUND);
    if (now != clean)
      tb_top_tests.h.fail($sformatf("flip in bank %0d set %0d way %0d not repaired in %0d cycles",
                                    entry.bank, entry.set, way, waited));
    else if (waited > REPAIR_BOUND)
      tb_top_tests.h.fail($sformatf("flip in bank %0d set %0d repaired after %0d cycles",
                                    entry.bank, entry.set, waited));
    tb_top_tests.h.acl.set_way_fault(entry.bank, entry.set, way, WAY_CLEAN);
    for (int i = 0; i < 8; i++) queue_search(aim(entry.rule));
    drain();
  endtask

  // A double-bit flip in one way: searches ignore the rule and set
  // acl_error until WRITE_SLOT writes the way again
  task automatic ecc_double(int index);
    bit [ROW_BITS-1:0] clean, flipped;
    placed_t entry;
    acl_row_t words;
    int way, first, second;
    entry = placed[index];
    way = $urandom_range(WAYS - 1);
    first = $urandom_range(SLOT_PAYLOAD_BITS - 1);
    second = (first + 1 + $urandom_range(SLOT_PAYLOAD_BITS - 2)) % SLOT_PAYLOAD_BITS;
    drain();
    tb_top_tests.h.bd_read_row(entry.bank, entry.set, clean);
    flipped = clean;
    flipped[way*SLOT_BITS+first] ^= 1'b1;
    flipped[way*SLOT_BITS+second] ^= 1'b1;
    tb_top_tests.h.bd_write_row(entry.bank, entry.set, flipped);
    tb_top_tests.h.acl.set_way_fault(entry.bank, entry.set, way, WAY_UNCORRECTABLE);
    for (int i = 0; i < 16; i++) queue_search(aim(entry.rule));
    drain();
    words = acl_row(entry.rule);
    tb_top_tests.h.send(slot_cmd(int'(OP_WRITE_SLOT), 1'b0, entry.bank, entry.set, way,
                                 '{words[way], 0, 0}, tb_top_tests.h.next_tag()));
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.acl.write_way(entry.bank, entry.set, way, words[way]);
    for (int i = 0; i < 8; i++) queue_search(aim(entry.rule));
    drain();
  endtask

  // Test body

  initial if (active) begin
    int rules_per_class;
    int searches;
    int counter;
    int flagged;
    tb_top_tests.h.max_cycles = 1_500_000;
    tb_top_tests.h.command_limit = 100_000;
    tb_top_tests.h.search_vrf_max = VRF_MAX;
    tb_top_tests.h.acl_tables = TABLE_MAX + 1;
    tb_top_tests.h.start();

    // Layout: the example layout of the specification at full size. At the
    // reduced size both banks go to ACL classes, so the routes live in the
    // overflow store and the defaults.
`ifdef WTN_REDUCED
    rules_per_class = 6;
    searches = 3000;
    tb_top_tests.h.acl.set_class(0, FAMILY_V4, 4, 8, 0, 8, 0, 0, 0, '{0});
    tb_top_tests.h.acl.set_class(1, FAMILY_V4, 0, 8, 0, 8, 1, 0, 0, '{1});
`else
    rules_per_class = 16;
    searches = 4000;
    tb_top_tests.h.model.set_class(0, 16, 32, 24, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 2);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 4);
    tb_top_tests.h.acl.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{4, 5, 6, 7});
    tb_top_tests.h.acl.set_class(1, FAMILY_V4, 0, 23, 8, 32, 0, 0, 0, '{8, 9});
    tb_top_tests.h.acl.set_class(2, FAMILY_V4, 0, 32, 0, 32, 1, 0, 0, '{10, 11, 12, 13});
    tb_top_tests.h.acl.set_class(3, FAMILY_V6, 32, 128, 0, 128, 0, 0, 0, '{14, 15});
`endif
    tb_top_tests.h.acl_configured = 1;
    tb_top_tests.h.configure();
    tb_top_tests.h.check_acl_occupancy();

    // Checkers, then routes and rules with no search in flight
    for (int n = 0; n < CHECKERS_USED; n++) begin
      if (n == CHECKERS_USED - 1) begin
        tb_top_tests.h.write_checker(POOL_DPORT, n, OLD_LO, OLD_HI);
        tb_top_tests.h.write_checker(POOL_SPORT, n, OLD_LO, OLD_HI);
      end else begin
        tb_top_tests.h.write_checker(POOL_DPORT, n, 1000 + 100 * n, 2000 + 100 * n);
        tb_top_tests.h.write_checker(POOL_SPORT, n, 1000 + 100 * n, 3000 + 100 * n);
      end
    end
    for (int vrf = 0; vrf <= VRF_MAX; vrf += 2) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, 100 + vrf);
      tb_top_tests.h.insert(1, vrf, 0, '0, 200 + vrf);
    end
`ifndef WTN_REDUCED
    for (int i = 0; i < 80; i++)
      tb_top_tests.h.insert(0, $urandom_range(VRF_MAX), pick('{16, 20, 24, 24, 28, 32}),
                            random_addr(0), $urandom);
    for (int i = 0; i < 30; i++)
      tb_top_tests.h.insert(1, $urandom_range(VRF_MAX), pick('{32, 48, 64}), random_addr(1),
                            $urandom);
`endif
    tb_top_tests.h.wait_cmds();
    place_tie(tb_top_tests.h.acl.classes[2].enabled ? 2 : 1);
    place_range_rule(0, POOL_DPORT, CHECKERS_USED - 1, 1);
    place_range_rule(tb_top_tests.h.acl.classes[2].enabled ? 2 : 1, POOL_DPORT,
                     CHECKERS_USED - 1, 1);
    place_range_rule(tb_top_tests.h.acl.classes[2].enabled ? 2 : 1, POOL_SPORT,
                     CHECKERS_USED - 1, 2);
    load_rules(rules_per_class);
    place_tie_overflow();
    load_unclassed(ACL_OVF_DEPTH < 8 ? ACL_OVF_DEPTH - 1 : 8);
    tb_top_tests.h.check_acl_occupancy();

    // Back-to-back searches of the rules, then with results held up
    run_searches(searches, 70);
    run_tie_searches(200);
    drain();
    $display("[%0d] searches of the rules: %0d ACL hits, %0d ties", tb_top_tests.h.cycle,
             tb_top_tests.h.acl_hits_seen, tb_top_tests.h.acl_ties_seen);
    tb_top_tests.h.result_ready_pct = 50;
    run_searches(searches / 2, 70);
    drain();
    tb_top_tests.h.result_ready_pct = 100;

    // Searches accepted while disabled miss, then the rules are back
    tb_top_tests.h.disable_engine();
    run_searches(300, 90);
    drain();
    tb_top_tests.h.enable(0);
    run_searches(300, 90);
    drain();

    // Memory errors in ACL ways, with the scrubber stopped so that only the
    // searches report them
    flagged = tb_top_tests.h.acl_errors_seen;
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    ecc_single($urandom_range(placed.size() - 1));
    ecc_single($urandom_range(placed.size() - 1));
    ecc_double($urandom_range(placed.size() - 1));
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, SCRUB_RATE_RESET);
    tb_top_tests.h.check_acl_occupancy();
    flagged = tb_top_tests.h.acl_errors_seen - flagged;
    $display("[%0d] memory errors: %0d results with acl_error", tb_top_tests.h.cycle, flagged);

    // Checker rewrites under saturating searches, destination pool then
    // source pool; every result is from the old or the new range
    fork
      run_range_searches(1_000_000);
    join_none
    repeat (300) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.write_checker(POOL_DPORT, CHECKERS_USED - 1, NEW_LO, NEW_HI);
    repeat (300) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.write_checker(POOL_DPORT, CHECKERS_USED - 1, OLD_LO, OLD_HI);
    repeat (300) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.write_checker(POOL_DPORT, CHECKERS_USED - 1, 200, 100);
    repeat (300) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.write_checker(POOL_SPORT, CHECKERS_USED - 1, NEW_LO, NEW_HI);
    repeat (300) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.write_checker(POOL_SPORT, CHECKERS_USED - 1, 65535, 0);
    repeat (300) @(posedge tb_top_tests.h.clk);
    disable fork;
    drain();
    $display("[%0d] checker rewrites done, %0d searches during the writes", tb_top_tests.h.cycle,
             tb_top_tests.h.acl_window_searches);

    // Counters against the harness's counts
    tb_top_tests.h.read_counter(CNT_ACL_HITS, counter);
    if (counter != tb_top_tests.h.acl_hits_seen)
      tb_top_tests.h.fail($sformatf("ACL_HITS reads %0d, %0d results had acl_hit", counter,
                                    tb_top_tests.h.acl_hits_seen));
    tb_top_tests.h.read_counter(CNT_ACL_ERR_RESULTS, counter);
    if (counter != tb_top_tests.h.acl_errors_seen)
      tb_top_tests.h.fail($sformatf("ACL_ERR_RESULTS reads %0d, %0d results had acl_error",
                                    counter, tb_top_tests.h.acl_errors_seen));
    tb_top_tests.h.check_acl_occupancy();

    if (tb_top_tests.h.acl_hits_seen < searches / 2)
      tb_top_tests.h.fail($sformatf("only %0d ACL hits", tb_top_tests.h.acl_hits_seen));
    if (tb_top_tests.h.acl_ties_seen == 0) tb_top_tests.h.fail("no search met two rules of one priority");
    if (flagged < 2) tb_top_tests.h.fail("too few results with acl_error");
    if (tb_top_tests.h.acl_window_searches < 5) tb_top_tests.h.fail("too few searches during the checker writes");
    if (ovf_rules.size() < 2) tb_top_tests.h.fail("too few rules in the ACL overflow store");
    if (tb_top_tests.h.latency_samples < searches)
      tb_top_tests.h.fail("latency measured on too few results");
    tb_top_tests.h.finish();
  end

endmodule
