// Directed cases for the test plan's cover points, at the reduced size
module top_cover;
  import wtn_tb_pkg::*;

  localparam int V4_CLASS = 0;
  localparam int V6_CLASS = FAMILY_CLASSES;
  localparam int V6_HALF_LEN = V6_BITS / 2;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  string cover_case = "";
  int rounds = 40;

  // Layouts
  task automatic layout_mixed();
    tb_top_tests.h.model.classes[V4_CLASS + 1].enabled = 0;
    tb_top_tests.h.model.set_class(V4_CLASS, 2, 8, 5, 1);
    tb_top_tests.h.model.set_class(V6_CLASS, 2, V6_HALF_LEN, V6_HALF_LEN, 1);
    tb_top_tests.h.own(0, 1, V4_CLASS);
    tb_top_tests.h.own(1, 1, V6_CLASS);
  endtask

  task automatic layout_one(bit family);
    tb_top_tests.h.model.classes[V4_CLASS + 1].enabled = 0;
    if (family) begin
      tb_top_tests.h.model.classes[V4_CLASS].enabled = 0;
      tb_top_tests.h.model.set_class(V6_CLASS, 2, V6_HALF_LEN, V6_HALF_LEN, 2);
      tb_top_tests.h.own(0, 2, V6_CLASS);
    end else begin
      tb_top_tests.h.model.classes[V6_CLASS].enabled = 0;
      tb_top_tests.h.model.set_class(V4_CLASS, 4, 8, 5, 2);
      tb_top_tests.h.own(0, 2, V4_CLASS);
    end
  endtask

  task automatic expect_status(int status);
    cpl_t cpl;
    tb_top_tests.h.last_cpl(cpl);
    if (cpl.beats[0][59:56] != status)
      tb_top_tests.h.fail($sformatf("completion status %0d, expected %0d", cpl.beats[0][59:56],
                                    status));
  endtask

  task automatic send_bad(cmd_t cmd);
    cmd.malformed = 1;
    close_packet(cmd);
    tb_top_tests.h.send(cmd);
    expect_status(ST_BAD_COMMAND);
  endtask

  task automatic write_expect(logic [11:0] addr, logic [31:0] data, logic [1:0] want);
    logic [1:0] resp;
    tb_top_tests.h.write32(addr, data, resp);
    if (resp != want)
      tb_top_tests.h.fail($sformatf("write %03h = %08h answered %0d, expected %0d", addr, data,
                                    resp, want));
  endtask

  // Every opcode with every status it can return
  task automatic statuses();
    beat_t data[3];
    addr_t route;
    addr_t route6;
    data = '{default: '0};
    route = random_addr(0);
    route6 = random_addr(1);

    // Disabled
    tb_top_tests.h.insert(0, 0, 6, route, 1);
    expect_status(ST_DISABLED);
    tb_top_tests.h.delete_route(0, 0, 6, route);
    expect_status(ST_DISABLED);
    tb_top_tests.h.modify(0, 0, 6, route, 2);
    expect_status(ST_DISABLED);
    tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, 0, 0, 0, data, tb_top_tests.h.next_tag()));
    expect_status(ST_DISABLED);
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, 0, 0, 0, data, tb_top_tests.h.next_tag()));
    expect_status(ST_DISABLED);
    tb_top_tests.h.send(flush_cmd(3, tb_top_tests.h.next_tag()));
    expect_status(ST_DISABLED);

    layout_mixed();
    tb_top_tests.h.configure();

    // Done, present and absent
    tb_top_tests.h.insert(0, 0, 6, route, 1);
    expect_status(ST_OK);
    tb_top_tests.h.insert(0, 0, 6, route, 1);
    expect_status(ST_EXISTS);
    tb_top_tests.h.modify(0, 0, 6, route, 2);
    expect_status(ST_OK);
    tb_top_tests.h.modify(0, 0, 7, route ^ (1 << (ADDR_BITS - 7)), 2);
    expect_status(ST_NOT_FOUND);
    tb_top_tests.h.delete_route(0, 0, 6, route);
    expect_status(ST_OK);
    tb_top_tests.h.delete_route(0, 0, 6, route);
    expect_status(ST_NOT_FOUND);
    tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, 1, SETS - 1, WAYS - 1, data,
                                 tb_top_tests.h.next_tag()));
    expect_status(ST_OK);
    tb_top_tests.h.send(flush_cmd(3, tb_top_tests.h.next_tag()));
    expect_status(ST_OK);

    // The table is empty, so writing an empty slot changes nothing
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, 0, 2, 1, data, tb_top_tests.h.next_tag()));
    expect_status(ST_OK);

    // Malformed packets of every opcode
    send_bad(route_cmd(OP_INSERT, 0, VRFS, 6, route, 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_DELETE, 1, 0, V6_BITS + 1, route6, 0, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_MODIFY, 0, 0, V4_BITS + 1, route, 1, tb_top_tests.h.next_tag()));
    send_bad(slot_cmd(OP_READ_SLOT, 0, NUM_BANKS, 0, 0, data, tb_top_tests.h.next_tag()));
    send_bad(slot_cmd(OP_WRITE_SLOT, 0, 0, SETS, 0, data, tb_top_tests.h.next_tag()));
    send_bad(flush_cmd(VRFS + 1, tb_top_tests.h.next_tag()));
    begin
      cmd_t cmd;
      cmd = flush_cmd(0, tb_top_tests.h.next_tag());
      cmd.op = 7;
      cmd.beats[0][63:60] = 4'd7;
      send_bad(cmd);
    end

    // Routes no class covers fill the overflow store, then FULL
    tb_top_tests.h.insert(0, 0, 1, '0, 3);
    tb_top_tests.h.insert(0, 1, 1, '0, 4);
    tb_top_tests.h.insert(1, 0, 1, '0, 5);
    tb_top_tests.h.insert(1, 1, 1, '0, 6);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.insert(0, 2, 1, '0, 7);
    expect_status(ST_FULL);
  endtask

  // Results from a bank, an expanded copy, the overflow store, a default
  // and nothing, in both families
  task automatic sources();
    addr_t v4_route, v4_short, v6_route, v6_short;
    v4_route = addr_t'(8'hA4) << (ADDR_BITS - 8);
    v4_short = addr_t'(8'h40) << (ADDR_BITS - 8);
    v6_route = addr_t'(8'hB2) << (ADDR_BITS - 8);
    v6_short = addr_t'(8'h40) << (ADDR_BITS - 8);
    tb_top_tests.h.insert(0, 0, 7, v4_route, 1);
    tb_top_tests.h.insert(0, 0, 3, v4_short, 2);
    tb_top_tests.h.insert(1, 0, 4, v6_route, 3);
    tb_top_tests.h.insert(1, 0, 2, v6_short, 4);
    tb_top_tests.h.insert(0, 3, 0, '0, 5);
    tb_top_tests.h.insert(1, 3, 0, '0, 6);
    tb_top_tests.h.wait_cmds();
    for (int family = 0; family < 2; family++) begin
      tb_top_tests.h.search_now(family, 0, family ? v6_route : v4_route);
      tb_top_tests.h.search_now(family, 0, (family ? v6_short : v4_short) | 1);
      tb_top_tests.h.search_now(family, 1, '0);
      tb_top_tests.h.search_now(family, 3, addr_t'(8'hC3) << (ADDR_BITS - 8));
      tb_top_tests.h.search_now(family, 2, addr_t'(8'hC3) << (ADDR_BITS - 8));
    end
    tb_top_tests.h.wait_results();

    // The same under backpressure on both outputs
    tb_top_tests.h.result_ready_pct = 30;
    tb_top_tests.h.cpl_ready_pct = 30;
    tb_top_tests.h.search_rate = 100;
    for (int i = 0; i < 20; i++) tb_top_tests.h.modify(0, 0, 7, v4_route, i);
    tb_top_tests.h.wait_cmds();
    repeat (200) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
  endtask

  // A write to every register, each answered by its own rule
  task automatic registers();
    logic [31:0] value;
    write_expect(REG_ID, 0, SLVERR);
    write_expect(REG_CTRL, 1, OKAY);
    write_expect(REG_STATUS, 0, SLVERR);
    write_expect(REG_PARAM0, 0, SLVERR);
    write_expect(REG_PARAM1, 0, SLVERR);
    write_expect(REG_IRQ_STATUS, 32'h6, OKAY);
    write_expect(REG_IRQ_ENABLE, 0, OKAY);
    write_expect(REG_SCRUB_RATE, 256, OKAY);
    write_expect(REG_FAULT_STAT, 0, SLVERR);
    write_expect(REG_FAULT_HEAD, 0, SLVERR);
    write_expect(REG_FAULT_POP, 1, OKAY);
    write_expect(REG_DEF_ADDR, 32'h1_0003, OKAY);
    write_expect(REG_DEF_DATA, 0, OKAY);
    write_expect(REG_DEF_CMD, 1, OKAY);
    do tb_top_tests.h.read_ok(REG_DEF_STATUS, value); while (value[0]);
    write_expect(REG_DEF_STATUS, 0, SLVERR);
    write_expect(REG_CNT_CLEAR, 1, OKAY);
    write_expect(REG_OVF_COUNT, 0, SLVERR);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      write_expect(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c), 0, SLVERR);
      write_expect(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), 0, SLVERR);
    end
    for (int b = 0; b < NUM_BANKS; b++) write_expect(REG_OWNER_BASE + 12'(4 * b), 0, SLVERR);
    for (int n = 0; n < NUM_COUNTERS; n++)
      write_expect(REG_CNT_BASE + 12'(4 * n), 0, SLVERR);
  endtask

  // Each condition of the enable check alone
  task automatic check_layout(string rule, int classes[NUM_CLASSES][3], int owner0, int owner1);
    logic [31:0] status;
    for (int c = 0; c < NUM_CLASSES; c++)
      tb_top_tests.h.write_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c),
                              (classes[c][1] == 0) ? 32'h0 :
                              {1'b1, 7'b0, 8'(classes[c][2]), 8'(classes[c][1]),
                               8'(classes[c][0])});
    for (int b = 0; b < NUM_BANKS; b++) begin
      int owner;
      owner = (b == 0) ? owner0 : (b == 1) ? owner1 : -1;
      tb_top_tests.h.write_ok(REG_OWNER_BASE + 12'(4 * b),
                              (owner < 0) ? 32'h0 : {1'b1, 28'b0, 3'(owner)});
    end
    tb_top_tests.h.write_ok(REG_CTRL, 1);
    repeat (8) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (!status[2] || status[4])
      tb_top_tests.h.fail($sformatf("enable check passed a layout with %s, STATUS %08h", rule,
                                    status));
    tb_top_tests.h.write_ok(REG_CTRL, 0);
  endtask

  task automatic enable_checks();
    int classes[NUM_CLASSES][3];
    int base[NUM_CLASSES][3];
    tb_top_tests.h.disable_engine();
    foreach (base[c]) base[c] = '{0, 0, 0};
    base[V4_CLASS] = '{2, 8, 5};
    base[V6_CLASS] = '{2, V6_HALF_LEN, V6_HALF_LEN};

    // Classes hold {min_len, max_len, P}; a max_len of 0 leaves the class off
    classes = base;
    classes[V4_CLASS] = '{0, 8, 5};
    check_layout("min_len 0", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V4_CLASS] = '{6, 5, 5};
    check_layout("min_len above max_len", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V4_CLASS] = '{2, V4_BITS + 1, 5};
    check_layout("max_len above the width", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V4_CLASS] = '{2, 8, SET_BITS - 1};
    check_layout("P below SET_BITS", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V4_CLASS] = '{2, 8, V4_BITS + 1};
    check_layout("P above the entry width", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V4_CLASS] = '{2, 5, 5};
    classes[V4_CLASS + 1] = '{6, 8, 7};
    classes[V6_CLASS] = '{0, 0, 0};
    check_layout("P above min_len", classes, V4_CLASS, V4_CLASS + 1);
    classes = base;
    classes[V6_CLASS] = '{2, V6_HALF_LEN + 2, V6_HALF_LEN};
    check_layout("a class across /64", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V6_CLASS] = '{V6_HALF_LEN + 1, V6_BITS, V6_HALF_LEN + 1};
    check_layout("a four-way class", classes, V4_CLASS, V6_CLASS);
    classes = base;
    classes[V4_CLASS] = '{2, 6, 5};
    classes[V4_CLASS + 1] = '{5, 8, 5};
    classes[V6_CLASS] = '{0, 0, 0};
    check_layout("overlapping classes", classes, V4_CLASS, V4_CLASS + 1);
    classes = base;
    check_layout("a class with no bank", classes, V4_CLASS, -1);
    classes = base;
    classes[V6_CLASS] = '{0, 0, 0};
    check_layout("a bank of a disabled class", classes, V4_CLASS, V6_CLASS);

    layout_mixed();
    tb_top_tests.h.configure();
  endtask

  // Random fills of one class until FULL, for walks of every depth
  task automatic fill_round(bit family, int round);
    int class_id, lo, hi, fulls, sent;
    cpl_t cpl;
    class_id = family ? V6_CLASS : V4_CLASS;
    lo = tb_top_tests.h.model.classes[class_id].p;
    hi = tb_top_tests.h.model.classes[class_id].max_len;
    fulls = 0;
    sent = 0;
    while (fulls < 3 && sent < 400) begin
      tb_top_tests.h.insert(family, $urandom_range(VRFS - 1), $urandom_range(lo, hi),
                            random_addr(family), $urandom);
      sent++;
      tb_top_tests.h.last_cpl(cpl);
      if (cpl.beats[0][59:56] == ST_FULL) fulls++;
    end
    $display("[%0d] fill %0d of family %0d: %0d inserts, %0d FULL", tb_top_tests.h.cycle, round,
             family, sent, fulls);
  endtask

  task automatic fills();
    for (int round = 0; round < rounds; round++) begin
      bit family;
      family = round % 4 != 0;
      tb_top_tests.h.reset_dut(4);
      tb_top_tests.h.wait_init();
      layout_one(family);
      tb_top_tests.h.configure();
      tb_top_tests.h.search_rate = 20;
      fill_round(family, round);
      tb_top_tests.h.search_rate = 0;
      tb_top_tests.h.quiesce();
    end
  endtask

  // A two-way entry fills a row at the reduced size, so a chain of entries,
  // each sharing one row with the next and ending at a free row, gives a walk
  // with one way to go from each row of the new route. A second chain,
  // joining the first partway, closes the new route's other row. Rows are
  // filled in bank 0 first, where a tie of free slots places an entry, then
  // in bank 1.
  typedef struct {
    key_t key;
    int row[2];
    int bank;
  } link_t;

  link_t pool[$];

  function automatic void make_pool();
    pool.delete();
    for (int vrf = 0; vrf < VRFS; vrf++) begin
      for (int value = 0; value < 16; value++) begin
        link_t link;
        addr_t prefix;
        prefix = addr_t'(value) << (ADDR_BITS - V6_HALF_LEN);
        link.key = make_key(1, vrf, V6_HALF_LEN, prefix);
        for (int b = 0; b < 2; b++)
          link.row[b] = int'(tb_top_tests.h.model.copy_set(V6_CLASS, vrf, prefix, b));
        link.bank = -1;
        pool.push_back(link);
      end
    end
  endfunction

  function automatic bit plan_chain(int depth, output link_t target, output link_t plan[$],
                                    output int short_moves);
    for (int attempt = 0; attempt < 2000; attempt++) begin
      bit used_row[int];
      bit used_key[key_t];
      int head, bank, row, joins[$];
      link_t candidates[$];
      bit ok;
      plan.delete();
      target = pool[$urandom_range(pool.size() - 1)];
      used_key[target.key] = 1;
      used_row[target.row[0]] = 1;
      used_row[SETS+target.row[1]] = 1;

      // The chain's last entry must sit in bank 0, its free row in bank 1
      head = (depth % 2) ? 0 : 1;
      bank = head;
      row = target.row[head];
      ok = 1;
      for (int step = 0; step < depth && ok; step++) begin
        candidates.delete();
        foreach (pool[i])
          if (!used_key.exists(pool[i].key) && pool[i].row[bank] == row &&
              !used_row.exists((1 - bank) * SETS + pool[i].row[1-bank]))
            candidates.push_back(pool[i]);
        if (candidates.size() == 0) begin
          ok = 0;
          break;
        end
        begin
          link_t link;
          link = candidates[$urandom_range(candidates.size() - 1)];
          link.bank = bank;
          used_key[link.key] = 1;
          used_row[(1-bank)*SETS+link.row[1-bank]] = 1;
          plan.push_back(link);
          bank = 1 - bank;
          row = link.row[bank];
        end
      end
      if (!ok) continue;

      // The other row of the new route holds an entry whose second row is
      // held by a later entry of the chain in the head's bank
      for (int step = 2; step < depth; step += 2) joins.push_back(step);
      candidates.delete();
      foreach (pool[i]) begin
        if (used_key.exists(pool[i].key) || pool[i].row[1-head] != target.row[1-head]) continue;
        foreach (joins[j]) if (pool[i].row[head] == plan[joins[j]].row[head]) begin
          link_t link;
          link = pool[i];
          link.bank = 1 - head;
          candidates.push_back(link);
        end
      end
      if (candidates.size() == 0) continue;
      begin
        link_t link;
        link = candidates[$urandom_range(candidates.size() - 1)];
        short_moves = 0;
        foreach (joins[j]) if (link.row[head] == plan[joins[j]].row[head])
          short_moves = 1 + depth - joins[j];
        plan.push_back(link);
      end
      return 1;
    end
    return 0;
  endfunction

  task automatic chain_walk(int depth, output bit done);
    link_t target, plan[$];
    place_t places[$];
    int short_moves, moved;
    cpl_t cpl;
    done = 0;
    tb_top_tests.h.reset_dut(4);
    tb_top_tests.h.wait_init();
    layout_one(1);
    tb_top_tests.h.configure();
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    make_pool();
    if (!plan_chain(depth, target, plan, short_moves)) begin
      $display("[%0d] no chain of %0d found", tb_top_tests.h.cycle, depth);
      return;
    end
    for (int bank = 0; bank < 2; bank++)
      foreach (plan[i])
        if (plan[i].bank == bank)
          tb_top_tests.h.insert(1, key_vrf(plan[i].key), V6_HALF_LEN, key_addr(plan[i].key), i + 1);
    tb_top_tests.h.wait_cmds();
    foreach (plan[i]) begin
      tb_top_tests.h.find_route(plan[i].key, places);
      if (places.size() != 1 || places[0].bank != plan[i].bank ||
          places[0].set != plan[i].row[plan[i].bank]) begin
        tb_top_tests.h.fail($sformatf("chain of %0d: entry %0d not in bank %0d set %0d", depth, i,
                                      plan[i].bank, plan[i].row[plan[i].bank]));
        return;
      end
    end

    // The walk's first victim bank comes from a free-running LFSR, so a
    // random wait lets either row of the new route start the walk
    repeat ($urandom_range(31)) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.search_rate = 50;
    tb_top_tests.h.insert(1, key_vrf(target.key), V6_HALF_LEN, key_addr(target.key), 15);
    tb_top_tests.h.last_cpl(cpl);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    if (cpl.beats[0][59:56] != ST_OK)
      tb_top_tests.h.fail($sformatf("chain of %0d: INSERT completed %0d", depth,
                                    cpl.beats[0][59:56]));
    moved = 0;
    foreach (plan[i]) begin
      tb_top_tests.h.find_route(plan[i].key, places);
      if (places.size() == 1 && places[0].bank != plan[i].bank) moved++;
    end
    if (moved != depth && moved != short_moves)
      tb_top_tests.h.fail($sformatf("chain of %0d: walk moved %0d entries, expected %0d or %0d",
                                    depth, moved, depth, short_moves));
    $display("[%0d] chain of %0d: walk moved %0d entries", tb_top_tests.h.cycle, depth, moved);
    done = 1;
  endtask

  task automatic chains();
    int runs;
    runs = 0;
    for (int depth = 4; depth <= 6; depth++) begin
      for (int trial = 0; trial < 8; trial++) begin
        bit done;
        chain_walk(depth, done);
        runs += done;
      end
    end
    if (runs == 0) tb_top_tests.h.fail("no chain walk could be set up");
  endtask

  // Walks over rows holding a corrected slot, with no search or scrub to
  // report it first
  task automatic walk_errors();
    bit [ROW_BITS-1:0] row;
    int flipped;
    cpl_t cpl;
    tb_top_tests.h.reset_dut(4);
    tb_top_tests.h.wait_init();
    layout_one(0);
    tb_top_tests.h.configure();
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    tb_top_tests.h.search_rate = 0;
    fill_round(0, 0);
    tb_top_tests.h.quiesce();

    tb_top_tests.h.ecc_mode = 1;
    flipped = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int set = 0; set < SETS; set++) begin
        tb_top_tests.h.bd_read_row(b, set, row);
        for (int w = 0; w < WAYS; w++) begin
          if (!row[w*SLOT_BITS+SLOT_VALID_BIT]) continue;
          row[w*SLOT_BITS+$urandom_range(SLOT_DATA_BITS-2)] ^= 1'b1;
          flipped++;
        end
        tb_top_tests.h.bd_write_row(b, set, row);
      end
    end
    $display("[%0d] %0d slots flipped", tb_top_tests.h.cycle, flipped);

    // Free a few slots so that inserts walk again
    for (int i = 0; i < 4 && tb_top_tests.h.model.route_list.size() > 0; i++) begin
      key_t key;
      key = tb_top_tests.h.model.random_route();
      tb_top_tests.h.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
    end
    for (int i = 0; i < 12; i++)
      tb_top_tests.h.insert(0, $urandom_range(VRFS - 1), $urandom_range(5, 8), random_addr(0),
                            $urandom);
    tb_top_tests.h.last_cpl(cpl);
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 256);
    repeat (3000) @(posedge tb_top_tests.h.clk);
  endtask

  // Flipped default entries in every VRF, searched back to back so that the
  // default repair queue overflows, and one of them uncorrectable
  task automatic default_errors();
    bit [DEF_BITS-1:0] entry;
    for (int vrf = 0; vrf < VRFS; vrf++) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, vrf + 1);
      tb_top_tests.h.insert(1, vrf, 0, '0, vrf + 5);
    end
    tb_top_tests.h.quiesce();
    tb_top_tests.h.ecc_mode = 2;
    @(negedge tb_top_tests.h.clk);
    for (int family = 0; family < 2; family++) begin
      for (int vrf = 0; vrf < VRFS; vrf++) begin
        int first;
        tb_top_tests.h.bd_read_def(family, vrf, entry);
        first = $urandom_range(DEF_BITS - 1);
        entry[first] ^= 1'b1;
        if (family == 0 && vrf == VRFS - 1) entry[(first + 1) % DEF_BITS] ^= 1'b1;
        tb_top_tests.h.bd_write_def(family, vrf, entry);
      end
    end
    for (int i = 0; i < 4; i++)
      for (int family = 0; family < 2; family++)
        for (int vrf = 0; vrf < VRFS; vrf++)
          tb_top_tests.h.search_now(family, vrf, random_addr(family));
    tb_top_tests.h.wait_results();
    repeat (200) @(posedge tb_top_tests.h.clk);

    // An uncorrectable default counts as absent until it is written again
    tb_top_tests.h.model.remove(make_key(0, VRFS - 1, 0, '0));
    tb_top_tests.h.insert(0, VRFS - 1, 0, '0, 9);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.ecc_mode = 1;
    repeat (3000) @(posedge tb_top_tests.h.clk);
  endtask


  // Reset in every state of the engines. Each target is a state the test
  // waits for under mixed traffic, then reset is applied in that cycle.
  typedef enum int {
    UNIT_INS,
    UNIT_INS_SEQ,
    UNIT_WALK,
    UNIT_DEL,
    UNIT_DEL_SEQ,
    UNIT_CMD,
    UNIT_ECC
  } unit_e;

  typedef struct {
    unit_e unit;
    int value;
  } target_t;

  target_t targets[$];
  bit traffic_on = 0;

  // Step values named in the engines, needed where idle and busy share one
  localparam int STEP_BEGIN = 0;
  localparam int INS_STEP_FINISH = 11;
  localparam int INS_STEP_WALK = 4;
  localparam int INS_STEP_WRITE = 5;
  localparam int INS_STEP_CHECK = 13;
  localparam int DEL_STEP_FINISH = 13;
  localparam int SEQ_IDLE = 0;
  localparam int WALK_BUSY = 0;

  function automatic bit reached(target_t target);
    int ins_seq, del_seq;
    ins_seq = int'(tb_top_tests.h.dut.u_ins.u_seq.state_reg);
    del_seq = int'(tb_top_tests.h.dut.u_del.u_seq.state_reg);
    case (target.unit)
      UNIT_INS:
      return int'(tb_top_tests.h.dut.u_ins.step_reg) == target.value &&
          (ins_seq != SEQ_IDLE || (target.value != STEP_BEGIN && target.value != INS_STEP_FINISH));
      UNIT_INS_SEQ: return ins_seq == target.value;
      UNIT_WALK: begin
        if (target.value == WALK_BUSY) return tb_top_tests.h.dut.u_ins.walk_busy;
        return int'(tb_top_tests.h.dut.u_ins.step_reg) == target.value &&
            tb_top_tests.h.dut.u_ins.walk_depth > 0;
      end
      UNIT_DEL:
      return int'(tb_top_tests.h.dut.u_del.step_reg) == target.value &&
          (del_seq != SEQ_IDLE || (target.value != STEP_BEGIN && target.value != DEL_STEP_FINISH));
      UNIT_DEL_SEQ: return del_seq == target.value;
      UNIT_CMD: return int'(tb_top_tests.h.dut.u_cmd.state_reg) == target.value;
      default: return int'(tb_top_tests.h.dut.u_ecc.state_reg) == target.value;
    endcase
  endfunction

  task automatic add_targets(unit_e unit, int count);
    for (int value = 0; value < count; value++) targets.push_back('{unit, value});
  endtask

  // Commands of every kind on a class of two banks kept near full, with
  // single-bit flips for repair and a fast scrub
  task automatic traffic();
    beat_t data[3];
    data = '{default: '0};
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, 1, 3, 0, data, tb_top_tests.h.next_tag()));
    forever begin
      int draw;
      key_t key;
      @(posedge tb_top_tests.h.clk);
      if (!traffic_on) break;
      if (tb_top_tests.h.cmd_queue.size() > 1) continue;
      draw = $urandom_range(99);
      if (draw < 40 || tb_top_tests.h.model.route_list.size() == 0) begin
        tb_top_tests.h.insert(0, $urandom_range(VRFS - 1), $urandom_range(2, V4_BITS),
                              random_addr(0), $urandom);
      end else if (draw < 45) begin
        tb_top_tests.h.insert($urandom_range(1), $urandom_range(VRFS - 1), 0, '0, $urandom);
      end else if (draw < 50) begin
        tb_top_tests.h.insert(1, $urandom_range(VRFS - 1), $urandom_range(1, V6_BITS),
                              random_addr(1), $urandom);
      end else if (draw < 68) begin
        key = tb_top_tests.h.model.random_route();
        tb_top_tests.h.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
      end else if (draw < 78) begin
        key = tb_top_tests.h.model.random_route();
        tb_top_tests.h.modify(key_family(key), key_vrf(key), key_len(key), key_addr(key),
                              $urandom);
      end else if (draw < 81) begin
        tb_top_tests.h.send(flush_cmd($urandom_range(VRFS - 1), tb_top_tests.h.next_tag()));
      end else if (draw < 86) begin
        tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, $urandom_range(NUM_BANKS - 1),
                                     $urandom_range(SETS - 1), $urandom_range(WAYS - 1), data,
                                     tb_top_tests.h.next_tag()));
      end else if (draw < 89) begin
        cmd_t cmd;
        cmd = route_cmd(OP_DELETE, 0, 0, 4, random_addr(0), 0, tb_top_tests.h.next_tag());
        cmd.beats.push_back('0);
        cmd.beats.push_back('0);
        cmd.malformed = 1;
        close_packet(cmd);
        tb_top_tests.h.send(cmd);
      end else if (draw < 92) begin
        bit [ROW_BITS-1:0] row;
        int bank, set, way;
        bank = $urandom_range(NUM_BANKS - 1);
        set = $urandom_range(SETS - 1);
        way = $urandom_range(WAYS - 1);
        tb_top_tests.h.bd_read_row(bank, set, row);
        if (row[way*SLOT_BITS+SLOT_VALID_BIT]) begin
          row[way*SLOT_BITS+$urandom_range(SLOT_DATA_BITS-2)] ^= 1'b1;
          tb_top_tests.h.bd_write_row(bank, set, row);
        end
      end
    end
  endtask

  task automatic setup(target_t target, output bit seen);
    seen = 0;
    tb_top_tests.h.model.classes[V6_CLASS].enabled = 0;
    tb_top_tests.h.model.set_class(V4_CLASS, 2, V4_BITS, 5, 2);
    tb_top_tests.h.own(0, 2, V4_CLASS);

    // The init sweep is the one state seen only right after reset
    if (target.unit == UNIT_ECC && target.value == 0) begin
      repeat (2) @(negedge tb_top_tests.h.clk);
      seen = reached(target);
      return;
    end
    tb_top_tests.h.wait_init();
    tb_top_tests.h.configure();
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 16);
  endtask

  task automatic hold_reset(int length);
    tb_top_tests.h.rst_n <= 0;
    repeat (length) @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.cmd_queue.delete();
    tb_top_tests.h.search_queue.delete();
    tb_top_tests.h.expected.delete();
    tb_top_tests.h.cpl_partial.beats.delete();
    tb_top_tests.h.model.reset();
    tb_top_tests.h.rst_n <= 1;
  endtask

  task automatic resets();
    int missed;
    add_targets(UNIT_INS, 12);
    targets.push_back('{UNIT_INS, INS_STEP_CHECK});
    add_targets(UNIT_INS_SEQ, 6);
    targets.push_back('{UNIT_WALK, WALK_BUSY});
    targets.push_back('{UNIT_WALK, INS_STEP_WALK});
    targets.push_back('{UNIT_WALK, INS_STEP_WRITE});
    add_targets(UNIT_DEL, 14);
    add_targets(UNIT_DEL_SEQ, 6);
    add_targets(UNIT_CMD, 6);
    add_targets(UNIT_ECC, 6);
    tb_top_tests.h.ecc_mode = 1;
    missed = 0;
    foreach (targets[i]) begin
      bit seen;
      int waited;
      setup(targets[i], seen);
      if (!seen) begin
        tb_top_tests.h.search_rate = 50;
        tb_top_tests.h.cmd_gap_pct = 20;
        tb_top_tests.h.result_ready_pct = 70;
        tb_top_tests.h.cpl_ready_pct = 70;
        traffic_on = 1;
        fork
          traffic();
        join_none
        waited = 0;
        while (!seen && waited < 50_000) begin
          @(negedge tb_top_tests.h.clk);
          seen = reached(targets[i]);
          waited++;
        end
        traffic_on = 0;
      end
      if (!seen) begin
        $display("[%0d] reset target %s %0d not reached", tb_top_tests.h.cycle,
                 targets[i].unit.name(), targets[i].value);
        missed++;
      end
      hold_reset(3);
      tb_top_tests.h.search_rate = 0;
      tb_top_tests.h.cmd_gap_pct = 0;
      tb_top_tests.h.result_ready_pct = 100;
      tb_top_tests.h.cpl_ready_pct = 100;
      repeat (2) @(negedge tb_top_tests.h.clk);
    end
    $display("[%0d] %0d reset targets, %0d not reached", tb_top_tests.h.cycle, targets.size(),
             missed);
    tb_top_tests.h.wait_init();
    tb_top_tests.h.configure();
    tb_top_tests.h.ecc_mode = 0;
  endtask

  initial if ($test$plusargs("top_cover")) begin
    if (V4_BITS != 8) $fatal(1, "TEST FAILED: top_cover runs at the reduced size only");
    void'($value$plusargs("CASE=%s", cover_case));
    void'($value$plusargs("ROUNDS=%d", rounds));
    tb_top_tests.h.max_cycles = 3_000_000;
    tb_top_tests.h.search_vrf_max = VRFS - 1;
    tb_top_tests.h.start();
    case (cover_case)
      "status": begin
        statuses();
        sources();
        registers();
        enable_checks();
      end
      "walk": begin
        fills();
        chains();
      end
      "ecc": begin
        walk_errors();
        default_errors();
      end
      "reset": resets();
      default: $fatal(1, "TEST FAILED: unknown case %s", cover_case);
    endcase
    tb_top_tests.h.finish();
  end
endmodule
