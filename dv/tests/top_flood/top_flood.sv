// Memory-error flood under commands and saturating searches
// The harness's paths into the RAM models, for tools that compile each file alone
`ifndef WTN_BANK_MEM
`define WTN_BANK_MEM(b) dut.g_bank[b].u_bank.u_ram.mem
`endif
`ifndef WTN_DEF_V4_MEM
`define WTN_DEF_V4_MEM dut.u_arb.u_def_v4.mem
`endif
`ifndef WTN_DEF_V6_MEM
`define WTN_DEF_V6_MEM dut.u_arb.u_def_v6.mem
`endif

module top_flood;
  import wtn_tb_pkg::*;

  localparam int REPAIR_BOUND = 4096;
  localparam int SCRUB_OWED_MAX = 15;

  // A search accepted in cycle t reads its rows in cycle t + 3
  localparam int READ_DELAY = 3;

  // Command bounds, from the beat with tlast to the completion, and the
  // longest wait of a default-table access
`ifdef WTN_REDUCED
  localparam int INSERT_SINGLE = 1342;
  localparam int INSERT_PER_COPY = 1326;
  localparam int INSERT_PER_CHECK = 495;
  localparam int UPDATE_PER_COPY = 760;
  localparam int DEF_ACCESS_WAIT = 783;
`else
  localparam int INSERT_SINGLE = 10174;
  localparam int INSERT_PER_COPY = 10158;
  localparam int INSERT_PER_CHECK = 4911;
  localparam int UPDATE_PER_COPY = 4728;
  localparam int DEF_ACCESS_WAIT = 5199;
`endif
  localparam int INSERT_FIXED = 32;
  localparam int UPDATE_FIXED = 48;

  // Copies read in one transaction of an INSERT's check phase
  localparam int CHECK_GROUP = 8;

  // The access takes one maintenance cycle after its wait, and busy falls
  // once its read response is in, seven cycles later
  localparam int DEF_ACCESS_SLACK = 16;

  // A scrub read's response, counted as part of the read
  localparam int RESPONSE_SLACK = 16;

  // Class layout and table. The full size has a two-bank IPv4 class whose
  // hot rows are shared by a cluster of routes, so inserts there walk; the
  // reduced size is small enough to walk anywhere.
`ifdef WTN_REDUCED
  localparam int V4_MIN = 3;
  localparam int V4_MAX = 8;
  localparam int HOT_CLASS = 1;
  localparam int HOT_ROUTES = 0;
  localparam int ROUTES = 20;
  localparam int DEF_VRF_SCRUB = 2;
  localparam int DEF_VRF_SEARCH = 3;
  localparam int V6_PCT = 15;
`else
  localparam int V4_MIN = 20;
  localparam int V4_MAX = 32;
  localparam int HOT_CLASS = 1;
  localparam int HOT_ROUTES = 30;
  localparam int ROUTES = 1500;
  localparam int DEF_VRF_SCRUB = 40;
  localparam int DEF_VRF_SEARCH = 41;
  localparam int V6_PCT = 40;
`endif
  localparam int VRF_MAX = VRFS > 4 ? 3 : 1;
  localparam int DEF_CMD_VRF = VRF_MAX + 1;
  localparam int DEF_READ_VRF = VRF_MAX + 2;

  int table_routes = ROUTES;

  initial void'($value$plusargs("ROUTES=%d", table_routes));

  // Flip outcomes
  localparam int OPEN = 0;
  localparam int REPAIRED = 1;
  localparam int REWRITTEN = 2;

  typedef struct {
    bit is_default;
    bit family;
    int vrf;
    addr_t addr;
    int bank;
    int set;
    int way;
    int position;
    bit [SLOT_BITS-1:0] clean;
    bit [SLOT_BITS-1:0] faulty;
    int injected;
    int reported;
    int fixed;
    int outcome;
    int rereads;
  } flip_t;

  flip_t flips[$];
  int open_flips[NUM_BANKS+2][$];

  // Bits that repair has corrected, with the word it wrote back and the
  // cycle in which the write was seen. Repair takes a second flip of a bit
  // it has just corrected for a stuck bit when the flip is read within the
  // stuck window of its write, so the injector leaves such a bit alone
  // until more than STUCK_WINDOW cycles after it saw the write. Inside the
  // window a bank slot is forgotten once it holds other contents, which only
  // an update writes. A default entry under flips is never updated here,
  // since no command writes those VRFs' defaults, so every correction in
  // the default queue is a repair, and an entry is also forgotten after the
  // queue has corrected two other entries since.
  typedef struct {
    int position;
    bit [SLOT_BITS-1:0] word;
    int cycle;
  } mended_t;

  mended_t mended[int][$];
  int def_mended_slot[$];
  int def_mended_cycle[$];
  int blocked_draws = 0;

  // Repaired bank slots, oldest first. Now and then the injector flips the
  // corrected bit of the newest one whose window has passed, so that a
  // second flip of a repaired bit is certain to be measured.
  localparam int REFLIP_ODDS = 8;
  int reflip_queue[NUM_BANKS][$];
  int reflip_count = 0;
  int reflip_soonest = -1;
  int watch[key_t];
  int def_watch[int];
  int flag_id[int];
  int flag_accept[int];

  // Flip statistics
  int worst_repair = -1;
  int worst_repair_id = -1;
  int worst_from_flip = -1;
  int worst_report_delay = -1;
  int repaired_count = 0;
  int rewritten_count = 0;
  int unread_count = 0;
  int reread_count = 0;
  int flag_checks = 0;
  int drops_seen = 0;
  int per_bank_cap = REPAIR_DEPTH;

  // The repair bound holds with SCRUB_RATE 0 or at least 256
  bit repair_bound_applies = 1;

  // Command timing, from the last beat accepted to the first completion beat
  typedef struct {
    int op;
    bit family;
    int len;
    int copies;
    int accept;
  } timed_t;

  timed_t timed[$];
  bit cpl_open = 0;
  int last_cpl = 0;
  int cmd_worst[8];
  int cmd_worst_service[8];
  int cmd_count[8];
  int cmd_worst_copies[8];
  bit check_cmd_bound = 0;

  // +top_flood runs the case named by +CASE (flood, defaults or scrub); the
  // monitors sleep in the other tests of the shared build
  bit active = $test$plusargs("top_flood");
  string flood_case = "flood";

  initial void'($value$plusargs("CASE=%s", flood_case));

  function automatic key_t search_key(bit family, int vrf, addr_t addr);
    return make_key(family, vrf, family_bits(family), addr);
  endfunction

  function automatic int default_key(bit family, int vrf);
    return family * VRFS + vrf;
  endfunction

  function automatic int slot_id(int bank, int set, int way);
    if (bank >= NUM_BANKS) return NUM_BANKS * SETS * WAYS + (bank - NUM_BANKS) * VRFS + set;
    return (bank * SETS + set) * WAYS + way;
  endfunction

  // Other default entries corrected after cycle, counted once each
  function automatic int def_mended_since(int id, int cycle);
    int seen[int];
    foreach (def_mended_slot[i])
      if (def_mended_cycle[i] > cycle && def_mended_slot[i] != id) seen[def_mended_slot[i]] = 1;
    return seen.num();
  endfunction

  // The write was seen at a falling edge in cycle m, so it came in cycle
  // m - 1, and a flip made now is first read in this cycle or later
  function automatic bit in_window(int seen);
    return tb_top_tests.h.cycle - seen <= STUCK_WINDOW;
  endfunction

  function automatic bit mended_bit(int bank, int set, int way, int position,
                                    bit [SLOT_BITS-1:0] now);
    int id;
    id = slot_id(bank, set, way);
    if (!mended.exists(id)) return 0;
    foreach (mended[id][i])
      if (mended[id][i].position == position && mended[id][i].word == now &&
          in_window(mended[id][i].cycle) &&
          (bank < NUM_BANKS || def_mended_since(id, mended[id][i].cycle) < RECENT_DEPTH))
        return 1;
    return 0;
  endfunction

  // Count a flip of a bit that repair corrected, in a slot still holding the
  // word repair wrote, once every such repair is past its window
  function automatic void note_reflip(int bank, int set, int way, int position,
                                      bit [SLOT_BITS-1:0] now);
    int id, newest;
    id = slot_id(bank, set, way);
    if (!mended.exists(id)) return;
    newest = -1;
    foreach (mended[id][i])
      if (mended[id][i].position == position && mended[id][i].word == now) begin
        if (in_window(mended[id][i].cycle)) return;
        if (mended[id][i].cycle > newest) newest = mended[id][i].cycle;
      end
    if (newest < 0) return;
    reflip_count++;
    if (reflip_soonest < 0 || tb_top_tests.h.cycle - newest + 1 < reflip_soonest)
      reflip_soonest = tb_top_tests.h.cycle - newest + 1;
  endfunction

  function automatic void note_mended(int id);
    int key;
    key = slot_id(flips[id].bank, flips[id].set, flips[id].way);
    mended[key].push_back('{flips[id].position, flips[id].clean, tb_top_tests.h.cycle});
    if (flips[id].is_default) begin
      def_mended_slot.push_back(key);
      def_mended_cycle.push_back(tb_top_tests.h.cycle);
    end else reflip_queue[flips[id].bank].push_back(id);
  endfunction

  // An expanded route keeps its copy count when a copy finds no room and it
  // goes to the overflow store. A route of no class, one of more than 256
  // copies and a /0 count as one copy, and model.copies gives 0 for them.
  function automatic int cmd_bound(int op, int copies);
    int n;
    n = copies > 0 ? copies : 1;
    if (op == OP_INSERT && n == 1) return INSERT_SINGLE;
    if (op == OP_INSERT)
      return INSERT_PER_COPY * n + INSERT_PER_CHECK * ((n + CHECK_GROUP - 1) / CHECK_GROUP) +
          INSERT_FIXED;
    return UPDATE_PER_COPY * n + UPDATE_FIXED;
  endfunction

  // Searches, results and commands seen at the ports

  always @(posedge tb_top_tests.h.clk) begin
    if (active && tb_top_tests.h.rst_n) begin
      if (tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready) search_seen();
      if (tb_top_tests.h.m_result_valid && tb_top_tests.h.m_result_ready) result_seen();
      if (tb_top_tests.h.s_cmd_tvalid && tb_top_tests.h.s_cmd_tready && tb_top_tests.h.s_cmd_tlast)
        command_seen();
      if (tb_top_tests.h.m_cpl_tvalid && tb_top_tests.h.m_cpl_tready) begin
        if (!cpl_open) completion_seen();
        cpl_open = !tb_top_tests.h.m_cpl_tlast;
      end
    end
  end

  function automatic void note_read(int id, int tag);
    if (flips[id].outcome != OPEN) return;
    if (flips[id].reported < 0) flips[id].reported = tb_top_tests.h.cycle + READ_DELAY;
    flag_id[tag] = id;
    flag_accept[tag] = tb_top_tests.h.cycle;
  endfunction

  function automatic void search_seen();
    key_t key;
    int dkey;
    int tag;
    tag = int'(tb_top_tests.h.s_search_tag);
    key = search_key(tb_top_tests.h.s_search_family, int'(tb_top_tests.h.s_search_vrf),
                     tb_top_tests.h.s_search_addr);
    dkey = default_key(tb_top_tests.h.s_search_family, int'(tb_top_tests.h.s_search_vrf));
    if (watch.exists(key)) note_read(watch[key], tag);
    if (def_watch.exists(dkey)) note_read(def_watch[dkey], tag);
  endfunction

  // A search that read a faulty row before its repair must carry the flag
  function automatic void result_seen();
    int tag;
    int id;
    tag = int'(tb_top_tests.h.m_result_tag);
    if (!flag_id.exists(tag)) return;
    id = flag_id[tag];
    flag_checks++;
    if ((flips[id].fixed < 0 || flag_accept[tag] + READ_DELAY < flips[id].fixed - 2) &&
        !tb_top_tests.h.m_result_error)
      tb_top_tests.h.fail($sformatf(
          "search accepted at %0d read %s with a flipped bit (injected at %0d) and returned no error flag",
          flag_accept[tag], where(id), flips[id].injected));
    flag_id.delete(tag);
    flag_accept.delete(tag);
  endfunction

  function automatic void command_seen();
    timed_t entry;
    entry.op = tb_top_tests.h.cmd_current.op;
    entry.family = tb_top_tests.h.cmd_current.family;
    entry.len = tb_top_tests.h.cmd_current.len;
    entry.copies = tb_top_tests.h.model.command_is_route(entry.op) ?
        tb_top_tests.h.model.copies(entry.family, entry.len) : 0;
    entry.accept = tb_top_tests.h.cycle;
    timed.push_back(entry);
  endfunction

  function automatic void start_measuring();
    check_cmd_bound = 1;
    foreach (cmd_count[op]) begin
      cmd_count[op] = 0;
      cmd_worst[op] = 0;
      cmd_worst_service[op] = 0;
      cmd_worst_copies[op] = 0;
    end
  endfunction

  function automatic void completion_seen();
    timed_t entry;
    int taken, service, op;
    if (timed.size() == 0) return;
    entry = timed.pop_front();
    op = entry.op & 7;
    taken = tb_top_tests.h.cycle - entry.accept;
    service = tb_top_tests.h.cycle - (entry.accept > last_cpl ? entry.accept : last_cpl);
    last_cpl = tb_top_tests.h.cycle;
    cmd_count[op]++;
    if (taken > cmd_worst[op]) begin
      cmd_worst[op] = taken;
      cmd_worst_copies[op] = entry.copies;
    end
    if (service > cmd_worst_service[op]) cmd_worst_service[op] = service;
    if (check_cmd_bound && tb_top_tests.h.model.command_is_route(entry.op) &&
        taken > cmd_bound(entry.op, entry.copies))
      tb_top_tests.h.fail($sformatf(
          "command op %0d /%0d (%0d copies) completed %0d cycles after its last beat, bound %0d",
          entry.op, entry.len, entry.copies, taken, cmd_bound(entry.op, entry.copies)));
  endfunction

  // Flip tracking

  function automatic string where(int id);
    if (flips[id].is_default)
      return $sformatf("the IPv%0d default entry of VRF %0d", flips[id].family ? 6 : 4,
                       flips[id].vrf);
    return $sformatf("bank %0d set %0d way %0d bit %0d", flips[id].bank, flips[id].set,
                     flips[id].way, flips[id].position);
  endfunction

  // The slot or entry as it stands now decides the flip's state. A write
  // by a command re-encodes the slot from its corrected data, so any word
  // other than the faulty one must be the clean word or new contents.
  function automatic void settle(int id, bit [SLOT_BITS-1:0] now);
    bit [SLOT_BITS-1:0] clean, faulty;
    int taken;
    clean = flips[id].clean;
    faulty = flips[id].faulty;
    if (now == faulty) return;
    flips[id].fixed = tb_top_tests.h.cycle - 1;
    if (now == clean) begin
      flips[id].outcome = REPAIRED;
      repaired_count++;
      note_mended(id);
    end else if (!flips[id].is_default && now[SLOT_DATA_BITS-1:0] != clean[SLOT_DATA_BITS-1:0] &&
                 now[SLOT_DATA_BITS-1:0] != faulty[SLOT_DATA_BITS-1:0]) begin
      flips[id].outcome = REWRITTEN;
      rewritten_count++;
    end else begin
      flips[id].outcome = REWRITTEN;
      tb_top_tests.h.fail($sformatf("%s rewritten as %018h, clean %018h, flipped %018h", where(id),
                                    now, clean, faulty));
    end
    if (flips[id].reported < 0) begin
      unread_count++;
      return;
    end
    taken = flips[id].fixed - flips[id].reported;

    // From the flip itself, a figure no earlier read can beat
    if (flips[id].rereads == 0) begin
      if (flips[id].fixed - flips[id].injected > worst_from_flip)
        worst_from_flip = flips[id].fixed - flips[id].injected;
      if (flips[id].reported - flips[id].injected > worst_report_delay)
        worst_report_delay = flips[id].reported - flips[id].injected;
    end
    if (taken > worst_repair) begin
      worst_repair = taken;
      worst_repair_id = id;
    end
    if (taken > REPAIR_BOUND && repair_bound_applies)
      tb_top_tests.h.fail($sformatf(
          "%s corrected %0d cycles after the read that reported it (cycle %0d), bound %0d",
          where(id), taken, flips[id].reported, REPAIR_BOUND));
  endfunction

  function automatic void close_flips(int bank);
    int keep[$];
    foreach (open_flips[bank][i]) begin
      int id;
      id = open_flips[bank][i];
      if (flips[id].outcome == OPEN) keep.push_back(id);
      else if (flips[id].is_default) def_watch.delete(default_key(flips[id].family, flips[id].vrf));
      else watch.delete(search_key(flips[id].family, flips[id].vrf, flips[id].addr));
    end
    open_flips[bank] = keep;
  endfunction

  // Every open flip looked at in every cycle, straight from the RAM models
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_watch
    always @(negedge tb_top_tests.h.clk) begin
      if (open_flips[b].size() > 0) begin
        foreach (open_flips[b][i]) begin
          int id;
          bit [ROW_BITS-1:0] row;
          id = open_flips[b][i];
          row = tb_top_tests.h.`WTN_BANK_MEM(b)[flips[id].set];
          settle(id, row[flips[id].way*SLOT_BITS+:SLOT_BITS]);
        end
        close_flips(b);
      end
    end
  end

  always @(negedge tb_top_tests.h.clk) begin
    for (int f = 0; f < 2; f++) begin
      if (open_flips[NUM_BANKS+f].size() == 0) continue;
      foreach (open_flips[NUM_BANKS+f][i]) begin
        int id;
        bit [DEF_BITS-1:0] entry;
        id = open_flips[NUM_BANKS+f][i];
        entry = f ? tb_top_tests.h.`WTN_DEF_V6_MEM[flips[id].vrf] :
            tb_top_tests.h.`WTN_DEF_V4_MEM[flips[id].vrf];
        settle(id, SLOT_BITS'(entry));
      end
      close_flips(NUM_BANKS + f);
    end
  end

  function automatic int open_count();
    int count;
    count = 0;
    foreach (open_flips[b]) count += open_flips[b].size();
    return count;
  endfunction

  // The newest repaired slot of a bank whose window has passed, drawn now
  // and then, or -1. Older slots are dropped with it, and the slot must be
  // free of open flips and watched searches.
  function automatic int next_reflip(int bank);
    int id;
    id = -1;
    if (reflip_queue[bank].size() == 0 || $urandom_range(REFLIP_ODDS - 1) != 0) return -1;
    for (int i = reflip_queue[bank].size() - 1; i >= 0 && id < 0; i--)
      if (!in_window(flips[reflip_queue[bank][i]].fixed + 1)) begin
        id = reflip_queue[bank][i];
        repeat (i + 1) void'(reflip_queue[bank].pop_front());
      end
    if (id < 0) return -1;
    if (watch.exists(search_key(flips[id].family, flips[id].vrf, flips[id].addr))) return -1;
    foreach (open_flips[bank][i]) if (flips[open_flips[bank][i]].set == flips[id].set) return -1;
    return id;
  endfunction

  // Single-bit flip in a row that one search will read: the search's own
  // set in the bank, for an address inside a committed route half the time,
  // or a repaired bit flipped again
  task automatic flip_row(int bank, bit queue_search);
    flip_t flip;
    bit [ROW_BITS-1:0] row;
    int c;
    int again;
    key_t key;
    c = tb_top_tests.h.bank_owner[bank];
    flip.is_default = 0;
    flip.family = c >= FAMILY_CLASSES;
    flip.bank = bank;
    again = next_reflip(bank);
    if (again >= 0) begin
      flip.vrf = flips[again].vrf;
      flip.addr = flips[again].addr;
      flip.set = flips[again].set;
      key = search_key(flip.family, flip.vrf, flip.addr);
    end
    else for (int tries = 0; tries < 100; tries++) begin
      bit taken;
      flip.vrf = $urandom_range(VRF_MAX);
      flip.addr = random_addr(flip.family);
      if ($urandom_range(1) && tb_top_tests.h.model.route_list.size() > 0) begin
        for (int i = 0; i < 20; i++) begin
          key_t route;
          route = tb_top_tests.h.model.random_route();
          if (key_len(route) == 0 ||
              tb_top_tests.h.model.class_of(key_family(route), key_len(route)) != c)
            continue;
          flip.vrf = key_vrf(route);
          flip.addr = addr_in(key_addr(route), key_len(route), flip.family);
          break;
        end
      end
      flip.set = int'(tb_top_tests.h.model.copy_set(c, flip.vrf, flip.addr, bank));
      key = search_key(flip.family, flip.vrf, flip.addr);
      taken = watch.exists(key);
      foreach (open_flips[bank][i]) if (flips[open_flips[bank][i]].set == flip.set) taken = 1;
      if (!taken) break;
      if (tries == 99) return;
    end
    flip.way = again >= 0 ? flips[again].way : $urandom_range(WAYS - 1);

    // Read, flip and write back in one step, so that no write slips between.
    // A slot updated since its repair is no longer a re-flip.
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_read_row(bank, flip.set, row);
    flip.position = -1;
    if (again >= 0) begin
      if (row[flip.way*SLOT_BITS+:SLOT_BITS] != flips[again].clean ||
          mended_bit(bank, flip.set, flip.way, flips[again].position,
                     row[flip.way*SLOT_BITS+:SLOT_BITS]))
        return;
      flip.position = flips[again].position;
    end
    else for (int tries = 0; tries < 4 * SLOT_BITS && flip.position < 0; tries++) begin
      flip.position = $urandom_range(SLOT_BITS - 1);
      if (mended_bit(bank, flip.set, flip.way, flip.position, row[flip.way*SLOT_BITS+:SLOT_BITS]))
      begin
        blocked_draws++;
        flip.position = -1;
        if (tries % SLOT_BITS == SLOT_BITS - 1) flip.way = (flip.way + 1) % WAYS;
      end
    end
    if (flip.position < 0) return;
    note_reflip(bank, flip.set, flip.way, flip.position, row[flip.way*SLOT_BITS+:SLOT_BITS]);
    flip.clean = row[flip.way*SLOT_BITS+:SLOT_BITS];
    row[flip.way*SLOT_BITS+flip.position] ^= 1'b1;
    tb_top_tests.h.bd_write_row(bank, flip.set, row);
    flip.faulty = row[flip.way*SLOT_BITS+:SLOT_BITS];
    flip.injected = tb_top_tests.h.cycle;
    flip.reported = -1;
    flip.fixed = -1;
    flip.outcome = OPEN;
    flip.rereads = 0;
    flips.push_back(flip);
    open_flips[bank].push_back(flips.size() - 1);
    watch[key] = flips.size() - 1;
    if (queue_search) tb_top_tests.h.search_now(flip.family, flip.vrf, flip.addr);
  endtask

  task automatic flip_default(bit family, int vrf, bit queue_search);
    @(negedge tb_top_tests.h.clk);
    flip_default_now(family, vrf, queue_search);
  endtask

  // Called at a falling edge; the harness's backdoor is not reentrant, so
  // two entries flipped in one cycle are flipped one after the other
  task automatic flip_default_now(bit family, int vrf, bit queue_search);
    flip_t flip;
    bit [DEF_BITS-1:0] entry;
    if (def_watch.exists(default_key(family, vrf))) return;
    flip.is_default = 1;
    flip.family = family;
    flip.vrf = vrf;
    flip.addr = '0;
    flip.bank = NUM_BANKS + family;
    flip.set = vrf;
    flip.way = 0;
    tb_top_tests.h.bd_read_def(family, vrf, entry);
    flip.position = -1;
    for (int tries = 0; tries < 4 * DEF_BITS && flip.position < 0; tries++) begin
      flip.position = $urandom_range(DEF_BITS - 1);
      if (mended_bit(flip.bank, vrf, 0, flip.position, SLOT_BITS'(entry))) begin
        blocked_draws++;
        flip.position = -1;
      end
    end
    if (flip.position < 0) return;
    note_reflip(flip.bank, vrf, 0, flip.position, SLOT_BITS'(entry));
    flip.clean = SLOT_BITS'(entry);
    entry[flip.position] ^= 1'b1;
    tb_top_tests.h.bd_write_def(family, vrf, entry);
    flip.faulty = SLOT_BITS'(entry);
    flip.injected = tb_top_tests.h.cycle;
    flip.reported = -1;
    flip.fixed = -1;
    flip.outcome = OPEN;
    flip.rereads = 0;
    flips.push_back(flip);
    open_flips[NUM_BANKS+family].push_back(flips.size() - 1);
    def_watch[default_key(family, vrf)] = flips.size() - 1;
    if (queue_search) tb_top_tests.h.search_now(family, vrf, random_addr(family));
  endtask

  // A drop seen by a counter read finishing at cycle seen may have hit any
  // open flip read before then, so each of those waits for a later read
  task automatic rearm(int seen);
    foreach (open_flips[b])
      foreach (open_flips[b][i]) begin
        int id;
        id = open_flips[b][i];
        if (flips[id].reported < 0 || flips[id].reported > seen) continue;
        flips[id].reported = -1;
        flips[id].rereads++;
        reread_count++;
        if (flips[id].is_default)
          tb_top_tests.h.search_now(flips[id].family, flips[id].vrf, random_addr(flips[id].family));
        else tb_top_tests.h.search_now(flips[id].family, flips[id].vrf, flips[id].addr);
      end
  endtask

  bit polling = 0;
  bit def_port_wanted = 0;
  int dropped_start = 0;
  int dropped_last = 0;

  task automatic poll_dropped();
    int value;
    tb_top_tests.h.read_counter(CNT_DROPPED, dropped_start);
    dropped_last = dropped_start;
    polling = 1;
    while (polling) begin
      while (def_port_wanted) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_counter(CNT_DROPPED, value);
      if (value != dropped_last) begin
        drops_seen += value - dropped_last;
        rearm(tb_top_tests.h.cycle);
        dropped_last = value;
      end

      // Let other register accesses take the port between reads
      repeat (2) @(posedge tb_top_tests.h.clk);
    end
  endtask

  // Flips still open once the drain is over, long after any drop was counted
  task automatic check_open(string phase);
    foreach (open_flips[b])
      foreach (open_flips[b][i]) begin
        int id;
        id = open_flips[b][i];
        if (flips[id].reported >= 0)
          tb_top_tests.h.fail($sformatf("%s: %s still faulty %0d cycles after the read that reported it",
                                        phase, where(id), tb_top_tests.h.cycle - flips[id].reported));
        else
          tb_top_tests.h.fail($sformatf("%s: %s still faulty, flipped at %0d and not read since the last drop",
                                        phase, where(id), flips[id].injected));
      end
  endtask

  // Wait until every flip has closed, for three repair bounds at most
  task automatic drain_flips(string phase);
    int start;
    start = tb_top_tests.h.cycle;
    while (open_count() > 0 && tb_top_tests.h.cycle - start < 3 * REPAIR_BOUND)
      @(posedge tb_top_tests.h.clk);
    check_open(phase);
  endtask

  // Class layout and table

  task automatic layout();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, V4_MIN, V4_MAX, 5, 2);
    tb_top_tests.h.own(0, 2, 0);
`else
    tb_top_tests.h.model.set_class(0, V4_MIN, 24, 24, 4);
    tb_top_tests.h.model.set_class(1, 25, V4_MAX, 25, 2);
    tb_top_tests.h.model.set_class(4, 28, 64, 32, 4);
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 6);
    tb_top_tests.h.own(0, 4, 0);
    tb_top_tests.h.own(4, 2, 1);
    tb_top_tests.h.own(6, 4, 4);
    tb_top_tests.h.own(10, 6, 5);
    tb_top_tests.h.model.crowded[HOT_CLASS] = 1;
`endif
    tb_top_tests.h.configure();
  endtask

  // Route lengths with at most four copies
  function automatic int random_len(bit family);
`ifdef WTN_REDUCED
    return family ? $urandom_range(1, V6_BITS) : $urandom_range(V4_MIN, V4_MAX);
`else
    if (!family) return $urandom_range(22, V4_MAX);
    return $urandom_range(99) < 50 ? $urandom_range(30, 64) : $urandom_range(65, 128);
`endif
  endfunction

  // Hot cluster: IPv4 routes whose two candidate rows both fall among four
  // sets of the two-bank class, so the cluster's eight rows fill and walk
  key_t hot[$];
  int hot_base = 0;

  function automatic addr_t hot_prefix(int vrf);
    int c, first_bank, second_bank;
    addr_t prefix;
    bit [SET_BITS-1:0] s0, s1, target;
    int p;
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
      s0 = tb_top_tests.h.model.copy_set(c, vrf, prefix, first_bank);
      s1 = tb_top_tests.h.model.copy_set(c, vrf, prefix, second_bank);
      if ((s0 >> 2) != (SET_BITS'(hot_base) >> 2) || (s1 >> 2) != (SET_BITS'(hot_base) >> 2))
        $fatal(1, "TEST FAILED: hot prefix construction left the cluster");
      return prefix;
    end
    $fatal(1, "TEST FAILED: no hot prefix found");
    return '0;
  endfunction

  function automatic key_t hot_route();
    addr_t prefix;
    int len;
    len = $urandom_range(25, V4_MAX);
    prefix = hot_prefix(0) | (random_addr(0) & ~prefix_mask(25));
    return make_key(0, 0, len, prefix);
  endfunction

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

  // One command of the background stream
  task automatic next_command();
    int draw;
    key_t key;
    draw = $urandom_range(99);

    // Hot cluster: keep it full, turning its routes over
    if (HOT_ROUTES > 0 && draw < 30) begin
      if (hot.size() < HOT_ROUTES || $urandom_range(1)) begin
        key = hot_route();
        hot.push_back(key);
        send_key(OP_INSERT, key);
      end else begin
        int pick;
        pick = $urandom_range(hot.size() - 1);
        key = hot[pick];
        if (busy_key(key)) return;
        if ($urandom_range(3) == 0) send_key(OP_MODIFY, key);
        else begin
          send_key(OP_DELETE, key);
          hot.delete(pick);
        end
      end
      return;
    end

    // Defaults of a VRF no flip touches
    if (draw < 34) begin
      key = make_key($urandom_range(1), DEF_CMD_VRF, 0, '0);
      send_key($urandom_range(OP_INSERT, OP_MODIFY), key);
      return;
    end

    if (tb_top_tests.h.model.routes.num() < table_routes || draw < 60) begin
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

  bit commands_on = 0;

  // Default-table reads through DEF_CMD, each timed from the DEF_CMD write
  // to the DEF_STATUS read that sees busy low
  bit def_reads_on = 0;
  int def_reads = 0;
  int def_worst = 0;

  // The counter polls hold back while this stream waits for the port, or
  // their back-to-back reads could keep it out
  task automatic def_write(logic [11:0] addr, logic [31:0] data);
    def_port_wanted = 1;
    tb_top_tests.h.write_ok(addr, data);
    def_port_wanted = 0;
  endtask

  task automatic def_read(logic [11:0] addr, output logic [31:0] data);
    def_port_wanted = 1;
    tb_top_tests.h.read_ok(addr, data);
    def_port_wanted = 0;
  endtask

  task automatic def_read_stream();
    def_reads_on = 1;
    while (def_reads_on) begin
      logic [31:0] status, data;
      int sent, written, busy_seen, expected_nh;
      bit family;
      family = $urandom_range(1);
      def_write(REG_DEF_ADDR, {15'b0, family, 16'(DEF_READ_VRF)});
      sent = tb_top_tests.h.cycle;
      def_write(REG_DEF_CMD, 1);
      written = tb_top_tests.h.cycle;
      busy_seen = written;
      do begin
        int start;
        start = tb_top_tests.h.cycle;
        def_read(REG_DEF_STATUS, status);
        if (status[0]) busy_seen = start;
        repeat (2) @(posedge tb_top_tests.h.clk);
      end while (status[0] && tb_top_tests.h.cycle - sent < 4 * DEF_ACCESS_WAIT + 1000);
      def_reads++;
      if (tb_top_tests.h.cycle - sent > def_worst) def_worst = tb_top_tests.h.cycle - sent;

      // busy_seen - written is a lower bound of the time busy stayed high
      if (status[0] || busy_seen - written > DEF_ACCESS_WAIT + DEF_ACCESS_SLACK)
        tb_top_tests.h.fail($sformatf("DEF_CMD read still busy %0d cycles after the write, wait bound %0d",
                                      busy_seen - written, DEF_ACCESS_WAIT));
      def_read(REG_DEF_DATA, data);
      expected_nh = tb_top_tests.h.model.routes[make_key(family, DEF_READ_VRF, 0, '0)];
      if (data[31] != 1'b1 || data[NH_BITS-1:0] != NH_BITS'(expected_nh) || status[2:1] != 0)
        tb_top_tests.h.fail($sformatf("DEF_CMD read of VRF %0d family %0d: DEF_DATA %08h DEF_STATUS %08h, next hop %0d expected",
                                      DEF_READ_VRF, family, data, status, expected_nh));
      repeat ($urandom_range(200, 1000)) @(posedge tb_top_tests.h.clk);
    end
  endtask

  // The bounds hold for a command sent with no earlier one queued or
  // running, so each waits for the completion before it
  task automatic command_stream();
    commands_on = 1;
    while (commands_on) begin
      tb_top_tests.h.wait_cmds();
      if (commands_on) next_command();
      @(posedge tb_top_tests.h.clk);
    end
  endtask

  bit flooding = 0;
  bit flood_running = 0;

  function automatic int default_open();
    return open_flips[NUM_BANKS].size() + open_flips[NUM_BANKS+1].size();
  endfunction

  task automatic flip_some_default();
    for (int tries = 0; tries < 8 && default_open() < REPAIR_DEPTH; tries++) begin
      bit family;
      int vrf;
      family = $urandom_range(1);
      vrf = $urandom_range(VRF_MAX);
      if (!def_watch.exists(default_key(family, vrf))) begin
        flip_default(family, vrf, 1);
        return;
      end
    end
  endtask

  // Every repair queue, the default table's too, up to its cap
  task automatic fill_queues();
    int count;
    for (int b = 0; b < NUM_BANKS; b++)
      while (open_flips[b].size() < per_bank_cap && tb_top_tests.h.bank_owner[b] >= 0 && flooding)
        flip_row(b, 1);
    do begin
      count = default_open();
      flip_some_default();
    end while (default_open() != count && default_open() < REPAIR_DEPTH);
  endtask

  // Flood injector: a new flip every flip_gap cycles on average, in a bank
  // with fewer than per_bank_cap open flips and now and then in a default
  // entry, and every queue filled at once every burst_every cycles. A gap
  // of 0 refills every queue as soon as a row is repaired.
  int flip_gap = 64;
  int burst_every = 0;

  task automatic flood();
    int next_burst;
    next_burst = tb_top_tests.h.cycle + burst_every;
    while (flooding) begin
      int bank;
      if (flip_gap > 0) repeat ($urandom_range(2 * flip_gap)) @(posedge tb_top_tests.h.clk);
      else @(posedge tb_top_tests.h.clk);
      if (!flooding) break;

      if (flip_gap == 0 || (burst_every > 0 && tb_top_tests.h.cycle >= next_burst)) begin
        fill_queues();
        next_burst = tb_top_tests.h.cycle + burst_every;
        continue;
      end

      if ($urandom_range(15) == 0) begin
        flip_some_default();
        continue;
      end
      bank = $urandom_range(NUM_BANKS - 1);
      for (int i = 0; i < NUM_BANKS; i++) begin
        int b;
        b = (bank + i) % NUM_BANKS;
        if (tb_top_tests.h.bank_owner[b] >= 0 && open_flips[b].size() < per_bank_cap) begin
          flip_row(b, 1);
          break;
        end
      end
    end
    flood_running = 0;
  endtask

  // The flags are raised before the fork, so that a stop issued before the
  // injector first runs still stops it; two injectors would race on the
  // harness's backdoor
  task automatic start_flood();
    flooding = 1;
    flood_running = 1;
    fork
      flood();
    join_none
  endtask

  task automatic stop_flood();
    flooding = 0;
    wait (!flood_running);
  endtask

  // Load the table with no search load, defaults in every searched VRF
  task automatic load_table();
    for (int vrf = 0; vrf <= DEF_READ_VRF; vrf++) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, 1000 + vrf);
      tb_top_tests.h.insert(1, vrf, 0, '0, 2000 + vrf);
    end
    for (int i = 0; i < 4 * table_routes && tb_top_tests.h.model.routes.num() < table_routes; i++)
    begin
      bit family;
      family = $urandom_range(99) < V6_PCT;
      tb_top_tests.h.insert(family, $urandom_range(VRF_MAX), random_len(family), random_addr(family),
                            $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    if (HOT_ROUTES > 0) begin
      hot_base = $urandom_range(SETS - 1);
      while (hot.size() < HOT_ROUTES) begin
        key_t key;
        key = hot_route();
        hot.push_back(key);
        send_key(OP_INSERT, key);
      end
    end
    tb_top_tests.h.wait_cmds();
    $display("[%0d] loaded %0d routes, %0d in the hot cluster", tb_top_tests.h.cycle,
             tb_top_tests.h.model.routes.num(), hot.size());
    print_hot();
  endtask

  task automatic saturate();
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 70;
    tb_top_tests.h.search_v6_pct = 40;
    tb_top_tests.h.search_vrf_max = VRF_MAX;
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
  endtask

  // Flags are allowed from before the first flip on; a search accepted a
  // few cycles earlier still reads the row after it
  task automatic arm_flags();
    tb_top_tests.h.ecc_mode = 1;
    repeat (RESULT_LATENCY + 4) @(posedge tb_top_tests.h.clk);
  endtask

  // How full the hot rows are, and how many routes the walks left in the
  // overflow store
  task automatic print_hot();
    logic [31:0] occupancy, overflow;
    int used;
    bit [ROW_BITS-1:0] row;
    if (HOT_ROUTES == 0) return;
    used = 0;
    foreach (tb_top_tests.h.model.class_banks[HOT_CLASS][i])
      for (int x = 0; x < 4; x++) begin
        tb_top_tests.h.bd_read_row(tb_top_tests.h.model.class_banks[HOT_CLASS][i],
                                   (hot_base & ~3) | x, row);
        for (int w = 0; w < WAYS; w++) used += row[w*SLOT_BITS+SLOT_VALID_BIT];
      end
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * HOT_CLASS) + 4, occupancy);
    tb_top_tests.h.read_ok(REG_OVF_COUNT, overflow);
    $display("hot rows: %0d of %0d slots valid, CLASS_OCC %0d %0d, OVF_COUNT %0d", used,
             8 * WAYS, HOT_CLASS, occupancy, overflow);
  endtask

  // With no command in flight every valid overflow entry is a committed
  // route: one with no class for certain, one that may have found no room
  // at most
  task automatic check_overflow();
    logic [31:0] overflow;
    int certain, possible;
    tb_top_tests.h.read_ok(REG_OVF_COUNT, overflow);
    certain = tb_top_tests.h.model.ovf_routes;
    possible = certain + tb_top_tests.h.model.unsure_routes;
    $display("OVF_COUNT %0d, committed routes that can be there %0d to %0d", overflow, certain,
             possible);
    if (overflow < certain || overflow > possible)
      tb_top_tests.h.fail($sformatf("OVF_COUNT %0d outside %0d to %0d", overflow, certain, possible));
  endtask

  // Every flip is single and no bit is flipped again inside its window, so
  // nothing may enter the fault queue or a stuck list
  task automatic check_no_fault();
    logic [31:0] stat, head;
    int stuck;
    tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    tb_top_tests.h.read_counter(CNT_STUCK, stuck);
    $display("FAULT_STAT %08h, FAULT_HEAD %08h, COUNTER STUCK %0d", stat, head, stuck);
    if (stat != 0 || head != 0 || stuck != 0)
      tb_top_tests.h.fail("the fault queue or a stuck list took a slot under single-bit flips");
  endtask

  task automatic print_commands();
    string names[8];
    names = '{"", "INSERT", "DELETE", "MODIFY", "READ_SLOT", "WRITE_SLOT", "FLUSH_VRF", ""};
    for (int op = OP_INSERT; op <= OP_MODIFY; op++)
      $display("%s: %0d commands, longest %0d cycles from last beat to completion (%0d copies), longest service %0d",
               names[op], cmd_count[op], cmd_worst[op], cmd_worst_copies[op],
               cmd_worst_service[op]);
    $display("DEF_CMD: %0d reads, longest %0d cycles from the DEF_CMD write to busy seen low",
             def_reads, def_worst);
  endtask

  task automatic print_flips();
    $display("flips %0d: repaired in place %0d, rewritten by commands %0d, closed before a read %0d, reads repeated after a drop %0d",
             flips.size(), repaired_count, rewritten_count, unread_count, reread_count);
    if (worst_repair_id >= 0)
      $display("worst repair %0d cycles after the reporting read (%s)", worst_repair,
               where(worst_repair_id));
    $display("reports dropped %0d, searches checked for the flag %0d", drops_seen, flag_checks);
    $display("bits left alone because repair had just corrected them: %0d draws", blocked_draws);
    if (reflip_count > 0)
      $display("re-flips of a repaired bit after its stuck window: %0d, the soonest %0d cycles after the repair's write (window %0d)",
               reflip_count, reflip_soonest, STUCK_WINDOW);
    else $display("re-flips of a repaired bit after its stuck window: none");
    if (worst_from_flip >= 0)
      $display("flips never dropped: worst %0d cycles from the flip to its correction, reporting read at most %0d cycles after the flip",
               worst_from_flip, worst_report_delay);
  endtask

  // Test 1: flood of single-bit errors while commands run under saturating searches

  int flood_cycles = 80_000;
  int refill_cycles = 40_000;

  initial if (active && flood_case == "flood") begin
    logic [31:0] value;
    int start;
    void'($value$plusargs("FLOOD_CYCLES=%d", flood_cycles));
    void'($value$plusargs("FLIP_GAP=%d", flip_gap));
    void'($value$plusargs("REFILL_CYCLES=%d", refill_cycles));
    tb_top_tests.h.max_cycles = 1_000_000 + 4 * (flood_cycles + refill_cycles);
    tb_top_tests.h.start();
    layout();
    load_table();
    tb_top_tests.h.write_ok(REG_IRQ_STATUS, 32'h6);

    saturate();
    tb_top_tests.h.measure_accept = 1;
    arm_flags();
    start_measuring();
    fork
      poll_dropped();
      command_stream();
      def_read_stream();
    join_none
    repeat (200) @(posedge tb_top_tests.h.clk);

    // Steady flood with every queue filled now and then
    burst_every = 8 * REPAIR_BOUND;
    start_flood();
    repeat (flood_cycles) @(posedge tb_top_tests.h.clk);
    stop_flood();
    drain_flips("steady flood");
    $display("[%0d] steady flood done", tb_top_tests.h.cycle);
    print_flips();

    // Every queue kept full: each repaired row is replaced by a new one
    flip_gap = 0;
    start_flood();
    repeat (refill_cycles) @(posedge tb_top_tests.h.clk);
    stop_flood();
    drain_flips("full queues");
    $display("[%0d] full-queue flood done", tb_top_tests.h.cycle);
    print_flips();

    // Over-subscribed banks: reports are dropped, and a flip must then be
    // corrected within the bound of a later read
    start = drops_seen;
    per_bank_cap = REPAIR_DEPTH + 2;
    for (int round = 0; round < 4; round++) begin
      for (int b = 0; b < NUM_BANKS; b += 3)
        for (int tries = 0; tries < 1000 && open_flips[b].size() < per_bank_cap &&
             tb_top_tests.h.bank_owner[b] >= 0; tries++)
          flip_row(b, 1);
      drain_flips("over-subscribed");
    end
    per_bank_cap = REPAIR_DEPTH;
    $display("[%0d] over-subscribed rounds done, %0d reports dropped", tb_top_tests.h.cycle,
             drops_seen - start);
    if (drops_seen == start) tb_top_tests.h.fail("no report was dropped with more rows than the repair queue holds");

    commands_on = 0;
    def_reads_on = 0;
    tb_top_tests.h.wait_cmds();
    polling = 0;
    repeat (100) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.measure_accept = 0;
    tb_top_tests.h.read_ok(REG_IRQ_STATUS, value);
    if (value[2] != (drops_seen > 0))
      tb_top_tests.h.fail($sformatf("IRQ_STATUS %08h with %0d reports dropped", value, drops_seen));

    print_flips();
    print_commands();
    print_hot();
    check_overflow();
    $display("acceptance: at least %0d of 16 cycles in %0d windows of saturating load",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_window_min < 15)
      tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");
    check_no_fault();
    if (repaired_count == 0) tb_top_tests.h.fail("no flip was repaired in place");
    if (flag_checks == 0) tb_top_tests.h.fail("no search read a flipped row");
    if (reflip_count == 0) tb_top_tests.h.fail("no repaired bit was flipped again after its stuck window");
    tb_top_tests.h.finish();
  end

  // Test 2: both default entries of one VRF bad at once

  int corrected_change = -1;
  bit watching_corrected = 0;

  // The first cycle by which a counter read has seen CORRECTED move, an
  // upper bound on the cycle of the read that found the errors
  task automatic watch_corrected();
    int first, value;
    corrected_change = -1;
    watching_corrected = 1;
    tb_top_tests.h.read_counter(CNT_CORRECTED, first);
    while (watching_corrected) begin
      tb_top_tests.h.read_counter(CNT_CORRECTED, value);
      if (value != first && corrected_change < 0) corrected_change = tb_top_tests.h.cycle;
      repeat (2) @(posedge tb_top_tests.h.clk);
    end
  endtask

  task automatic wait_closed(int first_id, int count, int limit);
    int start;
    bit open;
    start = tb_top_tests.h.cycle;
    do begin
      @(posedge tb_top_tests.h.clk);
      open = 0;
      for (int i = first_id; i < first_id + count; i++) if (flips[i].outcome == OPEN) open = 1;
    end while (open && tb_top_tests.h.cycle - start < limit);
  endtask

  // Both entries found by one scrub read. The read comes before the first
  // repair and before CORRECTED moves, so the earlier of the two stands for it.
  task automatic defaults_by_scrub(int vrf, int rate, string label);
    int first_id, read_by, taken, start;
    int passes, value, search_rate;

    // Find the start of a pass at a fast rate with searches paused, then
    // stop the scrubber there
    search_rate = tb_top_tests.h.search_rate;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 2);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, passes);
    start = tb_top_tests.h.cycle;
    do begin
      tb_top_tests.h.read_counter(CNT_SCRUB_PASS, value);
      if (tb_top_tests.h.cycle - start > 4 * SETS + 1000) begin
        tb_top_tests.h.fail($sformatf("%s: no scrub pass ended at SCRUB_RATE 2", label));
        return;
      end
    end while (value == passes);
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    tb_top_tests.h.search_rate = search_rate;

    first_id = flips.size();
    @(negedge tb_top_tests.h.clk);
    flip_default_now(0, vrf, 0);
    flip_default_now(1, vrf, 0);
    repeat (20) @(posedge tb_top_tests.h.clk);
    if (flips[first_id].outcome != OPEN || flips[first_id+1].outcome != OPEN)
      tb_top_tests.h.fail($sformatf("%s: a default entry changed with the scrubber stopped", label));
    fork
      watch_corrected();
    join_none
    start = tb_top_tests.h.cycle;
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, rate);
    wait_closed(first_id, 2, (SETS + SCRUB_OWED_MAX) * rate + 3 * REPAIR_BOUND);
    watching_corrected = 0;
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    repeat (20) @(posedge tb_top_tests.h.clk);

    read_by = -1;
    for (int i = first_id; i < first_id + 2; i++)
      if (flips[i].fixed >= 0 && (read_by < 0 || flips[i].fixed < read_by)) read_by = flips[i].fixed;
    if (corrected_change >= 0 && (read_by < 0 || corrected_change < read_by))
      read_by = corrected_change;
    for (int i = first_id; i < first_id + 2; i++) begin
      if (flips[i].outcome == OPEN) begin
        tb_top_tests.h.fail($sformatf("%s: %s not corrected %0d cycles after SCRUB_RATE was set to %0d",
                                      label, where(i), tb_top_tests.h.cycle - start, rate));
        continue;
      end
      taken = flips[i].fixed - read_by;
      $display("%s: %s corrected at %0d, %0d cycles after the scrub read (read by cycle %0d, %0d cycles after the rate was set)",
               label, where(i), flips[i].fixed, taken, read_by, read_by - start);
      if (taken > worst_repair) begin
        worst_repair = taken;
        worst_repair_id = i;
      end
      if (taken > REPAIR_BOUND)
        tb_top_tests.h.fail($sformatf("%s: %s corrected %0d cycles after the scrub read found it, bound %0d",
                                      label, where(i), taken, REPAIR_BOUND));
    end
    close_flips(NUM_BANKS);
    close_flips(NUM_BANKS + 1);
  endtask

  // Both entries found by two searches, one per family, back to back
  task automatic defaults_by_search(int vrf, string label);
    int first_id;
    first_id = flips.size();
    @(negedge tb_top_tests.h.clk);
    flip_default_now(0, vrf, 0);
    flip_default_now(1, vrf, 0);
    tb_top_tests.h.search_now(0, vrf, random_addr(0));
    tb_top_tests.h.search_now(1, vrf, random_addr(1));
    wait_closed(first_id, 2, 3 * REPAIR_BOUND);
    for (int i = first_id; i < first_id + 2; i++) begin
      if (flips[i].outcome == OPEN)
        tb_top_tests.h.fail($sformatf("%s: %s not corrected %0d cycles after its search", label,
                                      where(i), tb_top_tests.h.cycle - flips[i].reported));
      else if (flips[i].reported < 0)
        tb_top_tests.h.fail($sformatf("%s: %s changed before its search", label, where(i)));
      else
        $display("%s: %s corrected %0d cycles after the search read it", label, where(i),
                 flips[i].fixed - flips[i].reported);
    end
    close_flips(NUM_BANKS);
    close_flips(NUM_BANKS + 1);
  endtask

  initial if (active && flood_case == "defaults") begin
    tb_top_tests.h.max_cycles = 2_000_000;
    tb_top_tests.h.start();
    layout();
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    for (int i = 0; i < 80; i++) begin
      bit family;
      family = $urandom_range(1);
      tb_top_tests.h.insert(family, $urandom_range(1), random_len(family), random_addr(family),
                            $urandom);
    end
    tb_top_tests.h.insert(0, 0, 0, '0, 300);
    tb_top_tests.h.insert(1, 0, 0, '0, 301);
    tb_top_tests.h.insert(0, DEF_VRF_SCRUB, 0, '0, 400);
    tb_top_tests.h.insert(1, DEF_VRF_SCRUB, 0, '0, 401);
    tb_top_tests.h.insert(0, DEF_VRF_SEARCH, 0, '0, 500);
    tb_top_tests.h.insert(1, DEF_VRF_SEARCH, 0, '0, 501);
    tb_top_tests.h.wait_cmds();

    // Background searches stay in VRFs 0 and 1, so only the scrubber or the
    // test's own searches read the two VRFs under test
    tb_top_tests.h.search_hit_pct = 0;
    tb_top_tests.h.search_vrf_max = 1;
    tb_top_tests.h.search_v6_pct = 40;
    arm_flags();

    // The repair bound holds at SCRUB_RATE 256 and above
    defaults_by_scrub(DEF_VRF_SCRUB, 256, "scrub, idle");
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.measure_accept = 1;
    defaults_by_scrub(DEF_VRF_SCRUB, 256, "scrub, saturating searches");
    defaults_by_search(DEF_VRF_SEARCH, "searches, saturating searches");
    tb_top_tests.h.search_rate = 0;
    defaults_by_search(DEF_VRF_SEARCH, "searches, idle");

    tb_top_tests.h.measure_accept = 0;
    print_flips();
    check_no_fault();
    tb_top_tests.h.finish();
  end

  // Test 3: scrub pass time while the flood keeps the repair queues busy

  // Wait for SCRUB_PASSES to move from passes. The move came after lo, the
  // start of the last read that saw the old value, and by hi.
  task automatic wait_pass_end(int rate, inout int passes, output int lo, output int hi);
    int start, previous, value;
    start = tb_top_tests.h.cycle;
    previous = start;
    lo = -1;
    hi = -1;
    forever begin
      int t0;
      while (def_port_wanted) @(posedge tb_top_tests.h.clk);
      t0 = tb_top_tests.h.cycle;
      tb_top_tests.h.read_counter(CNT_SCRUB_PASS, value);
      if (value != passes) begin
        if (value != passes + 1)
          tb_top_tests.h.fail($sformatf("SCRUB_PASSES went from %0d to %0d in one read", passes,
                                        value));
        passes = value;
        lo = previous;
        hi = tb_top_tests.h.cycle;
        return;
      end
      previous = t0;
      if (tb_top_tests.h.cycle - start > 2 * rate * SETS + 10_000) begin
        tb_top_tests.h.fail($sformatf("no scrub pass ended in %0d cycles", tb_top_tests.h.cycle - start));
        return;
      end
      repeat (2) @(posedge tb_top_tests.h.clk);
    end
  endtask

  // Stop the scrubber just after a pass has ended, at a fast rate with no
  // other load, and return how many sets it may have read of the new pass
  task automatic park_scrubber(output int sets_read);
    int passes, lo, hi;
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 2);
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, passes);
    wait_pass_end(2, passes, lo, hi);
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 0);
    sets_read = (tb_top_tests.h.cycle - lo) / 2 + 2;
  endtask

  initial if (active && flood_case == "scrub") begin
    int rate, count, passes, parked, set_lo, set_hi, lo0, hi0, lo1, hi1;
    int expected, shortest, longest, first, last;
    real measured;
    rate = 256;
    count = 4;
    void'($value$plusargs("SCRUB_RATE=%d", rate));
    void'($value$plusargs("PASSES=%d", count));
    void'($value$plusargs("FLIP_GAP=%d", flip_gap));
    tb_top_tests.h.max_cycles = 1_000_000 + (count + 2) * rate * SETS;
    repair_bound_applies = rate >= 256;
    tb_top_tests.h.start();
    layout();
    load_table();
    park_scrubber(parked);

    saturate();
    tb_top_tests.h.measure_accept = 1;
    arm_flags();
    start_measuring();
    burst_every = 4 * REPAIR_BOUND;
    fork
      poll_dropped();
      command_stream();
      def_read_stream();
    join_none
    start_flood();
    repeat (1000) @(posedge tb_top_tests.h.clk);

    // The new rate ticks at once and the pass goes on from where it was
    // parked, so its end comes SETS - 1 - parked ticks after the write, or
    // up to 15 ticks later
    set_lo = tb_top_tests.h.cycle;
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, rate);
    set_hi = tb_top_tests.h.cycle;
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, passes);
    wait_pass_end(rate, passes, lo0, hi0);
    first = (SETS - 1 - (parked < SETS ? parked : SETS - 1)) * rate;
    last = (SETS - 1) * rate + SCRUB_OWED_MAX * rate + RESPONSE_SLACK;
    $display("scrub: first pass end %0d to %0d cycles after SCRUB_RATE %0d was written, expected %0d to %0d (parked within %0d sets of the start)",
             lo0 - set_hi, hi0 - set_lo, rate, first, last, parked);
    if (lo0 < 0) tb_top_tests.h.fail("first scrub pass end not seen");
    else if (hi0 - set_lo < first || lo0 - set_hi > last)
      tb_top_tests.h.fail($sformatf("first scrub pass ended %0d to %0d cycles after the rate was written, expected %0d to %0d",
                                    lo0 - set_hi, hi0 - set_lo, first, last));

    // Whole passes between two pass ends. Every read goes out at most 15
    // ticks after its own tick, so a pass end moves by less than that.
    if (count > 0) begin
      for (int i = 0; i < count; i++) wait_pass_end(rate, passes, lo1, hi1);
      expected = count * rate * SETS;
      shortest = lo1 - hi0;
      longest = hi1 - lo0;
      measured = real'(lo1 + hi1 - lo0 - hi0) / 2.0 / count;
      $display("scrub: %0d passes at SCRUB_RATE %0d took %0d to %0d cycles, %0.1f cycles a pass, specified %0d",
               count, rate, shortest, longest, measured, rate * SETS);
      if (lo1 < 0) tb_top_tests.h.fail("scrub passes not measured");
      else if (longest < expected - SCRUB_OWED_MAX * rate ||
               shortest > expected + SCRUB_OWED_MAX * rate)
        tb_top_tests.h.fail($sformatf("%0d scrub passes took %0d to %0d cycles, specified %0d within %0d",
                                      count, shortest, longest, expected, SCRUB_OWED_MAX * rate));
    end
    stop_flood();
    commands_on = 0;
    def_reads_on = 0;
    drain_flips("scrub");
    tb_top_tests.h.wait_cmds();
    check_overflow();
    polling = 0;
    tb_top_tests.h.measure_accept = 0;

    print_flips();
    print_commands();
    $display("acceptance: at least %0d of 16 cycles in %0d windows of saturating load",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_window_min < 15)
      tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");
    check_no_fault();
    if (repaired_count == 0) tb_top_tests.h.fail("no flip was repaired in place");
    if (reflip_count == 0) tb_top_tests.h.fail("no repaired bit was flipped again after its stuck window");
    tb_top_tests.h.finish();
  end
endmodule
