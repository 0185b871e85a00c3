// Directed displacement-walk cases
module top_walk;
  import wtn_tb_pkg::*;

  localparam int COPY_MAINT_BOUND = 19;
  localparam int ROUTE_MAINT_PER_COPY = 20;
  localparam int REPAIR_BOUND = 4096;
  localparam int COPY_CYCLE_BOUND = 304;

  // Route groups. Every route of a group has the same VRF and the same first
  // B bits, so the group shares one candidate row in each bank of the class.
  typedef struct {
    bit family;
    int vrf;
    addr_t base;
    int row_lo;
    int row_hi;
  } group_t;

  // Class under test, always on two banks
  int walk_class = 0;
  int bank_lo = 0;
  int bank_hi = 1;

  bit used_rows[int];
  bit claimed[key_t];
  int next_hop = 1;
  int worst_maint = 0;
  int walks = 0;
  int depth_seen[WALK_DEPTH+1];

  // Search feeder: saturating load drawn round robin from the hot routes
  key_t hot[$];
  bit feed = 0;
  int feed_position = 0;
  bit window = 0;
  int window_cycles = 0;
  int idle_cycles = 0;
  int maint_cycles = 0;
  int first_maint = -1;
  int worst_copy_cycles = 0;
  int searched[key_t];

  initial begin
    forever begin
      @(posedge tb_top_tests.h.clk);
      while (feed && hot.size() > 0 && tb_top_tests.h.search_queue.size() < 4) begin
        key_t key;
        key = hot[feed_position % hot.size()];
        feed_position++;
        tb_top_tests.h.search_now(key_family(key), key_vrf(key),
                                  addr_in(key_addr(key), key_len(key), key_family(key)));
        if (window) begin
          if (searched.exists(key)) searched[key]++;
          else searched[key] = 1;
        end
      end
    end
  end

  always @(posedge tb_top_tests.h.clk) begin
    if (window) begin
      window_cycles++;
      if (!tb_top_tests.h.s_search_valid) idle_cycles++;
      else if (!tb_top_tests.h.s_search_ready) begin
        maint_cycles++;
        if (first_maint < 0) first_maint = tb_top_tests.h.cycle;
      end
    end
  end

  // Placement arithmetic

  function automatic int class_p();
    return tb_top_tests.h.model.classes[walk_class].p;
  endfunction

  function automatic int class_b();
    return tb_top_tests.h.class_b(walk_class);
  endfunction

  function automatic int entry_ways();
    return kind_ways(tb_top_tests.h.class_kind(walk_class));
  endfunction

  // Set of a route of length P or more in one bank, from the skew of the
  // specification: index XOR H_b(VRF, fixed tag)
  function automatic int candidate_set(key_t key, int bank);
    int p, stored, pos;
    addr_t addr;
    entry_t entry;
    bit [SET_BITS-1:0] index;
    p = class_p();
    stored = (key_len(key) > p) ? key_len(key) : p;
    addr = key_addr(key);
    for (int j = 0; j < SET_BITS; j++) index[SET_BITS-1-j] = addr[ADDR_BITS-1-(p-SET_BITS+j)];
    entry.valid = 1;
    entry.kind = tb_top_tests.h.class_kind(walk_class);
    entry.vrf = key_vrf(key);
    entry.len = key_len(key);
    entry.nh = 0;
    entry.tag = '0;
    pos = 0;
    for (int i = 0; i < stored; i++) begin
      if (i >= p - SET_BITS && i < p) continue;
      entry.tag[TAG_BITS-1-pos] = addr[ADDR_BITS-1-i];
      pos++;
    end
    return int'(set_of(entry, class_b(), bank, int'(index)));
  endfunction

  function automatic addr_t v4_prefix(bit [31:0] value);
    addr_t addr;
    addr = '0;
    for (int i = 0; i < 32 && i < ADDR_BITS; i++) addr[ADDR_BITS-1-i] = value[31-i];
    return addr;
  endfunction

  function automatic int row_id(int bank, int set);
    return bank * SETS + set;
  endfunction

  function automatic int group_row(group_t group, int bank);
    return (bank == bank_lo) ? group.row_lo : group.row_hi;
  endfunction

  // A group on fresh rows. With fixed_bank set, the group shares the given
  // row of that bank and takes a fresh row in the other bank.
  task automatic new_group(bit family, int vrf, int fixed_bank, int fixed_set,
                           output group_t group);
    key_t key;
    int shift;
    group.family = family;
    group.vrf = vrf;
    for (int tries = 0; tries < 100_000; tries++) begin
      group.base = random_addr(family) & prefix_mask(class_b());
      key = make_key(family, vrf, class_b(), group.base);
      if (fixed_bank >= 0) begin
        shift = candidate_set(key, fixed_bank) ^ fixed_set;
        group.base ^= addr_t'(shift) << (ADDR_BITS - class_p());
        key = make_key(family, vrf, class_b(), group.base);
      end
      group.row_lo = candidate_set(key, bank_lo);
      group.row_hi = candidate_set(key, bank_hi);
      if (fixed_bank == bank_lo && group.row_lo != fixed_set) continue;
      if (fixed_bank == bank_hi && group.row_hi != fixed_set) continue;
      if (fixed_bank != bank_lo && used_rows.exists(row_id(bank_lo, group.row_lo))) continue;
      if (fixed_bank != bank_hi && used_rows.exists(row_id(bank_hi, group.row_hi))) continue;
      used_rows[row_id(bank_lo, group.row_lo)] = 1;
      used_rows[row_id(bank_hi, group.row_hi)] = 1;
      return;
    end
    tb_top_tests.h.fail("no fresh rows for a route group");
  endtask

  // A route of the group that is neither committed nor handed out before
  function automatic key_t member(group_t group);
    key_t key;
    int max_len;
    max_len = tb_top_tests.h.model.classes[walk_class].max_len;
    do begin
      key = make_key(group.family, group.vrf, $urandom_range(max_len, class_b() + 1),
                     addr_in(group.base, class_b(), group.family));
    end while (tb_top_tests.h.model.present(key) || claimed.exists(key));
    claimed[key] = 1;
    return key;
  endfunction

  // Commands

  function automatic int status_of(cpl_t cpl);
    return int'(cpl.beats[0][59:56]);
  endfunction

  task automatic read_maint(output int value);
    tb_top_tests.h.read_counter(CNT_MAINT_CMD, value);
  endtask

  task automatic read_ovf_count(output int value);
    logic [31:0] data;
    tb_top_tests.h.read_ok(REG_OVF_COUNT, data);
    value = int'(data);
  endtask

  // Insert on its own, with the maintenance cycles it used
  task automatic add_route(key_t key, output int status, output int maint);
    int prior, later;
    cpl_t cpl;
    tb_top_tests.h.wait_cmds();
    read_maint(prior);
    tb_top_tests.h.insert(key_family(key), key_vrf(key), key_len(key), key_addr(key), next_hop);
    next_hop = (next_hop + 1) % (1 << NH_BITS);
    if (next_hop == 0) next_hop = 1;
    tb_top_tests.h.last_cpl(cpl);
    status = status_of(cpl);
    read_maint(later);
    maint = later - prior;
  endtask

  task automatic remove_route(key_t key);
    cpl_t cpl;
    tb_top_tests.h.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
    tb_top_tests.h.last_cpl(cpl);
    if (status_of(cpl) != ST_OK)
      tb_top_tests.h.fail($sformatf("DELETE %s completed %0d", key_str(key), status_of(cpl)));
  endtask

  task automatic check_single_copy(key_t key, int status, int maint);
    if (maint > COPY_MAINT_BOUND)
      tb_top_tests.h.fail($sformatf("INSERT %s used %0d maintenance cycles, bound %0d", key_str(key),
                                    maint, COPY_MAINT_BOUND));
    if (maint > worst_maint) worst_maint = maint;
  endtask

  // Backdoor views

  task automatic free_positions(int bank, int set, output int count);
    bit [ROW_BITS-1:0] row;
    bit empty;
    tb_top_tests.h.bd_read_row(bank, set, row);
    count = 0;
    for (int w = 0; w + entry_ways() <= WAYS; w += entry_ways()) begin
      empty = 1;
      for (int i = 0; i < entry_ways(); i++) if (row[(w+i)*SLOT_BITS+SLOT_VALID_BIT]) empty = 0;
      count += empty;
    end
  endtask

  task automatic expect_free(int bank, int set, int count, string what);
    int seen;
    free_positions(bank, set, seen);
    if (seen != count)
      tb_top_tests.h.fail($sformatf("%s: bank %0d set %0d has %0d free positions, expected %0d",
                                    what, bank, set, seen, count));
  endtask

  // The one place of a route; a missing or doubled route is an error
  task automatic locate(key_t key, output place_t where);
    place_t places[$];
    tb_top_tests.h.find_route(key, places);
    where = '{-1, -1, -1, key};
    if (places.size() != 1) begin
      tb_top_tests.h.fail($sformatf("backdoor finds %0d copies of %s", places.size(), key_str(key)));
      foreach (places[i])
        $display("  bank %0d set %0d way %0d", places[i].bank, places[i].set, places[i].way);
      return;
    end
    where = places[0];
  endtask

  task automatic locate_all(key_t keys[$], output place_t places[$]);
    place_t where;
    places.delete();
    foreach (keys[i]) begin
      locate(keys[i], where);
      places.push_back(where);
    end
  endtask

  task automatic expect_absent(key_t key);
    place_t places[$];
    tb_top_tests.h.find_route(key, places);
    if (places.size() != 0)
      tb_top_tests.h.fail($sformatf("%s is in the banks, expected only in the overflow store",
                                    key_str(key)));
  endtask

  task automatic check_occupancy();
    logic [31:0] occupancy;
    int counted;
    tb_top_tests.h.count_class_slots(walk_class, counted);
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * walk_class + 4), occupancy);
    if (occupancy != counted)
      tb_top_tests.h.fail($sformatf("CLASS_OCC %0d = %0d, backdoor counts %0d", walk_class,
                                    occupancy, counted));
  endtask

  bit [ROW_BITS-1:0] snap_lo[SETS];
  bit [ROW_BITS-1:0] snap_hi[SETS];

  task automatic snapshot();
    tb_top_tests.h.bd_read_bank(bank_lo);
    foreach (snap_lo[s]) snap_lo[s] = tb_top_tests.h.bd_copy[s];
    tb_top_tests.h.bd_read_bank(bank_hi);
    foreach (snap_hi[s]) snap_hi[s] = tb_top_tests.h.bd_copy[s];
  endtask

  task automatic expect_unchanged(string what);
    int changed;
    changed = 0;
    tb_top_tests.h.bd_read_bank(bank_lo);
    foreach (snap_lo[s]) if (snap_lo[s] != tb_top_tests.h.bd_copy[s]) changed++;
    tb_top_tests.h.bd_read_bank(bank_hi);
    foreach (snap_hi[s]) if (snap_hi[s] != tb_top_tests.h.bd_copy[s]) changed++;
    if (changed != 0)
      tb_top_tests.h.fail($sformatf("%s: %0d rows of the class changed", what, changed));
  endtask

  // Row setup

  // Insert routes of the group until its row in bank is full, then delete
  // those that went to the group's other row, leaving that row as it was
  task automatic fill_row(group_t group, int bank, ref key_t kept[$]);
    key_t key;
    key_t strays[$];
    place_t where;
    int free, status, maint;
    for (int i = 0; i <= 2 * WAYS; i++) begin
      free_positions(bank, group_row(group, bank), free);
      if (free == 0) break;
      key = member(group);
      add_route(key, status, maint);
      if (status != ST_OK) return;
      locate(key, where);
      if (where.bank == bank) kept.push_back(key);
      else strays.push_back(key);
    end
    foreach (strays[i]) remove_route(strays[i]);
  endtask

  // Insert routes of the group until both of its rows are full
  task automatic fill_both(group_t group, ref key_t kept[$]);
    key_t key;
    int free_lo, free_hi, status, maint;
    for (int i = 0; i <= 2 * WAYS; i++) begin
      free_positions(bank_lo, group.row_lo, free_lo);
      free_positions(bank_hi, group.row_hi, free_hi);
      if (free_lo + free_hi == 0) break;
      key = member(group);
      add_route(key, status, maint);
      if (status != ST_OK) return;
      kept.push_back(key);
    end
  endtask

  // One route of the group in its row of bank, strays deleted
  task automatic place_one(group_t group, int bank, ref key_t kept[$]);
    key_t key;
    key_t strays[$];
    place_t where;
    int status, maint;
    for (int i = 0; i <= WAYS; i++) begin
      key = member(group);
      add_route(key, status, maint);
      if (status != ST_OK) break;
      locate(key, where);
      if (where.bank == bank) begin
        kept.push_back(key);
        break;
      end
      strays.push_back(key);
    end
    foreach (strays[i]) remove_route(strays[i]);
  endtask

  // Walks

  // Insert under saturating searches drawn from the routes of the walk
  task automatic walk_insert(key_t key, key_t searched_routes[$], output int status,
                             output int maint);
    int prior, later;
    cpl_t cpl;
    tb_top_tests.h.wait_cmds();
    read_maint(prior);
    hot = searched_routes;
    hot.push_back(key);
    searched.delete();
    feed = 1;
    repeat (2 * RESULT_LATENCY) @(posedge tb_top_tests.h.clk);
    window_cycles = 0;
    idle_cycles = 0;
    maint_cycles = 0;
    first_maint = -1;
    window = 1;
    tb_top_tests.h.insert(key_family(key), key_vrf(key), key_len(key), key_addr(key), next_hop);
    next_hop = (next_hop + 1) % (1 << NH_BITS);
    if (next_hop == 0) next_hop = 1;
    tb_top_tests.h.last_cpl(cpl);
    repeat (MAINT_PERIOD) @(posedge tb_top_tests.h.clk);
    window = 0;
    feed = 0;
    tb_top_tests.h.wait_results();
    status = status_of(cpl);
    read_maint(later);
    maint = later - prior;
    if (idle_cycles != 0)
      tb_top_tests.h.fail($sformatf("search load not saturating: %0d idle cycles", idle_cycles));
    if (first_maint < 0) begin
      tb_top_tests.h.fail("no maintenance cycle seen during the insert");
    end else begin
      if (cpl.cycle - first_maint > worst_copy_cycles) worst_copy_cycles = cpl.cycle - first_maint;
      if (cpl.cycle - first_maint > COPY_CYCLE_BOUND)
        tb_top_tests.h.fail($sformatf("insert completed %0d cycles after its first maintenance cycle",
                                      cpl.cycle - first_maint));
    end
  endtask

  // Routes whose row changed between two views
  function automatic int count_moved(place_t prior[$], place_t later[$]);
    int moved;
    moved = 0;
    foreach (prior[i])
      if (prior[i].bank != later[i].bank || prior[i].set != later[i].set) moved++;
    return moved;
  endfunction

  task automatic expect_ovf(int count, string what);
    int seen;
    read_ovf_count(seen);
    if (seen != count)
      tb_top_tests.h.fail($sformatf("%s: OVF_COUNT %0d, expected %0d", what, seen, count));
  endtask

  task automatic setup_class(int c, int min_len, int max_len, int p, int lo, int hi);
    walk_class = c;
    bank_lo = lo;
    bank_hi = hi;
    tb_top_tests.h.model.set_class(c, min_len, max_len, p, 2);
    tb_top_tests.h.own(lo, 1, c);
    tb_top_tests.h.own(hi, 1, c);
    tb_top_tests.h.configure();

    // Scrub off, so that every maintenance cycle seen at s_search belongs to a command
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
  endtask

  task automatic report_walks();
    string line;
    line = "";
    for (int d = 0; d <= WALK_DEPTH; d++)
      if (depth_seen[d] > 0) line = {line, $sformatf(" depth %0d: %0d", d, depth_seen[d])};
    $display("walks %0d,%s; worst maintenance cycles per insert %0d (bound %0d)", walks, line,
             worst_maint, COPY_MAINT_BOUND);
    if (worst_copy_cycles > 0)
      $display("under saturating searches, completion at most %0d cycles after the first maintenance cycle (bound %0d)",
               worst_copy_cycles, COPY_CYCLE_BOUND);
  endtask

  // Case: a four-way IPv6 entry is displaced. The victim in the new route's
  // bank-lo row has a free row in bank hi, the one in its bank-hi row shares
  // both rows with the new route, so every walk ends at depth 1 or 2.
  task automatic four_way_case();
    group_t target, other;
    key_t residents[$], kept[$], key;
    place_t prior[$], later[$], where;
    int status, maint, moved;
    setup_class(4, 100, 128, 100, 13, 14);
    for (int trial = 0; trial < 6; trial++) begin
      new_group(1, 10 + trial, -1, 0, target);
      new_group(1, 10 + trial, bank_lo, target.row_lo, other);
      residents.delete();
      kept.delete();
      fill_row(other, bank_lo, kept);
      if (kept.size() != 1) tb_top_tests.h.fail("setup: no four-way entry in the shared row");
      residents = kept;
      kept.delete();
      fill_row(target, bank_hi, kept);
      foreach (kept[i]) residents.push_back(kept[i]);
      expect_free(bank_lo, target.row_lo, 0, "setup");
      expect_free(bank_hi, target.row_hi, 0, "setup");
      expect_free(bank_hi, other.row_hi, 1, "setup");
      locate_all(residents, prior);

      key = member(target);
      walk_insert(key, residents, status, maint);
      if (status != ST_OK)
        tb_top_tests.h.fail($sformatf("four-way walk: INSERT completed %0d", status));
      check_single_copy(key, status, maint);
      locate_all(residents, later);
      locate(key, where);
      moved = count_moved(prior, later);
      if (later[0].bank != bank_hi || later[0].set != other.row_hi)
        tb_top_tests.h.fail($sformatf("four-way entry %s not moved to its free row",
                                      key_str(residents[0])));
      if (moved < 1 || moved > 2)
        tb_top_tests.h.fail($sformatf("four-way walk moved %0d entries", moved));
      expect_ovf(0, "four-way walk");
      check_occupancy();
      walks++;
      if (moved <= WALK_DEPTH) depth_seen[moved]++;
      $display("[%0d] four-way walk %0d: %0d moved, %0d maintenance cycles, %0d of %0d cycles taken",
               tb_top_tests.h.cycle, trial, moved, maint, maint_cycles, window_cycles);
    end
  endtask

  function automatic string revisit_note(int moved);
    if (moved >= 3) return ", a row met twice";
    return "";
  endfunction

  // Case: the new route's rows hold seven routes sharing both rows and one
  // route whose other row is free. The walk bounces between the two rows
  // until it picks that route, so at depth 3 or more it meets a row again.
  task automatic revisit_case();
    group_t target, escape;
    key_t residents[$], key;
    place_t prior[$], later[$], where;
    int status, maint, moved, revisits;
    setup_class(0, 24, 32, 24, 0, 1);
    revisits = 0;
    for (int trial = 0; trial < 8; trial++) begin
      new_group(0, trial, -1, 0, target);
      new_group(0, trial, bank_lo, target.row_lo, escape);
      residents.delete();
      place_one(escape, bank_lo, residents);
      if (residents.size() != 1) tb_top_tests.h.fail("setup: escape route not in the shared row");
      fill_both(target, residents);
      expect_free(bank_lo, target.row_lo, 0, "setup");
      expect_free(bank_hi, target.row_hi, 0, "setup");
      expect_free(bank_hi, escape.row_hi, WAYS, "setup");
      locate_all(residents, prior);

      key = member(target);
      walk_insert(key, residents, status, maint);
      if (status != ST_OK)
        tb_top_tests.h.fail($sformatf("revisiting walk: INSERT completed %0d", status));
      check_single_copy(key, status, maint);
      locate_all(residents, later);
      locate(key, where);
      moved = count_moved(prior, later);
      if (later[0].bank != bank_hi || later[0].set != escape.row_hi)
        tb_top_tests.h.fail($sformatf("escape route %s not in its free row", key_str(residents[0])));
      if (moved < 1 || moved > WALK_DEPTH)
        tb_top_tests.h.fail($sformatf("walk moved %0d entries", moved));
      else depth_seen[moved]++;
      if (moved >= 3) revisits++;
      expect_ovf(0, "revisiting walk");
      check_occupancy();
      walks++;
      $display("[%0d] walk %0d: depth %0d, %0d maintenance cycles%s", tb_top_tests.h.cycle, trial,
               moved, maint, revisit_note(moved));
    end
    if (revisits == 0) tb_top_tests.h.fail("no walk met a row twice");
  endtask

  // Case: single-bit errors in every movable slot of the new route's rows and
  // a double-bit error in one slot of its bank-lo row, injected just before
  // the insert with no search or scrub in between
  task automatic ecc_case();
    group_t target, escape;
    key_t residents[$], kept[$], key, poisoned;
    place_t prior[$], later[$], where;
    bit [ROW_BITS-1:0] row;
    bit [SLOT_BITS-1:0] clean[$];
    bit [SLOT_BITS-1:0] flipped[$];
    bit [SLOT_BITS-1:0] raw;
    int status, maint, moved, nh_lsb, first, second, poison_way;
    logic [31:0] stat, head;

    setup_class(0, 24, 32, 24, 6, 7);
    new_group(0, 3, -1, 0, target);
    new_group(0, 3, bank_lo, target.row_lo, escape);
    fill_row(escape, bank_lo, residents);
    fill_row(target, bank_hi, kept);
    foreach (kept[i]) residents.push_back(kept[i]);
    expect_free(bank_lo, target.row_lo, 0, "setup");
    expect_free(bank_hi, target.row_hi, 0, "setup");
    expect_free(bank_hi, escape.row_hi, WAYS, "setup");
    if (residents.size() != 2 * WAYS) tb_top_tests.h.fail("setup: rows not filled");
    tb_top_tests.h.quiesce();
    locate_all(residents, prior);

    // Flip next-hop bits: one in every route, a second one in the first escape route
    nh_lsb = SLOT_PAYLOAD_BITS - V4_USED_BITS;
    poisoned = residents[0];
    poison_way = prior[0].way;
    @(negedge tb_top_tests.h.clk);
    foreach (residents[i]) begin
      tb_top_tests.h.bd_read_row(prior[i].bank, prior[i].set, row);
      clean.push_back(row[prior[i].way*SLOT_BITS+:SLOT_BITS]);
      first = nh_lsb + $urandom_range(NH_BITS - 1);
      row[prior[i].way*SLOT_BITS+first] ^= 1'b1;
      if (i == 0) begin
        second = nh_lsb + (first - nh_lsb + 1 + $urandom_range(NH_BITS - 2)) % NH_BITS;
        row[prior[i].way*SLOT_BITS+second] ^= 1'b1;
      end
      flipped.push_back(row[prior[i].way*SLOT_BITS+:SLOT_BITS]);
      tb_top_tests.h.bd_write_row(prior[i].bank, prior[i].set, row);
      tb_top_tests.h.flag_blocks.push_back(residents[i]);
      tb_top_tests.h.flag_fixed.push_back(-1);
    end
    tb_top_tests.h.ecc_mode = 1;
    tb_top_tests.h.model.remove(poisoned);

    // The walk runs before anything has read the rows
    key = member(target);
    add_route(key, status, maint);
    if (status != ST_OK) tb_top_tests.h.fail($sformatf("walk over errors: INSERT completed %0d", status));
    check_single_copy(key, status, maint);
    locate_all(residents, later);
    locate(key, where);
    moved = count_moved(prior, later);
    if (moved < 1 || moved > 2 || later[1].bank == prior[1].bank && later[2].bank == prior[2].bank &&
        later[3].bank == prior[3].bank)
      tb_top_tests.h.fail($sformatf("walk over errors moved %0d entries, expected an escape route", moved));
    for (int i = 1; i < residents.size(); i++) begin
      bit [SLOT_BITS-1:0] slot;
      tb_top_tests.h.bd_read_row(later[i].bank, later[i].set, row);
      slot = row[later[i].way*SLOT_BITS+:SLOT_BITS];
      if (later[i].bank != prior[i].bank || later[i].set != prior[i].set) begin
        if (slot != clean[i])
          tb_top_tests.h.fail($sformatf("moved route %s arrived as %018h, corrected word %018h",
                                        key_str(residents[i]), slot, clean[i]));
      end else if (where.bank >= 0 && later[i].bank == bank_lo && slot != clean[i]) begin
        tb_top_tests.h.fail($sformatf("route %s in the rewritten row kept its error: %018h",
                                      key_str(residents[i]), slot));
      end
    end
    tb_top_tests.h.bd_read_row(bank_lo, target.row_lo, row);
    raw = row[poison_way*SLOT_BITS+:SLOT_BITS];
    if (raw != flipped[0])
      tb_top_tests.h.fail($sformatf("uncorrectable slot rewritten: %018h, raw word %018h", raw,
                                    flipped[0]));
    expect_ovf(0, "walk over errors");
    $display("[%0d] walk over errors: %0d moved, %0d maintenance cycles", tb_top_tests.h.cycle, moved,
             maint);
    if (moved <= WALK_DEPTH) depth_seen[moved]++;
    walks++;

    // Searches report the rows; the double-bit error reaches the fault queue
    hot = residents;
    hot.push_back(key);
    feed = 1;
    for (int tries = 0; tries < 200; tries++) begin
      repeat (32) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
      if (stat[4:0] != 0) break;
    end
    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    if (stat[4:0] != 1 || !head[31] || head[30:29] != FAULT_UNCORR || head[28:24] != 5'(bank_lo) ||
        head[23:16] != 8'(poison_way) || head[15:0] != 16'(target.row_lo))
      tb_top_tests.h.fail($sformatf(
          "FAULT_STAT %08h FAULT_HEAD %08h, expected kind UNCORR bank %0d set %0d way %0d",
          stat, head, bank_lo, target.row_lo, poison_way));

    // Repair corrects every single-bit slot and keeps the raw word
    repeat (REPAIR_BOUND + 64) @(posedge tb_top_tests.h.clk);
    feed = 0;
    tb_top_tests.h.wait_results();
    for (int i = 1; i < residents.size(); i++) begin
      tb_top_tests.h.bd_read_row(later[i].bank, later[i].set, row);
      if (row[later[i].way*SLOT_BITS+:SLOT_BITS] != clean[i])
        tb_top_tests.h.fail($sformatf("route %s not repaired: %018h, corrected word %018h",
                                      key_str(residents[i]), row[later[i].way*SLOT_BITS+:SLOT_BITS],
                                      clean[i]));
    end
    tb_top_tests.h.bd_read_row(bank_lo, target.row_lo, row);
    if (row[poison_way*SLOT_BITS+:SLOT_BITS] != flipped[0])
      tb_top_tests.h.fail("uncorrectable slot rewritten by repair");
    tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
    if (stat != 1)
      tb_top_tests.h.fail($sformatf("FAULT_STAT %08h after repair, expected the one entry", stat));
    begin
      cpl_t cpl;
      beat_t data[3];
      data = '{0, 0, 0};
      tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, where.bank, where.set, where.way, data,
                                   tb_top_tests.h.next_tag()));
      tb_top_tests.h.last_cpl(cpl);
      if (cpl.beats[0][41:40] != ERR_NONE)
        tb_top_tests.h.fail($sformatf("new route's slot reads back with error class %0d",
                                      cpl.beats[0][41:40]));
      tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, bank_lo, target.row_lo, poison_way, data,
                                   tb_top_tests.h.next_tag()));
      tb_top_tests.h.last_cpl(cpl);
      if (cpl.beats[0][41:40] != ERR_UNC)
        tb_top_tests.h.fail($sformatf("poisoned slot reads back with error class %0d",
                                      cpl.beats[0][41:40]));
    end
    $display("[%0d] errors: flagged results %0d of %0d", tb_top_tests.h.cycle,
             tb_top_tests.h.errors_seen, tb_top_tests.h.results_checked);
  endtask

  // Case: a walk of depth exactly 3. The victims in the new route's rows lead
  // to full rows whose victims lead to full rows again, and only the third
  // victims have a free row, so every choice ends at depth 3.
  task automatic depth3_case();
    group_t target, a_side, ac_side, cd_side, b_side, bg_side, gh_side;
    key_t residents[$], key;
    place_t prior[$], later[$], where;
    int status, maint, moved;
    setup_class(0, 24, 32, 24, 3, 12);
    tb_top_tests.h.measure_accept = 1;
    for (int trial = 0; trial < 4; trial++) begin
      new_group(0, trial, -1, 0, target);
      new_group(0, trial, bank_lo, target.row_lo, a_side);
      new_group(0, trial, bank_hi, a_side.row_hi, ac_side);
      new_group(0, trial, bank_lo, ac_side.row_lo, cd_side);
      new_group(0, trial, bank_hi, target.row_hi, b_side);
      new_group(0, trial, bank_lo, b_side.row_lo, bg_side);
      new_group(0, trial, bank_hi, bg_side.row_hi, gh_side);
      residents.delete();
      fill_row(cd_side, bank_lo, residents);
      fill_row(ac_side, bank_hi, residents);
      fill_row(a_side, bank_lo, residents);
      fill_row(gh_side, bank_hi, residents);
      fill_row(bg_side, bank_lo, residents);
      fill_row(b_side, bank_hi, residents);
      expect_free(bank_lo, target.row_lo, 0, "setup");
      expect_free(bank_hi, target.row_hi, 0, "setup");
      expect_free(bank_hi, a_side.row_hi, 0, "setup");
      expect_free(bank_lo, b_side.row_lo, 0, "setup");
      expect_free(bank_lo, cd_side.row_lo, 0, "setup");
      expect_free(bank_hi, bg_side.row_hi, 0, "setup");
      expect_free(bank_hi, cd_side.row_hi, WAYS, "setup");
      expect_free(bank_lo, gh_side.row_lo, WAYS, "setup");
      if (residents.size() != 6 * WAYS) tb_top_tests.h.fail("setup: rows not filled");
      locate_all(residents, prior);

      key = member(target);
      walk_insert(key, residents, status, maint);
      if (status != ST_OK) tb_top_tests.h.fail($sformatf("depth-3 walk: INSERT completed %0d", status));
      check_single_copy(key, status, maint);
      locate_all(residents, later);
      locate(key, where);
      moved = count_moved(prior, later);
      if (moved != 3) tb_top_tests.h.fail($sformatf("depth-3 walk moved %0d entries", moved));
      if (moved <= WALK_DEPTH) depth_seen[moved]++;
      foreach (residents[i])
        if ((prior[i].bank != later[i].bank || prior[i].set != later[i].set) &&
            !searched.exists(residents[i]))
          tb_top_tests.h.fail($sformatf("moved route %s was not searched during the walk",
                                        key_str(residents[i])));
      expect_ovf(0, "depth-3 walk");
      check_occupancy();
      walks++;
      $display("[%0d] depth-3 walk %0d: %0d moved, %0d maintenance cycles, %0d of %0d cycles taken, %0d routes searched",
               tb_top_tests.h.cycle, trial, moved, maint, maint_cycles, window_cycles, searched.num());
    end
    tb_top_tests.h.measure_accept = 0;
    $display("acceptance at least %0d of 16 over %0d windows", tb_top_tests.h.accept_window_min,
             tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_window_min < MAINT_PERIOD - 1)
      tb_top_tests.h.fail("fewer than 15 searches accepted in a 16-cycle window");
  endtask

  // Every position of the two rows is an eligible victim, so the walk reads
  // its key and 8 victims before it gives up
  task automatic expect_full_depth(int maint, string what);
    if (!$test$plusargs("WALK_READS")) return;
    if (maint < 1 + WALK_DEPTH)
      tb_top_tests.h.fail($sformatf("%s used %0d maintenance cycles, fewer than the %0d reads of a walk to depth %0d",
                                    what, maint, 1 + WALK_DEPTH, WALK_DEPTH));
  endtask

  // Case: 2 x WAYS routes sharing both rows fill them, so no walk can find
  // room. The next one goes to the overflow store, and once that is full the
  // one after completes FULL; the class's rows never change.
  task automatic fail_case();
    group_t target;
    key_t residents[$], key;
    int status, maint, ovf_before, slots;
    setup_class(0, 24, 32, 24, 0, 1);
    tb_top_tests.h.search_rate = 40;
    tb_top_tests.h.search_hit_pct = 90;
    for (int trial = 0; trial < 2; trial++) begin
      new_group(0, trial, -1, 0, target);
      residents.delete();
      fill_both(target, residents);
      expect_free(bank_lo, target.row_lo, 0, "setup");
      expect_free(bank_hi, target.row_hi, 0, "setup");
      if (residents.size() != 2 * WAYS) tb_top_tests.h.fail("setup: rows not filled");
      read_ovf_count(ovf_before);
      snapshot();
      key = member(target);
      add_route(key, status, maint);
      if (status != ST_OK)
        tb_top_tests.h.fail($sformatf("failed walk with the overflow store free: INSERT completed %0d",
                                      status));
      check_single_copy(key, status, maint);
      expect_full_depth(maint, "failed walk");
      expect_unchanged("failed walk");
      expect_absent(key);
      expect_ovf(ovf_before + 1, "failed walk");
      check_occupancy();

      // The route sits in the overflow store, not in the class
      tb_top_tests.h.model.class_slots[walk_class]--;
      tb_top_tests.h.model.ovf_routes++;
      repeat (8) tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), key_len(key), 0));
      $display("[%0d] failed walk %0d: overflow store, %0d maintenance cycles", tb_top_tests.h.cycle,
               trial, maint);
    end

    // Overflow store filled by a length no class covers
    read_ovf_count(ovf_before);
    for (int i = ovf_before; i < OVF_DEPTH; i++) begin
      tb_top_tests.h.insert(0, 7, 12, v4_prefix(32'(i) << 20), 5000 + i);
      if (tb_top_tests.h.cmd_queue.size() > 4) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
    expect_ovf(OVF_DEPTH, "overflow store filled");

    // The model cannot see that the class has no room for this route, so
    // FULL is opened for the one command and checked here
    snapshot();
    key = member(target);
    slots = tb_top_tests.h.model.class_slots[walk_class];
    tb_top_tests.h.model.class_slots[walk_class] = tb_top_tests.h.model.class_capacity(walk_class);
    add_route(key, status, maint);
    tb_top_tests.h.model.class_slots[walk_class] = slots;
    if (status != ST_FULL)
      tb_top_tests.h.fail($sformatf("failed walk with the overflow store full: INSERT completed %0d",
                                    status));
    check_single_copy(key, status, maint);
    expect_full_depth(maint, "failed walk, overflow store full");
    expect_unchanged("failed walk, overflow store full");
    expect_absent(key);
    expect_ovf(OVF_DEPTH, "failed walk, overflow store full");
    check_occupancy();
    repeat (8) tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), key_len(key), 0));
    foreach (residents[i])
      tb_top_tests.h.search_now(0, key_vrf(residents[i]),
                                addr_in(key_addr(residents[i]), key_len(residents[i]), 0));
    $display("[%0d] failed walk, overflow store full: FULL, %0d maintenance cycles",
             tb_top_tests.h.cycle, maint);
    tb_top_tests.h.search_rate = 0;
  endtask

  // Case: repeated inserts of existing expanded routes under saturating
  // searches of their addresses; every result must be the route
  task automatic exists_case();
    key_t routes[$];
    int status, maint, exists_maint, copies;
    cpl_t cpl;
    setup_class(0, 16, 24, 24, 0, 1);
    routes.push_back(make_key(0, 1, 22, v4_prefix(32'h0a01_0400)));
    routes.push_back(make_key(0, 1, 20, v4_prefix(32'h0a02_0000)));
    routes.push_back(make_key(0, 2, 23, v4_prefix(32'hc0a8_0200)));
    foreach (routes[i]) begin
      add_route(routes[i], status, maint);
      copies = tb_top_tests.h.model.copies(0, key_len(routes[i]));
      if (status != ST_OK) tb_top_tests.h.fail($sformatf("INSERT %s completed %0d", key_str(routes[i]),
                                                         status));
      if (maint > ROUTE_MAINT_PER_COPY * copies)
        tb_top_tests.h.fail($sformatf("INSERT %s of %0d copies used %0d maintenance cycles",
                                      key_str(routes[i]), copies, maint));
      $display("[%0d] %s: %0d copies, %0d maintenance cycles", tb_top_tests.h.cycle,
               key_str(routes[i]), copies, maint);
    end
    check_occupancy();

    hot = routes;
    feed = 1;
    repeat (2 * RESULT_LATENCY) @(posedge tb_top_tests.h.clk);
    exists_maint = 0;
    for (int i = 0; i < 60; i++) begin
      key_t key;
      int prior, later;
      key = routes[i % routes.size()];
      read_maint(prior);
      tb_top_tests.h.insert(0, key_vrf(key), key_len(key), key_addr(key), 900 + i);
      tb_top_tests.h.last_cpl(cpl);
      read_maint(later);
      if (status_of(cpl) != ST_EXISTS)
        tb_top_tests.h.fail($sformatf("repeated INSERT %s completed %0d", key_str(key),
                                      status_of(cpl)));
      if (later - prior > exists_maint) exists_maint = later - prior;
      repeat ($urandom_range(20)) @(posedge tb_top_tests.h.clk);
    end
    feed = 0;
    tb_top_tests.h.wait_results();
    $display("[%0d] 60 repeated inserts completed EXISTS, at most %0d maintenance cycles each",
             tb_top_tests.h.cycle, exists_maint);
  endtask

  // Case: chains of rows, each row full of entries that share their other
  // row with the entries of the next, and the last row free. Every victim in
  // a row of the chain has the same row to go to, so a new route's walk from
  // either of its rows moves exactly one entry per row of the chain. Chains
  // one longer than WALK_DEPTH leave the walk no room.
  task automatic chain_case();
    chain_walks(4, 100, 128, 100, 13, 14, 20);
  endtask

  task automatic chain_two_way_case();
    chain_walks(5, 40, 64, 40, 11, 12, 40);
  endtask

  task automatic chain_walks(int c, int min_len, int max_len, int p, int lo, int hi, int vrf_base);
    setup_class(c, min_len, max_len, p, lo, hi);
    for (int depth = 0; depth <= WALK_DEPTH + 1; depth++) begin
      group_t target, link;
      key_t residents[$], kept[$], key;
      place_t prior[$], later[$];
      int status, maint, moved, ovf_before;
      new_group(1, vrf_base + depth, -1, 0, target);
      for (int side = 0; side < 2; side++) begin
        int bank, set;
        bank = side ? bank_hi : bank_lo;
        set = side ? target.row_hi : target.row_lo;
        for (int step = 0; step < depth; step++) begin
          new_group(1, vrf_base + depth, bank, set, link);
          kept.delete();
          fill_row(link, bank, kept);
          if (kept.size() != WAYS / entry_ways())
            tb_top_tests.h.fail("setup: chain row not filled");
          foreach (kept[i]) residents.push_back(kept[i]);
          set = (bank == bank_lo) ? link.row_hi : link.row_lo;
          bank = (bank == bank_lo) ? bank_hi : bank_lo;
        end
        expect_free(bank, set, WAYS / entry_ways(), "setup: chain end");
      end
      if (depth > 0) begin
        expect_free(bank_lo, target.row_lo, 0, "setup");
        expect_free(bank_hi, target.row_hi, 0, "setup");
      end
      locate_all(residents, prior);
      read_ovf_count(ovf_before);

      key = member(target);
      walk_insert(key, residents, status, maint);
      if (status != ST_OK)
        tb_top_tests.h.fail($sformatf("chain of %0d: INSERT completed %0d", depth, status));
      check_single_copy(key, status, maint);
      locate_all(residents, later);
      moved = count_moved(prior, later);
      if (depth <= WALK_DEPTH) begin
        place_t where;
        locate(key, where);
        if (moved != depth)
          tb_top_tests.h.fail($sformatf("chain of %0d: walk moved %0d entries", depth, moved));
        expect_ovf(ovf_before, "chain walk");
        walks++;
        depth_seen[moved]++;
      end else begin
        if (moved != 0)
          tb_top_tests.h.fail($sformatf("chain of %0d: failed walk moved %0d entries", depth, moved));
        expect_absent(key);
        expect_ovf(ovf_before + 1, "failed chain walk");
        tb_top_tests.h.model.class_slots[walk_class] -= entry_ways();
        tb_top_tests.h.model.ovf_routes++;
      end
      check_occupancy();
      $display("[%0d] class %0d, chain of %0d: %0d moved, %0d maintenance cycles",
               tb_top_tests.h.cycle, c, depth, moved, maint);
    end
  endtask

  function automatic string case_text(string name);
    case (name)
      "four_way": return "four-way IPv6 entries displaced at depth 1 or 2";
      "revisit": return "walks of depth 1 to 8 that meet a row twice at depth 3 or more";
      "ecc": return "a walk over single-bit errors beside an uncorrectable slot, then repair";
      "depth3": return "walks of exactly depth 3 under saturating searches of every route in their rows";
      "fail": return "walks that find no room, with the overflow store free and then full";
      "exists": return "repeated inserts of existing expanded routes under saturating searches";
      "chain": return "four-way walks along chains of every depth from 0 to 8, and one past";
      "chain_two_way": return "two-way walks along chains of every depth from 0 to 8, and one past";
      default: return "";
    endcase
  endfunction

  initial if ($test$plusargs("top_walk")) begin
    string name;
    if (!$value$plusargs("WALK_CASE=%s", name)) name = "";
    tb_top_tests.h.max_cycles = 1_500_000;
    tb_top_tests.h.search_vrf_max = 7;
    tb_top_tests.h.start();
    $display("walk case %s: %s", name, case_text(name));
    case (name)
      "four_way": four_way_case();
      "revisit": revisit_case();
      "ecc": ecc_case();
      "depth3": depth3_case();
      "fail": fail_case();
      "exists": exists_case();
      "chain": chain_case();
      "chain_two_way": chain_two_way_case();
      default: tb_top_tests.h.fail($sformatf("unknown walk case '%s'", name));
    endcase
    report_walks();
    tb_top_tests.h.finish();
  end
endmodule
