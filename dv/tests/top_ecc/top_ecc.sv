// Memory errors injected through the RAM backdoor
module top_ecc;
  import wtn_tb_pkg::*;

  localparam int REPAIR_BOUND = 4096;

  // Route lengths: leaves, longer IPv4 routes and IPv6 routes
`ifdef WTN_REDUCED
  localparam int LEAF = 6;
  localparam int LONG = 7;
  localparam int V6_LEN = 4;
`else
  localparam int LEAF = 24;
  localparam int LONG = 28;
  localparam int V6_LEN = 48;
`endif

  typedef struct {
    bit is_default;
    bit family;
    int bank;
    int set;
    int way;
    bit [ROW_BITS-1:0] clean_row;
    bit [DEF_BITS-1:0] clean_def;
    bit [ROW_BITS-1:0] faulty_row;
    bit [DEF_BITS-1:0] faulty_def;
    int position;
    int injected;
    int fixed;
    int flag_index;
  } fault_t;

  fault_t faults[$];
  int worst_repair = 0;

  // Bits that repair has corrected, each with the word it wrote back. A
  // second flip of such a bit before the slot takes other contents would be
  // taken for a stuck bit, so single-bit flips leave those bits alone.
  typedef struct {
    int bank;
    int set;
    int way;
    int position;
    bit [SLOT_BITS-1:0] word;
  } mended_t;

  mended_t mended[$];

  function automatic bit mended_bit(int bank, int set, int way, int position,
                                    bit [SLOT_BITS-1:0] now);
    foreach (mended[i])
      if (mended[i].bank == bank && mended[i].set == set && mended[i].way == way &&
          mended[i].position == position && mended[i].word == now)
        return 1;
    return 0;
  endfunction

  // Flip bits of the slot holding one copy of a route
  task automatic flip_route(key_t key, int bits);
    place_t places[$];
    fault_t fault;
    bit [ROW_BITS-1:0] row;
    int first;
    int queued;
    queued = 0;
    tb_top_tests.h.find_route(key, places);
    if (places.size() == 0) begin
      tb_top_tests.h.fail($sformatf("backdoor found no copy of %s", key_str(key)));
      return;
    end
    foreach (faults[i]) if (faults[i].fixed < 0 && !faults[i].is_default) begin
      if (faults[i].bank == places[0].bank && faults[i].set == places[0].set) return;
      if (faults[i].bank == places[0].bank) queued++;
    end
    if (queued >= REPAIR_DEPTH) return;
    fault.is_default = 0;
    fault.bank = places[0].bank;
    fault.set = places[0].set;
    fault.way = places[0].way;
    tb_top_tests.h.bd_read_row(fault.bank, fault.set, row);
    fault.clean_row = row;
    do first = $urandom_range(SLOT_BITS - 1);
    while (bits == 1 && mended_bit(fault.bank, fault.set, fault.way, first,
                                   row[fault.way*SLOT_BITS+:SLOT_BITS]));
    fault.position = bits == 1 ? first : -1;
    row[fault.way*SLOT_BITS+first] ^= 1'b1;
    if (bits > 1) row[fault.way*SLOT_BITS+(first+1+$urandom_range(SLOT_BITS-2))%SLOT_BITS] ^= 1'b1;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_write_row(fault.bank, fault.set, row);
    fault.faulty_row = row;
    fault.injected = tb_top_tests.h.cycle;
    fault.fixed = -1;
    fault.flag_index = tb_top_tests.h.flag_blocks.size();
    tb_top_tests.h.flag_blocks.push_back(places[0].block);
    tb_top_tests.h.flag_fixed.push_back(-1);
    faults.push_back(fault);
    repeat (4) tb_top_tests.h.search_now(key_family(key), key_vrf(key),
                            addr_in(key_addr(places[0].block), key_len(places[0].block),
                                    key_family(key)));
  endtask

  task automatic flip_default(bit family, int vrf, int bits);
    fault_t fault;
    bit [DEF_BITS-1:0] entry;
    int first;
    fault.is_default = 1;
    fault.family = family;
    fault.bank = NUM_BANKS + family;
    fault.set = vrf;
    fault.way = 0;
    tb_top_tests.h.bd_read_def(family, vrf, entry);
    fault.clean_def = entry;
    do first = $urandom_range(DEF_BITS - 1);
    while (bits == 1 && mended_bit(fault.bank, fault.set, 0, first, SLOT_BITS'(entry)));
    fault.position = bits == 1 ? first : -1;
    entry[first] ^= 1'b1;
    if (bits > 1) entry[(first + 1 + $urandom_range(DEF_BITS - 2)) % DEF_BITS] ^= 1'b1;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_write_def(family, vrf, entry);
    fault.faulty_def = entry;
    fault.injected = tb_top_tests.h.cycle;
    fault.fixed = -1;
    fault.flag_index = tb_top_tests.h.flag_blocks.size();
    tb_top_tests.h.flag_blocks.push_back(make_key(family, vrf, 0, '0));
    tb_top_tests.h.flag_fixed.push_back(-1);
    faults.push_back(fault);
    repeat (4) tb_top_tests.h.search_now(family, vrf, random_addr(family));
  endtask

  // Watch every single-bit fault until its row reads back clean
  task automatic wait_repairs();
    bit open;
    do begin
      @(negedge tb_top_tests.h.clk);
      open = 0;
      foreach (faults[i]) begin
        bit clean;
        if (faults[i].fixed >= 0) continue;
        if (faults[i].is_default) begin
          bit [DEF_BITS-1:0] entry;
          tb_top_tests.h.bd_read_def(faults[i].family, faults[i].set, entry);
          clean = entry == faults[i].clean_def;
        end else begin
          bit [ROW_BITS-1:0] row;
          tb_top_tests.h.bd_read_row(faults[i].bank, faults[i].set, row);
          clean = row == faults[i].clean_row;
        end
        if (clean) begin
          if (faults[i].position >= 0)
            mended.push_back('{faults[i].bank, faults[i].set, faults[i].way, faults[i].position,
                               faults[i].is_default ? SLOT_BITS'(faults[i].clean_def) :
                               faults[i].clean_row[faults[i].way*SLOT_BITS+:SLOT_BITS]});
          faults[i].fixed = tb_top_tests.h.cycle;
          tb_top_tests.h.flag_fixed[faults[i].flag_index] = tb_top_tests.h.cycle;
          if (tb_top_tests.h.cycle - faults[i].injected > worst_repair)
            worst_repair = tb_top_tests.h.cycle - faults[i].injected;
        end else if (tb_top_tests.h.cycle - faults[i].injected > REPAIR_BOUND + 64) begin
          tb_top_tests.h.fail($sformatf("bank %0d set %0d not repaired %0d cycles after the flip",
                           faults[i].bank, faults[i].set, tb_top_tests.h.cycle - faults[i].injected));
          faults[i].fixed = tb_top_tests.h.cycle;
        end else open = 1;
      end
    end while (open);
  endtask

  // The flag is needed until the command that rewrites a poisoned slot or
  // entry writes it, which comes before its completion, so the backdoor
  // watches for that write
  task automatic wait_rewrite(int index);
    bit changed;
    int start;
    start = tb_top_tests.h.cycle;
    do begin
      @(negedge tb_top_tests.h.clk);
      if (faults[index].is_default) begin
        bit [DEF_BITS-1:0] entry;
        tb_top_tests.h.bd_read_def(faults[index].family, faults[index].set, entry);
        changed = entry != faults[index].faulty_def;
      end else begin
        bit [ROW_BITS-1:0] row;
        tb_top_tests.h.bd_read_row(faults[index].bank, faults[index].set, row);
        changed = row[faults[index].way*SLOT_BITS+:SLOT_BITS] !=
            faults[index].faulty_row[faults[index].way*SLOT_BITS+:SLOT_BITS];
      end
    end while (!changed && tb_top_tests.h.cycle - start < 20_000);
    if (!changed) tb_top_tests.h.fail("poisoned slot or entry never rewritten");
    tb_top_tests.h.flag_fixed[faults[index].flag_index] = tb_top_tests.h.cycle;
  endtask

  // Allow the flag before the first flip. A search accepted a few cycles
  // before a flip still reads the row after it, so wait out the pipeline.
  task automatic arm(int mode);
    tb_top_tests.h.ecc_mode = mode;
    repeat (RESULT_LATENCY + 4) @(posedge tb_top_tests.h.clk);
  endtask

  // Drain with the background searches paused, because wait_results cannot
  // end while they keep s_search_valid high
  task automatic clear_faults();
    tb_top_tests.h.quiesce();
    faults.delete();
    tb_top_tests.h.flag_blocks.delete();
    tb_top_tests.h.flag_fixed.delete();
  endtask

  // Random committed route of one family and length range that has a copy
  // in the banks, since a route may also sit in the overflow store
  task automatic pick(bit family, int min_len, int max_len, output key_t key);
    place_t places[$];
    for (int tries = 0; tries < 10000; tries++) begin
      key = tb_top_tests.h.model.random_route();
      if (key_family(key) != family || key_len(key) < min_len || key_len(key) > max_len) continue;
      tb_top_tests.h.find_route(key, places);
      if (places.size() > 0) return;
    end
    $fatal(1, "TEST FAILED: no placed route of family %0d, /%0d to /%0d", family, min_len, max_len);
  endtask

  task automatic expect_fault(int bank, int set, int way, int kind);
    logic [31:0] stat, head;
    int tries;
    tries = 0;
    do begin
      repeat (32) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
    end while (stat[4:0] == 0 && ++tries < 400);
    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    if (stat[4:0] != 1 || !head[31] || head[30:29] != kind || head[28:24] != bank ||
        head[23:16] != way || head[15:0] != set)
      tb_top_tests.h.fail($sformatf("FAULT_STAT %08h FAULT_HEAD %08h, expected one entry %s bank %0d set %0d way %0d",
                       stat, head, kind_name(kind), bank, set, way));
  endtask

  // +top_ecc runs the case named by +CASE: flips (the default) or window
  bit active = $test$plusargs("top_ecc");

  function automatic string case_name();
    string name;
    name = "flips";
    void'($value$plusargs("CASE=%s", name));
    return name;
  endfunction

  // Class layout and a table of leaves, longer IPv4 routes and IPv6 routes
  task automatic load_table(int rounds);
    tb_top_tests.h.start();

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
    tb_top_tests.h.configure();
    tb_top_tests.h.insert(0, 0, 0, '0, 100);
    tb_top_tests.h.insert(1, 0, 0, '0, 101);
    for (int i = 0; i < rounds; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(1), LEAF, random_addr(0), $urandom);
      if (i % 4 == 0) tb_top_tests.h.insert(0, $urandom_range(1), LONG, random_addr(0), $urandom);
      if (i % 4 == 1) tb_top_tests.h.insert(1, $urandom_range(1), V6_LEN, random_addr(1), $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
  endtask

  initial if (active && case_name() == "flips") begin
    key_t key;
    int corrected;
    logic [31:0] value;
    tb_top_tests.h.max_cycles = 200_000;
    load_table(400);
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 90;
    tb_top_tests.h.search_v6_pct = 20;
    tb_top_tests.h.search_vrf_max = 1;
    repeat (500) @(posedge tb_top_tests.h.clk);

    // Single-bit flips, one at a time, then several in one bank and across banks
    arm(1);
    for (int i = 0; i < 6; i++) begin
      case (i % 3)
        0: pick(0, LEAF, LEAF, key);
        1: pick(0, LEAF + 1, V4_BITS, key);
        default: pick(1, 1, V6_BITS, key);
      endcase
      flip_route(key, 1);
      wait_repairs();
    end
    for (int i = 0; i < 12; i++) begin
      pick(0, LEAF, LONG, key);
      flip_route(key, 1);
    end
    flip_default(0, 0, 1);
    flip_default(1, 1, 1);
    wait_repairs();
    $display("[%0d] single-bit flips repaired, worst %0d cycles after the flip", tb_top_tests.h.cycle,
             worst_repair);
    tb_top_tests.h.read_counter(CNT_CORRECTED, corrected);
    if (corrected == 0) tb_top_tests.h.fail("COUNTER CORRECTED did not move");
    clear_faults();
    tb_top_tests.h.ecc_mode = 0;
    repeat (200) @(posedge tb_top_tests.h.clk);

    // Double-bit flip in a hot slot, with commands still completing
    begin
      place_t places[$];
      bit [ROW_BITS-1:0] row;
      beat_t data[3];
      pick(0, LEAF, LEAF, key);
      tb_top_tests.h.find_route(key, places);

      // A poisoned slot takes no new entry, so the model's row bounds no longer hold
      arm(2);
      tb_top_tests.h.model.rows_known = 0;
      tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
      data = '{row[places[0].way*SLOT_BITS+:64], 0, 0};
      flip_route(key, 2);
      // The engine reads the poisoned copy as absent, so an insert of the
      // same route may place it again or find no room. The model allows that
      // for a row with an unreadable slot until WRITE_SLOT mends it.
      tb_top_tests.h.model.stuck_level[places[0].bank * SETS + places[0].set] = 2;
      for (int i = 0; i < 50; i++) begin
        tb_top_tests.h.insert(0, 1, LEAF, random_addr(0), $urandom);
        repeat (4) tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), LEAF, 0));
      end
      tb_top_tests.h.wait_cmds();
      expect_fault(places[0].bank, places[0].set, places[0].way, FAULT_UNCORR);
      tb_top_tests.h.write_ok(REG_FAULT_POP, 1);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, value);
      if (value[4:0] != 0) tb_top_tests.h.fail($sformatf("FAULT_STAT %08h after the pop", value));
      tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
      if (row[places[0].way*SLOT_BITS+:SLOT_BITS] ==
          faults[0].clean_row[places[0].way*SLOT_BITS+:SLOT_BITS])
        tb_top_tests.h.fail("poisoned slot was rewritten by repair");
      tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, places[0].bank, places[0].set, places[0].way, data,
                      tb_top_tests.h.next_tag()));
      wait_rewrite(0);
      tb_top_tests.h.wait_cmds();
      tb_top_tests.h.model.stuck_level.delete(places[0].bank * SETS + places[0].set);
      repeat (100) @(posedge tb_top_tests.h.clk);
      clear_faults();
      tb_top_tests.h.ecc_mode = 0;
      repeat (4) tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), LEAF, 0));
      tb_top_tests.h.quiesce();
    end

    // Double-bit flip in a default entry; an uncorrectable default counts as absent
    arm(2);
    flip_default(1, 0, 2);
    repeat (200) @(posedge tb_top_tests.h.clk);
    expect_fault(NUM_BANKS + 1, 0, 0, FAULT_UNCORR);
    tb_top_tests.h.write_ok(REG_FAULT_POP, 1);

    // A write of the IPv4 default of the same VRF leaves the bad IPv6 entry as
    // it was, still flagged and still on the known-poison list
    begin
      bit [DEF_BITS-1:0] entry;
      tb_top_tests.h.modify(0, 0, 0, '0, 103);
      tb_top_tests.h.wait_cmds();
      repeat (4) tb_top_tests.h.search_now(1, 0, random_addr(1));
      repeat (200) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.bd_read_def(1, 0, entry);
      if (entry != faults[0].faulty_def)
        tb_top_tests.h.fail("IPv6 default entry changed by a write of the IPv4 default");
      tb_top_tests.h.read_ok(REG_FAULT_STAT, value);
      if (value[4:0] != 0)
        tb_top_tests.h.fail($sformatf("FAULT_STAT %08h after a write of the other family's default",
                                      value));
    end
    tb_top_tests.h.model.remove(make_key(1, 0, 0, '0));
    tb_top_tests.h.insert(1, 0, 0, '0, 102);
    wait_rewrite(0);
    tb_top_tests.h.wait_cmds();
    repeat (100) @(posedge tb_top_tests.h.clk);
    clear_faults();
    tb_top_tests.h.ecc_mode = 0;
    repeat (2000) @(posedge tb_top_tests.h.clk);

    tb_top_tests.h.read_counter(CNT_UNCORR, value);
    $display("corrected %0d, uncorrectable %0d, worst repair %0d cycles", corrected, value,
             worst_repair);
    if (value == 0) tb_top_tests.h.fail("COUNTER UNCORRECTABLE did not move");
    tb_top_tests.h.finish();
  end

  // Stuck window: one bit of a hot slot flipped, repaired, and flipped again
  // just after the stuck window of the repair's write, which must be taken
  // for a fresh flip

  // A search accepted in cycle t reads its rows in cycle t + 3
  localparam int READ_DELAY = 3;

  // Slack added to the least gap the specification needs (STUCK_WINDOW + 1)
  // between the repair's write and the earliest read of the second flip
  localparam int WINDOW_MARGIN = 2;

  key_t hot_key;
  place_t hot_place;
  int hot_row;
  int hot_class;
  bit hot_feed = 0;
  bit side_commands = 0;

  // The flip being watched: searches accepted from READ_DELAY cycles before
  // flip_plan read the flipped slot until repair writes it back at hot_fixed
  bit hot_watch = 0;
  int flip_plan = 0;
  int hot_fixed = -1;
  int hot_first_read = -1;
  int hot_reads = 0;
  int hot_flagged = 0;
  int flag_due[int];
  bit [ROW_BITS-1:0] hot_clean;

  // One search in four goes to the hot route
  always @(posedge tb_top_tests.h.clk)
    if (hot_feed && tb_top_tests.h.search_queue.size() < 4 && $urandom_range(3) == 0)
      tb_top_tests.h.search_now(0, key_vrf(hot_key), addr_in(key_addr(hot_key), key_len(hot_key), 0));

  function automatic bit reads_hot_row(bit family, int vrf, addr_t addr);
    int rows[$];
    if (!family) addr &= prefix_mask(V4_BITS);
    tb_top_tests.h.model.search_rows(family, vrf, addr, rows);
    foreach (rows[i]) if (rows[i] == hot_row) return 1;
    return 0;
  endfunction

  // Every search that reads the slot before its repair must carry the flag
  always @(posedge tb_top_tests.h.clk) begin
    if (hot_watch && tb_top_tests.h.rst_n) begin
      if (tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready &&
          hot_fixed < 0 && tb_top_tests.h.cycle >= flip_plan - READ_DELAY &&
          reads_hot_row(tb_top_tests.h.s_search_family, int'(tb_top_tests.h.s_search_vrf),
                        tb_top_tests.h.s_search_addr)) begin
        if (hot_first_read < 0) hot_first_read = tb_top_tests.h.cycle + READ_DELAY;
        flag_due[int'(tb_top_tests.h.s_search_tag)] = tb_top_tests.h.cycle;
        hot_reads++;
      end
      if (tb_top_tests.h.m_result_valid && tb_top_tests.h.m_result_ready &&
          flag_due.exists(int'(tb_top_tests.h.m_result_tag))) begin
        int accept;
        accept = flag_due[int'(tb_top_tests.h.m_result_tag)];
        if (tb_top_tests.h.m_result_error) hot_flagged++;
        else if (hot_fixed < 0 || accept + READ_DELAY < hot_fixed - 2)
          tb_top_tests.h.fail($sformatf(
              "search accepted at %0d read bank %0d set %0d before its repair and returned no error flag",
              accept, hot_place.bank, hot_place.set));
        flag_due.delete(int'(tb_top_tests.h.m_result_tag));
      end
    end
  end

  // Commands in the classes that do not own the hot bank, one at a time
  task automatic side_command();
    key_t key;
    int draw;
    draw = $urandom_range(99);
    if (draw < 40) begin
      if (tb_top_tests.h.model.class_of(0, LONG) != hot_class && $urandom_range(1))
        tb_top_tests.h.insert(0, $urandom_range(1), LONG, random_addr(0), $urandom);
      else tb_top_tests.h.insert(1, $urandom_range(1), V6_LEN, random_addr(1), $urandom);
      return;
    end
    for (int tries = 0; tries < 100; tries++) begin
      key = tb_top_tests.h.model.random_route();
      if (key_len(key) == 0 || tb_top_tests.h.model.class_of(key_family(key), key_len(key)) == hot_class)
        continue;
      if (draw < 70) tb_top_tests.h.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
      else tb_top_tests.h.modify(key_family(key), key_vrf(key), key_len(key), key_addr(key), $urandom);
      return;
    end
  endtask

  int side_sent = 0;

  task automatic side_stream();
    side_commands = 1;
    while (side_commands) begin
      tb_top_tests.h.wait_cmds();
      if (side_commands) begin
        side_command();
        side_sent++;
      end
      @(posedge tb_top_tests.h.clk);
    end
  endtask

  // Nothing may have entered the fault queue, and nothing may be listed as stuck
  task automatic expect_no_fault(string phase);
    logic [31:0] stat, head;
    int stuck;
    tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    tb_top_tests.h.read_counter(CNT_STUCK, stuck);
    if (stat != 0 || head != 0 || stuck != 0)
      tb_top_tests.h.fail($sformatf("%s: FAULT_STAT %08h FAULT_HEAD %08h COUNTER STUCK %0d, expected all 0",
                                    phase, stat, head, stuck));
  endtask

  // Flip one bit of the hot slot at a falling edge in cycle plan, then wait
  // for the row to read back as it was. No command writes the hot bank, so
  // only repair can write the row.
  task automatic hot_flip(int plan, int position, output int injected, output int fixed,
                          output int first_read);
    bit [ROW_BITS-1:0] row, faulty;
    flip_plan = plan;
    hot_fixed = -1;
    hot_first_read = -1;
    hot_reads = 0;
    hot_flagged = 0;
    hot_watch = 1;
    @(negedge tb_top_tests.h.clk);
    while (tb_top_tests.h.cycle < plan) @(negedge tb_top_tests.h.clk);
    if (tb_top_tests.h.cycle != plan)
      tb_top_tests.h.fail($sformatf("flip planned for cycle %0d made in cycle %0d", plan,
                                    tb_top_tests.h.cycle));
    tb_top_tests.h.bd_read_row(hot_place.bank, hot_place.set, row);
    hot_clean = row;
    row[hot_place.way*SLOT_BITS+position] ^= 1'b1;
    tb_top_tests.h.bd_write_row(hot_place.bank, hot_place.set, row);
    faulty = row;
    injected = tb_top_tests.h.cycle;
    do begin
      @(negedge tb_top_tests.h.clk);
      tb_top_tests.h.bd_read_row(hot_place.bank, hot_place.set, row);
    end while (row == faulty && tb_top_tests.h.cycle - injected < REPAIR_BOUND + 1000);

    // The write came at the rising edge before this falling edge
    fixed = tb_top_tests.h.cycle - 1;
    hot_fixed = fixed;
    first_read = hot_first_read;
    if (row == faulty)
      tb_top_tests.h.fail($sformatf("bank %0d set %0d way %0d bit %0d still flipped %0d cycles after the flip",
                                    hot_place.bank, hot_place.set, hot_place.way, position,
                                    tb_top_tests.h.cycle - injected));
    else if (row != hot_clean)
      tb_top_tests.h.fail($sformatf("bank %0d set %0d rewritten as %0h, expected %0h", hot_place.bank,
                                    hot_place.set, row, hot_clean));

    // Let the searches that read the flipped row answer
    repeat (RESULT_LATENCY + 8) @(posedge tb_top_tests.h.clk);
    if (first_read < 0) tb_top_tests.h.fail("no search read the flipped slot");
    else if (fixed - first_read > REPAIR_BOUND)
      tb_top_tests.h.fail($sformatf("bank %0d set %0d repaired %0d cycles after the first search read it, bound %0d",
                                    hot_place.bank, hot_place.set, fixed - first_read, REPAIR_BOUND));
    if (hot_flagged == 0) tb_top_tests.h.fail("no search that read the flipped slot carried the flag");
  endtask

  initial if (active && case_name() == "window") begin
    int position, injected[2], fixed[2], first_read[2], flagged[2], reads[2];
    int plan, repairs, corrected, value;
    place_t places[$];
    tb_top_tests.h.max_cycles = 400_000;
    load_table(120);
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 90;
    tb_top_tests.h.search_v6_pct = 20;
    tb_top_tests.h.search_vrf_max = 1;

    // The hot route is a leaf with one copy in the banks
    pick(0, LEAF, LEAF, hot_key);
    tb_top_tests.h.find_route(hot_key, places);
    hot_place = places[0];
    hot_row = hot_place.bank * SETS + hot_place.set;
    hot_class = tb_top_tests.h.model.class_of(0, LEAF);
    position = $urandom_range(SLOT_BITS - 1);
    $display("[%0d] hot route %s in bank %0d set %0d way %0d, bit %0d to flip, stuck window %0d cycles",
             tb_top_tests.h.cycle, key_str(hot_key), hot_place.bank, hot_place.set, hot_place.way,
             position, STUCK_WINDOW);

    expect_no_fault("before the flips");
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs);
    tb_top_tests.h.read_counter(CNT_CORRECTED, corrected);
    hot_feed = 1;
    fork
      side_stream();
    join_none
    repeat (500) @(posedge tb_top_tests.h.clk);

    // First flip and its repair
    arm(1);
    hot_flip(tb_top_tests.h.cycle + 4, position, injected[0], fixed[0], first_read[0]);
    flagged[0] = hot_flagged;
    reads[0] = hot_reads;
    tb_top_tests.h.ecc_mode = 0;
    expect_no_fault("after the first repair");

    // The same bit again, its earliest read just past the window. The flag
    // is allowed again shortly before that read.
    plan = fixed[0] + STUCK_WINDOW + 1 + WINDOW_MARGIN;
    while (tb_top_tests.h.cycle < fixed[0] + STUCK_WINDOW / 2) @(posedge tb_top_tests.h.clk);
    expect_no_fault("inside the window");
    while (tb_top_tests.h.cycle < plan - 2 * (RESULT_LATENCY + 4)) @(posedge tb_top_tests.h.clk);
    arm(1);
    hot_flip(plan, position, injected[1], fixed[1], first_read[1]);
    flagged[1] = hot_flagged;
    reads[1] = hot_reads;
    tb_top_tests.h.ecc_mode = 0;

    // A repeat would have been listed and left flipped; give it a window
    // to show
    repeat (STUCK_WINDOW) @(posedge tb_top_tests.h.clk);
    side_commands = 0;
    tb_top_tests.h.wait_cmds();
    hot_feed = 0;
    hot_watch = 0;
    begin
      bit [ROW_BITS-1:0] row;
      tb_top_tests.h.bd_read_row(hot_place.bank, hot_place.set, row);
      if (row != hot_clean)
        tb_top_tests.h.fail($sformatf("bank %0d set %0d changed after its second repair: %0h, expected %0h",
                                      hot_place.bank, hot_place.set, row, hot_clean));
    end
    expect_no_fault("after the second repair");
    tb_top_tests.h.read_counter(CNT_REPAIRS, value);
    repairs = value - repairs;
    tb_top_tests.h.read_counter(CNT_CORRECTED, value);
    corrected = value - corrected;

    for (int i = 0; i < 2; i++)
      $display("flip %0d at cycle %0d: first read at %0d, repaired at %0d, %0d cycles after the first read; %0d searches read it, %0d flagged",
               i + 1, injected[i], first_read[i], fixed[i], fixed[i] - first_read[i], reads[i],
               flagged[i]);
    $display("second flip %0d cycles after the first repair's write, its first read %0d cycles after it (window %0d)",
             injected[1] - fixed[0], first_read[1] - fixed[0], STUCK_WINDOW);
    $display("COUNTER REPAIRS +%0d, CORRECTED +%0d, %0d side commands", repairs, corrected, side_sent);
    if (repairs < 2) tb_top_tests.h.fail($sformatf("COUNTER REPAIRS moved by %0d for two repaired flips", repairs));
    if (corrected < 2)
      tb_top_tests.h.fail($sformatf("COUNTER CORRECTED moved by %0d for two flips read by searches", corrected));
    if (side_sent == 0) tb_top_tests.h.fail("no command ran beside the flips");
    tb_top_tests.h.finish();
  end
endmodule
