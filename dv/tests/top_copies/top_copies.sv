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
    bit [4*SLOT_PAYLOAD_BITS-1:0] payload;
    int kind, width, p, stored, pos, taken, len, vrf;
    addr_t prefix;
    kind = tb_top_tests.h.model.class_kind(c);
    width = kind_ways(kind);
    p = tb_top_tests.h.model.classes[c].p;
    len = key_len(key);
    vrf = key_vrf(key);
    stored = len > p ? len : p;
    prefix = key_addr(key);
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

  // The entry an INSERT placed, found by READ_SLOT over its candidate rows
  task automatic locate(int c, key_t key, word_t words[4], output spot_t home, output bit found);
    int rows[$];
    int width, count, err;
    word_t seen;
    width = kind_ways(tb_top_tests.h.model.class_kind(c));
    tb_top_tests.h.model.candidate_rows(key, c, 1, rows);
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
        home = '{bank, set, w};
      end
    end
    found = count == 1;
    if (!found) begin
      tb_top_tests.h.fail($sformatf("INSERT %s: READ_SLOT found %0d entries over its candidate rows, expected 1",
                                    key_str(key), count));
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
endmodule
