// ACL lookups beside every search, on rules written into the ACL banks by WRITE_SLOT
module top_acl_path;
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

  localparam int VRF_MAX = 3;
  localparam int VRF_LIMIT = (VRFS - 1 < VRF_MAX + 1) ? VRFS - 1 : VRF_MAX + 1;
  localparam int TABLE_MAX = (ACL_TABLES < 4) ? ACL_TABLES - 1 : 3;
  localparam int CHECKERS_USED = (RANGE_CHECKERS < 4) ? RANGE_CHECKERS : 4;
  localparam int REPAIR_BOUND = 4096;

  // Checker ranges of the rewrite, as in the design review case
  localparam bit [31:0] RANGE_OLD = {16'd2047, 16'd1024};
  localparam bit [31:0] RANGE_NEW = {16'd6100, 16'd6000};
  localparam bit [31:0] RANGE_EMPTY = {16'd100, 16'd200};

  wtn_acl_model acl = new();

  // The driver and monitor below start in this test only, so that the other
  // tests of the shared harness keep their stimulus
  bit active = $test$plusargs("top_acl_path");

  // Rules the test has written, with their place
  typedef struct {
    acl_rule_t rule;
    int acl_class;
    int bank;
    int set;
  } placed_t;

  placed_t placed[$];

  // Rules named by the checker rewrite, and the checker each one uses
  int range_rules[$];

  // A search the test has queued with the harness: the route fields given to
  // search_now and the ACL fields this module drives with it
  typedef struct {
    bit family;
    int vrf;
    addr_t dst;
    acl_search_t fields;
  } plan_t;

  plan_t plans[$];

  // What a search accepted by the DUT may see
  typedef struct {
    int tag;
    int accept;
    bit drained;
    acl_search_t search;
    acl_answer_t answers[$];
    acl_answer_t new_answers[$];
    int write_index;
    int error_expect;
    bit enabled_hit;
  } expect_t;

  expect_t expected[$];

  // Checker write in flight: searches accepted meanwhile carry the answers of
  // the old and of the new range, and B is the first cycle of the response
  bit write_open = 0;
  int write_pool;
  int write_n;
  bit [31:0] write_value;
  int write_b[$];

  // Counts
  int results = 0;
  int acl_hits = 0;
  int acl_flagged = 0;
  int ties = 0;
  int latency_samples = 0;
  int disabled_misses = 0;
  int window_either = 0;
  int window_new = 0;
  int window_old = 0;
  int ports_unplanned = 0;
  int last_stall = -1000;
  bit drained = 1;

  // ACL fields

  function automatic bit [15:0] port_near(int pool, int n);
    bit [31:0] bounds;
    int lo, hi;
    bounds = acl.checkers[pool][n];
    lo = int'(bounds[15:0]);
    hi = int'(bounds[31:16]);
    case ($urandom_range(5))
      0: return 16'(lo - 1);
      1: return 16'(hi + 1);
      2: return 16'(lo);
      3: return 16'(hi);
      default: if (lo <= hi) return 16'($urandom_range(hi, lo));
    endcase
    return 16'($urandom);
  endfunction

  // A port that meets the spec most of the time
  function automatic bit [15:0] port_for(int kind, int value, int pool);
    if (kind == int'(SPEC_EXACT)) return ($urandom_range(9) == 0) ? 16'(value + 1) : 16'(value);
    if (kind == int'(SPEC_RANGE) && value < RANGE_CHECKERS) return port_near(pool, value);
    return random_port();
  endfunction

  function automatic bit [15:0] random_port();
    bit [15:0] common[8] = '{16'd22, 16'd53, 16'd80, 16'd443, 16'd1024, 16'd2047, 16'd6000, 16'd6100};
    if ($urandom_range(1) != 0) return common[$urandom_range(7)];
    return 16'($urandom);
  endfunction

  function automatic bit [7:0] random_proto();
    bit [7:0] common[4] = '{8'd1, 8'd6, 8'd17, 8'd6};
    if ($urandom_range(3) != 0) return common[$urandom_range(3)];
    return 8'($urandom);
  endfunction

  // The low bits of an IPv4 address are random, as on the destination
  function automatic addr_t source_in(addr_t prefix, int len, bit family);
    addr_t value;
    value = addr_in(prefix, len, family);
    if (!family) value |= random_addr(1) & ~prefix_mask(V4_BITS);
    return value;
  endfunction

  function automatic plan_t aim(acl_rule_t rule);
    plan_t plan;
    acl_key_t key;
    key = rule.key;
    plan.family = key.family;
    plan.vrf = $urandom_range(VRF_MAX);
    plan.dst = addr_in(key.dst, int'(key.dst_len), key.family);
    plan.fields.family = key.family;
    plan.fields.table_id = key.table_id;
    plan.fields.dst = plan.dst;
    plan.fields.src = source_in(key.src, int'(key.src_len), key.family);
    plan.fields.proto = key.proto_exact && $urandom_range(9) != 0 ? key.proto : random_proto();
    plan.fields.sport = port_for(int'(key.sport_kind), int'(key.sport), POOL_SPORT);
    plan.fields.dport = port_for(int'(key.dport_kind), int'(key.dport), POOL_DPORT);
    plan.fields.l4_valid = (key.sport_kind != SPEC_ANY || key.dport_kind != SPEC_ANY) ?
        $urandom_range(9) != 0 : $urandom_range(1) != 0;
    return plan;
  endfunction

  function automatic acl_search_t random_fields(bit family);
    acl_search_t fields;
    fields.family = family;
    fields.table_id = ACL_ID_BITS'($urandom_range(TABLE_MAX));
    fields.dst = '0;
    fields.src = source_in('0, 0, family);
    fields.proto = random_proto();
    fields.sport = random_port();
    fields.dport = random_port();
    fields.l4_valid = $urandom_range(4) != 0;
    return fields;
  endfunction

  function automatic plan_t random_plan();
    plan_t plan;
    plan.family = $urandom_range(4) == 0;
    plan.vrf = $urandom_range(VRF_LIMIT);
    plan.dst = random_addr(plan.family);
    plan.fields = random_fields(plan.family);
    plan.fields.dst = plan.dst;
    return plan;
  endfunction

  // Queue one search with the harness, and its ACL fields here
  task automatic plan_search(plan_t plan);
    plans.push_back(plan);
    tb_top_tests.h.search_now(plan.family, plan.vrf, plan.dst);
  endtask

  function automatic bit plan_matches(plan_t plan);
    addr_t compared;
    compared = plan.family ? '1 : prefix_mask(V4_BITS);
    return plan.family == tb_top_tests.h.s_search_family &&
        VRF_BITS'(plan.vrf) == tb_top_tests.h.s_search_vrf &&
        ((plan.dst ^ tb_top_tests.h.s_search_addr) & compared) == '0;
  endfunction

  // Search driver for the ACL ports. The harness offers a new search at a
  // falling edge, so we look just after it and give the search its fields,
  // which then stay put until the search is taken.
  bit [15:0] driven_tag;
  bit driven_any = 0;

  initial if (active) begin
    forever begin
      @(negedge tb_top_tests.h.clk);
      #1;
      if (tb_top_tests.h.s_search_valid && (!driven_any || tb_top_tests.h.s_search_tag != driven_tag))
      begin
        acl_search_t fields;
        driven_any = 1;
        driven_tag = tb_top_tests.h.s_search_tag;
        if (plans.size() > 0 && plan_matches(plans[0])) begin
          fields = plans[0].fields;
          void'(plans.pop_front());
        end else begin
          // The harness takes its queue in order, so a queued search that is
          // not the head means we lost step with it
          if (plans.size() > 0) begin
            tb_top_tests.h.fail("ACL driver out of step with the search queue");
            void'(plans.pop_front());
          end
          fields = random_fields(tb_top_tests.h.s_search_family);
          ports_unplanned++;
        end
        tb_top_tests.h.s_search_src_addr <= fields.src;
        tb_top_tests.h.s_search_proto <= fields.proto;
        tb_top_tests.h.s_search_sport <= fields.sport;
        tb_top_tests.h.s_search_dport <= fields.dport;
        tb_top_tests.h.s_search_l4_valid <= fields.l4_valid;
        tb_top_tests.h.s_search_acl_id <= fields.table_id;
      end
    end
  end

  // Monitor

  function automatic void record();
    expect_t exp;
    exp.tag = int'(tb_top_tests.h.s_search_tag);
    exp.accept = tb_top_tests.h.cycle;
    exp.drained = drained;
    exp.search.family = tb_top_tests.h.s_search_family;
    exp.search.table_id = tb_top_tests.h.s_search_acl_id;
    exp.search.dst = tb_top_tests.h.s_search_addr;
    exp.search.src = tb_top_tests.h.s_search_src_addr;
    exp.search.proto = tb_top_tests.h.s_search_proto;
    exp.search.sport = tb_top_tests.h.s_search_sport;
    exp.search.dport = tb_top_tests.h.s_search_dport;
    exp.search.l4_valid = tb_top_tests.h.s_search_l4_valid;
    acl.en_state = tb_top_tests.h.model.en_state;
    exp.write_index = -1;
    if (write_open) begin
      acl_answer_t old_list[$];
      acl_answer_t new_list[$];
      exp.write_index = write_b.size() - 1;
      acl.checker_write_answers(exp.search, write_pool, write_n, write_value, old_list, new_list);
      exp.answers = old_list;
      exp.new_answers = new_list;
    end else begin
      acl_answer_t list[$];
      acl.answers(exp.search, list);
      exp.answers = list;
    end
    exp.error_expect = acl.error_expect(exp.search);

    // Whether the search would hit if the engine were enabled, for the
    // disabled phase's count
    exp.enabled_hit = 0;
    if (acl.en_state == 0) begin
      acl_answer_t list[$];
      acl.en_state = 1;
      acl.answers(exp.search, list);
      acl.en_state = 0;
      foreach (list[i]) if (list[i].acl_hit) exp.enabled_hit = 1;
    end
    expected.push_back(exp);
  endfunction

  function automatic string list_str(acl_answer_t list[$]);
    string text;
    text = "";
    foreach (list[i]) text = {text, " ", acl_answer_str(list[i])};
    return text;
  endfunction

  function automatic void check();
    expect_t exp;
    acl_answer_t seen;
    acl_answer_t allowed[$];
    string where;
    if (expected.size() == 0) begin
      tb_top_tests.h.fail("ACL monitor: result with no search outstanding");
      return;
    end
    exp = expected.pop_front();
    results++;
    seen = '{tb_top_tests.h.m_result_acl_hit, tb_top_tests.h.m_result_acl_result,
             tb_top_tests.h.m_result_acl_priority};
    if (int'(tb_top_tests.h.m_result_tag) != exp.tag)
      tb_top_tests.h.fail($sformatf("ACL monitor: result tag %0h, expected %0h",
                                    tb_top_tests.h.m_result_tag, exp.tag));

    // Old range up to B - 4, new from B, either in between. A result that
    // comes before B is known was accepted more than 12 cycles before it.
    allowed = exp.answers;
    where = "";
    if (exp.write_index >= 0) begin
      int b;
      b = write_b[exp.write_index];
      if (b >= 0 && exp.accept >= b) begin
        allowed = exp.new_answers;
        window_new++;
        where = " (new range)";
      end else if (b < 0 || exp.accept <= b - 4) begin
        window_old++;
        where = " (old range)";
      end else begin
        foreach (exp.new_answers[i]) acl.add_answer(exp.new_answers[i], allowed);
        window_either++;
        where = " (either range)";
      end
    end
    if (!acl.acceptable(seen, allowed))
      tb_top_tests.h.fail($sformatf(
          "ACL result of the search accepted at %0d, table %0d %s src %s proto %0d sport %0d dport %0d l4 %0d: seen %s, expected one of:%s%s",
          exp.accept, exp.search.table_id, addr_str(exp.search.family, exp.search.dst),
          addr_str(exp.search.family, exp.search.src), exp.search.proto, exp.search.sport,
          exp.search.dport, exp.search.l4_valid, acl_answer_str(seen), list_str(allowed), where));
    if (!acl.error_ok(exp.error_expect, tb_top_tests.h.m_result_acl_error))
      tb_top_tests.h.fail($sformatf("acl_error %0d on the search accepted at %0d, expected %s",
                                    tb_top_tests.h.m_result_acl_error, exp.accept,
                                    exp.error_expect == ACL_ERROR_MUST ? "1" : "0"));
    if (last_stall < exp.accept && exp.drained) begin
      latency_samples++;
      if (tb_top_tests.h.cycle - exp.accept != RESULT_LATENCY)
        tb_top_tests.h.fail($sformatf("ACL result latency %0d, specified %0d",
                                      tb_top_tests.h.cycle - exp.accept, RESULT_LATENCY));
    end
    if (allowed.size() > 1 && seen.acl_hit) ties++;
    if (exp.enabled_hit && !seen.acl_hit) disabled_misses++;
    acl_hits += int'(seen.acl_hit);
    acl_flagged += int'(tb_top_tests.h.m_result_acl_error);
  endfunction

  initial if (active) begin
    forever begin
      @(posedge tb_top_tests.h.clk);
      if (!tb_top_tests.h.rst_n) begin
        expected.delete();
      end else begin
        if (tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready) record();
        if (!tb_top_tests.h.m_result_ready) begin
          last_stall = tb_top_tests.h.cycle;
          drained = 0;
        end else if (expected.size() == 0) begin
          drained = 1;
        end
        if (tb_top_tests.h.m_result_valid && tb_top_tests.h.m_result_ready) check();
        if (write_open && tb_top_tests.h.s_axil_bvalid && write_b[$] < 0)
          write_b[$] = tb_top_tests.h.cycle;
      end
    end
  end

  // Registers

  // Write the ACL class plan and the owners of the ACL banks with the engine
  // disabled, then enable, which clears every bank
  task automatic acl_layout();
    tb_top_tests.h.quiesce();
    tb_top_tests.h.disable_engine();
    acl.clear_rules();
    placed.delete();
    range_rules.delete();
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      tb_top_tests.h.write_ok(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_CFG_OFF),
                              acl.acl_cfg_word(c));
      tb_top_tests.h.write_ok(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_LEN_OFF),
                              acl.acl_len_word(c));
    end
    for (int b = 0; b < NUM_BANKS; b++)
      if (acl.bank_owner_word(b) != 0)
        tb_top_tests.h.write_ok(REG_OWNER_BASE + 12'(4 * b), acl.bank_owner_word(b));
    tb_top_tests.h.enable(1);
    check_occupancy("after the layout change");
  endtask

  function automatic logic [11:0] checker_addr(int pool, int n);
    return (pool == POOL_SPORT ? REG_SRC_RANGE_BASE : REG_DST_RANGE_BASE) + 12'(4 * n);
  endfunction

  // Checker write; the model takes the new range once the write is answered
  task automatic write_checker(int pool, int n, bit [31:0] value);
    write_pool = pool;
    write_n = n;
    write_value = value;
    write_b.push_back(-1);
    write_open = 1;
    tb_top_tests.h.write_ok(checker_addr(pool, n), value);
    acl.write_checker(pool, n, value);
    write_open = 0;
    if (write_b[$] < 0) tb_top_tests.h.fail("checker write answered without bvalid seen");
  endtask

  task automatic check_occupancy(string when);
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      logic [31:0] value;
      int low, high;
      tb_top_tests.h.read_ok(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_OCC_OFF), value);
      acl.occupancy_bounds(c, low, high);
      if (int'(value) < low || int'(value) > high)
        tb_top_tests.h.fail($sformatf("ACL_OCC %0d reads %0d %s, expected %0d to %0d", c, value,
                                      when, low, high));
    end
  endtask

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
    cls = acl.classes[c];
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
    key.proto = random_proto();
    random_spec(key.sport_kind, key.sport);
    random_spec(key.dport_kind, key.dport);
    if (cls.exact_dport) begin
      key.dport_kind = SPEC_EXACT;
      key.dport = 16'(pick('{22, 53, 80}));
    end
    if (cls.exact_sport) begin
      key.sport_kind = SPEC_EXACT;
      key.sport = 16'(pick('{22, 53, 80}));
    end
    return acl_rule(key, random_priority(), $urandom);
  endfunction

  // Write a rule way by way into a free candidate set of class c. No search
  // is in flight while rules are written, so the model takes the set at once.
  task automatic place(acl_rule_t rule, int c, output bit done);
    int rows[$];
    acl_row_t words;
    placed_t entry;
    done = 0;
    acl.candidate_rows(c, rule.key, rows);
    rows.shuffle();
    foreach (rows[i]) begin
      int bank, set;
      bank = rows[i] / SETS;
      set = rows[i] % SETS;
      if (acl.row_state(bank, set) != ROW_FREE) continue;
      words = acl_row(rule);
      for (int w = 0; w < WAYS; w++)
        tb_top_tests.h.send(slot_cmd(int'(OP_WRITE_SLOT), 1'b0, bank, set, w, '{words[w], 0, 0},
                                     tb_top_tests.h.next_tag()));
      acl.write_row(bank, set, words);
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
      if (!acl.classes[c].enabled) continue;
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
    $display("[%0d] %0d rules written", tb_top_tests.h.cycle, placed.size());
  endtask

  // A rule of class c that every destination and source meets, with a
  // checker of the given pool on one port and priority above the class's
  // other rules, for the rewrite
  task automatic place_range_rule(int c, int pool, int n, int table_id);
    acl_key_t key;
    bit done;
    key = '0;
    key.family = acl.classes[c].family;
    key.table_id = ACL_ID_BITS'(table_id);
    key.dst_len = 8'(acl.classes[c].dst_min);
    key.src_len = 8'(acl.classes[c].src_min);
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
  int tie_rule = -1;

  task automatic place_tie(int other_class);
    acl_key_t key;
    bit done;
    key = '0;
    key.family = acl.classes[0].family;
    key.table_id = ACL_ID_BITS'(TABLE_MAX);
    key.dst_len = 8'(acl.classes[0].dst_min);
    key.src_len = 8'(acl.classes[0].src_min);
    key.dst = random_addr(key.family);
    key.src = random_addr(key.family);
    place(acl_rule(key, 64000, 1), 0, done);
    if (!done) tb_top_tests.h.fail("no free set for the first tied rule");
    tie_rule = placed.size() - 1;
    key.dst_len = 8'(acl.classes[other_class].dst_min);
    key.src_len = 8'(acl.classes[other_class].src_min);
    key.proto_exact = 1;
    key.proto = 8'd6;
    place(acl_rule(key, 64000, 2), other_class, done);
    if (!done) tb_top_tests.h.fail("no free set for the second tied rule");
  endtask

  // Searches

  // Searches of the placed rules, at random otherwise, keeping the queue
  // topped up so that they arrive back to back
  task automatic run_searches(int count, int aimed_pct);
    for (int i = 0; i < count; i++) begin
      while (tb_top_tests.h.search_queue.size() > 6) @(posedge tb_top_tests.h.clk);
      if (placed.size() > 0 && $urandom_range(99) < aimed_pct)
        plan_search(aim(placed[$urandom_range(placed.size() - 1)].rule));
      else plan_search(random_plan());
    end
  endtask

  task automatic run_range_searches(int count);
    for (int i = 0; i < count; i++) begin
      while (tb_top_tests.h.search_queue.size() > 6) @(posedge tb_top_tests.h.clk);
      if ($urandom_range(3) != 0) plan_search(aim(placed[range_rules[$urandom_range(range_rules.size() - 1)]].rule));
      else plan_search(aim(placed[$urandom_range(placed.size() - 1)].rule));
    end
  endtask

  task automatic run_tie_searches(int count);
    for (int i = 0; i < count; i++) begin
      plan_t plan;
      while (tb_top_tests.h.search_queue.size() > 6) @(posedge tb_top_tests.h.clk);
      plan = aim(placed[tie_rule].rule);
      plan.fields.proto = 8'd6;
      plan_search(plan);
    end
  endtask

  task automatic drain();
    while (plans.size() > 0 || tb_top_tests.h.search_queue.size() > 0) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.wait_results();
    repeat (20) @(posedge tb_top_tests.h.clk);
  endtask

  // Memory errors

  // A single-bit flip in one way of a placed rule: searches of the rule see
  // acl_error and the corrected rule until the repair, and nothing after it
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
    acl.set_way_fault(entry.bank, entry.set, way, WAY_CORRECTABLE);
    plan_search(aim(entry.rule));
    drain();
    acl.set_way_fault(entry.bank, entry.set, way, WAY_REPAIRING);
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
    acl.set_way_fault(entry.bank, entry.set, way, WAY_CLEAN);
    for (int i = 0; i < 8; i++) plan_search(aim(entry.rule));
    drain();
  endtask

  // A double-bit flip in one way: the rule is ignored and acl_error is set
  // until WRITE_SLOT writes the way again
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
    acl.set_way_fault(entry.bank, entry.set, way, WAY_UNCORRECTABLE);
    for (int i = 0; i < 16; i++) plan_search(aim(entry.rule));
    drain();
    words = acl_row(entry.rule);
    tb_top_tests.h.send(slot_cmd(int'(OP_WRITE_SLOT), 1'b0, entry.bank, entry.set, way,
                                 '{words[way], 0, 0}, tb_top_tests.h.next_tag()));
    tb_top_tests.h.wait_cmds();
    acl.write_way(entry.bank, entry.set, way, words[way]);
    for (int i = 0; i < 8; i++) plan_search(aim(entry.rule));
    drain();
  endtask

  // Test body

  initial if (active) begin
    int rules_per_class;
    int searches;
    int counter;
    tb_top_tests.h.max_cycles = 1_500_000;
    tb_top_tests.h.command_limit = 100_000;
    tb_top_tests.h.search_vrf_max = VRF_LIMIT;
    tb_top_tests.h.start();

    // Route layout. At the reduced size both banks go to ACL classes, so the
    // routes live in the overflow store and the defaults.
`ifdef WTN_REDUCED
    rules_per_class = 6;
    searches = 3000;
`else
    tb_top_tests.h.model.set_class(0, 16, 32, 24, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 2);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 4);
    rules_per_class = 24;
    searches = 4000;
`endif
    tb_top_tests.h.configure();

    // ACL layout: the example layout of the specification at full size
`ifdef WTN_REDUCED
    acl.set_class(0, FAMILY_V4, 4, 8, 0, 8, 0, 0, 0, '{0});
    acl.set_class(1, FAMILY_V4, 0, 8, 0, 8, 1, 0, 0, '{1});
`else
    acl.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{4, 5, 6, 7});
    acl.set_class(1, FAMILY_V4, 0, 23, 8, 32, 0, 0, 0, '{8, 9});
    acl.set_class(2, FAMILY_V4, 0, 32, 0, 32, 1, 0, 0, '{10, 11, 12, 13});
    acl.set_class(3, FAMILY_V6, 32, 128, 0, 128, 0, 0, 0, '{14, 15});
`endif
    acl_layout();

    // Checkers, then routes and rules with no search in flight
    for (int n = 0; n < CHECKERS_USED; n++) begin
      write_checker(POOL_DPORT, n, n == CHECKERS_USED - 1 ? RANGE_OLD : {16'(2000 + 100 * n), 16'(1000 + 100 * n)});
      write_checker(POOL_SPORT, n, n == CHECKERS_USED - 1 ? RANGE_OLD : {16'(3000 + 100 * n), 16'(1000 + 100 * n)});
    end
    for (int vrf = 0; vrf <= VRF_MAX; vrf += 2) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, 100 + vrf);
      tb_top_tests.h.insert(1, vrf, 0, '0, 200 + vrf);
    end
`ifndef WTN_REDUCED
    for (int i = 0; i < 150; i++)
      tb_top_tests.h.insert(0, $urandom_range(VRF_MAX), pick('{16, 20, 24, 24, 28, 32}),
                            random_addr(0), $urandom);
    for (int i = 0; i < 30; i++)
      tb_top_tests.h.insert(1, $urandom_range(VRF_MAX), pick('{32, 48, 64}), random_addr(1),
                            $urandom);
`endif
    tb_top_tests.h.wait_cmds();
    place_tie(acl.classes[2].enabled ? 2 : 1);
    place_range_rule(0, POOL_DPORT, CHECKERS_USED - 1, 1);
    place_range_rule(acl.classes[2].enabled ? 2 : 1, POOL_DPORT, CHECKERS_USED - 1, 1);
    place_range_rule(acl.classes[2].enabled ? 2 : 1, POOL_SPORT, CHECKERS_USED - 1, 2);
    load_rules(rules_per_class);
    check_occupancy("after the rules were written");

    // Back-to-back searches of the rules, then with results held up
    run_searches(searches, 70);
    run_tie_searches(200);
    drain();
    $display("[%0d] searches of the rules: %0d results, %0d ACL hits, %0d ties", tb_top_tests.h.cycle,
             results, acl_hits, ties);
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
    $display("[%0d] searches while disabled: %0d misses of a rule", tb_top_tests.h.cycle,
             disabled_misses);

    // Memory errors in ACL ways, with the scrubber stopped so that only the
    // searches report them
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    ecc_single($urandom_range(placed.size() - 1));
    ecc_single($urandom_range(placed.size() - 1));
    ecc_double($urandom_range(placed.size() - 1));
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, SCRUB_RATE_RESET);
    check_occupancy("after the memory errors");
    $display("[%0d] memory errors: %0d results with acl_error", tb_top_tests.h.cycle, acl_flagged);

    // Checker rewrites under saturating searches, destination pool then
    // source pool; every result is from the old or the new range
    fork
      run_range_searches(1_000_000);
    join_none
    repeat (300) @(posedge tb_top_tests.h.clk);
    write_checker(POOL_DPORT, CHECKERS_USED - 1, RANGE_NEW);
    repeat (300) @(posedge tb_top_tests.h.clk);
    write_checker(POOL_DPORT, CHECKERS_USED - 1, RANGE_OLD);
    repeat (300) @(posedge tb_top_tests.h.clk);
    write_checker(POOL_DPORT, CHECKERS_USED - 1, RANGE_EMPTY);
    repeat (300) @(posedge tb_top_tests.h.clk);
    write_checker(POOL_SPORT, CHECKERS_USED - 1, RANGE_NEW);
    repeat (300) @(posedge tb_top_tests.h.clk);
    write_checker(POOL_SPORT, CHECKERS_USED - 1, RANGE_RESET);
    repeat (300) @(posedge tb_top_tests.h.clk);
    disable fork;
    drain();
    $display("[%0d] checker rewrites done", tb_top_tests.h.cycle);

    // Counters against the monitor
    tb_top_tests.h.read_counter(CNT_ACL_HITS, counter);
    if (counter != acl_hits)
      tb_top_tests.h.fail($sformatf("ACL_HITS reads %0d, %0d results had acl_hit", counter, acl_hits));
    tb_top_tests.h.read_counter(CNT_ACL_ERR_RESULTS, counter);
    if (counter != acl_flagged)
      tb_top_tests.h.fail($sformatf("ACL_ERR_RESULTS reads %0d, %0d results had acl_error", counter,
                                    acl_flagged));
    check_occupancy("at the end");

    $display("ACL: %0d results, %0d hits, %0d ties, %0d flagged, %0d misses while disabled",
             results, acl_hits, ties, acl_flagged, disabled_misses);
    $display("ACL: checker windows %0d old, %0d new, %0d either; latency checked on %0d; %0d searches not planned",
             window_old, window_new, window_either, latency_samples, ports_unplanned);
    if (acl_hits < searches / 2) tb_top_tests.h.fail($sformatf("only %0d ACL hits", acl_hits));
    if (ties == 0) tb_top_tests.h.fail("no search met two rules of one priority");
    if (acl_flagged < 2) tb_top_tests.h.fail("no result with acl_error");
    if (disabled_misses < 50) tb_top_tests.h.fail("too few searches of a rule while disabled");
    if (window_new == 0 || window_either == 0)
      tb_top_tests.h.fail("no search accepted in cycles B - 3 to B of a checker write");
    if (latency_samples < searches) tb_top_tests.h.fail("ACL latency measured on too few results");
    if (expected.size() != 0) tb_top_tests.h.fail("ACL results missing");
    tb_top_tests.h.finish();
  end

endmodule
