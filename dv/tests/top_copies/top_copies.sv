// Copies of a route stored by WRITE_SLOT, then MODIFY and DELETE of the route
module top_copies;
  import wtn_tb_pkg::*;

  localparam int NH_MASK = (1 << NH_BITS) - 1;

  // VRFs of the cases: the IPv4 and two-way IPv6 ones have a default, the
  // four-way one has none and must miss once its route is deleted
  localparam int VRF_V4 = 1;
  localparam int VRF_V6S = 2;
  localparam int VRF_V6L = 3;

  // Route lengths of the cases
`ifdef WTN_REDUCED
  localparam int LEN_V4 = 7;
  localparam int LEN_V4_BOTH = 6;
`else
  localparam int LEN_V4 = 26;
  localparam int LEN_V4_BOTH = 28;
`endif

  // Copies of the check-group case, and how many of them are emptied
  localparam int GROUP_COPIES = 16;
  localparam int GROUP_GONE = 8;

  // Slot bits flipped to give an uncorrectable word
  localparam int POISON_LOW = 5;
  localparam int POISON_HIGH = 40;

  typedef bit [63:0] word_t;

  // An entry position: bank, set and first way
  typedef struct {
    int bank;
    int set;
    int way;
  } spot_t;

  // CLASS_OCC of every class as the specification gives it: the valid slots
  // in the banks the class owns
  int occupancy[NUM_CLASSES];

  // Next hops of the defaults, 0 for none
  int default_nh[2][VRFS];

  int cases_run = 0;

  // Data words of an entry laid out by Slot and entry formats, lowest way first
  function automatic void entry_words(int c, key_t key, int nh, output word_t words[4]);
    copy_words(c, key_vrf(key), key_len(key), key_addr(key), nh, words);
  endfunction

  // The same for one copy of an expanded route, whose prefix carries the
  // copy's expansion bits beyond the route's length
  function automatic void copy_words(int c, int vrf, int len, addr_t prefix, int nh,
                                     output word_t words[4]);
    bit [4*SLOT_PAYLOAD_BITS-1:0] payload;
    int kind, width, p, stored, pos, taken;
    kind = tb_top_tests.h.model.class_kind(c);
    width = kind_ways(kind);
    p = tb_top_tests.h.model.classes[c].p;
    stored = len > p ? len : p;
    payload = '0;
    pos = width * SLOT_PAYLOAD_BITS;
    for (int i = VRF_BITS - 1; i >= 0; i--) payload[--pos] = vrf[i];
    for (int i = kind_len_bits(kind) - 1; i >= 0; i--) payload[--pos] = len[i];
    taken = 0;
    for (int i = 0; i < ADDR_BITS && taken < kind_tag_bits(kind); i++) begin
      if (i >= p - SET_BITS && i < p) continue;
      payload[--pos] = i < stored ? prefix[ADDR_BITS-1-i] : 1'b0;
      taken++;
    end
    for (int i = NH_BITS - 1; i >= 0; i--) payload[--pos] = nh[i];
    foreach (words[k]) words[k] = '0;
    for (int k = 0; k < width; k++) begin
      bit [2:0] kind_type;
      kind_type = kind == KIND_V4 ? TYPE_V4 : kind == KIND_V6S ? TYPE_V6S_0 + 3'(k) :
          TYPE_V6L_0 + 3'(k);
      words[k] = {1'b1, kind_type, payload[(width-1-k)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS]};
    end
  endfunction

  function automatic string spot_str(spot_t spot);
    return $sformatf("bank %0d set %0d way %0d", spot.bank, spot.set, spot.way);
  endfunction

  // Command status of the last completion; false and an error when it differs
  task automatic expect_status(string what, int status, output bit good);
    cpl_t cpl;
    tb_top_tests.h.last_cpl(cpl);
    good = cpl.beats[0][59:56] == status;
    if (!good)
      tb_top_tests.h.fail($sformatf("%s completed with status %0d, expected %0d", what,
                                    cpl.beats[0][59:56], status));
  endtask

  task automatic read_slot(int bank, int set, int way, output word_t data, output int err);
    cpl_t cpl;
    beat_t none[3];
    none = '{0, 0, 0};
    tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, bank, set, way, none, tb_top_tests.h.next_tag()));
    tb_top_tests.h.last_cpl(cpl);
    data = '0;
    err = ERR_NONE;
    if (cpl.beats[0][59:56] != ST_OK || cpl.beats.size() != 2) begin
      tb_top_tests.h.fail($sformatf("READ_SLOT bank %0d set %0d way %0d: status %0d, %0d beats", bank,
                                    set, way, cpl.beats[0][59:56], cpl.beats.size()));
      return;
    end
    data = cpl.beats[1];
    err = int'(cpl.beats[0][41:40]);
  endtask

  task automatic write_slot(int bank, int set, int way, word_t data);
    beat_t beats[3];
    bit good;
    beats = '{data, 0, 0};
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, bank, set, way, beats, tb_top_tests.h.next_tag()));
    expect_status($sformatf("WRITE_SLOT bank %0d set %0d way %0d", bank, set, way), ST_OK, good);
  endtask

  // Every way of an entry position against the words expected there
  task automatic expect_entry(string when, spot_t spot, int width, word_t words[4]);
    word_t seen;
    int err;
    for (int k = 0; k < width; k++) begin
      read_slot(spot.bank, spot.set, spot.way + k, seen, err);
      if (seen != words[k] || err != ERR_NONE)
        tb_top_tests.h.fail($sformatf("%s: READ_SLOT bank %0d set %0d way %0d gave %016h err %0d, expected %016h err 0",
                                      when, spot.bank, spot.set, spot.way + k, seen, err, words[k]));
    end
  endtask

  // CLASS_OCC and a backdoor count of valid slots against the expected count
  task automatic check_occupancy(string when);
    logic [31:0] value;
    int counted;
    tb_top_tests.h.quiesce();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!tb_top_tests.h.model.classes[c].enabled) continue;
      tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), value);
      tb_top_tests.h.count_class_slots(c, counted);
      if (value != occupancy[c])
        tb_top_tests.h.fail($sformatf("%s: CLASS_OCC %0d reads %0d, expected %0d valid slots", when, c,
                                      value, occupancy[c]));
      if (counted != occupancy[c])
        tb_top_tests.h.fail($sformatf("%s: the banks of class %0d hold %0d valid slots (backdoor), expected %0d",
                                      when, c, counted, occupancy[c]));
    end
  endtask

  // A search with nothing in flight, whose answer is worked out here and
  // must agree with the model; the harness compares the result with the model
  task automatic probe(string when, bit family, int vrf, addr_t addr, int len, int nh);
    answer_t answer, want;
    tb_top_tests.h.wait_cmds();
    want = '{1, len, nh & NH_MASK};
    if (nh < 0) want = '{0, 0, 0};
    answer = tb_top_tests.h.model.lookup(family, vrf, addr);
    if (answer != want)
      tb_top_tests.h.fail($sformatf("%s: model gives %p for vrf %0d %s, worked out %p", when, answer, vrf,
                                    addr_str(family, addr), want));
    tb_top_tests.h.search_now(family, vrf, addr);
    tb_top_tests.h.wait_results();
  endtask

  // Entries holding exactly these words, found by READ_SLOT over a list of
  // rows (bank * SETS + set); the last one found is returned
  task automatic find_words(int rows[$], int width, word_t words[4], output int count,
                            output spot_t spot);
    int err;
    word_t seen;
    count = 0;
    foreach (rows[i]) begin
      int bank, set;
      bank = rows[i] / SETS;
      set = rows[i] % SETS;
      for (int w = 0; w + width <= WAYS; w += width) begin
        bit match;
        match = 1;
        for (int k = 0; k < width && match; k++) begin
          read_slot(bank, set, w + k, seen, err);
          match = seen == words[k] && err == ERR_NONE;
        end
        if (!match) continue;
        count++;
        spot = '{bank, set, w};
      end
    end
  endtask

  // The entry an INSERT placed, found by READ_SLOT over its candidate rows
  task automatic locate(int c, key_t key, word_t words[4], output spot_t home, output bit found);
    locate_copy(c, key, 0, 1, words, home, found);
  endtask

  // Copy j of a route of n copies, found over the candidate rows of that copy
  task automatic locate_copy(int c, key_t key, int j, int n, word_t words[4], output spot_t home,
                             output bit found);
    int rows[$], own_rows[$];
    int width, banks, count;
    width = kind_ways(tb_top_tests.h.model.class_kind(c));
    banks = tb_top_tests.h.model.class_banks[c].size();
    tb_top_tests.h.model.candidate_rows(key, c, n, rows);
    for (int i = j * banks; i < (j + 1) * banks; i++) own_rows.push_back(rows[i]);
    find_words(own_rows, width, words, count, home);
    found = count == 1;
    if (!found) begin
      tb_top_tests.h.fail($sformatf("INSERT %s: READ_SLOT found %0d entries over the candidate rows of copy %0d, expected 1",
                                    key_str(key), count, j));
      tb_top_tests.h.show_places(key_family(key), key_vrf(key), key_addr(key), key_len(key));
    end
  endtask

  // A free entry position in a row, the first above a given way when there
  // is one, else the first below it
  task automatic free_position(int bank, int set, int width, int above, output int way);
    word_t seen;
    int err, below;
    way = -1;
    below = -1;
    for (int w = 0; w + width <= WAYS; w += width) begin
      bit free;
      if (w == above) continue;
      free = 1;
      for (int k = 0; k < width; k++) begin
        read_slot(bank, set, w + k, seen, err);
        if (seen != 0) free = 0;
      end
      if (free && w > above && way < 0) way = w;
      if (free && w < above && below < 0) below = w;
    end
    if (way < 0) way = below;
  endtask

  function automatic int fresh_nh(int used[$]);
    int nh;
    bit taken;
    do begin
      nh = $urandom_range(NH_MASK, 1);
      taken = 0;
      foreach (used[i]) if (used[i] == nh) taken = 1;
    end while (taken);
    return nh;
  endfunction

  // One route in class c with copies added by WRITE_SLOT beside its own
  // entry: a second entry in a free position of the same row, one in its
  // candidate row of another bank of the class, or both. MODIFY must write
  // every copy and DELETE must clear every copy.
  task automatic copy_case(string name, bit family, int c, int vrf, int len, bit same_row,
                           bit other_bank);
    key_t key;
    addr_t prefix, probe_addr;
    int width, nh_a, nh_b, nh_c, after_delete;
    int used[$];
    word_t words_a[4], words_b[4], words_c[4], empty[4];
    spot_t home, copy;
    spot_t spots[$];
    bit found, good;
    string label;

    cases_run++;
    width = kind_ways(tb_top_tests.h.model.class_kind(c));
    do prefix = random_addr(family) & prefix_mask(len);
    while (tb_top_tests.h.model.present(make_key(family, vrf, len, prefix)));
    key = make_key(family, vrf, len, prefix);
    probe_addr = addr_in(prefix, len, family);
    used.push_back(default_nh[family][vrf]);
    nh_a = fresh_nh(used);
    used.push_back(nh_a);
    nh_b = fresh_nh(used);
    used.push_back(nh_b);
    nh_c = fresh_nh(used);
    after_delete = default_nh[family][vrf] != 0 ? default_nh[family][vrf] : -1;
    $display("[%0d] %s: %s in class %0d, next hops A %0d, B %0d, C %0d", tb_top_tests.h.cycle, name,
             key_str(key), c, nh_a, nh_b, nh_c);
    check_occupancy({name, ", before INSERT"});

    // Insert and find the entry
    tb_top_tests.h.insert(family, vrf, len, prefix, nh_a);
    expect_status({name, ": INSERT"}, ST_OK, good);
    if (!good) return;
    occupancy[c] += width;
    entry_words(c, key, nh_a, words_a);
    entry_words(c, key, nh_b, words_b);
    entry_words(c, key, nh_c, words_c);
    foreach (empty[k]) empty[k] = '0;
    locate(c, key, words_a, home, found);
    if (!found) return;
    $display("[%0d] %s: INSERT placed the entry at %s", tb_top_tests.h.cycle, name, spot_str(home));
    spots.push_back(home);
    probe({name, ", after INSERT"}, family, vrf, probe_addr, len, nh_a);
    check_occupancy({name, ", after INSERT"});

    // Second copies with next hop B
    if (same_row) begin
      free_position(home.bank, home.set, width, home.way, copy.way);
      if (copy.way < 0) begin
        tb_top_tests.h.fail($sformatf("%s: no free position beside %s", name, spot_str(home)));
        return;
      end
      copy.bank = home.bank;
      copy.set = home.set;
      spots.push_back(copy);
    end
    if (other_bank) begin
      copy.way = -1;
      foreach (tb_top_tests.h.model.class_banks[c][i]) begin
        int bank;
        bank = tb_top_tests.h.model.class_banks[c][i];
        if (bank == home.bank || copy.way >= 0) continue;
        copy.bank = bank;
        copy.set = int'(tb_top_tests.h.model.copy_set(c, vrf, prefix, bank));
        free_position(copy.bank, copy.set, width, -1, copy.way);
      end
      if (copy.way < 0) begin
        tb_top_tests.h.fail($sformatf("%s: no free position in another bank of class %0d", name, c));
        return;
      end
      spots.push_back(copy);
    end
    for (int i = 1; i < spots.size(); i++) begin
      $display("[%0d] %s: WRITE_SLOT of a copy with next hop B at %s", tb_top_tests.h.cycle, name,
               spot_str(spots[i]));
      for (int k = width - 1; k >= 0; k--)
        write_slot(spots[i].bank, spots[i].set, spots[i].way + k, words_b[k]);
      occupancy[c] += width;
      expect_entry({name, ", after WRITE_SLOT"}, spots[i], width, words_b);
    end
    check_occupancy({name, ", after WRITE_SLOT"});

    // MODIFY writes C into every copy
    tb_top_tests.h.modify(family, vrf, len, prefix, nh_c);
    expect_status({name, ": MODIFY"}, ST_OK, good);
    foreach (spots[i]) begin
      label = {name, ", after MODIFY, copy"};
      if (i == 0) label = {name, ", after MODIFY, entry placed by INSERT"};
      expect_entry(label, spots[i], width, words_c);
    end
    probe({name, ", after MODIFY"}, family, vrf, probe_addr, len, nh_c);
    check_occupancy({name, ", after MODIFY"});

    // DELETE clears every copy
    tb_top_tests.h.delete_route(family, vrf, len, prefix);
    expect_status({name, ": DELETE"}, ST_OK, good);
    occupancy[c] -= width * spots.size();
    foreach (spots[i]) begin
      label = {name, ", after DELETE, copy"};
      if (i == 0) label = {name, ", after DELETE, entry placed by INSERT"};
      expect_entry(label, spots[i], width, empty);
    end
    probe({name, ", after DELETE"}, family, vrf, probe_addr, 0, after_delete);
    check_occupancy({name, ", after DELETE"});

    // Clear what the DELETE left, so the next case starts from an empty class
    foreach (spots[i])
      for (int k = 0; k < width; k++) begin
        word_t seen;
        int err;
        read_slot(spots[i].bank, spots[i].set, spots[i].way + k, seen, err);
        if (seen != 0) write_slot(spots[i].bank, spots[i].set, spots[i].way + k, '0);
      end
  endtask

  task automatic set_default(bit family, int vrf);
    bit good;
    int used[$];
    default_nh[family][vrf] = fresh_nh(used);
    tb_top_tests.h.insert(family, vrf, 0, '0, default_nh[family][vrf]);
    expect_status("INSERT of a default", ST_OK, good);
  endtask

  task automatic layout();
    foreach (occupancy[c]) occupancy[c] = 0;
    tb_top_tests.h.configure();
    check_occupancy("after the enable");
  endtask

  initial if ($test$plusargs("top_copies")) begin
    tb_top_tests.h.max_cycles = 1_000_000;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.start();

    // The class of the IPv4 cases alone
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 5, 8, 5, 2);
    tb_top_tests.h.own(0, 2, 0);
`else
    tb_top_tests.h.model.set_class(0, 16, 32, 24, 3);
    tb_top_tests.h.own(0, 3, 0);
`endif
    layout();
    set_default(0, VRF_V4);
    copy_case("IPv4, copy in the same row", 0, 0, VRF_V4, LEN_V4, 1, 0);
    copy_case("IPv4, copy in another bank", 0, 0, VRF_V4, LEN_V4, 0, 1);
    copy_case("IPv4, copies in the same row and another bank", 0, 0, VRF_V4, LEN_V4_BOTH, 1,
              1);

    // IPv6 classes. At the reduced size a two-way entry fills its set, so
    // only a copy in another bank fits, and four-way entries do not exist.
    tb_top_tests.h.disable_engine();
    tb_top_tests.h.model.classes[0].enabled = 0;
    for (int b = 0; b < NUM_BANKS; b++) tb_top_tests.h.bank_owner[b] = -1;
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(4, 3, 4, 3, 2);
    tb_top_tests.h.own(0, 2, 4);
`else
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 4);
    tb_top_tests.h.own(3, 3, 4);
    tb_top_tests.h.own(6, 4, 5);
`endif
    layout();
    set_default(1, VRF_V6S);
`ifdef WTN_REDUCED
    copy_case("two-way IPv6, copy in another bank", 1, 4, VRF_V6S, 4, 0, 1);
`else
    copy_case("two-way IPv6, copy in the other way pair of the row", 1, 4, VRF_V6S, 56, 1, 0);
    copy_case("two-way IPv6, copy in another bank", 1, 4, VRF_V6S, 48, 0, 1);
    copy_case("two-way IPv6, copies in the same row and another bank", 1, 4, VRF_V6S, 40, 1, 1);
    copy_case("four-way IPv6, copy in another bank", 1, 5, VRF_V6L, 100, 0, 1);
`endif
    $display("copy cases run: %0d", cases_run);
    tb_top_tests.h.finish();
  end

  // Copies that commands must still find: an INSERT of a route one of whose
  // copies is gone, a route held twice in the overflow store, and a copy in a
  // bank of another class of the same entry width

  // An IPv4 address given in its V4_BITS bits
  function automatic addr_t v4_addr(longint unsigned value);
    return addr_t'(value) << (ADDR_BITS - V4_BITS);
  endfunction

  // Two IPv4 classes with one index end, so both index a route on the same
  // prefix bits; the shorter one expands by one bit
  task automatic fault_layout();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 4, 5, 5, 1);
    tb_top_tests.h.model.set_class(1, 6, 8, 5, 1);
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 1);
`else
    tb_top_tests.h.model.set_class(0, 16, 24, 17, 4);
    tb_top_tests.h.model.set_class(1, 25, 32, 17, 4);
    tb_top_tests.h.own(0, 4, 0);
    tb_top_tests.h.own(4, 4, 1);
`endif
    layout();
  endtask

  task automatic read_ovf_count(string when, output int count);
    logic [31:0] value;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.read_ok(REG_OVF_COUNT, value);
    count = int'(value);
    $display("[%0d] %s: OVF_COUNT %0d", tb_top_tests.h.cycle, when, count);
  endtask

  task automatic expect_ovf_count(string when, int want);
    int count;
    read_ovf_count(when, count);
    if (count != want)
      tb_top_tests.h.fail($sformatf("%s: OVF_COUNT reads %0d, expected %0d", when, count, want));
  endtask

  // Searches sent back to back while a command runs, and their results
  bit feeding = 0;
  bit feed_family;
  int feed_vrf;
  addr_t feed_addr;
  bit tallying = 0;
  answer_t tally_want;
  int tally_results, tally_other, tally_run, tally_longest;

  initial if ($test$plusargs("top_copy_faults"))
    forever begin
      @(posedge tb_top_tests.h.clk);
      if (feeding && tb_top_tests.h.search_queue.size() < 4)
        tb_top_tests.h.search_now(feed_family, feed_vrf, feed_addr);
    end

  initial if ($test$plusargs("top_copy_faults"))
    forever begin
      @(posedge tb_top_tests.h.clk);
      if (tallying && tb_top_tests.h.m_result_valid && tb_top_tests.h.m_result_ready) begin
        answer_t seen;
        seen = '{tb_top_tests.h.m_result_hit, int'(tb_top_tests.h.m_result_len),
                 int'(tb_top_tests.h.m_result_nh)};
        tally_results++;
        if (seen != tally_want) begin
          tally_other++;
          tally_run++;
          if (tally_run > tally_longest) tally_longest = tally_run;
        end else tally_run = 0;
      end
    end

  // Searches accepted while a command is in flight, between its first beat
  // and its completion
  int inflight_accepts;

  initial if ($test$plusargs("top_copy_faults"))
    forever begin
      @(posedge tb_top_tests.h.clk);
      if (feeding && tb_top_tests.h.model.pending.size() > 0 &&
          tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready)
        inflight_accepts++;
    end

  // Back-to-back searches of one address around a command. The harness
  // checks every result against the model, which allows the table before
  // or after the command in flight and nothing else.
  task automatic feed_start(bit family, int vrf, addr_t addr);
    feed_family = family;
    feed_vrf = vrf;
    feed_addr = addr;
    inflight_accepts = 0;
    feeding = 1;
    repeat (20) @(posedge tb_top_tests.h.clk);
  endtask

  task automatic feed_stop(string when);
    repeat (20) @(posedge tb_top_tests.h.clk);
    feeding = 0;
    tb_top_tests.h.wait_results();
    $display("[%0d] %s: %0d searches accepted while the command ran", tb_top_tests.h.cycle, when,
             inflight_accepts);
    if (inflight_accepts == 0)
      tb_top_tests.h.fail($sformatf("%s: no search was accepted while the command ran", when));
  endtask

  // Overflow entry beats A, B and C of a route, as Slot and entry formats gives them
  function automatic void ovf_beats(bit family, int vrf, int len, addr_t prefix, int nh,
                                    output beat_t beats[3]);
    beat_t address[$];
    beats[0] = '0;
    beats[0][63] = 1'b1;
    beats[0][62] = family;
    beats[0][55:48] = 8'(len);
    beats[0][47:32] = 16'(vrf);
    beats[0][NH_BITS-1:0] = NH_BITS'(nh);
    address_beats(family, prefix & prefix_mask(len), address);
    beats[1] = address[0];
    beats[2] = family ? address[1] : '0;
  endfunction

  // The fields the format defines; beat C carries no address bits for IPv4
  function automatic bit ovf_match(beat_t seen[3], beat_t want[3]);
    beat_t mask;
    mask = '0;
    mask[63:62] = '1;
    mask[55:32] = '1;
    mask[NH_BITS-1:0] = '1;
    if (((seen[0] ^ want[0]) & mask) != 0 || seen[1] != want[1]) return 0;
    return !want[0][62] || seen[2] == want[2];
  endfunction

  task automatic read_ovf(int index, output beat_t beats[3], output bit good);
    cpl_t cpl;
    beat_t none[3];
    none = '{0, 0, 0};
    tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 1, 0, index, 0, none, tb_top_tests.h.next_tag()));
    tb_top_tests.h.last_cpl(cpl);
    beats = '{0, 0, 0};
    good = cpl.beats[0][59:56] == ST_OK && cpl.beats.size() == 4;
    if (!good) begin
      tb_top_tests.h.fail($sformatf("READ_SLOT overflow entry %0d: status %0d, %0d beats", index,
                                    cpl.beats[0][59:56], cpl.beats.size()));
      return;
    end
    beats = '{cpl.beats[1], cpl.beats[2], cpl.beats[3]};
  endtask

  task automatic show_ovf(string when, int index, beat_t beats[3]);
    $display("[%0d] %s: overflow entry %0d reads A %016h B %016h C %016h", tb_top_tests.h.cycle,
             when, index, beats[0], beats[1], beats[2]);
  endtask

  // INSERT of a route already present whose copy 0 WRITE_SLOT has emptied,
  // or whose copy 0 slot holds a double-bit error. The INSERT must complete
  // EXISTS and change nothing, and every search of copy 1 sent meanwhile
  // must hit the route.
  task automatic exists_case(bit poison);
    string name;
    key_t key;
    addr_t prefix, probe_addr, copy_prefix[2];
    int c, vrf, len, p, n, nh, nh_second, count, err;
    word_t words[2][4], words_second[4], empty[4], seen;
    spot_t spots[2], spot;
    int rows[$], copy0_rows[$];
    bit found, good;
    logic [31:0] value;
    bit [ROW_BITS-1:0] row;

    name = poison ? "INSERT of a route with copy 0 uncorrectable" :
        "INSERT of a route with copy 0 gone";
    c = 0;
    vrf = 1;
    nh = 5;
    nh_second = 9;
`ifdef WTN_REDUCED
    len = 4;
    prefix = v4_addr(8'hA0);
    probe_addr = v4_addr(8'hA9);
`else
    len = 16;
    prefix = v4_addr(32'h0A14_0000);
    probe_addr = v4_addr(32'h0A14_8009);
`endif
    fault_layout();
    key = make_key(0, vrf, len, prefix);
    p = tb_top_tests.h.model.classes[c].p;
    n = tb_top_tests.h.model.copies(0, len);
    if (tb_top_tests.h.model.class_of(0, len) != c || n != 2) begin
      tb_top_tests.h.fail($sformatf("%s: %s is in class %0d with %0d copies, expected class %0d with 2",
                                    name, key_str(key), tb_top_tests.h.model.class_of(0, len), n, c));
      return;
    end
    for (int j = 0; j < 2; j++) begin
      copy_prefix[j] = prefix | (addr_t'(j) << (ADDR_BITS - p));
      copy_words(c, vrf, len, copy_prefix[j], nh, words[j]);
    end
    copy_words(c, vrf, len, copy_prefix[0], nh_second, words_second);
    foreach (empty[k]) empty[k] = '0;
    if (((probe_addr ^ copy_prefix[1]) & prefix_mask(p)) != 0) begin
      tb_top_tests.h.fail($sformatf("%s: search address %s is not in copy 1", name,
                                    addr_str(0, probe_addr)));
      return;
    end

    // Insert and find both copies
    $display("[%0d] %s: %s next hop %0d, %0d copies of /%0d", tb_top_tests.h.cycle, name,
             key_str(key), nh, n, p);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh);
    expect_status({name, ": first INSERT"}, ST_OK, good);
    if (!good) return;
    for (int j = 0; j < 2; j++) begin
      locate_copy(c, key, j, n, words[j], spots[j], found);
      if (!found) return;
      $display("[%0d] %s: copy %0d (%s) at %s reads %016h", tb_top_tests.h.cycle, name, j,
               addr_str(0, copy_prefix[j]), spot_str(spots[j]), words[j][0]);
    end
    tb_top_tests.h.model.candidate_rows(key, c, n, rows);
    for (int i = 0; i < rows.size() / n; i++) copy0_rows.push_back(rows[i]);
    probe({name, ", after the first INSERT"}, 0, vrf, probe_addr, len, nh);

    if (poison) begin
      // Two flipped bits of copy 0's slot. Searches and scrub may flag the
      // slot from now on but must still return exact results.
      tb_top_tests.h.ecc_mode = 1;
      repeat (RESULT_LATENCY + 4) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.bd_read_row(spots[0].bank, spots[0].set, row);
      row[spots[0].way*SLOT_BITS+POISON_LOW] ^= 1'b1;
      row[spots[0].way*SLOT_BITS+POISON_HIGH] ^= 1'b1;
      @(negedge tb_top_tests.h.clk);
      tb_top_tests.h.bd_write_row(spots[0].bank, spots[0].set, row);
      read_slot(spots[0].bank, spots[0].set, spots[0].way, seen, err);
      $display("[%0d] %s: bits %0d and %0d of %s flipped, READ_SLOT gives %016h err %0d",
               tb_top_tests.h.cycle, name, POISON_LOW, POISON_HIGH, spot_str(spots[0]), seen, err);
      if (err != ERR_UNC)
        tb_top_tests.h.fail($sformatf("%s: READ_SLOT %s gave err %0d after two flips, expected %0d",
                                      name, spot_str(spots[0]), err, ERR_UNC));
      expect_entry({name, ", after the flips"}, spots[1], 1, words[1]);
    end else begin
      // Empty copy 0
      write_slot(spots[0].bank, spots[0].set, spots[0].way, '0);
      expect_entry({name, ", after WRITE_SLOT"}, spots[0], 1, empty);
      expect_entry({name, ", after WRITE_SLOT"}, spots[1], 1, words[1]);
      tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), value);
      $display("[%0d] %s: WRITE_SLOT emptied %s, copy 1 still reads %016h, CLASS_OCC %0d reads %0d",
               tb_top_tests.h.cycle, name, spot_str(spots[0]), words[1][0], c, value);
      if (value != 1)
        tb_top_tests.h.fail($sformatf("%s: CLASS_OCC %0d reads %0d after WRITE_SLOT, expected 1",
                                      name, c, value));
    end

    // Second INSERT with searches of copy 1 back to back
    tally_want = '{1, len, nh};
    tally_results = 0;
    tally_other = 0;
    tally_run = 0;
    tally_longest = 0;
    tallying = 1;
    feed_start(0, vrf, probe_addr);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh_second);
    expect_status({name, ": second INSERT"}, ST_EXISTS, good);
    feed_stop({name, ", second INSERT"});
    tallying = 0;
    $display("[%0d] %s: second INSERT done, %0d searches of %s, %0d not hit /%0d nh %0d, longest run %0d",
             tb_top_tests.h.cycle, name, tally_results, addr_str(0, probe_addr), tally_other, len, nh,
             tally_longest);
    if (tally_other != 0)
      tb_top_tests.h.fail($sformatf("%s: %0d of %0d searches of %s during the INSERT did not hit /%0d nh %0d (longest run %0d)",
                                    name, tally_other, tally_results, addr_str(0, probe_addr), len,
                                    nh, tally_longest));

    // Nothing changed: copy 1 as it was, copy 0 still absent
    expect_entry({name, ", after the second INSERT"}, spots[1], 1, words[1]);
    find_words(copy0_rows, 1, words_second, count, spot);
    if (count != 0)
      tb_top_tests.h.fail($sformatf("%s: copy 0 with next hop %0d placed %0d times after EXISTS, expected none",
                                    name, nh_second, count));
    find_words(copy0_rows, 1, words[0], count, spot);
    if (count != 0)
      tb_top_tests.h.fail($sformatf("%s: copy 0 with next hop %0d placed %0d times after EXISTS, expected none",
                                    name, nh, count));

    // An update never places an entry in an uncorrectable slot, so the
    // slot still holds the flipped word
    if (poison) begin
      read_slot(spots[0].bank, spots[0].set, spots[0].way, seen, err);
      if (err != ERR_UNC)
        tb_top_tests.h.fail($sformatf("%s: READ_SLOT %s gave %016h err %0d after EXISTS, expected the uncorrectable word",
                                      name, spot_str(spots[0]), seen, err));
    end

    // Put copy 0 back, so the banks hold the model's route again. With a
    // flipped slot, we wait for the repair of its row to end first, since
    // repair writes an unlisted uncorrectable slot back as its raw word.
    if (poison) repeat (2000) @(posedge tb_top_tests.h.clk);
    write_slot(spots[0].bank, spots[0].set, spots[0].way, words[0][0]);
    if (poison) begin
      expect_entry({name, ", copy 0 written back"}, spots[0], 1, words[0]);
      tb_top_tests.h.quiesce();
      repeat (RESULT_LATENCY + 4) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.ecc_mode = 0;
    end
    probe({name, ", copy 0 written back"}, 0, vrf, copy_prefix[0], len, nh);
    probe({name, ", copy 0 written back"}, 0, vrf, probe_addr, len, nh);
  endtask

  // A route of no class, stored a second time in the overflow store by
  // WRITE_SLOT. MODIFY must rewrite both entries, DELETE must clear both.
  task automatic ovf_twice_case(bit remove);
    string name;
    key_t key;
    addr_t prefix, probe_addr;
    int vrf, len, nh, nh_new, home, copy, count;
    beat_t want[3], want_new[3], seen[3];
    bit good;

    name = remove ? "DELETE of a route held twice in the overflow store" :
        "MODIFY of a route held twice in the overflow store";
    vrf = 2;
    nh = 3;
    nh_new = 7;
`ifdef WTN_REDUCED
    len = 3;
    prefix = v4_addr(8'h60);
    probe_addr = v4_addr(8'h61);
`else
    len = 12;
    prefix = v4_addr(32'h6010_0000);
    probe_addr = v4_addr(32'h6011_2233);
`endif
    fault_layout();
    key = make_key(0, vrf, len, prefix);
    if (tb_top_tests.h.model.class_of(0, len) >= 0) begin
      tb_top_tests.h.fail($sformatf("%s: a class covers /%0d", name, len));
      return;
    end
    ovf_beats(0, vrf, len, prefix, nh, want);
    ovf_beats(0, vrf, len, prefix, nh_new, want_new);
    expect_ovf_count({name, ", before INSERT"}, 0);

    // Insert and find the overflow entry
    $display("[%0d] %s: %s next hop %0d", tb_top_tests.h.cycle, name, key_str(key), nh);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh);
    expect_status({name, ": INSERT"}, ST_OK, good);
    if (!good) return;
    expect_ovf_count({name, ", after INSERT"}, 1);
    home = -1;
    copy = -1;
    count = 0;
    for (int i = 0; i < OVF_DEPTH; i++) begin
      read_ovf(i, seen, good);
      if (!good) return;
      if (seen[0][63]) show_ovf({name, ", after INSERT"}, i, seen);
      if (ovf_match(seen, want)) begin
        home = i;
        count++;
      end else if (!seen[0][63] && copy < 0) copy = i;
    end
    if (count != 1 || copy < 0) begin
      tb_top_tests.h.fail($sformatf("%s: READ_SLOT found the route in %0d overflow entries, expected 1, and free entry %0d",
                                    name, count, copy));
      return;
    end
    $display("[%0d] %s: INSERT placed the route in overflow entry %0d", tb_top_tests.h.cycle, name,
             home);
    probe({name, ", after INSERT"}, 0, vrf, probe_addr, len, nh);

    // Second overflow entry of the same route
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 1, 0, copy, 0, want, tb_top_tests.h.next_tag()));
    expect_status($sformatf("%s: WRITE_SLOT of overflow entry %0d", name, copy), ST_OK, good);
    read_ovf(copy, seen, good);
    show_ovf({name, ", after WRITE_SLOT"}, copy, seen);
    if (!ovf_match(seen, want))
      tb_top_tests.h.fail($sformatf("%s: overflow entry %0d does not read back as written", name,
                                    copy));
    expect_ovf_count({name, ", after WRITE_SLOT"}, 2);
    probe({name, ", after WRITE_SLOT"}, 0, vrf, probe_addr, len, nh);

    if (!remove) begin
      feed_start(0, vrf, probe_addr);
      tb_top_tests.h.modify(0, vrf, len, prefix, nh_new);
      expect_status({name, ": MODIFY"}, ST_OK, good);
      feed_stop({name, ", MODIFY"});
      for (int i = 0; i < 2; i++) begin
        int index;
        index = i == 0 ? home : copy;
        read_ovf(index, seen, good);
        show_ovf({name, ", after MODIFY"}, index, seen);
        if (!ovf_match(seen, want_new))
          tb_top_tests.h.fail($sformatf("%s: overflow entry %0d reads next hop %0d after MODIFY, expected %0d",
                                        name, index, seen[0][NH_BITS-1:0], nh_new));
      end
      expect_ovf_count({name, ", after MODIFY"}, 2);
      probe({name, ", after MODIFY"}, 0, vrf, probe_addr, len, nh_new);
    end else begin
      feed_start(0, vrf, probe_addr);
      tb_top_tests.h.delete_route(0, vrf, len, prefix);
      expect_status({name, ": DELETE"}, ST_OK, good);
      feed_stop({name, ", DELETE"});
      for (int i = 0; i < 2; i++) begin
        int index;
        index = i == 0 ? home : copy;
        read_ovf(index, seen, good);
        show_ovf({name, ", after DELETE"}, index, seen);
        if (seen[0][63])
          tb_top_tests.h.fail($sformatf("%s: overflow entry %0d still valid after DELETE", name, index));
      end
      expect_ovf_count({name, ", after DELETE"}, 0);
      probe({name, ", after DELETE"}, 0, vrf, probe_addr, 0, -1);
    end
  endtask

  // A route of class 1 whose entry WRITE_SLOT has copied into the row of a
  // class 0 bank that searches of the route read. DELETE must clear both
  // entries, MODIFY must rewrite both.
  task automatic other_class_case(bit remove);
    string name;
    key_t key;
    addr_t prefix, probe_addr;
    int c, c_other, vrf, len, nh, nh_new, bank, own_set;
    word_t words[4], words_new[4], empty[4];
    spot_t home, copy;
    bit found, good;

    name = remove ? "DELETE of a route with a copy in another class" :
        "MODIFY of a route with a copy in another class";
    c = 1;
    c_other = 0;
    vrf = 3;
    nh = 6;
    nh_new = 9;
`ifdef WTN_REDUCED
    len = 7;
    prefix = v4_addr(8'hC2);
    probe_addr = v4_addr(8'hC3);
`else
    len = 26;
    prefix = v4_addr(32'hC2A0_0040);
    probe_addr = v4_addr(32'hC2A0_0041);
`endif
    fault_layout();
    key = make_key(0, vrf, len, prefix);
    if (tb_top_tests.h.model.class_of(0, len) != c) begin
      tb_top_tests.h.fail($sformatf("%s: /%0d is in class %0d, expected %0d", name, len,
                                    tb_top_tests.h.model.class_of(0, len), c));
      return;
    end
    entry_words(c, key, nh, words);
    entry_words(c, key, nh_new, words_new);
    foreach (empty[k]) empty[k] = '0;

    // Insert and find the entry
    $display("[%0d] %s: %s next hop %0d in class %0d", tb_top_tests.h.cycle, name, key_str(key), nh,
             c);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh);
    expect_status({name, ": INSERT"}, ST_OK, good);
    if (!good) return;
    occupancy[c]++;
    locate(c, key, words, home, found);
    if (!found) return;
    $display("[%0d] %s: INSERT placed the entry at %s, reads %016h", tb_top_tests.h.cycle, name,
             spot_str(home), words[0]);

    // The copy goes to the row that a search of the route reads in the
    // lowest bank of class 0. Both classes end the index at P and this
    // prefix has zeros in the fixed-tag bits class 1 has beyond class 0, so
    // the row is also where the entry would sit if its own class owned
    // that bank.
    bank = tb_top_tests.h.model.class_banks[c_other][0];
    copy.bank = bank;
    copy.set = int'(tb_top_tests.h.model.copy_set(c_other, vrf, prefix, bank));
    own_set = int'(tb_top_tests.h.model.copy_set(c, vrf, prefix, bank));
    if (own_set != copy.set) begin
      tb_top_tests.h.fail($sformatf("%s: bank %0d set %0d under class %0d, set %0d under class %0d",
                                    name, bank, copy.set, c_other, own_set, c));
      return;
    end
    free_position(copy.bank, copy.set, 1, -1, copy.way);
    if (copy.way < 0) begin
      tb_top_tests.h.fail($sformatf("%s: no free way in bank %0d set %0d", name, copy.bank,
                                    copy.set));
      return;
    end
    write_slot(copy.bank, copy.set, copy.way, words[0]);
    occupancy[c_other]++;
    expect_entry({name, ", after WRITE_SLOT"}, copy, 1, words);
    $display("[%0d] %s: WRITE_SLOT of the same word at %s (class %0d)", tb_top_tests.h.cycle, name,
             spot_str(copy), c_other);
    check_occupancy({name, ", after WRITE_SLOT"});
    probe({name, ", after WRITE_SLOT"}, 0, vrf, probe_addr, len, nh);

    if (!remove) begin
      feed_start(0, vrf, probe_addr);
      tb_top_tests.h.modify(0, vrf, len, prefix, nh_new);
      expect_status({name, ": MODIFY"}, ST_OK, good);
      feed_stop({name, ", MODIFY"});
      expect_entry({name, ", after MODIFY, entry placed by INSERT"}, home, 1, words_new);
      expect_entry($sformatf("%s, after MODIFY, copy in class %0d", name, c_other), copy, 1,
                   words_new);
      probe({name, ", after MODIFY"}, 0, vrf, probe_addr, len, nh_new);
      check_occupancy({name, ", after MODIFY"});
    end else begin
      feed_start(0, vrf, probe_addr);
      tb_top_tests.h.delete_route(0, vrf, len, prefix);
      expect_status({name, ": DELETE"}, ST_OK, good);
      feed_stop({name, ", DELETE"});
      occupancy[c]--;
      occupancy[c_other]--;
      expect_entry({name, ", after DELETE, entry placed by INSERT"}, home, 1, empty);
      expect_entry($sformatf("%s, after DELETE, copy in class %0d", name, c_other), copy, 1,
                   empty);
      probe({name, ", after DELETE"}, 0, vrf, probe_addr, 0, -1);
      check_occupancy({name, ", after DELETE"});
    end
  endtask

  // Two IPv4 classes with different index ends. The shorter class owns
  // bank 0 alone, so a copy there of a route of the longer class has the
  // set and the tag of the bank's own class, not those of the route's class.
  task automatic split_layout();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(1, 1, 4, 4, 1);
    tb_top_tests.h.model.set_class(0, 5, 8, 5, 1);
    tb_top_tests.h.own(0, 1, 1);
    tb_top_tests.h.own(1, 1, 0);
`else
    tb_top_tests.h.model.set_class(1, 8, 19, 19, 1);
    tb_top_tests.h.model.set_class(0, 20, 32, 20, 2);
    tb_top_tests.h.own(0, 1, 1);
    tb_top_tests.h.own(1, 2, 0);
`endif
    layout();
  endtask

  // A route of class 0 whose entry, as class 1 forms it, WRITE_SLOT has
  // stored at the set class 1 gives in bank 0. Searches read that copy and
  // bank 0 wins the tie, so MODIFY must rewrite it in the class 1 format
  // and DELETE must clear it.
  task automatic other_class_split_case(bit remove);
    string name;
    key_t key;
    addr_t prefix, probe_addr;
    int c, c_other, vrf, len, nh, nh_new, own_set;
    word_t words[4], words_new[4], copy_now[4], copy_new[4], own_words[4], empty[4];
    spot_t home, copy;
    bit found, good;

    name = remove ? "DELETE of a route with a copy in a class of another index end" :
        "MODIFY of a route with a copy in a class of another index end";
    c = 0;
    c_other = 1;
    vrf = 1;
    nh = 6;
    nh_new = 9;
`ifdef WTN_REDUCED
    len = 7;
    prefix = v4_addr(8'hC6);
    probe_addr = v4_addr(8'hC7);
`else
    len = 24;
    prefix = v4_addr(32'hC2A5_5B00);
    probe_addr = v4_addr(32'hC2A5_5B37);
`endif
    split_layout();
    key = make_key(0, vrf, len, prefix);
    if (!single_copy_in(name, c, len)) return;
    entry_words(c, key, nh, words);
    entry_words(c, key, nh_new, words_new);
    copy_words(c_other, vrf, len, prefix, nh, copy_now);
    copy_words(c_other, vrf, len, prefix, nh_new, copy_new);
    foreach (empty[k]) empty[k] = '0;

    // The case needs a copy that the route's own class would not form there
    copy.bank = tb_top_tests.h.model.class_banks[c_other][0];
    copy.set = int'(tb_top_tests.h.model.copy_set(c_other, vrf, prefix, copy.bank));
    own_set = int'(tb_top_tests.h.model.copy_set(c, vrf, prefix, copy.bank));
    copy_words(c, vrf, len, prefix, nh, own_words);
    if (own_set == copy.set && own_words[0] == copy_now[0]) begin
      tb_top_tests.h.fail($sformatf("%s: bank %0d set %0d and word %016h are the same under both classes",
                                    name, copy.bank, copy.set, copy_now[0]));
      return;
    end

    // Insert and find the entry
    $display("[%0d] %s: %s next hop %0d in class %0d", tb_top_tests.h.cycle, name, key_str(key), nh,
             c);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh);
    expect_status({name, ": INSERT"}, ST_OK, good);
    if (!good) return;
    occupancy[c]++;
    locate(c, key, words, home, found);
    if (!found) return;
    $display("[%0d] %s: INSERT placed the entry at %s, reads %016h", tb_top_tests.h.cycle, name,
             spot_str(home), words[0]);

    // The copy in the format and at the set of class 1
    free_position(copy.bank, copy.set, 1, -1, copy.way);
    if (copy.way < 0) begin
      tb_top_tests.h.fail($sformatf("%s: no free way in bank %0d set %0d", name, copy.bank,
                                    copy.set));
      return;
    end
    write_slot(copy.bank, copy.set, copy.way, copy_now[0]);
    occupancy[c_other]++;
    expect_entry({name, ", after WRITE_SLOT"}, copy, 1, copy_now);
    $display("[%0d] %s: WRITE_SLOT of %016h at %s (class %0d; set %0d, word %016h under class %0d)",
             tb_top_tests.h.cycle, name, copy_now[0], spot_str(copy), c_other, own_set,
             own_words[0], c);
    check_occupancy({name, ", after WRITE_SLOT"});
    probe({name, ", after WRITE_SLOT"}, 0, vrf, probe_addr, len, nh);

    if (!remove) begin
      feed_start(0, vrf, probe_addr);
      tb_top_tests.h.modify(0, vrf, len, prefix, nh_new);
      expect_status({name, ": MODIFY"}, ST_OK, good);
      feed_stop({name, ", MODIFY"});
      expect_entry({name, ", after MODIFY, entry placed by INSERT"}, home, 1, words_new);
      expect_entry($sformatf("%s, after MODIFY, copy in class %0d", name, c_other), copy, 1,
                   copy_new);
      probe({name, ", after MODIFY"}, 0, vrf, probe_addr, len, nh_new);
      check_occupancy({name, ", after MODIFY"});
    end else begin
      feed_start(0, vrf, probe_addr);
      tb_top_tests.h.delete_route(0, vrf, len, prefix);
      expect_status({name, ": DELETE"}, ST_OK, good);
      feed_stop({name, ", DELETE"});
      occupancy[c]--;
      occupancy[c_other]--;
      expect_entry({name, ", after DELETE, entry placed by INSERT"}, home, 1, empty);
      expect_entry($sformatf("%s, after DELETE, copy in class %0d", name, c_other), copy, 1,
                   empty);
      probe({name, ", after DELETE"}, 0, vrf, probe_addr, 0, -1);
      check_occupancy({name, ", after DELETE"});
    end
  endtask

  // INSERT of a resident route of 16 copies whose copies 0 to 7 WRITE_SLOT
  // has emptied, so that only the second group of eight check reads finds
  // it. The INSERT must complete EXISTS and change nothing, and every search
  // of copy 8 sent meanwhile must hit the route.
  task automatic exists_group_case();
    string name;
    key_t key;
    addr_t prefix, probe_addr, copy_prefix[GROUP_COPIES];
    int c, vrf, len, p, n, banks, nh, nh_second, count;
    word_t words[GROUP_COPIES][4], words_second[GROUP_COPIES][4], empty[4];
    spot_t spots[GROUP_COPIES], spot;
    int rows[$];
    bit found, good;
    logic [31:0] value;

    name = "INSERT of a route of 16 copies with copies 0 to 7 gone";
    c = 0;
    vrf = 1;
    nh = 5;
    nh_second = 9;
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 1, 5, 5, 2);
    tb_top_tests.h.own(0, 2, 0);
    len = 1;
    prefix = v4_addr(8'h80);
    probe_addr = v4_addr(8'hC1);
`else
    tb_top_tests.h.model.set_class(0, 16, 24, 20, 4);
    tb_top_tests.h.own(0, 4, 0);
    len = 16;
    prefix = v4_addr(32'h0A14_0000);
    probe_addr = v4_addr(32'h0A14_8123);
`endif
    layout();
    key = make_key(0, vrf, len, prefix);
    p = tb_top_tests.h.model.classes[c].p;
    n = tb_top_tests.h.model.copies(0, len);
    banks = tb_top_tests.h.model.class_banks[c].size();
    if (tb_top_tests.h.model.class_of(0, len) != c || n != GROUP_COPIES) begin
      tb_top_tests.h.fail($sformatf("%s: %s is in class %0d with %0d copies, expected class %0d with %0d",
                                    name, key_str(key), tb_top_tests.h.model.class_of(0, len), n, c,
                                    GROUP_COPIES));
      return;
    end
    for (int j = 0; j < GROUP_COPIES; j++) begin
      copy_prefix[j] = prefix | (addr_t'(j) << (ADDR_BITS - p));
      copy_words(c, vrf, len, copy_prefix[j], nh, words[j]);
      copy_words(c, vrf, len, copy_prefix[j], nh_second, words_second[j]);
    end
    foreach (empty[k]) empty[k] = '0;
    if (((probe_addr ^ copy_prefix[GROUP_GONE]) & prefix_mask(p)) != 0) begin
      tb_top_tests.h.fail($sformatf("%s: search address %s is not in copy %0d", name,
                                    addr_str(0, probe_addr), GROUP_GONE));
      return;
    end

    // Insert and find every copy
    tb_top_tests.h.insert(0, vrf, len, prefix, nh);
    expect_status({name, ": first INSERT"}, ST_OK, good);
    if (!good) return;
    for (int j = 0; j < GROUP_COPIES; j++) begin
      locate_copy(c, key, j, n, words[j], spots[j], found);
      if (!found) return;
    end
    tb_top_tests.h.model.candidate_rows(key, c, n, rows);
    probe({name, ", after the first INSERT"}, 0, vrf, probe_addr, len, nh);

    // Empty the first group of copies
    for (int j = 0; j < GROUP_GONE; j++) begin
      write_slot(spots[j].bank, spots[j].set, spots[j].way, '0);
      expect_entry({name, ", after WRITE_SLOT"}, spots[j], 1, empty);
    end
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), value);
    if (value != GROUP_COPIES - GROUP_GONE)
      tb_top_tests.h.fail($sformatf("%s: CLASS_OCC %0d reads %0d after WRITE_SLOT, expected %0d",
                                    name, c, value, GROUP_COPIES - GROUP_GONE));

    // Second INSERT with searches of copy 8 back to back
    tally_want = '{1, len, nh};
    tally_results = 0;
    tally_other = 0;
    tally_run = 0;
    tally_longest = 0;
    tallying = 1;
    feed_start(0, vrf, probe_addr);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh_second);
    expect_status({name, ": second INSERT"}, ST_EXISTS, good);
    feed_stop({name, ", second INSERT"});
    tallying = 0;
    $display("[%0d] %s: second INSERT done, %0d searches of %s, %0d not hit /%0d nh %0d, longest run %0d",
             tb_top_tests.h.cycle, name, tally_results, addr_str(0, probe_addr), tally_other, len, nh,
             tally_longest);
    if (tally_other != 0)
      tb_top_tests.h.fail($sformatf("%s: %0d of %0d searches of %s during the INSERT did not hit /%0d nh %0d (longest run %0d)",
                                    name, tally_other, tally_results, addr_str(0, probe_addr), len,
                                    nh, tally_longest));

    // Nothing changed: the second group as it was, the first still absent
    for (int j = GROUP_GONE; j < GROUP_COPIES; j++)
      expect_entry({name, ", after the second INSERT"}, spots[j], 1, words[j]);
    for (int j = 0; j < GROUP_GONE; j++) begin
      int own_rows[$];
      own_rows.delete();
      for (int k = 0; k < banks; k++) own_rows.push_back(rows[j*banks+k]);
      find_words(own_rows, 1, words_second[j], count, spot);
      if (count != 0)
        tb_top_tests.h.fail($sformatf("%s: copy %0d with next hop %0d placed %0d times after EXISTS, expected none",
                                      name, j, nh_second, count));
      find_words(own_rows, 1, words[j], count, spot);
      if (count != 0)
        tb_top_tests.h.fail($sformatf("%s: copy %0d with next hop %0d placed %0d times after EXISTS, expected none",
                                      name, j, nh, count));
    end

    // Put the first group back, so the banks hold the model's route again
    for (int j = 0; j < GROUP_GONE; j++)
      write_slot(spots[j].bank, spots[j].set, spots[j].way, words[j][0]);
    probe({name, ", copies written back"}, 0, vrf, copy_prefix[0], len, nh);
    probe({name, ", copies written back"}, 0, vrf, probe_addr, len, nh);
  endtask

  // A route of class 1 present only as the entry class 0 forms for it,
  // stored by WRITE_SLOT in a class 0 bank at the set that class 0's index
  // field and skew give. INSERT of the route must find that copy and
  // complete EXISTS with nothing changed.
  // The IPv4 layout must give the route one copy in class c
  function automatic bit single_copy_in(string name, int c, int len);
    if (tb_top_tests.h.model.class_of(0, len) == c && tb_top_tests.h.model.copies(0, len) == 1)
      return 1;
    tb_top_tests.h.fail($sformatf("%s: /%0d is in class %0d with %0d copies, expected class %0d with 1",
                                  name, len, tb_top_tests.h.model.class_of(0, len),
                                  tb_top_tests.h.model.copies(0, len), c));
    return 0;
  endfunction

  task automatic other_class_exists_case();
    string name;
    key_t key;
    addr_t prefix, probe_addr;
    int c, c_other, vrf, len, nh, nh_second, bank, own_set, count;
    word_t words[4], own_words[4], own_second[4];
    spot_t copy, spot;
    int rows[$];
    bit good;

    name = "INSERT of a route whose copy sits in another class";
    c = 1;
    c_other = 0;
    vrf = 2;
    nh = 4;
    nh_second = 11;
`ifdef WTN_REDUCED
    len = 7;
    prefix = v4_addr(8'hC6);
    probe_addr = v4_addr(8'hC7);
`else
    len = 26;
    prefix = v4_addr(32'hC2A5_5A40);
    probe_addr = v4_addr(32'hC2A5_5A6B);
`endif
    fault_layout();
    key = make_key(0, vrf, len, prefix);
    if (!single_copy_in(name, c, len)) return;

    // The entry in the format of the bank's own class, and the one the
    // route's own class would store
    copy_words(c_other, vrf, len, prefix, nh, words);
    entry_words(c, key, nh, own_words);
    entry_words(c, key, nh_second, own_second);
    bank = tb_top_tests.h.model.class_banks[c_other][0];
    copy.bank = bank;
    copy.set = int'(tb_top_tests.h.model.copy_set(c_other, vrf, prefix, bank));
    copy.way = 0;
    own_set = int'(tb_top_tests.h.model.copy_set(c, vrf, prefix, bank));
    $display("[%0d] %s: %s of class %0d, copy at %s (the set of class %0d there, set %0d under class %0d) reads %016h",
             tb_top_tests.h.cycle, name, key_str(key), c, spot_str(copy), c_other, own_set, c,
             words[0]);

    // The copy, which searches of the route read and match
    write_slot(copy.bank, copy.set, copy.way, words[0]);
    occupancy[c_other]++;
    expect_entry({name, ", after WRITE_SLOT"}, copy, 1, words);
    tb_top_tests.h.model.add(key, nh);
    check_occupancy({name, ", after WRITE_SLOT"});
    probe({name, ", after WRITE_SLOT"}, 0, vrf, probe_addr, len, nh);

    // INSERT finds the copy
    tb_top_tests.h.insert(0, vrf, len, prefix, nh_second);
    expect_status({name, ": INSERT"}, ST_EXISTS, good);
    expect_entry({name, ", after INSERT"}, copy, 1, words);
    tb_top_tests.h.model.candidate_rows(key, c, 1, rows);
    find_words(rows, 1, own_second, count, spot);
    if (count != 0)
      tb_top_tests.h.fail($sformatf("%s: INSERT placed the route with next hop %0d in %0d candidate rows of class %0d, expected none",
                                    name, nh_second, count, c));
    find_words(rows, 1, own_words, count, spot);
    if (count != 0)
      tb_top_tests.h.fail($sformatf("%s: class %0d holds the route with next hop %0d in %0d candidate rows, expected none",
                                    name, c, nh, count));
    foreach (rows[i]) begin
      word_t seen;
      int err;
      for (int w = 0; w < WAYS; w++) begin
        read_slot(rows[i] / SETS, rows[i] % SETS, w, seen, err);
        if (seen != 0)
          tb_top_tests.h.fail($sformatf("%s: candidate row bank %0d set %0d way %0d of class %0d reads %016h after EXISTS, expected empty",
                                        name, rows[i] / SETS, rows[i] % SETS, w, c, seen));
      end
    end
    check_occupancy({name, ", after INSERT"});
    probe({name, ", after INSERT"}, 0, vrf, probe_addr, len, nh);
    expect_ovf_count({name, ", after INSERT"}, 0);

    // Take the copy out again by WRITE_SLOT
    write_slot(copy.bank, copy.set, copy.way, '0);
    occupancy[c_other]--;
    tb_top_tests.h.model.remove(key);
    probe({name, ", copy emptied"}, 0, vrf, probe_addr, 0, -1);
  endtask

  // A two-way IPv6 route with a copy that WRITE_SLOT stored in a four-way
  // bank, as that bank's class forms the entry, at the set its index field
  // and skew give for the route's prefix. The four-way class owns the lowest
  // banks, so the copy wins the tie and searches show its next hop. MODIFY
  // must rewrite the copy in the four-way format and DELETE must clear it.
  // At the reduced size WAYS is 2, so four-way entries do not exist and the
  // case runs at full size only.
  task automatic other_class_v6_case();
    string name;
    key_t key;
    addr_t prefix;
    int c, c_other, vrf, len, nh, nh_new, width, width_other;
    word_t words[4], words_new[4], copy_now[4], copy_new[4], empty[4];
    spot_t home, copy;
    bit found, good;

    name = "MODIFY and DELETE of an IPv6 route with a copy of the other width";
`ifdef WTN_REDUCED
    tb_top_tests.h.fail({name, ": four-way IPv6 entries do not exist at the reduced size"});
`else
    c = 4;
    c_other = 5;
    vrf = 4;
    len = 48;
    nh = 21;
    nh_new = 37;
    tb_top_tests.h.model.set_class(c, 24, 64, 32, 3);
    tb_top_tests.h.model.set_class(c_other, 65, 128, 65, 4);
    tb_top_tests.h.own(0, 4, c_other);
    tb_top_tests.h.own(4, 3, c);
    layout();
    prefix = random_addr(1) & prefix_mask(len);
    key = make_key(1, vrf, len, prefix);
    width = kind_ways(tb_top_tests.h.model.class_kind(c));
    width_other = kind_ways(tb_top_tests.h.model.class_kind(c_other));
    if (tb_top_tests.h.model.class_of(1, len) != c || tb_top_tests.h.model.copies(1, len) != 1 ||
        width != 2 || width_other != 4) begin
      tb_top_tests.h.fail($sformatf("%s: /%0d is in class %0d with %0d copies, widths %0d and %0d",
                                    name, len, tb_top_tests.h.model.class_of(1, len),
                                    tb_top_tests.h.model.copies(1, len), width, width_other));
      return;
    end
    entry_words(c, key, nh, words);
    entry_words(c, key, nh_new, words_new);
    copy_words(c_other, vrf, len, prefix, nh, copy_now);
    copy_words(c_other, vrf, len, prefix, nh_new, copy_new);
    foreach (empty[k]) empty[k] = '0;

    // Insert and find the entry
    $display("[%0d] %s: %s next hop %0d in class %0d", tb_top_tests.h.cycle, name, key_str(key), nh,
             c);
    tb_top_tests.h.insert(1, vrf, len, prefix, nh);
    expect_status({name, ": INSERT"}, ST_OK, good);
    if (!good) return;
    occupancy[c] += width;
    locate(c, key, words, home, found);
    if (!found) return;
    $display("[%0d] %s: INSERT placed the entry at %s", tb_top_tests.h.cycle, name, spot_str(home));

    // The copy fills a set of the lowest four-way bank. Searches read that
    // set for addresses of the route with zeros from the route's length to
    // the four-way class's P, such as the prefix itself.
    copy.bank = tb_top_tests.h.model.class_banks[c_other][0];
    copy.set = int'(tb_top_tests.h.model.copy_set(c_other, vrf, prefix, copy.bank));
    copy.way = 0;
    for (int k = width_other - 1; k >= 0; k--) write_slot(copy.bank, copy.set, k, copy_now[k]);
    occupancy[c_other] += width_other;
    expect_entry({name, ", after WRITE_SLOT"}, copy, width_other, copy_now);
    $display("[%0d] %s: WRITE_SLOT of the four-way copy at %s, way 0 %016h", tb_top_tests.h.cycle,
             name, spot_str(copy), copy_now[0]);
    check_occupancy({name, ", after WRITE_SLOT"});
    probe({name, ", after WRITE_SLOT"}, 1, vrf, prefix, len, nh);

    // MODIFY rewrites both, each in its own format
    tb_top_tests.h.modify(1, vrf, len, prefix, nh_new);
    expect_status({name, ": MODIFY"}, ST_OK, good);
    expect_entry({name, ", after MODIFY, entry placed by INSERT"}, home, width, words_new);
    expect_entry({name, ", after MODIFY, four-way copy"}, copy, width_other, copy_new);
    probe({name, ", after MODIFY"}, 1, vrf, prefix, len, nh_new);
    check_occupancy({name, ", after MODIFY"});

    // DELETE clears both
    tb_top_tests.h.delete_route(1, vrf, len, prefix);
    expect_status({name, ": DELETE"}, ST_OK, good);
    occupancy[c] -= width;
    occupancy[c_other] -= width_other;
    expect_entry({name, ", after DELETE, entry placed by INSERT"}, home, width, empty);
    expect_entry({name, ", after DELETE, four-way copy"}, copy, width_other, empty);
    probe({name, ", after DELETE"}, 1, vrf, prefix, 0, -1);
    check_occupancy({name, ", after DELETE"});
`endif
  endtask

  // A route placed in a bank by INSERT and stored twice more in the
  // overflow store by WRITE_SLOT. MODIFY must rewrite all three entries and
  // DELETE must clear all three.
  task automatic ovf_and_bank_case();
    string name;
    key_t key;
    addr_t prefix, probe_addr;
    int c, vrf, len, nh, nh_new;
    int ovf[$];
    word_t words[4], words_new[4], empty[4];
    beat_t want[3], want_new[3], seen[3];
    spot_t home;
    bit found, good;

    name = "MODIFY and DELETE of a route in a bank and twice in the overflow store";
    c = 1;
    vrf = 3;
    nh = 6;
    nh_new = 12;
`ifdef WTN_REDUCED
    len = 7;
    prefix = v4_addr(8'h5A);
    probe_addr = v4_addr(8'h5B);
`else
    len = 26;
    prefix = v4_addr(32'h5A3C_1180);
    probe_addr = v4_addr(32'h5A3C_11A5);
`endif
    fault_layout();
    key = make_key(0, vrf, len, prefix);
    if (!single_copy_in(name, c, len)) return;
    entry_words(c, key, nh, words);
    entry_words(c, key, nh_new, words_new);
    foreach (empty[k]) empty[k] = '0;
    ovf_beats(0, vrf, len, prefix, nh, want);
    ovf_beats(0, vrf, len, prefix, nh_new, want_new);
    expect_ovf_count({name, ", before INSERT"}, 0);

    // Insert and find the bank entry
    $display("[%0d] %s: %s next hop %0d in class %0d", tb_top_tests.h.cycle, name, key_str(key), nh,
             c);
    tb_top_tests.h.insert(0, vrf, len, prefix, nh);
    expect_status({name, ": INSERT"}, ST_OK, good);
    if (!good) return;
    occupancy[c]++;
    locate(c, key, words, home, found);
    if (!found) return;
    $display("[%0d] %s: INSERT placed the entry at %s", tb_top_tests.h.cycle, name, spot_str(home));
    expect_ovf_count({name, ", after INSERT"}, 0);

    // Two overflow entries of the same route
    for (int i = 0; i < OVF_DEPTH && ovf.size() < 2; i++) begin
      read_ovf(i, seen, good);
      if (!good) return;
      if (!seen[0][63]) ovf.push_back(i);
    end
    if (ovf.size() < 2) begin
      tb_top_tests.h.fail($sformatf("%s: %0d free overflow entries, expected at least 2", name,
                                    ovf.size()));
      return;
    end
    foreach (ovf[i]) begin
      tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 1, 0, ovf[i], 0, want, tb_top_tests.h.next_tag()));
      expect_status($sformatf("%s: WRITE_SLOT of overflow entry %0d", name, ovf[i]), ST_OK, good);
      read_ovf(ovf[i], seen, good);
      show_ovf({name, ", after WRITE_SLOT"}, ovf[i], seen);
      if (!ovf_match(seen, want))
        tb_top_tests.h.fail($sformatf("%s: overflow entry %0d does not read back as written", name,
                                      ovf[i]));
    end
    expect_ovf_count({name, ", after WRITE_SLOT"}, 2);
    check_occupancy({name, ", after WRITE_SLOT"});
    probe({name, ", after WRITE_SLOT"}, 0, vrf, probe_addr, len, nh);

    // MODIFY rewrites all three
    feed_start(0, vrf, probe_addr);
    tb_top_tests.h.modify(0, vrf, len, prefix, nh_new);
    expect_status({name, ": MODIFY"}, ST_OK, good);
    feed_stop({name, ", MODIFY"});
    expect_entry({name, ", after MODIFY, entry placed by INSERT"}, home, 1, words_new);
    foreach (ovf[i]) begin
      read_ovf(ovf[i], seen, good);
      show_ovf({name, ", after MODIFY"}, ovf[i], seen);
      if (!ovf_match(seen, want_new))
        tb_top_tests.h.fail($sformatf("%s: overflow entry %0d reads valid %0d next hop %0d after MODIFY, expected valid next hop %0d",
                                      name, ovf[i], seen[0][63], seen[0][NH_BITS-1:0], nh_new));
    end
    expect_ovf_count({name, ", after MODIFY"}, 2);
    probe({name, ", after MODIFY"}, 0, vrf, probe_addr, len, nh_new);
    check_occupancy({name, ", after MODIFY"});

    // DELETE clears all three
    feed_start(0, vrf, probe_addr);
    tb_top_tests.h.delete_route(0, vrf, len, prefix);
    expect_status({name, ": DELETE"}, ST_OK, good);
    feed_stop({name, ", DELETE"});
    occupancy[c]--;
    expect_entry({name, ", after DELETE, entry placed by INSERT"}, home, 1, empty);
    foreach (ovf[i]) begin
      read_ovf(ovf[i], seen, good);
      show_ovf({name, ", after DELETE"}, ovf[i], seen);
      if (seen[0][63])
        tb_top_tests.h.fail($sformatf("%s: overflow entry %0d still valid after DELETE", name,
                                      ovf[i]));
    end
    expect_ovf_count({name, ", after DELETE"}, 0);
    probe({name, ", after DELETE"}, 0, vrf, probe_addr, 0, -1);
    check_occupancy({name, ", after DELETE"});
  endtask

  initial if ($test$plusargs("top_copy_faults")) begin
    string which;
    which = "";
    void'($value$plusargs("CASE=%s", which));
    tb_top_tests.h.max_cycles = 1_000_000;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.start();
    case (which)
      "exists_lost": exists_case(0);
      "exists_poison": exists_case(1);
      "other_class_exists": other_class_exists_case();
      "other_class_v6": other_class_v6_case();
      "ovf_and_bank": ovf_and_bank_case();
      "ovf_twice_modify": ovf_twice_case(0);
      "ovf_twice_delete": ovf_twice_case(1);
      "other_class_modify": other_class_case(0);
      "other_class_delete": other_class_case(1);
      "other_class_split_modify": other_class_split_case(0);
      "other_class_split_delete": other_class_split_case(1);
      "exists_group": exists_group_case();
      default: tb_top_tests.h.fail($sformatf("no copy case named '%s'", which));
    endcase
    tb_top_tests.h.finish();
  end
endmodule
