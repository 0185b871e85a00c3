// Legal command sequences that once tripped the bound checkers
module top_checkers;
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

`ifdef WTN_REDUCED
`define WTN_SIZE(full, reduced) reduced
`else
`define WTN_SIZE(full, reduced) full
`endif

  localparam int NH_MASK = (1 << NH_BITS) - 1;
  localparam int ROUTE_CLASS = 0;
  localparam int LAST_VRF = VRFS - 1;

  // Route keys sent by the test, for the candidate rows read back at the end
  key_t sent_keys[$];
  acl_key_t sent_rules[$];

`ifdef WTN_REDUCED
  function automatic addr_t r8(int value);
    return addr_t'(value) << (ADDR_BITS - 8);
  endfunction
`else
  function automatic addr_t v4(int a, int b, int c, int d);
    addr_t addr;
    addr = '0;
    addr[ADDR_BITS-1-:32] = {8'(a), 8'(b), 8'(c), 8'(d)};
    return addr;
  endfunction
`endif

  task automatic expect_status(string what, int status);
    cpl_t cpl;
    tb_top_tests.h.last_cpl(cpl);
    if (cpl.beats[0][59:56] != status)
      tb_top_tests.h.fail($sformatf("%s: completion status %0d, expected %0d", what,
                                    cpl.beats[0][59:56], status));
  endtask

  task automatic insert(int vrf, int len, addr_t addr, int nh, int status);
    sent_keys.push_back(make_key(0, vrf, len, addr));
    tb_top_tests.h.insert(0, vrf, len, addr, nh);
    expect_status($sformatf("INSERT vrf %0d %s/%0d", vrf, addr_str(0, addr), len), status);
  endtask

  task automatic delete_route(int vrf, int len, addr_t addr, int status);
    tb_top_tests.h.delete_route(0, vrf, len, addr);
    expect_status($sformatf("DELETE vrf %0d %s/%0d", vrf, addr_str(0, addr), len), status);
  endtask

  task automatic modify(int vrf, int len, addr_t addr, int nh, int status);
    tb_top_tests.h.modify(0, vrf, len, addr, nh);
    expect_status($sformatf("MODIFY vrf %0d %s/%0d", vrf, addr_str(0, addr), len), status);
  endtask

  task automatic flush(int vrf);
    tb_top_tests.h.send(flush_cmd(vrf, tb_top_tests.h.next_tag()));
    expect_status($sformatf("FLUSH_VRF %0d", vrf), ST_OK);
  endtask

  // Searches of a VRF around a prefix, each checked by the scoreboard
  task automatic probe_around(int vrf, addr_t addr, int len);
    for (int i = 0; i < 8; i++) tb_top_tests.h.search_now(0, vrf, addr_in(addr, len, 0));
    for (int i = 0; i < 8; i++) tb_top_tests.h.search_now(0, vrf, addr_in(addr, len - 2, 0));
    tb_top_tests.h.search_now(0, vrf, addr);
    tb_top_tests.h.wait_results();
  endtask

  // Every IPv4 address of every VRF at the reduced size; the routes' own
  // blocks and their neighbours at full size
  task automatic sweep();
`ifdef WTN_REDUCED
    for (int vrf = 0; vrf < VRFS; vrf++)
      for (int value = 0; value < 256; value++) tb_top_tests.h.search_now(0, vrf, r8(value));
`else
    foreach (sent_keys[i])
      for (int vrf = 0; vrf < VRFS; vrf += LAST_VRF) begin
        for (int k = 0; k < 16; k++)
          tb_top_tests.h.search_now(0, vrf, addr_in(key_addr(sent_keys[i]), key_len(sent_keys[i]), 0));
        for (int k = 0; k < 16; k++)
          tb_top_tests.h.search_now(0, vrf, addr_in(key_addr(sent_keys[i]), 16, 0));
      end
`endif
    tb_top_tests.h.wait_results();
  endtask

  // Read-back of the table

  task automatic read_slot(bit space, int bank, int index, int way, output cpl_t cpl);
    beat_t data[3];
    data = '{0, 0, 0};
    tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, space, bank, index, way, data,
                                 tb_top_tests.h.next_tag()));
    tb_top_tests.h.last_cpl(cpl);
    if (cpl.beats[0][59:56] != ST_OK || cpl.beats.size() != (space ? 4 : 2))
      tb_top_tests.h.fail($sformatf("READ_SLOT space %0d bank %0d index %0d way %0d: status %0d, %0d beats",
                                    space, bank, index, way, cpl.beats[0][59:56],
                                    cpl.beats.size()));
    else if (!space && cpl.beats[0][41:40] != ERR_NONE)
      tb_top_tests.h.fail($sformatf("READ_SLOT bank %0d set %0d way %0d: err %0d with no fault injected",
                                    bank, index, way, cpl.beats[0][41:40]));
  endtask

  // Rows (bank * SETS + set) to read: every row of the class at the reduced
  // size, the candidate rows of the routes sent at full size
  function automatic void audit_rows(int c, ref int rows[$]);
    bit chosen[int];
    int candidates[$];
    rows.delete();
    if (SETS <= 8) begin
      foreach (tb_top_tests.h.model.class_banks[c][k])
        for (int set = 0; set < SETS; set++)
          chosen[tb_top_tests.h.model.class_banks[c][k] * SETS + set] = 1;
    end else begin
      foreach (sent_keys[i]) begin
        int n;
        if (tb_top_tests.h.model.class_of(0, key_len(sent_keys[i])) != c) continue;
        n = tb_top_tests.h.model.copies(0, key_len(sent_keys[i]));
        if (n == 0) continue;
        tb_top_tests.h.model.candidate_rows(sent_keys[i], c, n, candidates);
        foreach (candidates[j]) chosen[candidates[j]] = 1;
      end
    end
    foreach (chosen[row]) rows.push_back(row);
  endfunction

  // Every entry read back from the rows of a route class and from the
  // overflow store, decoded by the slot format of the specification, must be
  // a committed route with its next hop, and every committed route must hold
  // all its copies in the class or its one entry in the overflow store
  task automatic audit_routes(int c);
    int rows[$];
    int kind, ways;
    int in_banks[key_t];
    int in_store[key_t];
    bit copy_seen[bit [$bits(key_t)+ADDR_BITS-1:0]];
    cpl_t cpl;
    kind = tb_top_tests.h.class_kind(c);
    ways = kind_ways(kind);
    audit_rows(c, rows);
    foreach (rows[r]) begin
      int bank, set;
      bit [63:0] data[WAYS];
      bank = rows[r] / SETS;
      set = rows[r] % SETS;
      for (int w = 0; w < WAYS; w++) begin
        read_slot(0, bank, set, w, cpl);
        data[w] = cpl.beats.size() == 2 ? cpl.beats[1] : '0;
      end
      for (int w = 0; w + ways <= WAYS; w += ways) begin
        bit [4*SLOT_PAYLOAD_BITS-1:0] payload;
        entry_t entry;
        addr_t stored;
        key_t key;
        if (!data[w][SLOT_VALID_BIT]) continue;
        if (data[w][SLOT_TYPE_LSB+:3] != TYPE_V4) begin
          tb_top_tests.h.fail($sformatf("bank %0d set %0d way %0d of an IPv4 class holds type %0d",
                                        bank, set, w, data[w][SLOT_TYPE_LSB+:3]));
          continue;
        end
        payload = '0;
        for (int i = 0; i < ways; i++)
          payload[(ways-1-i)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS] = data[w+i][SLOT_PAYLOAD_BITS-1:0];
        entry = parse_entry(kind, payload);
        stored = entry_prefix(entry, tb_top_tests.h.model.classes[c].p, tb_top_tests.h.class_b(c),
                              bank, set);
        key = make_key(0, entry.vrf, entry.len, stored);
        if (!tb_top_tests.h.model.present(key) ||
            (tb_top_tests.h.model.routes[key] & NH_MASK) != entry.nh) begin
          tb_top_tests.h.fail($sformatf("bank %0d set %0d way %0d holds %s nh %0d, not a committed route",
                                        bank, set, w, key_str(key), entry.nh));
          continue;
        end
        if (copy_seen.exists({key, stored}))
          tb_top_tests.h.fail($sformatf("bank %0d set %0d way %0d holds a second copy %s of %s",
                                        bank, set, w, addr_str(0, stored), key_str(key)));
        copy_seen[{key, stored}] = 1;
        in_banks[key] = in_banks.exists(key) ? in_banks[key] + 1 : 1;
      end
    end

    for (int i = 0; i < OVF_DEPTH; i++) begin
      key_t key;
      bit [127:0] prefix;
      read_slot(1, 0, i, 0, cpl);
      if (cpl.beats.size() != 4 || !cpl.beats[1][63]) continue;
      prefix = {cpl.beats[2], cpl.beats[3]};
      key = make_key(cpl.beats[1][62], int'(cpl.beats[1][47:32]), int'(cpl.beats[1][55:48]),
                     addr_t'(prefix >> (128 - ADDR_BITS)));
      if (!tb_top_tests.h.model.present(key) ||
          (tb_top_tests.h.model.routes[key] & NH_MASK) != int'(cpl.beats[1][NH_BITS-1:0])) begin
        tb_top_tests.h.fail($sformatf("overflow entry %0d holds %s nh %0d, not a committed route", i,
                                      key_str(key), cpl.beats[1][NH_BITS-1:0]));
        continue;
      end
      in_store[key] = in_store.exists(key) ? in_store[key] + 1 : 1;
    end

    foreach (tb_top_tests.h.model.route_list[i]) begin
      key_t key;
      int n, banks, store;
      key = tb_top_tests.h.model.route_list[i];
      if (key_len(key) == 0 || tb_top_tests.h.model.class_of(key_family(key), key_len(key)) != c)
        continue;
      n = tb_top_tests.h.model.copies(key_family(key), key_len(key));
      banks = in_banks.exists(key) ? in_banks[key] : 0;
      store = in_store.exists(key) ? in_store[key] : 0;
      if (!(banks == n && store == 0) && !(banks == 0 && store == 1))
        tb_top_tests.h.fail($sformatf("%s: %0d of %0d copies in the class, %0d overflow entries",
                                      key_str(key), banks, n, store));
    end
    $display("[%0d] read back %0d rows and %0d overflow entries: %0d routes in the class, %0d in the store",
             tb_top_tests.h.cycle, rows.size(), OVF_DEPTH, in_banks.num(), in_store.num());
  endtask

  // Sequence 1: a second FLUSH_VRF, of another VRF, then a MODIFY of the
  // route inserted after the first. With again set, step 4 inserts the route
  // of step 2 again; otherwise it inserts the neighbouring block, whose
  // prefix differs from step 2's only in the index field.
  task automatic flush_twice(bit again);
    localparam int LEN = `WTN_SIZE(24, 6);
    addr_t first, second;
    first = `WTN_SIZE(v4(10, 0, 2, 0), r8('h08));
    second = again ? first : `WTN_SIZE(v4(10, 0, 3, 0), r8('h0c));

    tb_top_tests.h.model.set_class(ROUTE_CLASS, `WTN_SIZE(16, 4), `WTN_SIZE(32, 8), LEN, 2);
    tb_top_tests.h.own(0, 2, ROUTE_CLASS);
    tb_top_tests.h.configure();

    insert(0, LEN, first, 4, ST_OK);
    probe_around(0, first, LEN);
    flush(0);
    probe_around(0, first, LEN);
    insert(0, LEN, second, 4, ST_OK);
    probe_around(0, second, LEN);
    flush(LAST_VRF);
    probe_around(0, second, LEN);
    modify(0, LEN, second, 3, ST_OK);
    probe_around(0, second, LEN);

    sweep();
    audit_routes(ROUTE_CLASS);
  endtask

  // Sequence 2 (reduced size): route inserts that walk, a MODIFY of a route
  // a walk moved, then an ACL_INSERT that moves nothing

  function automatic acl_key_t dport_rule(int table_id, addr_t dst, int dst_len, int dport);
    acl_key_t key;
    key = '0;
    key.family = FAMILY_V6;
    key.table_id = ACL_ID_BITS'(table_id);
    key.dst = dst;
    key.dst_len = 8'(dst_len);
    key.sport_kind = SPEC_ANY;
    key.dport_kind = SPEC_EXACT;
    key.dport = 16'(dport);
    return acl_norm(key);
  endfunction

  task automatic acl_insert(acl_key_t key, int acl_priority, int acl_result);
    sent_rules.push_back(key);
    tb_top_tests.h.acl_insert(key, acl_priority, acl_result);
    expect_status($sformatf("ACL_INSERT %s", acl_key_str(key)), ST_OK);
  endtask

  // Searches of a rule: its own destination port, a port beside it, and
  // drawn ports, each checked against the ACL model
  task automatic acl_probe(acl_key_t key);
    tb_search_t search;
    for (int i = 0; i < 8; i++) tb_top_tests.h.acl_search_now(tb_top_tests.h.aimed_search(key));
    search = tb_top_tests.h.aimed_search(key);
    search.dport = int'(key.dport);
    search.l4_valid = 1;
    tb_top_tests.h.acl_search_now(search);
    search.dport = (int'(key.dport) + 1) % 65536;
    tb_top_tests.h.acl_search_now(search);
    tb_top_tests.h.wait_results();
  endtask

  // Every set of the ACL banks read back must be free or hold a committed
  // rule in one of its candidate sets, each rule at most once, and the rules
  // found in no set must match ACL_OVF_COUNT
  task automatic audit_rules();
    int found[acl_key_t];
    int missing;
    logic [31:0] count;
    cpl_t cpl;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      if (!tb_top_tests.h.acl.classes[c].enabled) continue;
      foreach (tb_top_tests.h.acl.classes[c].banks[k]) begin
        int bank;
        bank = tb_top_tests.h.acl.classes[c].banks[k];
        for (int set = 0; set < SETS; set++) begin
          acl_row_t row;
          acl_stored_t stored;
          acl_rule_t rule;
          int state;
          for (int w = 0; w < WAYS; w++) begin
            read_slot(0, bank, set, w, cpl);
            row[w] = cpl.beats.size() == 2 ? cpl.beats[1] : '0;
          end
          state = acl_row_state(row, stored);
          if (state == ROW_FREE) continue;
          if (state != ROW_RULE) begin
            tb_top_tests.h.fail($sformatf("ACL bank %0d set %0d holds neither a rule nor nothing",
                                          bank, set));
            continue;
          end
          rule = acl_stored_rule(stored);
          if (!tb_top_tests.h.acl.rules.exists(rule.key) || tb_top_tests.h.acl.rules[rule.key] != rule
              || stored != acl_stored(rule)) begin
            tb_top_tests.h.fail($sformatf("ACL bank %0d set %0d holds %s priority %0d result %0d, not a committed rule",
                                          bank, set, acl_key_str(rule.key), rule.acl_priority,
                                          rule.acl_result));
            continue;
          end
          if (tb_top_tests.h.acl.rule_set(c, rule.key, bank) != SET_BITS'(set))
            tb_top_tests.h.fail($sformatf("ACL bank %0d set %0d holds %s, whose set there is %0d",
                                          bank, set, acl_key_str(rule.key),
                                          tb_top_tests.h.acl.rule_set(c, rule.key, bank)));
          found[rule.key] = found.exists(rule.key) ? found[rule.key] + 1 : 1;
        end
      end
    end
    missing = 0;
    foreach (tb_top_tests.h.acl.rules[key]) begin
      if (!found.exists(key)) missing++;
      else if (found[key] != 1)
        tb_top_tests.h.fail($sformatf("%s held in %0d sets", acl_key_str(key), found[key]));
    end
    tb_top_tests.h.read_ok(REG_ACL_OVF_COUNT, count);
    if (int'(count) != missing)
      tb_top_tests.h.fail($sformatf("ACL_OVF_COUNT %0d with %0d committed rules in no set", count,
                                    missing));
    tb_top_tests.h.check_acl_occupancy();
    $display("[%0d] read back the ACL banks: %0d rules in sets, %0d in the ACL overflow store",
             tb_top_tests.h.cycle, found.num(), missing);
  endtask

`ifdef WTN_REDUCED
  task automatic acl_after_walk();
    localparam int V4_CLASS = 2;
    acl_key_t first_rule, second_rule;
    int walks_before, acl_keys_before, acl_keys_after;

    tb_top_tests.h.model.set_class(V4_CLASS, 4, 8, 5, 1);
    tb_top_tests.h.own(1, 1, V4_CLASS);
    tb_top_tests.h.acl.set_class(0, FAMILY_V6, 5, 5, 0, 3, 0, 1, 0, '{0});
    tb_top_tests.h.acl_configured = 1;
    tb_top_tests.h.configure();

    first_rule = dport_rule(1, r8('h90), 5, 49624);
    acl_insert(first_rule, 58504, 7);
    acl_probe(first_rule);

    insert(3, 7, r8('h6e), 'hb, ST_OK);
    probe_around(3, r8('h6e), 7);
    insert(0, 7, r8('h14), 0, ST_OK);
    probe_around(0, r8('h14), 7);
    delete_route(3, 0, '0, ST_NOT_FOUND);
    probe_around(3, r8('h6e), 7);
    insert(2, 4, r8('h43), 'hb, ST_OK);
    probe_around(2, r8('h43), 4);
    insert(3, 5, r8('h6e), 'ha, ST_OK);
    probe_around(3, r8('h6e), 5);
    modify(0, 7, r8('h14), 8, ST_OK);
    probe_around(0, r8('h14), 7);

    // This ACL_INSERT must start with victims of the route walk still
    // recorded in wtn_walk_chk, which is the sequence the case is for
    walks_before = tb_top_tests.h.dut.u_walk_chk.walk_writes;
    acl_keys_before = tb_top_tests.h.dut.u_walk_chk.acl_keys_after_walk;
    second_rule = dport_rule(2, r8('he0), 5, 48762);
    acl_insert(second_rule, 5645, 6);
    acl_keys_after = tb_top_tests.h.dut.u_walk_chk.acl_keys_after_walk - acl_keys_before;
    $display("[%0d] route walk row writes checked before the second ACL_INSERT %0d, ACL_INSERTs that cleared recorded victims %0d",
             tb_top_tests.h.cycle, walks_before, acl_keys_after);
    if (acl_keys_after != 1)
      tb_top_tests.h.fail($sformatf("the second ACL_INSERT cleared recorded route walk victims %0d times, expected once",
                                    acl_keys_after));
    acl_probe(first_rule);
    acl_probe(second_rule);

    sweep();
    audit_routes(V4_CLASS);
    audit_rules();
  endtask
`endif

  initial if ($test$plusargs("top_checkers")) begin
    string name;
    name = "";
    void'($value$plusargs("CHECKERS_CASE=%s", name));
    tb_top_tests.h.max_cycles = 2_000_000;
    tb_top_tests.h.start();
    case (name)
      "flush": flush_twice(0);
      "reflush": flush_twice(1);
`ifdef WTN_REDUCED
      "acl_walk": acl_after_walk();
`endif
      default: tb_top_tests.h.fail($sformatf("no case named '%s' at this size", name));
    endcase
    tb_top_tests.h.finish();
  end
endmodule

`undef WTN_SIZE
