// Hard memory faults: searches while disabled, stuck-at bits under flush and churn
module top_hard;
  import wtn_tb_pkg::*;

  // Command bounds, from the beat with tlast to the completion
`ifdef WTN_REDUCED
  localparam int INSERT_SINGLE = 1342;
  localparam int INSERT_PER_COPY = 1326;
  localparam int INSERT_PER_CHECK = 495;
  localparam int UPDATE_PER_COPY = 760;
`else
  localparam int INSERT_SINGLE = 10174;
  localparam int INSERT_PER_COPY = 10158;
  localparam int INSERT_PER_CHECK = 4911;
  localparam int UPDATE_PER_COPY = 4728;
`endif
  localparam int INSERT_FIXED = 32;
  localparam int UPDATE_FIXED = 48;

  // Copies read in one transaction of an INSERT's check phase
  localparam int CHECK_GROUP = 8;

  // Init sweep, then the clearing sweep of the first enable
  localparam int SWEEPS = (SETS > VRFS ? SETS : VRFS) + SETS;

  // Allowance for the testbench's own steps between commands: register
  // accesses, backdoor checks and the searches of every route
  localparam int STEP_CYCLES = 20_000;

  // Class layout and route lengths. The full size has a two-bank IPv4 class
  // whose hot rows are shared by a cluster of routes, so inserts there walk.
`ifdef WTN_REDUCED
  localparam int V4_MIN = 3;
  localparam int V4_MAX = 8;
  localparam int V4_P = 5;
  localparam int HOT_CLASS = 0;
  localparam int HOT_ROUTES = 0;
  localparam int ROUTES = 20;
  localparam int V6_PCT = 10;
  localparam int STUCK_ROWS = 4;
`else
  localparam int V4_MIN = 16;
  localparam int V4_MAX = 32;
  localparam int V4_P = 24;
  localparam int HOT_CLASS = 1;
  localparam int HOT_ROUTES = 30;
  localparam int ROUTES = 600;
  localparam int V6_PCT = 30;
  localparam int STUCK_ROWS = 12;
`endif
  localparam int VRF_MAX = VRFS > 4 ? 3 : VRFS - 1;
  localparam int FLUSH_VRF = 1;

  // Ways of stuck slot: one or two bits, stuck at the value the slot holds
  // (no error until a write changes it) or at the other value (an error at once)
  localparam int SINGLE_SAME = 0;
  localparam int SINGLE_FLIP = 1;
  localparam int DOUBLE_SAME = 2;
  localparam int DOUBLE_FLIP = 3;

  // A slot stuck in every bit takes no write at all
  localparam int WHOLE = 4;

  bit active = $test$plusargs("top_hard");
  string hard_case = "churn";

  initial void'($value$plusargs("CASE=%s", hard_case));

  // Command timing, from the last beat accepted to the first completion beat

  typedef struct {
    int op;
    int len;
    int copies;
    int accept;
  } timed_t;

  timed_t timed[$];
  bit cpl_open = 0;
  bit check_cmd_bound = 0;
  bit watch_progress = 0;
  int flush_bound = 0;
  int cmd_count[8];
  int cmd_worst[8];
  int cmd_worst_copies[8];

  function automatic int cmd_bound(int op, int copies);
    int n;
    n = copies > 0 ? copies : 1;
    if (op == OP_INSERT && n == 1) return INSERT_SINGLE;
    if (op == OP_INSERT)
      return INSERT_PER_COPY * n + INSERT_PER_CHECK * ((n + CHECK_GROUP - 1) / CHECK_GROUP) +
          INSERT_FIXED;
    if (op == OP_DELETE || op == OP_MODIFY) return UPDATE_PER_COPY * n + UPDATE_FIXED;
    if (op == OP_FLUSH_VRF) return flush_bound;
    return 0;
  endfunction

  // Cycle watchdog. The open commands complete one after another, each
  // within its bound of the one before, so every last beat and completion
  // moves the harness's watchdog to the sum of their bounds plus one step
  // of the testbench. A run that stops making progress then fails within
  // that time, whatever the run's length.
  function automatic void watch_open_commands();
    int total;
    total = STEP_CYCLES;
    foreach (timed[i]) total += cmd_bound(timed[i].op, timed[i].copies);
    tb_top_tests.h.max_cycles = tb_top_tests.h.cycle + total;
    if (tb_top_tests.h.command_limit < total) tb_top_tests.h.command_limit = total;
  endfunction

  always @(posedge tb_top_tests.h.clk) begin
    if (active && tb_top_tests.h.rst_n) begin
      if (tb_top_tests.h.s_cmd_tvalid && tb_top_tests.h.s_cmd_tready && tb_top_tests.h.s_cmd_tlast) begin
        command_seen();
        if (watch_progress) watch_open_commands();
      end
      if (tb_top_tests.h.m_cpl_tvalid && tb_top_tests.h.m_cpl_tready) begin
        if (!cpl_open) begin
          completion_seen();
          if (watch_progress) watch_open_commands();
        end
        cpl_open = !tb_top_tests.h.m_cpl_tlast;
      end
      if (watch_progress && timed.size() > 0 && timed[0].op == OP_FLUSH_VRF &&
          tb_top_tests.h.cycle > timed[0].accept &&
          (tb_top_tests.h.cycle - timed[0].accept) % 100_000 == 0)
        progress($sformatf("FLUSH_VRF open for %0d cycles, bound %0d",
                           tb_top_tests.h.cycle - timed[0].accept, flush_bound));
      if (check_cmd_bound && timed.size() > 0 && cmd_bound(timed[0].op, timed[0].copies) > 0 &&
          tb_top_tests.h.cycle - timed[0].accept == cmd_bound(timed[0].op, timed[0].copies) + 1)
        tb_top_tests.h.fail($sformatf(
            "command op %0d /%0d (%0d copies) not completed %0d cycles after its last beat",
            timed[0].op, timed[0].len, timed[0].copies,
            cmd_bound(timed[0].op, timed[0].copies)));
    end
  end

  // Progress of a long run, written out at once so that a run stopped by a
  // wall-clock limit still leaves it in the log
  function automatic void progress(string text);
    $display("[%0d] %s", tb_top_tests.h.cycle, text);
    $fflush();
  endfunction

  function automatic void command_seen();
    timed_t entry;
    entry.op = tb_top_tests.h.cmd_current.op;
    entry.len = tb_top_tests.h.cmd_current.len;
    entry.copies = tb_top_tests.h.model.command_is_route(entry.op) ?
        tb_top_tests.h.model.copies(tb_top_tests.h.cmd_current.family, entry.len) : 0;
    entry.accept = tb_top_tests.h.cycle;
    timed.push_back(entry);
  endfunction

  function automatic void completion_seen();
    timed_t entry;
    int taken, op;
    if (timed.size() == 0) return;
    entry = timed.pop_front();
    op = entry.op & 7;
    taken = tb_top_tests.h.cycle - entry.accept;
    cmd_count[op]++;
    if (taken > cmd_worst[op]) begin
      cmd_worst[op] = taken;
      cmd_worst_copies[op] = entry.copies;
    end
  endfunction

  task automatic print_commands();
    string names[8];
    names = '{"", "INSERT", "DELETE", "MODIFY", "READ_SLOT", "WRITE_SLOT", "FLUSH_VRF", ""};
    for (int op = OP_INSERT; op <= OP_FLUSH_VRF; op++)
      if (cmd_count[op] > 0)
        $display("%s: %0d commands, longest %0d cycles from last beat to completion (%0d copies)",
                 names[op], cmd_count[op], cmd_worst[op], cmd_worst_copies[op]);
  endtask

  // Wait for the commands sent so far, failing at once on a command that
  // outlives its bound by far, so that a livelock ends the run
  task automatic wait_bounded(int limit);
    int start;
    start = tb_top_tests.h.cycle;
    while (tb_top_tests.h.cmd_queue.size() > 0 || tb_top_tests.h.cmd_busy ||
           tb_top_tests.h.model.pending.size() > 0 || tb_top_tests.h.cpl_partial.beats.size() > 0)
    begin
      @(posedge tb_top_tests.h.clk);
      if (tb_top_tests.h.cycle - start > limit) begin
        $display("TEST FAILED: %0d commands still open %0d cycles on, the oldest sent at %0d",
                 tb_top_tests.h.model.pending.size(), limit,
                 tb_top_tests.h.model.pending.size() > 0 ?
                 tb_top_tests.h.model.pending[0].sent_cycle : -1);
        print_commands();
        $fatal(1);
      end
    end
  endtask

  // Layout

  task automatic layout();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, V4_MIN, V4_MAX, V4_P, 2);
    tb_top_tests.h.own(0, 2, 0);
`else
    tb_top_tests.h.model.set_class(0, V4_MIN, 24, V4_P, 2);
    tb_top_tests.h.model.set_class(1, 25, V4_MAX, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 4);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
    tb_top_tests.h.own(7, 4, 5);
    tb_top_tests.h.model.crowded[HOT_CLASS] = 1;
`endif
    tb_top_tests.h.configure();
  endtask

  // Route lengths with at most four copies
  localparam int MAX_COPIES = 4;

  function automatic int random_len(bit family);
`ifdef WTN_REDUCED
    return family ? $urandom_range(1, V6_BITS) : $urandom_range(V4_MIN, V4_MAX);
`else
    if (!family) return $urandom_range(22, V4_MAX);
    return $urandom_range(99) < 50 ? $urandom_range(30, 64) : $urandom_range(65, 128);
`endif
  endfunction

  // Hot cluster: IPv4 routes whose two candidate rows both fall among four
  // sets of the two-bank class
  int hot_base = 0;

  function automatic key_t hot_route(int vrf);
    int c, first_bank, second_bank, p;
    addr_t prefix;
    bit [SET_BITS-1:0] s0, s1, target;
    c = HOT_CLASS;
    first_bank = tb_top_tests.h.model.class_banks[c][0];
    second_bank = tb_top_tests.h.model.class_banks[c][1];
    p = tb_top_tests.h.model.classes[c].p;
    for (int tries = 0; tries < 200000; tries++) begin
      prefix = random_addr(0) & prefix_mask(p);
      s0 = tb_top_tests.h.model.copy_set(c, vrf, prefix, first_bank);
      s1 = tb_top_tests.h.model.copy_set(c, vrf, prefix, second_bank);
      if (((s0 ^ s1) >> 2) != 0) continue;
      target = SET_BITS'(hot_base) ^ SET_BITS'($urandom_range(3));
      prefix ^= addr_t'(s0 ^ target) << (ADDR_BITS - p);
      prefix |= random_addr(0) & ~prefix_mask(p);
      return make_key(0, vrf, $urandom_range(p, V4_MAX), prefix);
    end
    $fatal(1, "TEST FAILED: no hot prefix found");
    return '0;
  endfunction

  // Load the table with no search load: defaults in every VRF, the flushed
  // VRF's with next hop 0 so that a flush changes only their valid bit and
  // check bits
  task automatic load_table(int routes);
    for (int vrf = 0; vrf <= VRF_MAX; vrf++) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, vrf == FLUSH_VRF ? 0 : 1000 + vrf);
      tb_top_tests.h.insert(1, vrf, 0, '0, vrf == FLUSH_VRF ? 0 : 2000 + vrf);
    end
    for (int i = 0; i < 4 * routes && tb_top_tests.h.model.routes.num() < routes; i++) begin
      bit family;
      family = $urandom_range(99) < V6_PCT;
      tb_top_tests.h.insert(family, $urandom_range(VRF_MAX), random_len(family), random_addr(family),
                            $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    if (HOT_ROUTES > 0) begin
      hot_base = $urandom_range(SETS - 1);
      for (int i = 0; i < HOT_ROUTES; i++) begin
        key_t key;
        key = hot_route($urandom_range(VRF_MAX));
        tb_top_tests.h.insert(0, key_vrf(key), key_len(key), key_addr(key), $urandom);
        if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
      end
    end
    tb_top_tests.h.wait_cmds();
    $display("[%0d] loaded %0d routes", tb_top_tests.h.cycle, tb_top_tests.h.model.routes.num());
  endtask

  // Stuck slots

  typedef struct {
    int id;
    int bank;
    int set;
    int way;
    int kind;
    key_t block;
  } stuck_t;

  stuck_t stuck[$];

  // Stick one or two bits of a slot. Bit 63 is the valid bit, so a slot
  // stuck there keeps reading valid after it is emptied.
  task automatic stick_slot(int bank, int set, int way, int kind, key_t block);
    bit [ROW_BITS-1:0] row;
    bit [SLOT_BITS-1:0] word;
    int first, second, id;
    bit flip;
    id = bank * SETS + set;
    flip = kind == SINGLE_FLIP || kind == DOUBLE_FLIP;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_read_row(bank, set, row);
    word = row[way*SLOT_BITS+:SLOT_BITS];
    if (kind == WHOLE) for (int i = 0; i < SLOT_BITS; i++) tb_top_tests.h.stick(id, way, i, word[i]);
    first = flip ? $urandom_range(SLOT_BITS - 1) : SLOT_VALID_BIT;
    tb_top_tests.h.stick(id, way, first, word[first] ^ flip);
    if (kind == DOUBLE_SAME || kind == DOUBLE_FLIP) begin
      do second = $urandom_range(SLOT_BITS - 1); while (second == first);
      tb_top_tests.h.stick(id, way, second, word[second] ^ flip);
    end
    stuck.push_back('{id, bank, set, way, kind, block});
    if (kind >= DOUBLE_SAME) tb_top_tests.h.model.rows_known = 0;
  endtask

  // Stick bits of a default entry; the layout of its code word is not
  // specified, so the positions are drawn from all of it
  task automatic stick_default(bit family, int vrf, int kind, int first = -1, int second = -1);
    bit [DEF_BITS-1:0] entry;
    int id;
    bit flip;
    id = tb_top_tests.h.model.default_row(family, vrf);
    flip = kind == SINGLE_FLIP || kind == DOUBLE_FLIP;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_read_def(family, vrf, entry);
    if (first < 0) first = $urandom_range(DEF_BITS - 1);
    tb_top_tests.h.stick(id, 0, first, entry[first] ^ flip);
    if (kind == DOUBLE_SAME || kind == DOUBLE_FLIP) begin
      while (second < 0 || second == first) second = $urandom_range(DEF_BITS - 1);
      tb_top_tests.h.stick(id, 0, second, entry[second] ^ flip);
    end
    stuck.push_back('{id, NUM_BANKS + family, vrf, 0, kind, make_key(family, vrf, 0, '0)});
    if (kind >= DOUBLE_SAME) tb_top_tests.h.model.rows_known = 0;
  endtask

  // Stick a slot holding one copy of a committed route of the VRF range
  // Stick a slot holding one copy of a committed route of the VRF range, in
  // a row with no stuck slot yet, inserting more routes while none is found
  task automatic stick_route(int vrf_lo, int vrf_hi, int kind);
    place_t places[$];
    for (int round = 0; round < 40; round++) begin
      foreach (tb_top_tests.h.model.route_list[n]) begin
        key_t key;
        bit taken;
        key = tb_top_tests.h.model.route_list[n];
        if (key_len(key) == 0 || key_vrf(key) < vrf_lo || key_vrf(key) > vrf_hi) continue;
        tb_top_tests.h.find_route(key, places);
        if (places.size() == 0) continue;
        taken = 0;
        foreach (stuck[i]) if (stuck[i].id == places[0].bank * SETS + places[0].set) taken = 1;
        if (taken) continue;
        stick_slot(places[0].bank, places[0].set, places[0].way, kind, places[0].block);
        return;
      end
      tb_top_tests.h.insert(0, $urandom_range(vrf_lo, vrf_hi), random_len(0), random_addr(0), $urandom);
      tb_top_tests.h.wait_cmds();
    end
    $fatal(1, "TEST FAILED: no free placed route in VRFs %0d to %0d to stick", vrf_lo, vrf_hi);
  endtask

  // Empty default entries as the init sweep wrote them
  bit [DEF_BITS-1:0] empty_def[2];

  // Stick default entry bits that differ from the empty entry, so that a
  // write of the empty entry disagrees with them
  task automatic stick_default_diff(bit family, int vrf, int kind);
    bit [DEF_BITS-1:0] entry, diff;
    int positions[$];
    tb_top_tests.h.bd_read_def(family, vrf, entry);
    diff = entry ^ empty_def[family];
    for (int i = 0; i < DEF_BITS; i++) if (diff[i]) positions.push_back(i);
    positions.shuffle();
    if (positions.size() < 2) $fatal(1, "TEST FAILED: default entry %018h too close to the empty one", entry);
    stick_default(family, vrf, kind, positions[0], positions[1]);
  endtask

  // Searches of every stuck slot's block, so each is read at once
  task automatic search_stuck();
    foreach (stuck[i])
      repeat (2)
        tb_top_tests.h.search_now(key_family(stuck[i].block), key_vrf(stuck[i].block),
                                  addr_in(key_addr(stuck[i].block), key_len(stuck[i].block),
                                          key_family(stuck[i].block)));
  endtask

  function automatic int bad_slots(int level);
    int count;
    count = 0;
    foreach (stuck[i])
      if (tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2] >= level) count++;
    return count;
  endfunction

  // Fault queue, drained into lists of {bank, way, set} words

  int faults_seen[$];
  int faults_ever[$];
  fault_entry_t entries_seen[$];
  int stuck_entries = 0;

  // Every word a flush wrote to a stuck slot, for the FLUSH kind
  int flushed_words[$];

  function automatic int fault_word(int bank, int set, int way);
    return (bank << 24) | (way << 16) | set;
  endfunction

  // The kind must fit what the named stuck slot went through: STUCK after a
  // correctable error, UNCORR after an uncorrectable one, FLUSH only for a
  // bank slot that a flush wrote
  function automatic void check_kind(fault_entry_t entry);
    int word;
    bit fits;
    word = fault_word(entry.bank, entry.set, entry.way);
    foreach (stuck[i]) begin
      if (fault_word(stuck[i].bank, stuck[i].set, stuck[i].way) != word) continue;
      case (entry.kind)
        FAULT_STUCK: fits = tb_top_tests.h.stuck_seen[stuck[i].id][2*stuck[i].way];
        FAULT_UNCORR: fits = tb_top_tests.h.stuck_seen[stuck[i].id][2*stuck[i].way+1];
        FAULT_FLUSH: begin
          fits = 0;
          foreach (flushed_words[k]) if (flushed_words[k] == word) fits = 1;
        end
        default: fits = 0;
      endcase
      if (!fits)
        tb_top_tests.h.fail($sformatf("fault queue entry %s does not fit its stuck slot (errors seen %b)",
                                      fault_str(entry), tb_top_tests.h.stuck_seen[stuck[i].id]));
    end
  endfunction

  task automatic drain_faults();
    fault_entry_t entries[$];
    tb_top_tests.h.drain_fault_queue(entries);
    foreach (entries[i]) begin
      faults_seen.push_back(fault_word(entries[i].bank, entries[i].set, entries[i].way));
      faults_ever.push_back(fault_word(entries[i].bank, entries[i].set, entries[i].way));
      entries_seen.push_back(entries[i]);
      if (entries[i].kind == FAULT_STUCK) stuck_entries++;
      check_kind(entries[i]);
    end
  endtask

  // Test 1: searches while disabled over faulty default entries and rows

  typedef struct {
    bit is_default;
    bit family;
    int bank;
    int set;
    int way;
    int vrf;
    key_t block;
    bit [ROW_BITS-1:0] faulty_row;
    bit [DEF_BITS-1:0] faulty_def;
    int bits;
  } flip_t;

  flip_t flips[$];

  task automatic flip_default(bit family, int vrf, int bits);
    flip_t flip;
    bit [DEF_BITS-1:0] entry;
    int first;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_read_def(family, vrf, entry);
    first = $urandom_range(DEF_BITS - 1);
    entry[first] ^= 1'b1;
    if (bits > 1) entry[(first + 1 + $urandom_range(DEF_BITS - 2)) % DEF_BITS] ^= 1'b1;
    tb_top_tests.h.bd_write_def(family, vrf, entry);
    flip.is_default = 1;
    flip.family = family;
    flip.bank = NUM_BANKS + family;
    flip.set = vrf;
    flip.way = 0;
    flip.vrf = vrf;
    flip.block = make_key(family, vrf, 0, '0);
    flip.faulty_def = entry;
    flip.bits = bits;
    flips.push_back(flip);
  endtask

  // A committed route of the family and VRF with a copy in the banks,
  // inserting more while none is found, since a route may also sit in the
  // overflow store
  task automatic placed_route(bit family, int vrf, output place_t places[$]);
    places.delete();
    for (int round = 0; round < 40 && places.size() == 0; round++) begin
      foreach (tb_top_tests.h.model.route_list[i]) begin
        key_t key;
        key = tb_top_tests.h.model.route_list[i];
        if (key_len(key) == 0 || key_family(key) != family || key_vrf(key) != vrf) continue;
        tb_top_tests.h.find_route(key, places);
        if (places.size() > 0) return;
      end
      tb_top_tests.h.insert(family, vrf, random_len(family), random_addr(family), $urandom);
      tb_top_tests.h.wait_cmds();
    end
    $fatal(1, "TEST FAILED: no placed route of family %0d in VRF %0d", family, vrf);
  endtask

  task automatic flip_route(bit family, int vrf, int bits);
    place_t places[$];
    flip_t flip;
    bit [ROW_BITS-1:0] row;
    int first;
    placed_route(family, vrf, places);
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
    first = $urandom_range(SLOT_BITS - 1);
    row[places[0].way*SLOT_BITS+first] ^= 1'b1;
    if (bits > 1) row[places[0].way*SLOT_BITS+(first+1+$urandom_range(SLOT_BITS-2))%SLOT_BITS] ^= 1'b1;
    tb_top_tests.h.bd_write_row(places[0].bank, places[0].set, row);
    flip.is_default = 0;
    flip.family = family;
    flip.bank = places[0].bank;
    flip.set = places[0].set;
    flip.way = places[0].way;
    flip.vrf = vrf;
    flip.block = places[0].block;
    flip.faulty_row = row;
    flip.bits = bits;
    flips.push_back(flip);
  endtask

  // A flipped word that changed was read and reported by someone
  task automatic check_flips_kept(string phase);
    foreach (flips[i]) begin
      if (flips[i].is_default) begin
        bit [DEF_BITS-1:0] entry;
        tb_top_tests.h.bd_read_def(flips[i].family, flips[i].vrf, entry);
        if (entry != flips[i].faulty_def)
          tb_top_tests.h.fail($sformatf("%s: IPv%0d default entry of VRF %0d rewritten while disabled",
                                        phase, flips[i].family ? 6 : 4, flips[i].vrf));
      end else begin
        bit [ROW_BITS-1:0] row;
        tb_top_tests.h.bd_read_row(flips[i].bank, flips[i].set, row);
        if (row != flips[i].faulty_row)
          tb_top_tests.h.fail($sformatf("%s: bank %0d set %0d rewritten while disabled", phase,
                                        flips[i].bank, flips[i].set));
      end
    end
  endtask

  // Saturating searches of one VRF and family while disabled, half of them
  // inside committed routes
  task automatic disabled_searches(bit family, int vrf, int count);
    int errors_before;
    errors_before = tb_top_tests.h.errors_seen;
    for (int i = 0; i < count; i++) begin
      addr_t addr;
      addr = random_addr(family);
      for (int tries = 0; i % 2 == 0 && tries < 200; tries++) begin
        key_t key;
        key = tb_top_tests.h.model.random_route();
        if (key_family(key) == family && key_vrf(key) == vrf) begin
          addr = addr_in(key_addr(key), key_len(key), family);
          break;
        end
      end
      tb_top_tests.h.search_now(family, vrf, addr);
    end
    tb_top_tests.h.wait_results();
    $display("[%0d] %0d IPv%0d searches in VRF %0d while disabled, %0d flagged", tb_top_tests.h.cycle,
             count, family ? 6 : 4, vrf, tb_top_tests.h.errors_seen - errors_before);
  endtask

  // Searches of every faulty entry, in rounds far enough apart for repair
  // to finish between them. The rounds also stay within the stuck window, so
  // the stuck entry is read again before its repair is forgotten, as in a hot
  // row.
  localparam int ROUND_GAP = (STUCK_WINDOW / 2 < 1000) ? STUCK_WINDOW / 2 : 1000;

  task automatic search_faults(int rounds);
    for (int round = 0; round < rounds; round++) begin
      foreach (flips[k])
        tb_top_tests.h.search_now(key_family(flips[k].block), flips[k].vrf,
                                  addr_in(key_addr(flips[k].block), key_len(flips[k].block),
                                          key_family(flips[k].block)));
      search_stuck();
      tb_top_tests.h.wait_results();
      repeat (ROUND_GAP) @(posedge tb_top_tests.h.clk);
    end
  endtask

  // Once enabled, with no command and no scrub, every write of a faulty
  // entry is repair's. The stuck IPv4 default of VRF 0 costs one repair and
  // one STUCK entry, the uncorrectable ones an UNCORR entry each, and the
  // single flips a repair and no entry. Later reads change nothing.
  task automatic check_enabled_faults(int stuck_before, int repairs_before, int writes_before);
    fault_entry_t expected[$];
    fault_entry_t entries[$];
    int id, value, repairs, writes;
    id = tb_top_tests.h.model.default_row(0, 0);
    search_faults(6);
    expected.push_back('{FAULT_STUCK, NUM_BANKS, 0, 0});
    expected.push_back('{FAULT_UNCORR, NUM_BANKS + 1, 0, 0});
    foreach (flips[k])
      if (flips[k].bits > 1) expected.push_back('{FAULT_UNCORR, flips[k].bank, flips[k].way,
                                                  flips[k].set});
    tb_top_tests.h.drain_fault_queue(entries);
    foreach (entries[i]) begin
      bit found;
      found = 0;
      foreach (expected[k])
        if (entries[i] == expected[k]) begin
          expected.delete(k);
          found = 1;
          break;
        end
      if (!found) tb_top_tests.h.fail($sformatf("enabled: unexpected fault queue entry %s",
                                                fault_str(entries[i])));
    end
    foreach (expected[k])
      tb_top_tests.h.fail($sformatf("enabled: no fault queue entry %s", fault_str(expected[k])));
    tb_top_tests.h.read_counter(CNT_STUCK, value);
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs);
    writes = tb_top_tests.h.stuck_writes[id] - writes_before;
    $display("[%0d] enabled: %0d fault queue entries, COUNTER STUCK %0d, REPAIRS %0d, %0d writes of the stuck IPv4 default",
             tb_top_tests.h.cycle, entries.size(), value - stuck_before, repairs - repairs_before,
             writes);
    if (value - stuck_before != 1)
      tb_top_tests.h.fail($sformatf("enabled: COUNTER STUCK moved by %0d, expected 1",
                                    value - stuck_before));
    if (writes != 1)
      tb_top_tests.h.fail($sformatf("enabled: stuck IPv4 default of VRF 0 written %0d times, expected one repair",
                                    writes));

    // At most one repair for each faulty row or entry
    if (repairs - repairs_before > flips.size() + stuck.size())
      tb_top_tests.h.fail($sformatf("enabled: %0d repairs for %0d faulty rows and entries",
                                    repairs - repairs_before, flips.size() + stuck.size()));

    // The stuck entry stays listed, so more reads cost nothing
    repairs_before = repairs;
    stuck_before = value;
    writes_before = tb_top_tests.h.stuck_writes[id];
    search_faults(6);
    entries.delete();
    tb_top_tests.h.drain_fault_queue(entries);
    foreach (entries[i])
      tb_top_tests.h.fail($sformatf("enabled, listed: fault queue entry %s", fault_str(entries[i])));
    tb_top_tests.h.read_counter(CNT_STUCK, value);
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs);
    writes = tb_top_tests.h.stuck_writes[id] - writes_before;
    $display("[%0d] enabled, listed: COUNTER STUCK +%0d, REPAIRS +%0d, %0d writes of the stuck IPv4 default",
             tb_top_tests.h.cycle, value - stuck_before, repairs - repairs_before, writes);
    if (value != stuck_before || repairs != repairs_before || writes != 0)
      tb_top_tests.h.fail("enabled, listed: the stuck entry was repaired or listed again");
  endtask

  initial if (active && hard_case == "disabled") begin
    logic [31:0] value;
    int flagged, stuck_before, repairs_before, writes_before;
    place_t places[$];
    tb_top_tests.h.max_cycles = 400_000;
    tb_top_tests.h.start();
    layout();
    load_table(ROUTES / 2);
    placed_route(0, FLUSH_VRF, places);
    placed_route(0, 0, places);

    // The scrubber would find and repair the faults, so it is stopped
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    tb_top_tests.h.disable_engine();
    tb_top_tests.h.quiesce();

    // Single-bit and double-bit errors in both default entries of one VRF,
    // stuck bits in both of another's, and errors in rows of their routes
    flip_default(0, FLUSH_VRF, 1);
    flip_default(1, FLUSH_VRF, 2);
    stick_default(0, 0, SINGLE_FLIP);
    stick_default(1, 0, DOUBLE_FLIP);
    flip_route(0, FLUSH_VRF, 1);
    flip_route(0, 0, 2);
    repeat (4) @(posedge tb_top_tests.h.clk);

    // The model answers a miss with no flag while disabled
    disabled_searches(0, FLUSH_VRF, 200);
    disabled_searches(1, FLUSH_VRF, 200);
    disabled_searches(0, 0, 200);
    disabled_searches(1, 0, 200);
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 50;
    tb_top_tests.h.search_v6_pct = 50;
    tb_top_tests.h.search_vrf_max = VRF_MAX;
    repeat (2000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    repeat (100) @(posedge tb_top_tests.h.clk);

    // Nothing read them, so nothing was repaired or entered in the fault queue
    check_flips_kept("disabled");
    tb_top_tests.h.read_ok(REG_FAULT_STAT, value);
    $display("[%0d] FAULT_STAT %08h after the searches while disabled", tb_top_tests.h.cycle, value);
    if (value[4:0] != 0)
      tb_top_tests.h.fail($sformatf("FAULT_STAT %08h: a search while disabled reported a fault", value));

    // Enabled again, searches of the same entries see the faults. The stuck
    // entries must raise the flag on every read; the flipped ones are
    // repaired after their first read, so only some searches see them.
    tb_top_tests.h.read_counter(CNT_STUCK, stuck_before);
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs_before);
    writes_before = tb_top_tests.h.stuck_writes[tb_top_tests.h.model.default_row(0, 0)];
    if (stuck_before != 0 || repairs_before != 0)
      tb_top_tests.h.fail($sformatf("COUNTER STUCK %0d REPAIRS %0d before any search read a fault",
                                    stuck_before, repairs_before));
    tb_top_tests.h.ecc_mode = 2;
    tb_top_tests.h.enable(0);
    flagged = tb_top_tests.h.errors_seen;
    for (int i = 0; i < 8; i++) begin
      foreach (flips[k])
        tb_top_tests.h.search_now(key_family(flips[k].block), flips[k].vrf,
                                  addr_in(key_addr(flips[k].block), key_len(flips[k].block),
                                          key_family(flips[k].block)));
      search_stuck();
    end
    tb_top_tests.h.wait_results();
    flagged = tb_top_tests.h.errors_seen - flagged;
    $display("[%0d] enabled: %0d of %0d searches of the faulty entries flagged", tb_top_tests.h.cycle,
             flagged, 8 * (flips.size() + 2 * stuck.size()));
    if (flagged == 0) tb_top_tests.h.fail("no search flagged the injected faults once enabled");
    check_enabled_faults(stuck_before, repairs_before, writes_before);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.unstick_all();
    tb_top_tests.h.finish();
  end

  // Test 2: FLUSH_VRF with stuck bits in the rows and default entries it writes

  // A way that is the first way of an entry of the VRF
  function automatic bit entry_of(bit [SLOT_BITS-1:0] word, int vrf);
    return word[SLOT_VALID_BIT] && word[SLOT_TYPE_MSB:SLOT_TYPE_LSB] inside {TYPE_V4, TYPE_V6S_0,
        TYPE_V6L_0} && word[SLOT_PAYLOAD_BITS-1-:VRF_BITS] == VRF_BITS'(vrf);
  endfunction

  // Bank rows written by WRITE_SLOT
  int slot_rows[int];

  // Bank rows that may hold the VRF: one for each bank copy of its committed
  // routes, and every row with stuck bits or written by WRITE_SLOT, since
  // those may keep an entry that no committed route accounts for
  function automatic int expected_vrf_rows(int vrf);
    int extra[int];
    int rows;
    rows = 0;
    foreach (tb_top_tests.h.model.route_list[i]) begin
      key_t key;
      key = tb_top_tests.h.model.route_list[i];
      if (key_vrf(key) == vrf && key_len(key) > 0)
        rows += tb_top_tests.h.model.copies(key_family(key), key_len(key));
    end
    foreach (stuck[i]) if (stuck[i].bank < NUM_BANKS) extra[stuck[i].id] = 1;
    foreach (slot_rows[id]) extra[id] = 1;
    return rows + extra.num();
  endfunction

  // Bank rows holding an entry of the VRF, by the word stored or, in a
  // stuck row, last written
  task automatic vrf_rows(int vrf, output int rows);
    rows = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (tb_top_tests.h.bank_owner[b] < 0) continue;
      tb_top_tests.h.bd_read_bank(b);
      for (int set = 0; set < SETS; set++) begin
        bit found;
        found = 0;
        for (int w = 0; w < WAYS; w++) begin
          if (entry_of(tb_top_tests.h.bd_copy[set][w*SLOT_BITS+:SLOT_BITS], vrf)) found = 1;
          if (tb_top_tests.h.stuck_written.exists(b * SETS + set) &&
              entry_of(tb_top_tests.h.stuck_written[b*SETS+set][w*SLOT_BITS+:SLOT_BITS], vrf))
            found = 1;
        end
        rows += found;
      end
    end
  endtask

  // Stuck bank slots that hold a readable way of an entry of the flushed
  // VRF, so that the flush writes them with fresh check bits. A slot stuck
  // in every bit reads as the entry it was stuck with; an uncorrectable one
  // is kept raw.
  int flush_writes[$];

  task automatic note_flush_writes();
    flush_writes.delete();
    foreach (stuck[i]) begin
      bit [ROW_BITS-1:0] row;
      if (stuck[i].bank >= NUM_BANKS) continue;
      row = tb_top_tests.h.stuck_written[stuck[i].id];
      if (stuck[i].kind == WHOLE) row = tb_top_tests.h.stuck_value[stuck[i].id];
      else if (tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2] > 1) continue;
      for (int w = 0; w <= stuck[i].way; w++)
        if (entry_of(row[w*SLOT_BITS+:SLOT_BITS], FLUSH_VRF) &&
            w + wtn_tb_pkg::kind_ways(row[w*SLOT_BITS+SLOT_TYPE_LSB+:3] == TYPE_V4 ? KIND_V4 :
            row[w*SLOT_BITS+SLOT_TYPE_LSB+:3] == TYPE_V6S_0 ? KIND_V6S : KIND_V6L) > stuck[i].way)
          flush_writes.push_back(i);
    end
  endtask

  // The flush's check read enters every way it wrote that reads back with an
  // error or still valid in the fault queue, correctable or not. A slot
  // reported before may still be on the known-poison list, so it is allowed
  // but not required again.
  task automatic expected_faults(ref int words[$]);
    words.delete();
    foreach (flush_writes[k]) begin
      int i, word;
      bit listed;
      i = flush_writes[k];
      word = fault_word(stuck[i].bank, stuck[i].set, stuck[i].way);
      listed = 0;
      foreach (faults_ever[n]) if (faults_ever[n] == word) listed = 1;
      if (tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2] != 0 && !listed)
        words.push_back(word);
    end
  endtask

  // Counts at the start of a flush, for the checks after it
  int phase_entries = 0;
  int phase_stuck_entries = 0;
  int phase_stuck_count = 0;
  int phase_writes[int];

  task automatic flush_once(string label, int limit);
    int start, rows, found;
    cpl_t cpl;
    wait_bounded(limit);
    phase_entries = entries_seen.size();
    phase_stuck_entries = stuck_entries;
    tb_top_tests.h.read_counter(CNT_STUCK, phase_stuck_count);
    phase_writes.delete();
    foreach (stuck[i]) phase_writes[stuck[i].id] = tb_top_tests.h.stuck_writes[stuck[i].id];
    rows = expected_vrf_rows(FLUSH_VRF);
    vrf_rows(FLUSH_VRF, found);
    if (found > rows)
      tb_top_tests.h.fail($sformatf("%s: %0d bank rows hold VRF %0d before the flush, at most %0d expected",
                                    label, found, FLUSH_VRF, rows));
    note_flush_writes();
    foreach (stuck[i]) begin
      bit [ROW_BITS-1:0] row;
      if (stuck[i].bank >= NUM_BANKS) continue;
      row = stuck[i].kind == WHOLE ? tb_top_tests.h.stuck_value[stuck[i].id] :
          tb_top_tests.h.stuck_written[stuck[i].id];
      for (int w = 0; w < WAYS; w++)
        if (entry_of(row[w*SLOT_BITS+:SLOT_BITS], FLUSH_VRF))
          flushed_words.push_back(fault_word(stuck[i].bank, stuck[i].set, stuck[i].way));
    end
    flush_bound = UPDATE_PER_COPY * (SETS + 5 + rows) + UPDATE_FIXED;
    start = tb_top_tests.h.cycle;
    tb_top_tests.h.send(flush_cmd(FLUSH_VRF, tb_top_tests.h.next_tag()));
    wait_bounded(flush_bound + 1000);
    cpl = tb_top_tests.h.cpl_log[$];
    $display("[%0d] %s: FLUSH_VRF %0d with at most %0d rows holding it (%0d by the backdoor) and %0d stuck slots to write, completed status %0d in %0d cycles, bound %0d from the last beat",
             tb_top_tests.h.cycle, label, FLUSH_VRF, rows, found, flush_writes.size(),
             cpl.beats[0][59:56], tb_top_tests.h.cycle - start, flush_bound);
    $fflush();
  endtask

  // Every route: the flushed VRF misses, the others keep their routes
  task automatic search_all();
    foreach (tb_top_tests.h.model.route_list[i]) begin
      key_t key;
      key = tb_top_tests.h.model.route_list[i];
      tb_top_tests.h.search_now(key_family(key), key_vrf(key),
                                addr_in(key_addr(key), key_len(key), key_family(key)));
    end
    for (int i = 0; i < 64; i++)
      tb_top_tests.h.search_now($urandom_range(1), FLUSH_VRF, random_addr($urandom_range(1)));
    search_stuck();
    tb_top_tests.h.wait_results();
  endtask

  function automatic bit stuck_word(int word);
    foreach (stuck[i]) if (fault_word(stuck[i].bank, stuck[i].set, stuck[i].way) == word) return 1;
    return 0;
  endfunction

  // The flush's own reports, and no fault for a slot without stuck bits
  // With no other load nothing reads a row between the flush's write and
  // its check read, so every slot the check finds is entered as FLUSH
  task automatic check_flush_faults(string label, bit idle = 0);
    int wanted[$];
    int missing, first;
    expected_faults(wanted);
    faults_seen.delete();
    first = entries_seen.size();
    drain_faults();
    foreach (faults_seen[k])
      if (!stuck_word(faults_seen[k]))
        tb_top_tests.h.fail($sformatf("%s: fault queue names bank %0d way %0d set %0d, which has no stuck bit",
                                      label, faults_seen[k] >> 24, (faults_seen[k] >> 16) & 8'hff,
                                      faults_seen[k] & 16'hffff));
    missing = 0;
    foreach (wanted[i]) begin
      bit found;
      found = 0;
      foreach (faults_seen[k]) if (faults_seen[k] == wanted[i]) found = 1;
      for (int k = first; idle && k < entries_seen.size(); k++)
        if (fault_word(entries_seen[k].bank, entries_seen[k].set, entries_seen[k].way) == wanted[i] &&
            entries_seen[k].kind != FAULT_FLUSH)
          tb_top_tests.h.fail($sformatf("%s: %s found by the flush's check read", label,
                                        fault_str(entries_seen[k])));
      if (!found) begin
        missing++;
        tb_top_tests.h.fail($sformatf("%s: stuck slot bank %0d way %0d set %0d written by the flush not in the fault queue",
                                      label, wanted[i] >> 24, (wanted[i] >> 16) & 8'hff,
                                      wanted[i] & 16'hffff));
      end
    end
    $display("%s: %0d stuck slots in error (%0d uncorrectable), %0d written by the flush and reading back bad, %0d fault queue entries",
             label, bad_slots(1), bad_slots(2), wanted.size(), faults_seen.size());
    if (wanted.size() == 0) tb_top_tests.h.fail($sformatf("%s: no stuck slot read back bad after the flush", label));
    faults_seen.delete();
  endtask

  // Stuck default entries, once searches have read them. An uncorrectable
  // one enters the fault queue. One with a single error has been written
  // twice since the flush began, by the flush and by one repair, and has
  // entered the fault queue once, as STUCK. COUNTER STUCK has counted every
  // STUCK entry of the flush and after.
  task automatic check_default_faults(string label);
    int value;
    for (int round = 0; round < 3; round++) begin
      search_stuck();
      tb_top_tests.h.wait_results();
      repeat (300) @(posedge tb_top_tests.h.clk);
    end
    repeat (500) @(posedge tb_top_tests.h.clk);
    faults_seen.delete();
    drain_faults();
    foreach (stuck[i]) begin
      int count, writes;
      if (stuck[i].bank < NUM_BANKS || tb_top_tests.h.stuck_err[stuck[i].id][1:0] != 1) continue;
      count = 0;
      for (int k = phase_entries; k < entries_seen.size(); k++)
        if (entries_seen[k].bank == stuck[i].bank && entries_seen[k].set == stuck[i].set) begin
          count++;
          if (entries_seen[k].kind != FAULT_STUCK)
            tb_top_tests.h.fail($sformatf("%s: correctable stuck default entry listed as %s", label,
                                          fault_str(entries_seen[k])));
        end
      writes = tb_top_tests.h.stuck_writes[stuck[i].id] - phase_writes[stuck[i].id];
      $display("%s: stuck IPv%0d default entry of VRF %0d with a single error: %0d fault queue entries, %0d writes since the flush began",
               label, stuck[i].bank > NUM_BANKS ? 6 : 4, stuck[i].set, count, writes);
      if (count != 1 || writes != 2)
        tb_top_tests.h.fail($sformatf("%s: stuck IPv%0d default entry of VRF %0d entered %0d times and written %0d times, expected once as STUCK and twice (flush, one repair)",
                                      label, stuck[i].bank > NUM_BANKS ? 6 : 4, stuck[i].set,
                                      count, writes));
    end
    tb_top_tests.h.read_counter(CNT_STUCK, value);
    $display("%s: COUNTER STUCK +%0d, %0d STUCK entries", label, value - phase_stuck_count,
             stuck_entries - phase_stuck_entries);
    if (value - phase_stuck_count != stuck_entries - phase_stuck_entries)
      tb_top_tests.h.fail($sformatf("%s: COUNTER STUCK moved by %0d with %0d STUCK entries", label,
                                    value - phase_stuck_count, stuck_entries - phase_stuck_entries));
    foreach (stuck[i]) begin
      bit found;
      if (stuck[i].bank < NUM_BANKS || tb_top_tests.h.stuck_err[stuck[i].id][1:0] < 2) continue;
      found = 0;
      foreach (faults_ever[k])
        if (faults_ever[k] == fault_word(stuck[i].bank, stuck[i].set, 0)) found = 1;
      if (!found)
        tb_top_tests.h.fail($sformatf("%s: uncorrectable IPv%0d default entry of VRF %0d never entered the fault queue",
                                      label, stuck[i].bank > NUM_BANKS ? 6 : 4, stuck[i].set));
    end
    foreach (faults_seen[k])
      if (!stuck_word(faults_seen[k]))
        tb_top_tests.h.fail($sformatf("%s: fault queue names bank %0d way %0d set %0d, which has no stuck bit",
                                      label, faults_seen[k] >> 24, (faults_seen[k] >> 16) & 8'hff,
                                      faults_seen[k] & 16'hffff));
    faults_seen.delete();
  endtask

  initial if (active && hard_case == "flush") begin
    tb_top_tests.h.max_cycles = 1_500_000;
    void'($value$plusargs("FLUSH_BOUND=%d", flush_bound));
    tb_top_tests.h.start();
    layout();
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    tb_top_tests.h.bd_read_def(0, FLUSH_VRF, empty_def[0]);
    tb_top_tests.h.bd_read_def(1, FLUSH_VRF, empty_def[1]);
    load_table(ROUTES / 2);
    check_cmd_bound = 1;

    // Stuck bits at the values the flushed VRF's slots hold now, so each
    // turns into an error when the flush empties its slot
    stick_route(FLUSH_VRF, FLUSH_VRF, WHOLE);
    for (int i = 0; i < STUCK_ROWS / 2; i++)
      stick_route(FLUSH_VRF, FLUSH_VRF, i % 2 ? DOUBLE_SAME : SINGLE_SAME);
    stick_default_diff(0, FLUSH_VRF, SINGLE_SAME);
    stick_default_diff(1, FLUSH_VRF, DOUBLE_SAME);

    // Neighbours: other VRFs' slots with stuck bits that the flush never writes
    stick_route(0, 0, SINGLE_SAME);
    stick_route(2, VRF_MAX, DOUBLE_SAME);
    tb_top_tests.h.ecc_mode = 0;

    // Flush with no other load, so that the fault queue holds the flush's own reports
    flush_once("idle", 200_000);
    check_flush_faults("idle flush", 1);

    // The slot that took no write still holds the flushed entry, which no
    // code can hide, so the RAM is replaced there before anything reads it
    foreach (stuck[i])
      if (stuck[i].kind == WHOLE) begin
        @(negedge tb_top_tests.h.clk);
        tb_top_tests.h.release_stuck(stuck[i].id);
        stuck.delete(i);
        break;
      end
    tb_top_tests.h.search_rate = 0;
    search_all();
    check_default_faults("idle flush");

    // Refill the VRF, stick more of its slots and flush under saturating searches
    for (int i = 0; i < ROUTES / 8; i++) begin
      bit family;
      family = $urandom_range(99) < V6_PCT;
      tb_top_tests.h.insert(family, FLUSH_VRF, random_len(family), random_addr(family), $urandom);
    end
    tb_top_tests.h.insert(0, FLUSH_VRF, 0, '0, 0);
    tb_top_tests.h.insert(1, FLUSH_VRF, 0, '0, 0);
    wait_bounded(200_000);
    for (int i = 0; i < STUCK_ROWS / 4; i++) stick_route(FLUSH_VRF, FLUSH_VRF, SINGLE_SAME);
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 80;
    tb_top_tests.h.search_v6_pct = 40;
    tb_top_tests.h.search_vrf_max = VRF_MAX;
    tb_top_tests.h.measure_accept = 1;
    repeat (200) @(posedge tb_top_tests.h.clk);
    flush_once("saturating searches", 200_000);
    repeat (500) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.measure_accept = 0;
    check_flush_faults("loaded flush");
    search_all();
    check_default_faults("loaded flush");

    print_commands();
    $display("acceptance: at least %0d of 16 cycles in %0d windows of saturating load",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_windows > 0 && tb_top_tests.h.accept_window_min < 15)
      tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");
    tb_top_tests.h.finish();
  end

  // Test 3: stuck bits in rows holding routes under churn, searches and scrub

  function automatic bit busy_key(key_t key);
    foreach (tb_top_tests.h.cmd_queue[i])
      if (make_key(tb_top_tests.h.cmd_queue[i].family, tb_top_tests.h.cmd_queue[i].vrf,
                   tb_top_tests.h.cmd_queue[i].len, tb_top_tests.h.cmd_queue[i].addr) == key)
        return 1;
    foreach (tb_top_tests.h.model.pending[i])
      if (make_key(tb_top_tests.h.model.pending[i].family, tb_top_tests.h.model.pending[i].vrf,
                   tb_top_tests.h.model.pending[i].len, tb_top_tests.h.model.pending[i].addr) == key)
        return 1;
    return 0;
  endfunction

  task automatic send_key(int op, key_t key);
    case (op)
      OP_INSERT:
      tb_top_tests.h.insert(key_family(key), key_vrf(key), key_len(key), key_addr(key), $urandom);
      OP_DELETE:
      tb_top_tests.h.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
      default:
      tb_top_tests.h.modify(key_family(key), key_vrf(key), key_len(key), key_addr(key), $urandom);
    endcase
  endtask

  // One command: hot cluster turnover, defaults of the stuck VRFs, then
  // random inserts, deletes and modifies around the table size
  task automatic next_command(int routes);
    int draw;
    key_t key;
    draw = $urandom_range(99);
    if (HOT_ROUTES > 0 && draw < 25) begin
      key = hot_route($urandom_range(VRF_MAX));
      send_key(OP_INSERT, key);
      return;
    end
    if (draw < 30) begin
      key = make_key($urandom_range(1), $urandom_range(1), 0, '0);
      send_key($urandom_range(OP_INSERT, OP_MODIFY), key);
      return;
    end
    if (tb_top_tests.h.model.routes.num() < routes || draw < 55) begin
      bit family;
      family = $urandom_range(99) < V6_PCT;
      key = make_key(family, $urandom_range(VRF_MAX), random_len(family), random_addr(family));
      send_key(OP_INSERT, key);
      return;
    end
    key = tb_top_tests.h.model.random_route();
    if (key_len(key) == 0 || busy_key(key)) return;
    send_key(draw < 85 ? OP_DELETE : OP_MODIFY, key);
  endtask

  // A bank queue with more correctable stuck slots than its stuck list
  // holds repairs the ones left out at every report, so the extra slots get
  // a new RAM and a WRITE_SLOT of the same data, an update that also takes
  // them off the list
  task automatic thin_stuck_slots();
    int singles[int];
    stuck_t kept[$];
    foreach (stuck[i]) begin
      int queue;
      queue = stuck[i].bank < NUM_BANKS ? stuck[i].bank : NUM_BANKS;
      if (tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2] == 1) begin
        singles[queue] = singles.exists(queue) ? singles[queue] + 1 : 1;
        if (queue < NUM_BANKS && singles[queue] > STUCK_DEPTH) begin
          beat_t data[3];
          data = '{tb_top_tests.h.stuck_written[stuck[i].id][stuck[i].way*SLOT_BITS+:SLOT_DATA_BITS],
                   0, 0};
          @(negedge tb_top_tests.h.clk);
          tb_top_tests.h.release_stuck(stuck[i].id);
          slot_rows[stuck[i].id] = 1;
          tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, stuck[i].bank, stuck[i].set, stuck[i].way,
                                       data, tb_top_tests.h.next_tag()));
          tb_top_tests.h.wait_cmds();
          $display("[%0d] quiet reads: stuck slot bank %0d set %0d way %0d released and rewritten",
                   tb_top_tests.h.cycle, stuck[i].bank, stuck[i].set, stuck[i].way);
          continue;
        end
      end
      kept.push_back(stuck[i]);
    end
    stuck = kept;
  endtask

  // Reads of every stuck slot with no command running. A queue with at most
  // STUCK_DEPTH correctable stuck slots lists every one of them after its
  // repair, and uncorrectable slots go on the known-poison list, so once
  // the first rounds are over no read costs a write. Only the default
  // queue can still hold more, and its correctable slots are then not
  // checked.
  task automatic quiet_reads();
    int singles[int];
    int writes_before[int];
    int repairs_before, repairs_after, checked;
    bit all_fit;
    thin_stuck_slots();
    for (int round = 0; round < 4; round++) begin
      search_stuck();
      tb_top_tests.h.wait_results();
      repeat (1000) @(posedge tb_top_tests.h.clk);
    end
    drain_faults();
    foreach (stuck[i])
      if (tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2] == 1) begin
        int queue;
        queue = stuck[i].bank < NUM_BANKS ? stuck[i].bank : NUM_BANKS;
        singles[queue] = singles.exists(queue) ? singles[queue] + 1 : 1;
      end
    all_fit = 1;
    foreach (singles[queue])
      if (singles[queue] > STUCK_DEPTH) begin
        all_fit = 0;
        $display("quiet reads: queue of bank %0d holds %0d correctable stuck slots, not checked",
                 queue, singles[queue]);
      end
    foreach (stuck[i]) writes_before[stuck[i].id] = tb_top_tests.h.stuck_writes[stuck[i].id];
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs_before);
    faults_seen.delete();
    for (int round = 0; round < 4; round++) begin
      search_stuck();
      tb_top_tests.h.wait_results();
      repeat (1000) @(posedge tb_top_tests.h.clk);
    end
    drain_faults();
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs_after);
    checked = 0;
    foreach (stuck[i]) begin
      int queue;
      queue = stuck[i].bank < NUM_BANKS ? stuck[i].bank : NUM_BANKS;
      if (tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2] == 1 && singles[queue] > STUCK_DEPTH)
        continue;
      checked++;
      if (tb_top_tests.h.stuck_writes[stuck[i].id] != writes_before[stuck[i].id])
        tb_top_tests.h.fail($sformatf("quiet reads: stuck slot bank %0d set %0d way %0d (error %0d) written %0d times",
                                      stuck[i].bank, stuck[i].set, stuck[i].way,
                                      tb_top_tests.h.stuck_err[stuck[i].id][2*stuck[i].way+:2],
                                      tb_top_tests.h.stuck_writes[stuck[i].id] - writes_before[stuck[i].id]));
    end
    foreach (faults_seen[k])
      tb_top_tests.h.fail($sformatf("quiet reads: fault queue entry bank %0d way %0d set %0d",
                                    faults_seen[k] >> 24, (faults_seen[k] >> 16) & 8'hff,
                                    faults_seen[k] & 16'hffff));
    $display("quiet reads: %0d of %0d stuck slots checked, REPAIRS +%0d", checked, stuck.size(),
             repairs_after - repairs_before);
    if (all_fit && repairs_after != repairs_before)
      tb_top_tests.h.fail($sformatf("quiet reads: %0d repairs with every stuck slot listed",
                                    repairs_after - repairs_before));
  endtask

  initial if (active && hard_case == "churn") begin
    int ops, rate, passes_before, passes_after, start, value, routes;
    ops = 400;
    rate = 256;
    routes = ROUTES;
    void'($value$plusargs("OPS=%d", ops));
    void'($value$plusargs("SCRUB_RATE=%d", rate));
    void'($value$plusargs("FLUSH_BOUND=%d", flush_bound));
    tb_top_tests.h.max_cycles = SWEEPS + STEP_CYCLES;
    watch_progress = 1;
    tb_top_tests.h.start();
    layout();
    load_table(routes);

    // Stuck slots of every kind in rows holding routes, the hot rows among
    // them, and in two VRFs' default entries
    for (int i = 0; i < STUCK_ROWS; i++) stick_route(0, VRF_MAX, i % 4);
    stick_default(0, 0, SINGLE_FLIP);
    stick_default(1, 1, DOUBLE_SAME);
    stick_default(1, 0, SINGLE_SAME);
    $display("[%0d] %0d stuck slots, %0d in error now (%0d uncorrectable)", tb_top_tests.h.cycle,
             stuck.size(), bad_slots(1), bad_slots(2));
    $fflush();

    tb_top_tests.h.write_ok(REG_SCRUB_RATE, rate);
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 70;
    tb_top_tests.h.search_v6_pct = 30;
    tb_top_tests.h.search_vrf_max = VRF_MAX;
    tb_top_tests.h.measure_accept = 1;
    check_cmd_bound = 1;
    repeat (200) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, passes_before);
    start = tb_top_tests.h.cycle;

    // One command at a time, since the bounds hold for a command with none
    // queued ahead of it, with the stuck blocks searched now and then
    for (int i = 0; i < ops; i++) begin
      wait_bounded(2 * cmd_bound(OP_INSERT, MAX_COPIES) + 1000);
      next_command(routes);
      if (i % 16 == 0) begin
        search_stuck();
        drain_faults();
      end
      if (i % 50 == 49) progress($sformatf("churn: %0d of %0d operations in %0d cycles", i + 1, ops,
                                           tb_top_tests.h.cycle - start));
    end
    wait_bounded(2 * cmd_bound(OP_INSERT, MAX_COPIES) + 1000);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, passes_after);
    $display("[%0d] churn: %0d operations in %0d cycles, %0d scrub passes at SCRUB_RATE %0d (%0d sets a pass)",
             tb_top_tests.h.cycle, ops, tb_top_tests.h.cycle - start, passes_after - passes_before,
             rate, SETS);
    $fflush();

    // The scrubber keeps its pace at a rate of 256 or more, at most 15 ticks late
    if (rate >= 256 && passes_after - passes_before <
        (tb_top_tests.h.cycle - start - 15 * rate) / (rate * SETS))
      tb_top_tests.h.fail($sformatf("%0d scrub passes in %0d cycles at SCRUB_RATE %0d",
                                    passes_after - passes_before, tb_top_tests.h.cycle - start,
                                    rate));

    // A flush of a VRF with stuck slots of its own, under the same load
    stick_route(FLUSH_VRF, FLUSH_VRF, SINGLE_SAME);
    stick_route(FLUSH_VRF, FLUSH_VRF, DOUBLE_SAME);
    drain_faults();
    flush_once("churn", 400_000);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.measure_accept = 0;
    check_flush_faults("churn flush");
    search_all();
    faults_seen.delete();
    drain_faults();
    foreach (faults_seen[k])
      if (!stuck_word(faults_seen[k]))
        tb_top_tests.h.fail($sformatf("fault queue names bank %0d way %0d set %0d, which has no stuck bit",
                                      faults_seen[k] >> 24, (faults_seen[k] >> 16) & 8'hff,
                                      faults_seen[k] & 16'hffff));
    tb_top_tests.h.read_counter(CNT_UNCORR, value);
    $display("stuck slots in error at the end %0d (%0d uncorrectable), fault queue entries %0d, UNCORRECTABLE %0d",
             bad_slots(1), bad_slots(2), faults_seen.size(), value);
    if (bad_slots(1) == 0) tb_top_tests.h.fail("no stuck slot ever held an error");
    tb_top_tests.h.read_counter(CNT_STUCK, value);
    $display("COUNTER STUCK %0d, STUCK fault queue entries %0d", value, stuck_entries);
    if (value < stuck_entries)
      tb_top_tests.h.fail($sformatf("COUNTER STUCK %0d below the %0d STUCK entries drained", value,
                                    stuck_entries));
    quiet_reads();
    print_commands();
    $display("acceptance: at least %0d of 16 cycles in %0d windows of saturating load",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_window_min < 15)
      tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");
    tb_top_tests.h.finish();
  end
endmodule
