// ACL reference model checks on hand-worked cases and independent set-function vectors
module tb_acl_model;
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

  wtn_acl_model model = new();
  int failures = 0;
  int checks = 0;

  localparam int ANY = -1;

  function automatic addr_t v4(int a, int b, int c, int d);
    addr_t addr;
    addr = '0;
    addr[ADDR_BITS-1-:V4_BITS] = V4_BITS'({8'(a), 8'(b), 8'(c), 8'(d)});
    return addr;
  endfunction

  function automatic addr_t v6(bit [127:0] value);
    return addr_t'(value >> (128 - ADDR_BITS));
  endfunction

  // Rule identity; ANY for an open protocol, ports as {kind, value}
  function automatic acl_key_t rule_key(bit family, int table_id, addr_t dst, int dst_len,
                                        addr_t src, int src_len, int proto, int sport_kind,
                                        int sport, int dport_kind, int dport);
    acl_key_t key;
    key = '0;
    key.family = family;
    key.table_id = ACL_ID_BITS'(table_id);
    key.dst = dst;
    key.dst_len = 8'(dst_len);
    key.src = src;
    key.src_len = 8'(src_len);
    key.proto_exact = proto != ANY;
    key.proto = 8'(proto);
    key.sport_kind = 2'(sport_kind);
    key.sport = 16'(sport);
    key.dport_kind = 2'(dport_kind);
    key.dport = 16'(dport);
    return key;
  endfunction

  function automatic acl_key_t dst_key(bit family, int table_id, addr_t dst, int dst_len);
    return rule_key(family, table_id, dst, dst_len, '0, 0, ANY, SPEC_ANY, 0, SPEC_ANY, 0);
  endfunction

  function automatic acl_search_t packet(bit family, int table_id, addr_t dst, addr_t src,
                                         int proto, int sport, int dport, bit l4_valid);
    acl_search_t search;
    search.family = family;
    search.table_id = ACL_ID_BITS'(table_id);
    search.dst = dst;
    search.src = src;
    search.proto = 8'(proto);
    search.sport = 16'(sport);
    search.dport = 16'(dport);
    search.l4_valid = l4_valid;
    return search;
  endfunction

  function automatic acl_answer_t hit(int acl_result, int acl_priority);
    return '{1, ACL_RESULT_BITS'(acl_result), PRIORITY_BITS'(acl_priority)};
  endfunction

  // Every failure is printed and counted, and the run goes on to the next check
  task automatic fail(string message);
    failures++;
    $display("FAIL: %s", message);
  endtask

  task automatic expect_int(string name, int seen, int wanted);
    checks++;
    if (seen != wanted) fail($sformatf("%s: got %0d, expected %0d", name, seen, wanted));
  endtask

  function automatic string list_str(acl_answer_t list[$]);
    string text;
    text = "";
    foreach (list[i]) text = {text, " [", acl_answer_str(list[i]), "]"};
    return text;
  endfunction

  // The acceptable results must be exactly the wanted ones, in any order
  task automatic expect_list(string name, acl_answer_t seen[$], acl_answer_t wanted[$]);
    bit same;
    checks++;
    same = seen.size() == wanted.size();
    foreach (wanted[i]) begin
      bit found;
      found = 0;
      foreach (seen[j]) if (seen[j] == wanted[i]) found = 1;
      if (!found) same = 0;
    end
    if (!same)
      fail($sformatf("%s: acceptable results%s, expected%s", name, list_str(seen),
                     list_str(wanted)));
  endtask

  task automatic expect_search(string name, acl_search_t search, acl_answer_t wanted[$]);
    acl_answer_t list[$];
    model.lookup(search, list);
    expect_list(name, list, wanted);
  endtask

  task automatic expect_status(string name, int seen, int wanted);
    expect_int(name, seen, wanted);
  endtask

  task automatic expect_mask(string name, bit [NUM_STATUS-1:0] seen, bit [NUM_STATUS-1:0] wanted);
    checks++;
    if (seen != wanted) fail($sformatf("%s: status mask %b, expected %b", name, seen, wanted));
  endtask

  function automatic acl_cmd_t command(int op, acl_key_t key, int acl_priority, int acl_result);
    acl_cmd_t cmd;
    cmd.op = op;
    cmd.rule = acl_rule(key, acl_priority, acl_result);
    cmd.family = key.family;
    cmd.table_id = int'(key.table_id);
    cmd.malformed = 0;
    return cmd;
  endfunction

  // Words of a vector line, a 0x prefix taken off
  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (word.len() > 0) begin
          if (word.len() > 2 && word.substr(0, 1) == "0x") word = word.substr(2, word.len() - 1);
          words.push_back(word);
        end
        word = "";
      end
      else word = {word, string'(line[i])};
    end
  endfunction

  function automatic material_t hex_word(string word);
    material_t value;
    value = '0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  // Set-function vectors of the independent implementation: "row" lines give
  // a matrix row, "vec" lines a class, a rule, its material and its sets (see
  // the head of the file). Only the lines of this size and of the model's
  // matrix seed are used.
  task automatic check_vectors(string path);
    int fd, rows, vectors;
    string line;
    string words[$];
`ifdef WTN_REDUCED
    string size = "reduced";
`else
    string size = "full";
`endif
    fd = $fopen(path, "r");
    checks++;
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    rows = 0;
    vectors = 0;
    while ($fgets(line, fd) > 0) begin
      split_words(line, words);
      if (words.size() < 3 || words[0][0] == "#") continue;
      if (words[1] != size || 32'(hex_word(words[2])) != ACL_MIX_BASE) continue;
      if (words[0] == "row" && words.size() == 6) begin
        int b, j;
        b = words[3].atoi();
        j = words[4].atoi();
        rows++;
        checks++;
        if (acl_matrix_row(b, j) != hex_word(words[5]))
          fail($sformatf("row %0d of A_%0d: %h, vector %s", j, b, acl_matrix_row(b, j), words[5]));
        checks++;
        if (model.matrix[b][j] != hex_word(words[5]))
          fail($sformatf("kept row %0d of A_%0d differs from the vector", j, b));
      end
      else if (words[0] == "vec" && words.size() >= 25) begin
        acl_key_t key;
        material_t x;
        int first_bank;
        int banks[$];
        vectors++;
        first_bank = words[23].atoi();
        for (int i = 24; i < words.size(); i++) banks.push_back(first_bank + i - 24);
        model.set_class(0, words[3] == "6", words[4].atoi(), words[5].atoi(), words[6].atoi(),
                        words[7].atoi(), words[8] == "1", words[9] == "1", words[10] == "1",
                        banks);
        key = '0;
        key.family = words[3] == "6";
        key.table_id = ACL_ID_BITS'(hex_word(words[11]));
        key.dst = addr_t'(hex_word(words[12]));
        key.dst_len = 8'(words[13].atoi());
        key.src = addr_t'(hex_word(words[14]));
        key.src_len = 8'(words[15].atoi());
        key.proto_exact = words[16] == "1";
        key.proto = 8'(hex_word(words[17]));
        key.sport_kind = 2'(words[18].atoi());
        key.sport = 16'(hex_word(words[19]));
        key.dport_kind = 2'(words[20].atoi());
        key.dport = 16'(hex_word(words[21]));
        x = hex_word(words[22]);
        checks++;
        if (model.material(0, key) != x)
          fail($sformatf("material of %s: %h, vector %s", acl_key_str(key), model.material(0, key),
                         words[22]));
        foreach (banks[i]) begin
          checks++;
          if (acl_hash(banks[i], x) != SET_BITS'(hex_word(words[24+i])))
            fail($sformatf("set of %s in bank %0d: %h, vector %s", words[22], banks[i],
                           acl_hash(banks[i], x), words[24+i]));
          checks++;
          if (model.rule_set(0, key, banks[i]) != SET_BITS'(hex_word(words[24+i])))
            fail($sformatf("set of %s in bank %0d through the kept matrix: %h, vector %s",
                           acl_key_str(key), banks[i], model.rule_set(0, key, banks[i]),
                           words[24+i]));
        end
      end
      else fail($sformatf("%s: line not understood: %s", path, line));
    end
    $fclose(fd);
    $display("set-function vectors, %s size, seed %h: %0d rows, %0d rules", size,
             ACL_MIX_BASE, rows, vectors);
    checks++;
    if (rows == 0 || vectors == 0) fail($sformatf("no vectors of this size and seed in %s", path));
    model.disable_class(0);
  endtask

  // Address with value in its first bits bits
  function automatic addr_t top(int value, int bits);
    return addr_t'(value) << (ADDR_BITS - bits);
  endfunction

  function automatic checker_pool_t pool_with(checker_pool_t pool, int n, bit [31:0] bounds);
    pool[n] = bounds;
    return pool;
  endfunction

  task automatic expect_error(string name, acl_search_t search, int wanted);
    expect_int({name, ", acl_error"}, model.error_expect(search), wanted);
  endtask

  task automatic expect_bounds(string name, int c, int low, int high);
    int seen_low, seen_high;
    if (c < 0) model.ovf_count_bounds(seen_low, seen_high);
    else model.occupancy_bounds(c, seen_low, seen_high);
    expect_int({name, ", low"}, seen_low, low);
    expect_int({name, ", high"}, seen_high, high);
  endtask

  function automatic bit [NUM_STATUS-1:0] status_of(int op, acl_key_t key, int acl_priority,
                                                    int acl_result);
    return model.allowed_status(command(op, key, acl_priority, acl_result));
  endfunction

  function automatic acl_key_t table_rule(int table_id, addr_t dst, int dst_len);
    return dst_key(0, table_id, dst, dst_len);
  endfunction

  // Checker pools given to the answer functions in place of the model's own
  task automatic check_given_pools();
    acl_answer_t list[$];
    acl_answer_t old_list[$];
    acl_answer_t new_list[$];
    checker_pool_t sport_pool, old_dport, new_dport, mixed_dport;
    acl_search_t search;

    model.clear_rules();
    foreach (model.classes[c]) model.disable_class(c);
    model.write_checker(POOL_DPORT, 1, RANGE_RESET);
    model.write_checker(POOL_SPORT, 0, RANGE_RESET);
    void'(model.insert(acl_rule(rule_key(0, 1, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_RANGE, 1), 30,
                                5)));
    void'(model.insert(acl_rule(dst_key(0, 1, '0, 0), 10, 2)));
    void'(model.insert(acl_rule(rule_key(0, 1, '0, 0, '0, 0, 17, SPEC_RANGE, 0, SPEC_ANY, 0), 40,
                                6)));
    sport_pool = model.checkers[POOL_SPORT];
    old_dport = pool_with(model.checkers[POOL_DPORT], 1, {16'd2047, 16'd1024});
    new_dport = pool_with(model.checkers[POOL_DPORT], 1, {16'd6100, 16'd6000});
    mixed_dport = pool_with(model.checkers[POOL_DPORT], 1, {16'd6100, 16'd1024});

    model.answers_in(packet(0, 1, '0, '0, 6, 9, 1500, 1), sport_pool, old_dport, list);
    expect_list("given pools: 1500 in 1024-2047", list, '{hit(5, 30)});
    model.answers_in(packet(0, 1, '0, '0, 6, 9, 1500, 1), sport_pool, new_dport, list);
    expect_list("given pools: 1500 outside 6000-6100", list, '{hit(2, 10)});
    model.answers_in(packet(0, 1, '0, '0, 6, 9, 6050, 1), sport_pool, new_dport, list);
    expect_list("given pools: 6050 in 6000-6100", list, '{hit(5, 30)});
    model.answers_in(packet(0, 1, '0, '0, 6, 9, 3000, 1), sport_pool, old_dport, list);
    expect_list("given pools: 3000 outside 1024-2047", list, '{hit(2, 10)});
    model.answers_in(packet(0, 1, '0, '0, 6, 9, 3000, 1), sport_pool, mixed_dport, list);
    expect_list("given pools: 3000 inside a mixed 1024-6100", list, '{hit(5, 30)});
    model.answers(packet(0, 1, '0, '0, 6, 9, 1500, 1), list);
    expect_list("own pools: checker 1 at its reset value", list, '{hit(2, 10)});
    expect_int("own pools untouched", model.checkers[POOL_DPORT][1], RANGE_RESET);

    // The old pools of a checker write given, not the model's own
    search = packet(0, 1, '0, '0, 6, 9, 1500, 1);
    model.checker_write_answers_in(search, sport_pool, old_dport, POOL_DPORT, 1,
                                   {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("write given: 1500 old", old_list, '{hit(5, 30)});
    expect_list("write given: 1500 new", new_list, '{hit(2, 10)});
    search.dport = 6050;
    model.checker_write_answers_in(search, sport_pool, old_dport, POOL_DPORT, 1,
                                   {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("write given: 6050 old", old_list, '{hit(2, 10)});
    expect_list("write given: 6050 new", new_list, '{hit(5, 30)});
    search.dport = 3000;
    model.checker_write_answers_in(search, sport_pool, old_dport, POOL_DPORT, 1,
                                   {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("write given: 3000 old", old_list, '{hit(2, 10)});
    expect_list("write given: 3000 new", new_list, '{hit(2, 10)});
    expect_int("write given: own pools untouched", model.checkers[POOL_DPORT][1], RANGE_RESET);

    // Source pool, checker 0
    search = packet(0, 1, '0, '0, 17, 80, 9, 1);
    model.answers_in(search, pool_with(sport_pool, 0, {16'd100, 16'd50}), old_dport, list);
    expect_list("given source pool: 80 in 50-100", list, '{hit(6, 40)});
    model.answers_in(search, sport_pool, old_dport, list);
    expect_list("given source pool: reset checker", list, '{hit(2, 10)});
    model.checker_write_answers_in(search, sport_pool, old_dport, POOL_SPORT, 0,
                                   {16'd100, 16'd50}, old_list, new_list);
    expect_list("source write: old", old_list, '{hit(2, 10)});
    expect_list("source write: new", new_list, '{hit(6, 40)});
    model.checker_write_answers_in(search, sport_pool, old_dport, POOL_DPORT, 0,
                                   {16'd100, 16'd50}, old_list, new_list);
    expect_list("destination write leaves the source rule: new", new_list, '{hit(2, 10)});

    // Enable off and changing
    model.en_state = 0;
    model.answers_in(packet(0, 1, '0, '0, 6, 9, 1500, 1), sport_pool, old_dport, list);
    expect_list("given pools, disabled", list, '{ACL_MISS});
    model.en_state = 2;
    model.answers_in(packet(0, 1, '0, '0, 6, 9, 1500, 1), sport_pool, old_dport, list);
    expect_list("given pools, enable changing", list, '{hit(5, 30), ACL_MISS});
    model.en_state = 1;

    // One prefix of the commands in flight at a time
    model.pending.push_back(command(OP_ACL_INS, rule_key(0, 1, top(1, 1), 1, '0, 0, 6, SPEC_ANY, 0,
                                                          SPEC_RANGE, 1), 50, 8));
    model.pending.push_back(command(OP_ACL_DEL, rule_key(0, 1, '0, 0, '0, 0, 6, SPEC_ANY, 0,
                                                          SPEC_RANGE, 1), 0, 0));
    search = packet(0, 1, top(3, 2), '0, 6, 9, 1500, 1);
    model.answers_upto(search, 0, sport_pool, old_dport, list);
    expect_list("prefix 0", list, '{hit(5, 30)});
    model.answers_upto(search, 1, sport_pool, old_dport, list);
    expect_list("prefix 1, insert done or full", list, '{hit(8, 50), hit(5, 30)});
    model.answers_upto(search, 2, sport_pool, old_dport, list);
    expect_list("prefix 2", list, '{hit(8, 50), hit(2, 10)});
    model.answers_upto(search, 2, sport_pool, new_dport, list);
    expect_list("prefix 2, new range", list, '{hit(2, 10)});
    model.answers_in(search, sport_pool, old_dport, list);
    expect_list("every prefix", list, '{hit(5, 30), hit(8, 50), hit(2, 10)});
    search.dst = top(1, 2);
    model.answers_upto(search, 1, sport_pool, old_dport, list);
    expect_list("prefix 1, outside the new rule", list, '{hit(5, 30)});
    model.pending.delete();
  endtask

  // Rule beats, register words and the ACL enable check
  task automatic check_small_parts();
    beat_t beat;
    acl_rule_t list[$];
    int no_banks[$];
    int ports[2];

    beat = '0;
    beat[63:56] = 8'(V4_BITS);
    beat[55:48] = 8'(V4_BITS);
    expect_int("rule beat: lengths at the width", acl_rule_beat_ok(0, 0, beat), 1);
    beat[63:56] = 8'(V4_BITS + 1);
    expect_int("rule beat: destination above the width", acl_rule_beat_ok(0, 0, beat), 0);
    expect_int("rule beat: IPv6 takes it where wider", acl_rule_beat_ok(1, 0, beat),
               V4_BITS < V6_BITS);
    beat[63:56] = 8'(V4_BITS);
    beat[55:48] = 8'(V4_BITS + 1);
    expect_int("rule beat: source above the width", acl_rule_beat_ok(0, 0, beat), 0);
    beat[63:48] = {8'(V6_BITS), 8'(V6_BITS + 1)};
    expect_int("rule beat: IPv6 source above the width", acl_rule_beat_ok(1, 0, beat), 0);
    beat = '0;
    expect_int("rule beat: last table", acl_rule_beat_ok(0, ACL_TABLES - 1, beat), 1);
    expect_int("rule beat: table 2^ACL_ID_BITS", acl_rule_beat_ok(0, ACL_TABLES, beat), 0);
    expect_int("rule beat: table 0xFFFF", acl_rule_beat_ok(0, 'hFFFF, beat), 0);
    beat[37:36] = 2;
    expect_int("rule beat: proto_kind 2", acl_rule_beat_ok(0, 0, beat), 0);
    beat[37:36] = 3;
    expect_int("rule beat: proto_kind 3", acl_rule_beat_ok(0, 0, beat), 0);
    beat = '0;
    beat[35:34] = 3;
    expect_int("rule beat: dport kind 3", acl_rule_beat_ok(0, 0, beat), 0);
    beat = '0;
    beat[33:32] = 3;
    expect_int("rule beat: sport kind 3", acl_rule_beat_ok(0, 0, beat), 0);
    ports = '{RANGE_CHECKERS - 1, RANGE_CHECKERS};
    foreach (ports[i]) begin
      beat = '0;
      beat[35:34] = SPEC_RANGE;
      beat[31:16] = 16'(ports[i]);
      expect_int($sformatf("rule beat: dport checker %0d", ports[i]),
                 acl_rule_beat_ok(0, 0, beat), i == 0);
      beat = '0;
      beat[33:32] = SPEC_RANGE;
      beat[15:0] = 16'(ports[i]);
      expect_int($sformatf("rule beat: sport checker %0d", ports[i]),
                 acl_rule_beat_ok(0, 0, beat), i == 0);
    end
    beat = '0;
    beat[35:34] = SPEC_RANGE;
    beat[31:16] = 16'hFFFF;
    expect_int("rule beat: dport checker 0xFFFF", acl_rule_beat_ok(0, 0, beat), 0);
    beat = 64'h0000_FFFF_FFFF_FFFF;
    beat[39:32] = 8'hC0;
    expect_int("rule beat: values of any specs and bits 39 and 38", acl_rule_beat_ok(0, 0, beat),
               1);
    beat[35:34] = SPEC_EXACT;
    beat[33:32] = SPEC_EXACT;
    expect_int("rule beat: exact port 0xFFFF", acl_rule_beat_ok(0, 0, beat), 1);

    // Register words and STATUS[19:16]
    foreach (model.classes[c]) model.disable_class(c);
    model.set_class(2, FAMILY_V6, 3, 7, 2, 8, 1, 1, 0, '{1});
    expect_int("ACL_CFG", model.acl_cfg_word(2), 'h8000_0007);
    expect_int("ACL_LEN", model.acl_len_word(2), 'h0802_0703);
    expect_int("ACL_CFG of a disabled class", model.acl_cfg_word(1), 0);
    expect_int("warn bit of a one-bank class", model.acl_warn_bits(), 'b0100);
    expect_int("BANK_OWNER word", model.bank_owner_word(1), 'h8000_000A);
    expect_int("BANK_OWNER of no ACL class", model.bank_owner_word(0), 0);
    model.set_class(0, FAMILY_V4, 0, 8, 0, 8, 0, 0, 1, '{0});
    expect_int("ACL_CFG, IPv4 exact_sport", model.acl_cfg_word(0), 'h8000_0008);
    expect_int("two warn bits", model.acl_warn_bits(), 'b0101);
    expect_int("good layout", model.acl_enable_ok(), 1);
`ifndef WTN_REDUCED
    model.set_class(3, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("four banks clear the warn bit", model.acl_warn_bits(), 'b0101);
    model.set_class(3, FAMILY_V6, 32, 128, 0, 128, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("IPv6 destination /32 to /128", model.acl_enable_ok(), 1);
    model.set_class(3, FAMILY_V6, 1, 128, 65, 128, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("IPv6 admitting no shape", model.acl_enable_ok(), 0);
    model.set_class(3, FAMILY_V6, 0, 128, 128, 128, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("IPv6 source /128 only", model.acl_enable_ok(), 1);
    model.set_class(3, FAMILY_V6, 64, 128, 64, 128, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("IPv6 both /64", model.acl_enable_ok(), 1);
    model.set_class(3, FAMILY_V4, 0, 33, 0, 32, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("dst_max 33", model.acl_enable_ok(), 0);
    model.set_class(3, FAMILY_V4, 0, 32, 0, 33, 0, 0, 0, '{12, 13, 14, 15});
    expect_int("src_max 33", model.acl_enable_ok(), 0);
`else
    model.set_class(3, FAMILY_V6, 1, 8, 5, 8, 0, 0, 0, '{0});
    expect_int("IPv6 admitting no shape", model.acl_enable_ok(), 0);
    model.set_class(3, FAMILY_V6, 0, 8, 8, 8, 0, 0, 0, '{0});
    expect_int("IPv6 source /8 only", model.acl_enable_ok(), 1);
    model.set_class(3, FAMILY_V6, 4, 8, 4, 8, 0, 0, 0, '{0});
    expect_int("IPv6 both /4", model.acl_enable_ok(), 1);
    model.set_class(3, FAMILY_V4, 0, 9, 0, 8, 0, 0, 0, '{0});
    expect_int("dst_max 9", model.acl_enable_ok(), 0);
    model.set_class(3, FAMILY_V4, 0, 8, 0, 9, 0, 0, 0, '{0});
    expect_int("src_max 9", model.acl_enable_ok(), 0);
`endif
    model.set_class(3, FAMILY_V4, 5, 4, 0, 8, 0, 0, 0, '{0});
    expect_int("dst_min above dst_max", model.acl_enable_ok(), 0);
    model.set_class(3, FAMILY_V4, 0, 8, 5, 4, 0, 0, 0, '{0});
    expect_int("src_min above src_max", model.acl_enable_ok(), 0);
    model.set_class(3, FAMILY_V4, 0, 8, 0, 8, 0, 0, 0, no_banks);
    expect_int("enabled class with no bank", model.acl_enable_ok(), 0);
    model.disable_class(3);
    expect_int("layout good again", model.acl_enable_ok(), 1);
    model.classes[3].banks.push_back(1);
    expect_int("bank of a disabled class", model.acl_enable_ok(), 0);
    model.disable_class(3);

    // Rules certainly in the ACL overflow store: no class, and recorded
    // entries come later
    foreach (model.classes[c]) model.disable_class(c);
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
    model.clear_rules();
    void'(model.insert(acl_rule(dst_key(1, 2, top(1, 1), 1), 3, 4)));
    void'(model.insert(acl_rule(dst_key(0, 2, top(1, 1), 1), 5, 6)));
    model.ovf_certain(list);
    expect_int("certain ACL overflow rules", list.size(), 1);
    checks++;
    if (list.size() != 1 || list[0] != acl_rule(dst_key(1, 2, top(1, 1), 1), 3, 4))
      fail("the IPv6 rule with no class is the certain ACL overflow rule");
    foreach (model.classes[c]) model.disable_class(c);
    model.clear_rules();
  endtask

  // Sets and ACL overflow entries written with WRITE_SLOT
  task automatic check_written_sets();
    acl_key_t a, other, foreign;
    acl_row_t row;
    acl_row_t empty;
    acl_search_t covered, uncovered;
    acl_answer_t row_answers[$];
    int sa0, sa1;

    foreach (empty[w]) empty[w] = '0;
    foreach (model.classes[c]) model.disable_class(c);
    model.clear_rules();
    expect_int("committed-rule view until a set is written", model.stored_view, 0);
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0, 1});
    a = dst_key(0, 1, top('hA, 4), 4);
    sa0 = int'(model.rule_set(0, a, 0));
    sa1 = int'(model.rule_set(0, a, 1));
    covered = packet(0, 1, top('hA5, 8), top('h33, 8), 6, 1, 2, 1);
    uncovered = packet(0, 1, top('h55, 8), top('h33, 8), 6, 1, 2, 1);

    // A rule written way by way into its candidate set in bank 0
    row = acl_row(acl_rule(a, 20, 3));
    model.write_way(0, sa0, 0, row[0]);
    expect_int("stored-row view after a write", model.stored_view, 1);
    expect_int("one way written", model.row_state(0, sa0), ROW_OTHER);
    expect_search("a partial rule matches nothing", covered, '{ACL_MISS});
    expect_bounds("ACL_OCC after one way", 0, 1, 1);
    for (int w = 1; w < WAYS; w++) model.write_way(0, sa0, w, row[w]);
    expect_int("every way written", model.row_state(0, sa0), ROW_RULE);
    expect_search("written rule", covered, '{hit(3, 20)});
    expect_search("written rule, outside its prefix", uncovered, '{ACL_MISS});
    expect_bounds("ACL_OCC after the rule", 0, WAYS, WAYS);
    expect_int("no committed rule", model.rules.num(), 0);
    expect_mask("ACL_INSERT of the written rule", status_of(OP_ACL_INS, a, 1, 1), 1 << ST_EXISTS);
    expect_int("ACL_INSERT of the written rule, applied", model.insert(acl_rule(a, 1, 1)),
               ST_EXISTS);

    // Copies in bank 1, in the ACL overflow store and in a set that is not a candidate
    model.write_row(1, sa1, acl_row(acl_rule(a, 25, 4)));
    expect_search("copy in bank 1 with the higher priority", covered, '{hit(4, 25)});
    model.write_ovf_entry(0, 1, acl_rule(a, 22, 6));
    expect_bounds("ACL_OVF_COUNT with one written entry", -1, 1, 1);
    expect_search("copy in the ACL overflow store", covered, '{hit(4, 25)});
    model.write_row(0, sa0 ^ 1, acl_row(acl_rule(a, 50, 1)));
    expect_search("a misplaced copy is not read", covered, '{hit(4, 25)});
    expect_bounds("ACL_OCC with three sets", 0, 3 * WAYS, 3 * WAYS);

    // ACL_MODIFY rewrites every copy it finds
    expect_mask("ACL_MODIFY of the copies", status_of(OP_ACL_MOD, a, 7, 9), 1 << ST_OK);
    model.apply(command(OP_ACL_MOD, a, 7, 9), ST_OK);
    expect_search("every found copy modified", covered, '{hit(9, 7)});
    checks++;
    if (model.slot_rows[model.row_index(1, sa1)] != acl_row(acl_rule(a, 7, 9)) ||
        model.slot_rows[model.row_index(0, sa0)] != acl_row(acl_rule(a, 7, 9)) ||
        model.ovf_slots[0] != acl_rule(a, 7, 9))
      fail("ACL_MODIFY of both sets and the ACL overflow entry");
    checks++;
    if (model.slot_rows[model.row_index(0, sa0 ^ 1)] != acl_row(acl_rule(a, 50, 1)))
      fail("ACL_MODIFY touched the misplaced copy");

    // A command in flight acts on the copies it finds
    model.pending.push_back(command(OP_ACL_MOD, a, 8, 10));
    model.pending.push_back(command(OP_ACL_DEL, a, 0, 0));
    model.pending.push_back(command(OP_ACL_INS, a, 11, 11));
    model.answers(covered, row_answers);
    expect_list("modify, delete and insert in flight", row_answers,
                '{hit(9, 7), hit(10, 8), ACL_MISS, hit(11, 11)});
    model.pending.delete();

    // ACL_DELETE removes every copy it finds and leaves the misplaced one
    expect_mask("ACL_DELETE of the copies", status_of(OP_ACL_DEL, a, 0, 0), 1 << ST_OK);
    model.apply(command(OP_ACL_DEL, a, 0, 0), ST_OK);
    expect_search("every found copy deleted", covered, '{ACL_MISS});
    expect_int("bank 0 set free", model.row_state(0, sa0), ROW_FREE);
    expect_int("bank 1 set free", model.row_state(1, sa1), ROW_FREE);
    expect_int("misplaced copy kept", model.row_state(0, sa0 ^ 1), ROW_RULE);
    expect_bounds("ACL_OVF_COUNT after the delete", -1, 0, 0);
    expect_bounds("ACL_OCC after the delete", 0, WAYS, WAYS);
    expect_int("misplaced copy is not present", model.present(a), 0);
    expect_mask("ACL_DELETE again", status_of(OP_ACL_DEL, a, 0, 0), 1 << ST_NOT_FOUND);
    expect_mask("ACL_MODIFY after the delete", status_of(OP_ACL_MOD, a, 0, 0),
                1 << ST_NOT_FOUND);

    // With the ACL overflow store full, the sets decide. The misplaced copy
    // lies uncovered the candidate sets, and no insert has run to move it.
    for (int e = 0; e < ACL_OVF_DEPTH; e++)
      model.write_ovf_entry(e, 1, acl_rule(dst_key(0, 3, top(e, 8), 8), 1, 1));
    expect_bounds("ACL_OVF_COUNT full of written entries", -1, ACL_OVF_DEPTH, ACL_OVF_DEPTH);
    expect_mask("both candidate sets free", status_of(OP_ACL_INS, a, 1, 1), 1 << ST_OK);
    model.write_way(1, sa1, 0, row[0]);
    expect_mask("bank 1 candidate partly written", status_of(OP_ACL_INS, a, 1, 1), 1 << ST_OK);
    foreign = dst_key(1, 1, top('hA, 4), 4);
    model.write_row(0, sa0, acl_row(acl_rule(foreign, 1, 1)));
    expect_int("an IPv6 rule in an IPv4 bank is a rule", model.row_state(0, sa0), ROW_RULE);
    expect_int("and not of the class", model.stored_rules(0), 1);
    expect_mask("both candidate sets held for good", status_of(OP_ACL_INS, a, 1, 1),
                1 << ST_FULL);
    other = dst_key(0, 1, top('h5, 4), 4);
    model.write_row(1, sa1, acl_row(acl_rule(other, 2, 2)));
    expect_int("two rules of the class", model.stored_rules(0), 2);
    expect_mask("a rule of the class that can only move between the candidates",
                status_of(OP_ACL_INS, a, 1, 1), 1 << ST_FULL);
    model.write_row(0, sa0, empty);
    expect_int("written empty", model.row_state(0, sa0), ROW_FREE);
    expect_mask("bank 0 candidate free", status_of(OP_ACL_INS, a, 1, 1), 1 << ST_OK);
    model.apply(command(OP_ACL_INS, a, 12, 12), ST_OK);
    expect_search("inserted beside the written rule", covered, '{hit(12, 12)});
    expect_mask("two rules on two candidate sets",
                status_of(OP_ACL_INS, dst_key(0, 1, top('h3, 4), 4), 1, 1), 1 << ST_FULL);
    expect_bounds("ACL_OCC, one rule placed by the insert", 0, 3 * WAYS, 3 * WAYS);

    // FLUSH_ACL empties every set holding a rule of the table, wherever it
    // is, and leaves sets that are not rules
    model.write_way(1, sa1 ^ 1, 0, row[0]);
    model.write_ovf_entry(1, 1, acl_rule(dst_key(0, 1, top(1, 1), 1), 1, 1));
    model.write_row(0, sa0 ^ 2, acl_row(acl_rule(dst_key(0, 2, '0, 0), 1, 1)));
    model.apply(command(OP_ACL_FLUSH, dst_key(0, 1, '0, 0), 0, 0), ST_OK);
    expect_int("rule of another table left", model.row_state(0, sa0 ^ 2), ROW_RULE);
    expect_int("flushed: misplaced copy", model.row_state(0, sa0 ^ 1), ROW_FREE);
    expect_int("flushed: written rule", model.row_state(1, sa1), ROW_FREE);
    expect_int("partial set of the table left", model.row_state(1, sa1 ^ 1), ROW_OTHER);
    expect_int("flushed: rule placed by the insert", model.rules.num(), 0);
    expect_bounds("ACL_OVF_COUNT after the flush", -1, ACL_OVF_DEPTH - 1, ACL_OVF_DEPTH - 1);
    expect_bounds("ACL_OCC after the flush", 0, WAYS + 1, WAYS + 1);
    expect_search("table flushed", covered, '{ACL_MISS});

    // A copy in a bank of another class is read by a search but not found by
    // commands: P belongs to class 0 (bank 0), and its copy sits in bank 1,
    // owned by class 1, in the set that the search reads there
    begin
      acl_key_t p;
      acl_search_t search;
      acl_answer_t list[$];
      int rows[$];
      int sp0;
      model.clear_rules();
      model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
      model.set_class(1, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 1, 0, 0, '{1});
      p = dst_key(0, 1, top('hA, 4), 4);
      sp0 = int'(model.rule_set(0, p, 0));
      search = packet(0, 1, top('hA5, 8), '0, 6, 1, 2, 1);
      model.search_rows(search, rows);
      expect_int("search reads a set of each class", rows.size(), 2);
      expect_int("the set of class 1 is in bank 1", rows[1] / SETS, 1);
      model.write_row(0, sp0, acl_row(acl_rule(p, 20, 3)));
      model.write_row(1, rows[1] % SETS, acl_row(acl_rule(p, 25, 4)));
      expect_search("both copies read", search, '{hit(4, 25)});
      model.write_row(1, rows[1] % SETS, acl_row(acl_rule(p, 15, 5)));
      expect_search("both copies read, the found one higher", search, '{hit(3, 20)});
      model.pending.push_back(command(OP_ACL_DEL, p, 0, 0));
      model.answers(search, list);
      expect_list("delete in flight leaves the copy of class 1", list,
                  '{hit(3, 20), hit(5, 15)});
      model.pending.delete();
      model.pending.push_back(command(OP_ACL_MOD, p, 10, 9));
      model.answers(search, list);
      expect_list("modify in flight leaves the copy of class 1", list,
                  '{hit(3, 20), hit(5, 15)});
      model.pending.delete();
      model.load_row(1, rows[1] % SETS, acl_row(acl_rule(p, 15, 5)));
      expect_int("loading the copy of class 1 takes nothing", model.present(p), 1);
      model.apply(command(OP_ACL_DEL, p, 0, 0), ST_OK);
      expect_search("after the delete", search, '{hit(5, 15)});
      expect_int("the copy of class 1 is not found", model.present(p), 0);
      model.disable_class(1);
    end

`ifdef WTN_REDUCED
    // The table field has 8 bits, so upper bits set match no search of a
    // 2-bit table id and are not that table's for the flush
    begin
      acl_stored_t stored;
      stored = acl_stored(acl_rule(dst_key(0, 1, '0, 0), 5, 5));
      stored.table_field = 8'h05;
      model.write_row(0, sa0, acl_stored_row(stored));
      expect_search("table field 0x05 against table 1", covered, '{ACL_MISS});
      expect_int("table field 0x05 not found", model.present(dst_key(0, 1, '0, 0)), 0);
      model.apply(command(OP_ACL_FLUSH, dst_key(0, 1, '0, 0), 0, 0), ST_OK);
      expect_int("table field 0x05 not flushed with table 1", model.row_state(0, sa0),
                 ROW_RULE);
    end
`endif
    foreach (model.classes[c]) model.disable_class(c);
    model.clear_rules();
  endtask

  // Stored rules compared as they stand
  task automatic check_rules_as_they_stand();
    acl_key_t b;
    acl_stored_t stored;
    acl_search_t host, search, six;
    acl_answer_t list[$];
    int rows[$];
    int other_rows[$];
    int sb, proto;

    model.clear_rules();
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0, 1});
    model.write_checker(POOL_DPORT, 1, {16'd100, 16'd0});
    b = rule_key(0, 2, top('hC, 4), 4, '0, 0, 6, SPEC_ANY, 0, SPEC_RANGE, 1);
    sb = int'(model.rule_set(0, b, 0));
    model.write_row(0, sb, acl_row(acl_rule(b, 40, 5)));
    host = packet(0, 2, top('hC2, 8) | top(1, V4_BITS), '0, 6, 1, 50, 1);
    expect_search("stored as ACL_INSERT stores it", host, '{hit(5, 40)});
    expect_int("and found", model.present(b), 1);

    // Destination length above the stored width compares every stored bit
    stored = acl_stored(acl_rule(b, 40, 5));
    stored.dst_len = 8'(V4_BITS + 8);
    stored.dst = top('hC2, 8) | top(1, V4_BITS);
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("length above the width, every bit equal", host, '{hit(5, 40)});
    search = host;
    search.dst = top('hC2, 8);
    expect_search("length above the width, last bit differs", search, '{ACL_MISS});
    expect_int("a length above the width is not found", model.present(b), 0);

    // The stored checker number against the pools
    search = host;
    search.dport = 150;
    expect_search("stored range, port outside", search, '{ACL_MISS});
    model.answers_in(host, model.checkers[POOL_SPORT],
                     pool_with(model.checkers[POOL_DPORT], 1, {16'd200, 16'd100}), list);
    expect_list("stored range with a given pool", list, '{ACL_MISS});
    model.answers_in(search, model.checkers[POOL_SPORT],
                     pool_with(model.checkers[POOL_DPORT], 1, {16'd200, 16'd100}), list);
    expect_list("stored range with a given pool, port inside", list, '{hit(5, 40)});

    // Kind codes not listed and checker numbers out of range match nothing
    stored.proto_kind = 2;
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("protocol kind 2", host, '{ACL_MISS});
    stored.proto_kind = SPEC_EXACT;
    stored.dport_kind = 3;
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("dport kind 3", host, '{ACL_MISS});
    stored.dport_kind = SPEC_RANGE;
    stored.dport = 16'(RANGE_CHECKERS);
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("checker number RANGE_CHECKERS", host, '{ACL_MISS});
    stored.dport = 1;
    stored.sport_kind = 3;
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("sport kind 3", host, '{ACL_MISS});
    stored.sport_kind = SPEC_RANGE;
    stored.sport = 16'(RANGE_CHECKERS);
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("sport checker number RANGE_CHECKERS", host, '{ACL_MISS});
    stored.sport_kind = SPEC_ANY;
    stored.sport = 0;
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("every field listed again", host, '{hit(5, 40)});

    // Bits that an identity holds at 0 are compared as stored but keep
    // commands from finding the rule
    stored = acl_stored(acl_rule(b, 40, 5));
    stored.src_len = 0;
    stored.src = top(1, 1);
    model.write_row(0, sb, acl_stored_row(stored));
    expect_search("source bits past a length of 0", host, '{hit(5, 40)});
    expect_int("source bits past the length are not found", model.present(b), 0);
    expect_mask("so ACL_INSERT adds the rule", status_of(OP_ACL_INS, b, 1, 1), 1 << ST_OK);
    stored = acl_stored(acl_rule(b, 40, 5));
    stored.proto_kind = SPEC_ANY;
    model.write_row(0, sb, acl_stored_row(stored));
    search = host;
    search.proto = 17;
    expect_search("protocol any with a value", search, '{hit(5, 40)});
    b.proto_exact = 0;
    expect_int("a value in a spec of kind any is not found", model.present(b), 0);

    // The class's flags are not checked: a rule with protocol any in a class
    // fixing the protocol, matched by the searches that read its set
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 1, 0, 0, '{0, 1});
    model.clear_rules();
    search = packet(0, 2, top('h11, 8), '0, 6, 1, 2, 1);
    model.search_rows(search, rows);
    expect_int("an IPv4 search reads two sets", rows.size(), 2);
    model.write_row(rows[0] / SETS, rows[0] % SETS, acl_row(acl_rule(dst_key(0, 2, '0, 0), 33, 1)));
    expect_search("protocol any in a class with exact_proto", search, '{hit(1, 33)});
    expect_int("no class takes it, so it is not found", model.present(dst_key(0, 2, '0, 0)), 0);
    proto = 7;
    do begin
      search.proto = 8'(proto);
      model.search_rows(search, other_rows);
      proto++;
    end while (other_rows[0] == rows[0]);
    expect_search("another protocol reads another set", search, '{ACL_MISS});

    // Nor are its ranges: a destination of any length in a class from /4
    model.set_class(0, FAMILY_V4, 4, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0, 1});
    model.clear_rules();
    search = packet(0, 2, top('hA5, 8), '0, 6, 1, 2, 1);
    model.search_rows(search, rows);
    model.write_row(rows[1] / SETS, rows[1] % SETS, acl_row(acl_rule(dst_key(0, 2, '0, 0), 34, 2)));
    expect_search("a /0 rule in a class from /4", search, '{hit(2, 34)});
    proto = 1;
    do begin
      search.dst = top(proto, 4);
      model.search_rows(search, other_rows);
      proto++;
    end while (other_rows[1] == rows[1]);
    expect_search("another /4 reads another set", search, '{ACL_MISS});

    // The family comes from the type
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
    model.set_class(1, FAMILY_V6, 0, V6_BITS, 0, V6_BITS, 0, 0, 0, '{1});
    model.clear_rules();
    six = packet(1, 2, top('hA5, 8), top('h5A, 8), 6, 1, 2, 1);
    model.search_rows(six, rows);
    expect_int("an IPv6 search reads one set", rows.size(), 1);
    expect_int("in bank 1", rows[0] / SETS, 1);
    model.write_row(1, rows[0] % SETS, acl_row(acl_rule(dst_key(0, 2, '0, 0), 60, 1)));
    expect_search("type 1 in an IPv6 bank", six, '{ACL_MISS});
    model.write_row(1, rows[0] % SETS, acl_row(acl_rule(dst_key(1, 2, top('hA, 4), 4), 61, 2)));
    expect_search("type 2 in an IPv6 bank", six, '{hit(2, 61)});

    // Type 3 leaves the source out and type 4 the destination, whatever
    // their stored length and prefix
    stored = acl_stored(acl_rule(dst_key(1, 2, top('hA5, 8), V6_HALF + 4), 62, 3));
    expect_int("destination longer than half is type 3", stored.shape, 3);
    stored.src_len = 8;
    stored.src = top('hFF, 8);
    model.write_row(1, rows[0] % SETS, acl_stored_row(stored));
    expect_search("type 3 with a source", six, '{hit(3, 62)});
    search = six;
    search.dst = top('hA4, 8);
    expect_search("type 3 checks its destination", search, '{ACL_MISS});
    stored = acl_stored(acl_rule(rule_key(1, 2, '0, 0, top('h5A, 8), V6_HALF + 4, ANY, SPEC_ANY,
                                          0, SPEC_ANY, 0), 63, 4));
    expect_int("source longer than half is type 4", stored.shape, 4);
    stored.dst_len = 8;
    stored.dst = top('h11, 8);
    model.write_row(1, rows[0] % SETS, acl_stored_row(stored));
    expect_search("type 4 with a destination", six, '{hit(4, 63)});
    foreach (model.classes[c]) model.disable_class(c);
    model.clear_rules();
  endtask

  // Faulty ways: the error flag, rules ignored and sets not free
  task automatic check_faulty_ways();
    acl_key_t e, g, h, k, j;
    acl_row_t empty;
    acl_row_t row;
    acl_search_t covered, uncovered, six, search;
    int se, sg1, sj;

    foreach (empty[w]) empty[w] = '0;
    model.clear_rules();
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
    e = dst_key(0, 3, top(1, 1), 1);
    se = int'(model.rule_set(0, e, 0));
    covered = packet(0, 3, top('h9, 4), '0, 6, 1, 2, 1);
    uncovered = packet(0, 3, top('h1, 4), '0, 6, 1, 2, 1);
    six = packet(1, 3, top('h9, 4), '0, 6, 1, 2, 1);
    model.write_row(0, se, acl_row(acl_rule(e, 30, 7)));
    model.write_ovf_entry(0, 1, acl_rule(dst_key(0, 3, '0, 0), 10, 2));
    expect_search("clean set", covered, '{hit(7, 30)});
    expect_error("clean set", covered, ACL_ERROR_NEVER);

    // A correctable way: the rule still matches and every search of the set is flagged
    model.set_way_fault(0, se, WAYS - 1, WAY_CORRECTABLE);
    expect_search("correctable way", covered, '{hit(7, 30)});
    expect_error("correctable way", covered, ACL_ERROR_MUST);
    expect_search("correctable way, other rule", uncovered, '{hit(2, 10)});
    expect_error("correctable way, other rule", uncovered, ACL_ERROR_MUST);
    expect_error("IPv6 search reads no ACL bank", six, ACL_ERROR_NEVER);
    expect_mask("correctable way, rule found", status_of(OP_ACL_MOD, e, 1, 1), 1 << ST_OK);
    model.en_state = 2;
    expect_error("correctable way, enable changing", covered, ACL_ERROR_EITHER);
    model.en_state = 0;
    expect_error("correctable way, disabled", covered, ACL_ERROR_NEVER);
    model.en_state = 1;
    model.set_way_fault(0, se, WAYS - 1, WAY_REPAIRING);
    expect_error("repair in flight", covered, ACL_ERROR_EITHER);
    model.set_way_fault(0, se, WAYS - 1, WAY_CLEAN);
    expect_error("repaired", covered, ACL_ERROR_NEVER);
    model.set_way_fault(0, se, 0, WAY_CORRECTABLE);
    model.apply(command(OP_ACL_MOD, e, 31, 8), ST_OK);
    expect_search("modified over a correctable way", covered, '{hit(8, 31)});
    expect_error("the modify rewrote the set", covered, ACL_ERROR_NEVER);
    checks++;
    if (!model.error_ok(ACL_ERROR_EITHER, 0) || !model.error_ok(ACL_ERROR_EITHER, 1) ||
        !model.error_ok(ACL_ERROR_MUST, 1) || model.error_ok(ACL_ERROR_MUST, 0) ||
        !model.error_ok(ACL_ERROR_NEVER, 0) || model.error_ok(ACL_ERROR_NEVER, 1))
      fail("error_ok");

    // Uncorrectable ways: the rule is ignored and absent, and stays in place
    model.set_way_fault(0, se, 0, WAY_UNCORRECTABLE);
    model.set_way_fault(0, se, WAYS - 1, WAY_UNCORRECTABLE);
    expect_search("uncorrectable way", covered, '{hit(2, 10)});
    expect_error("uncorrectable way", covered, ACL_ERROR_MUST);
    expect_int("neither free nor a rule", model.row_state(0, se), ROW_OTHER);
    expect_int("not counted as a rule", model.stored_rules(0), 0);
    expect_int("absent", model.present(e), 0);
    expect_mask("ACL_DELETE", status_of(OP_ACL_DEL, e, 0, 0), 1 << ST_NOT_FOUND);
    expect_mask("ACL_MODIFY", status_of(OP_ACL_MOD, e, 1, 1), 1 << ST_NOT_FOUND);
    expect_mask("ACL_INSERT", status_of(OP_ACL_INS, e, 1, 1), 1 << ST_OK);
    expect_int("degraded: the rule left", model.degraded_ok(covered, hit(2, 10)), 1);
    expect_int("degraded: the ignored rule", model.degraded_ok(covered, hit(8, 31)), 0);
    model.apply(command(OP_ACL_FLUSH, dst_key(0, 3, '0, 0), 0, 0), ST_OK);
    expect_int("left by FLUSH_ACL", model.row_state(0, se), ROW_OTHER);
    expect_search("after FLUSH_ACL", covered, '{ACL_MISS});
    expect_error("after FLUSH_ACL", covered, ACL_ERROR_MUST);
    expect_bounds("ACL_OCC counts the ways as written", 0, WAYS, WAYS);

    // Not free until every way is written empty
    for (int i = 0; i < ACL_OVF_DEPTH; i++)
      model.write_ovf_entry(i, 1, acl_rule(dst_key(0, 0, top(i, 8), 8), 1, 1));
    g = dst_key(0, 3, top(0, 1), 1);
    expect_mask("only candidate uncorrectable", status_of(OP_ACL_INS, g, 1, 1), 1 << ST_FULL);
    model.write_way(0, se, 0, '0);
`ifndef WTN_REDUCED
    expect_int("way 0 written empty", model.row_state(0, se), ROW_OTHER);
    expect_mask("way 0 written empty", status_of(OP_ACL_INS, g, 1, 1), 1 << ST_FULL);
    expect_error("way 0 written empty", covered, ACL_ERROR_MUST);
    for (int w = 1; w < WAYS - 1; w++) model.write_way(0, se, w, '0);
    expect_int("one valid way left", model.row_state(0, se), ROW_OTHER);
`endif
    expect_error("last way still uncorrectable", covered, ACL_ERROR_MUST);
    expect_mask("last way still uncorrectable", status_of(OP_ACL_INS, g, 1, 1), 1 << ST_FULL);
    model.write_way(0, se, WAYS - 1, '0);
    expect_int("every way written empty", model.row_state(0, se), ROW_FREE);
    expect_error("every way written empty", covered, ACL_ERROR_NEVER);
    expect_mask("every way written empty", status_of(OP_ACL_INS, g, 1, 1), 1 << ST_OK);
    model.set_way_fault(0, se, 1, WAY_UNCORRECTABLE);
    expect_int("uncorrectable way of an empty set", model.row_state(0, se), ROW_OTHER);
    expect_mask("uncorrectable way of an empty set", status_of(OP_ACL_INS, g, 1, 1),
                1 << ST_FULL);
    model.set_way_fault(0, se, 1, WAY_CORRECTABLE);
    expect_int("correctable way of an empty set", model.row_state(0, se), ROW_FREE);
    expect_mask("correctable way of an empty set", status_of(OP_ACL_INS, g, 1, 1), 1 << ST_OK);
    model.write_way(0, se, 1, '0);

    // A partial rule takes the set, and a written rule of the class too,
    // unless another bank has room
    row = acl_row(acl_rule(g, 1, 1));
    model.write_way(0, se, 0, row[0]);
    expect_int("partial rule not counted", model.stored_rules(0), 0);
    expect_mask("partial rule in the only candidate", status_of(OP_ACL_INS, g, 1, 1),
                1 << ST_FULL);
    h = dst_key(0, 3, top(3, 2), 2);
    model.write_row(0, se, acl_row(acl_rule(h, 1, 1)));
    expect_int("written rule counted", model.stored_rules(0), 1);
    expect_mask("written rule in the only candidate", status_of(OP_ACL_INS, g, 1, 1),
                1 << ST_FULL);
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0, 1});
    sg1 = int'(model.rule_set(0, g, 1));
    expect_mask("a second bank", status_of(OP_ACL_INS, g, 1, 1), 1 << ST_OK);

    // An insert may rewrite a free set with a correctable way
    search = packet(0, 3, top(0, 4), '0, 6, 1, 2, 1);
    model.set_way_fault(1, sg1, 0, WAY_CORRECTABLE);
    expect_error("correctable way of a free candidate", search, ACL_ERROR_MUST);
    model.apply(command(OP_ACL_INS, g, 5, 5), ST_OK);
    expect_error("after an insert of the class", search, ACL_ERROR_EITHER);
    expect_search("inserted", search, '{hit(5, 5)});
    k = dst_key(0, 3, top(2, 2), 2);
    expect_mask("two rules that may have moved on two sets", status_of(OP_ACL_INS, k, 1, 1),
                1 << ST_FULL);

    // A recorded rule that an insert had to move: X has candidates (0, s)
    // and (1, s1), M sits in (1, tm) with its other candidate (0, s), and Y
    // has candidates (0, y0) and (1, tm). With (0, y0) and (1, s1) held for
    // good and the ACL overflow store full, Y completing OK means M was
    // moved to (0, s), so X may then complete FULL.
    begin
      acl_key_t x, m, y, candidate;
      bit [NUM_STATUS-1:0] mask;
      int s, s1, tm, y0;
      bit found_m, found_y;
      model.clear_rules();
      model.set_class(0, FAMILY_V4, 8, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0, 1});
      x = dst_key(0, 0, top('h10, 8), 8);
      s = int'(model.rule_set(0, x, 0));
      s1 = int'(model.rule_set(0, x, 1));
      found_m = 0;
      found_y = 0;
      for (int t = 0; t < ACL_TABLES && !found_y; t++)
        for (int p = 0; p < 256 && !found_y; p++) begin
          candidate = dst_key(0, t, top(p, 8), 8);
          if (candidate == x) continue;
          if (!found_m && int'(model.rule_set(0, candidate, 0)) == s &&
              int'(model.rule_set(0, candidate, 1)) != s1) begin
            m = candidate;
            tm = int'(model.rule_set(0, m, 1));
            found_m = 1;
          end
          else if (found_m && int'(model.rule_set(0, candidate, 1)) == tm &&
                   int'(model.rule_set(0, candidate, 0)) != s) begin
            y = candidate;
            y0 = int'(model.rule_set(0, y, 0));
            found_y = 1;
          end
        end
      checks++;
      if (!found_y) fail("no rules M and Y with the sets the moved-rule case needs");
      for (int i = 0; i < ACL_OVF_DEPTH; i++)
        model.write_ovf_entry(i, 1, acl_rule(dst_key(1, 0, top(i, 8), 8), 1, 1));
      model.write_row(1, tm, acl_row(acl_rule(m, 20, 2)));
      row = acl_row(acl_rule(x, 1, 1));
      model.write_way(1, s1, 0, row[0]);
      model.write_row(0, y0, acl_row(acl_rule(dst_key(1, 0, '0, 0), 1, 1)));
      expect_mask("X with (0, s) free", status_of(OP_ACL_INS, x, 1, 1), 1 << ST_OK);
      mask = status_of(OP_ACL_INS, y, 1, 1);
      checks++;
      if (!mask[ST_OK]) fail("Y can move M and must be allowed OK");
      model.apply(command(OP_ACL_INS, y, 30, 3), ST_OK);
      mask = status_of(OP_ACL_INS, x, 1, 1);
      checks++;
      if (!mask[ST_FULL]) fail("X after M was moved into (0, s) must be allowed FULL");
      search = packet(0, m.table_id, m.dst, '0, 6, 1, 2, 1);
      expect_search("M found after its move", search, '{hit(2, 20)});
    end

    // A rule placed by ACL_INSERT taken into its set from the backdoor
    model.clear_rules();
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
    j = dst_key(0, 2, top(1, 1), 1);
    sj = int'(model.rule_set(0, j, 0));
    expect_int("committed", model.insert(acl_rule(j, 12, 3)), ST_OK);
    model.load_row(0, sj ^ 1, acl_row(acl_rule(j, 12, 3)));
    expect_int("a misplaced copy takes nothing", model.rules.num(), 1);
    expect_mask("a misplaced copy takes nothing, ACL_DELETE", status_of(OP_ACL_DEL, j, 0, 0),
                1 << ST_OK);
    model.load_row(0, sj, acl_row(acl_rule(j, 12, 3)));
    expect_int("taken into the set", model.rules.num(), 0);
    expect_int("still present", model.present(j), 1);
    expect_bounds("ACL_OCC of both loaded sets", 0, 2 * WAYS, 2 * WAYS);
    search = packet(0, 2, top('h9, 4), '0, 6, 1, 2, 1);
    expect_search("loaded set", search, '{hit(3, 12)});
    model.set_way_fault(0, sj, 0, WAY_UNCORRECTABLE);
    expect_int("loaded set uncorrectable", model.present(j), 0);
    expect_mask("loaded set uncorrectable, ACL_DELETE", status_of(OP_ACL_DEL, j, 0, 0),
                1 << ST_NOT_FOUND);
    expect_search("loaded set uncorrectable", search, '{ACL_MISS});
    k = dst_key(1, 2, top(1, 1), 1);
    expect_int("no class", model.insert(acl_rule(k, 4, 5)), ST_OK);
    expect_bounds("ACL_OVF_COUNT, rule with no class", -1, 1, 1);
    model.load_ovf_entry(2, 1, acl_rule(k, 4, 5));
    expect_int("taken into the entry", model.rules.num(), 0);
    expect_bounds("ACL_OVF_COUNT, loaded entry", -1, 1, 1);
    expect_int("entry present", model.present(k), 1);
    model.apply(command(OP_ACL_DEL, k, 0, 0), ST_OK);
    expect_bounds("ACL_OVF_COUNT after the delete", -1, 0, 0);
    model.disable_class(0);
    model.clear_rules();
  endtask

  // Encoding of a stored rule as it stands
  task automatic check_stored_encoding();
    acl_rule_t rule;
    acl_stored_t stored;
    acl_stored_t back;
    acl_row_t row;
    acl_row_t plain;
    rule = acl_rule(rule_key(0, 1, top('hC6, 8), 8, top('h0A, 8), 8, 6, SPEC_EXACT, 53, SPEC_RANGE,
                             1), 1000, 9);
    checks++;
    if (acl_stored_row(acl_stored(rule)) != acl_row(rule))
      fail("a stored rule encodes as ACL_INSERT stores it");
    stored = acl_stored(rule);
    stored.proto_kind = 3;
    stored.table_field = 8'hFF;
    checks++;
    if (acl_row_state(acl_stored_row(stored), back) != ROW_RULE || back != stored)
      fail("an odd stored rule reads back");
`ifndef WTN_REDUCED
    rule = acl_rule(rule_key(0, 'h5A, v4(198, 51, 100, 77), 24, v4(10, 11, 0, 0), 16, 6,
                             SPEC_EXACT, 53, SPEC_RANGE, 3), 1000, 'h12345);
    stored = acl_stored(rule);
    stored.dst_len = 40;
    row = acl_stored_row(stored);
    plain = acl_row(rule);
    checks++;
    if (row[0] != 64'h95A2_8100_6640_00C0 || row[1] != plain[1])
      fail($sformatf("destination length 40 in way 0: %h", row[0]));
`endif
  endtask

  initial begin
    acl_answer_t list[$];
    acl_answer_t old_list[$];
    acl_answer_t new_list[$];
    acl_key_t key;
    string vectors;

    model.en_state = 1;

    // Disabled engine and empty table
    expect_search("empty", packet(0, 1, '0, '0, 6, 1, 2, 1), '{ACL_MISS});
    model.en_state = 0;
    model.en_state = 1;

`ifndef WTN_REDUCED
    // Priority order: the largest priority wins, not the longest prefix
    expect_status("insert /8", model.insert(acl_rule(dst_key(0, 1, v4(10, 0, 0, 0), 8), 100, 1)),
                  ST_OK);
    expect_status("insert /16", model.insert(acl_rule(dst_key(0, 1, v4(10, 1, 0, 0), 16), 200, 2)),
                  ST_OK);
    expect_status("insert /24", model.insert(acl_rule(dst_key(0, 1, v4(10, 1, 2, 0), 24), 50, 3)),
                  ST_OK);
    expect_search("priority 200 over longer /24", packet(0, 1, v4(10, 1, 2, 3), '0, 6, 1, 2, 1),
                  '{hit(2, 200)});
    expect_search("only the /8", packet(0, 1, v4(10, 2, 0, 1), '0, 6, 1, 2, 1), '{hit(1, 100)});
    expect_search("outside every prefix", packet(0, 1, v4(11, 0, 0, 1), '0, 6, 1, 2, 1),
                  '{ACL_MISS});

    // Ties: either of two rules of priority 200
    expect_status("insert src /16",
                  model.insert(acl_rule(rule_key(0, 1, '0, 0, v4(192, 168, 0, 0), 16, ANY, SPEC_ANY,
                                                 0, SPEC_ANY, 0), 200, 4)), ST_OK);
    expect_search("tie", packet(0, 1, v4(10, 1, 2, 3), v4(192, 168, 1, 1), 6, 1, 2, 1),
                  '{hit(2, 200), hit(4, 200)});
    model.lookup(packet(0, 1, v4(10, 1, 2, 3), v4(192, 168, 1, 1), 6, 1, 2, 1), list);
    expect_int("either tied rule accepted", model.acceptable(hit(2, 200), list) &&
               model.acceptable(hit(4, 200), list), 1);
    expect_int("the same result at another priority refused", model.acceptable(hit(2, 100), list),
               0);
    expect_int("a miss refused", model.acceptable(ACL_MISS, list), 0);
    expect_search("tie broken by src", packet(0, 1, v4(10, 1, 2, 3), v4(192, 169, 1, 1), 6, 1, 2, 1),
                  '{hit(2, 200)});
    expect_search("src rule alone", packet(0, 1, v4(12, 0, 0, 0), v4(192, 168, 255, 255), 6, 1, 2,
                                           1), '{hit(4, 200)});

    // Priority 0 and 65535
    expect_status("insert priority 0", model.insert(acl_rule(dst_key(0, 1, v4(12, 0, 0, 0), 8), 0, 5)),
                  ST_OK);
    expect_search("priority 0 beats nothing", packet(0, 1, v4(12, 0, 0, 1), '0, 6, 1, 2, 1),
                  '{hit(5, 0)});
    expect_search("priority 0 below 200", packet(0, 1, v4(12, 0, 0, 1), v4(192, 168, 0, 1), 6, 1, 2,
                                                 1), '{hit(4, 200)});
    expect_status("insert priority 65535",
                  model.insert(acl_rule(dst_key(0, 1, v4(12, 0, 0, 0), 16), 65535, 6)), ST_OK);
    expect_search("priority 65535", packet(0, 1, v4(12, 0, 0, 1), v4(192, 168, 0, 1), 6, 1, 2, 1),
                  '{hit(6, 65535)});

    // Table and family isolation
    expect_search("other table", packet(0, 2, v4(10, 1, 2, 3), '0, 6, 1, 2, 1), '{ACL_MISS});
    expect_search("other family", packet(1, 1, v4(10, 1, 2, 3), '0, 6, 1, 2, 1), '{ACL_MISS});
    model.clear_rules();

    // Prefix containment: /0, /1, /24, /32 on dst and on src
    void'(model.insert(acl_rule(dst_key(0, 3, '0, 0), 1, 10)));
    void'(model.insert(acl_rule(dst_key(0, 3, v4(128, 0, 0, 0), 1), 2, 11)));
    void'(model.insert(acl_rule(dst_key(0, 3, v4(172, 16, 5, 0), 24), 3, 12)));
    void'(model.insert(acl_rule(dst_key(0, 3, v4(172, 16, 5, 9), 32), 4, 13)));
    expect_search("dst /0", packet(0, 3, v4(1, 2, 3, 4), '0, 6, 1, 2, 1), '{hit(10, 1)});
    expect_search("dst /0 at 0.0.0.0", packet(0, 3, v4(0, 0, 0, 0), '0, 6, 1, 2, 1), '{hit(10, 1)});
    expect_search("dst /1 low edge", packet(0, 3, v4(128, 0, 0, 0), '0, 6, 1, 2, 1), '{hit(11, 2)});
    expect_search("dst /1 high edge", packet(0, 3, v4(255, 255, 255, 255), '0, 6, 1, 2, 1),
                  '{hit(11, 2)});
    expect_search("dst below /1", packet(0, 3, v4(127, 255, 255, 255), '0, 6, 1, 2, 1),
                  '{hit(10, 1)});
    expect_search("dst /24", packet(0, 3, v4(172, 16, 5, 255), '0, 6, 1, 2, 1), '{hit(12, 3)});
    expect_search("dst past /24", packet(0, 3, v4(172, 16, 4, 255), '0, 6, 1, 2, 1), '{hit(11, 2)});
    expect_search("dst /32", packet(0, 3, v4(172, 16, 5, 9), '0, 6, 1, 2, 1), '{hit(13, 4)});
    expect_search("dst /32 neighbour", packet(0, 3, v4(172, 16, 5, 8), '0, 6, 1, 2, 1),
                  '{hit(12, 3)});
    model.clear_rules();
    void'(model.insert(acl_rule(rule_key(0, 3, '0, 0, v4(128, 0, 0, 0), 1, ANY, SPEC_ANY, 0,
                                         SPEC_ANY, 0), 2, 21)));
    void'(model.insert(acl_rule(rule_key(0, 3, '0, 0, v4(172, 16, 5, 0), 24, ANY, SPEC_ANY, 0,
                                         SPEC_ANY, 0), 3, 22)));
    void'(model.insert(acl_rule(rule_key(0, 3, '0, 0, v4(172, 16, 5, 9), 32, ANY, SPEC_ANY, 0,
                                         SPEC_ANY, 0), 4, 23)));
    expect_search("src /1", packet(0, 3, '0, v4(200, 0, 0, 1), 6, 1, 2, 1), '{hit(21, 2)});
    expect_search("src below /1", packet(0, 3, '0, v4(127, 0, 0, 1), 6, 1, 2, 1), '{ACL_MISS});
    expect_search("src /24", packet(0, 3, '0, v4(172, 16, 5, 1), 6, 1, 2, 1), '{hit(22, 3)});
    expect_search("src /32", packet(0, 3, '0, v4(172, 16, 5, 9), 6, 1, 2, 1), '{hit(23, 4)});
    expect_search("src /32 neighbour", packet(0, 3, '0, v4(172, 16, 5, 10), 6, 1, 2, 1),
                  '{hit(22, 3)});

    // Both prefixes must hold
    model.clear_rules();
    void'(model.insert(acl_rule(rule_key(0, 4, v4(10, 0, 0, 0), 8, v4(20, 0, 0, 0), 8, ANY,
                                         SPEC_ANY, 0, SPEC_ANY, 0), 7, 30)));
    expect_search("dst and src", packet(0, 4, v4(10, 9, 9, 9), v4(20, 1, 1, 1), 6, 1, 2, 1),
                  '{hit(30, 7)});
    expect_search("dst only", packet(0, 4, v4(10, 9, 9, 9), v4(21, 1, 1, 1), 6, 1, 2, 1),
                  '{ACL_MISS});
    expect_search("src only", packet(0, 4, v4(11, 9, 9, 9), v4(20, 1, 1, 1), 6, 1, 2, 1),
                  '{ACL_MISS});

    // IPv6 /64 and /128
    model.clear_rules();
    void'(model.insert(acl_rule(dst_key(1, 5, v6(128'h2001_0db8_0001_0002_0000_0000_0000_0000),
                                        64), 10, 40)));
    void'(model.insert(acl_rule(dst_key(1, 5, v6(128'h2001_0db8_0001_0002_0000_0000_0000_0001),
                                        128), 20, 41)));
    void'(model.insert(acl_rule(rule_key(1, 5, '0, 0,
                                         v6(128'hfe80_0000_0000_0000_0000_0000_0000_0000), 64,
                                         ANY, SPEC_ANY, 0, SPEC_ANY, 0), 30, 42)));
    expect_search("v6 /64", packet(1, 5, v6(128'h2001_0db8_0001_0002_ffff_ffff_ffff_ffff), '0,
                                   17, 1, 2, 1), '{hit(40, 10)});
    expect_search("v6 next /64", packet(1, 5, v6(128'h2001_0db8_0001_0003_0000_0000_0000_0000),
                                        '0, 17, 1, 2, 1), '{ACL_MISS});
    expect_search("v6 /128", packet(1, 5, v6(128'h2001_0db8_0001_0002_0000_0000_0000_0001), '0,
                                    17, 1, 2, 1), '{hit(41, 20)});
    expect_search("v6 /128 neighbour", packet(1, 5,
                                              v6(128'h2001_0db8_0001_0002_0000_0000_0000_0002),
                                              '0, 17, 1, 2, 1), '{hit(40, 10)});
    expect_search("v6 src /64", packet(1, 5, v6(128'h2001_0db8_0001_0002_0000_0000_0000_0001),
                                       v6(128'hfe80_0000_0000_0000_1234_0000_0000_0000), 17, 1, 2,
                                       1), '{hit(42, 30)});
    expect_search("v6 src outside /64", packet(1, 5, '0,
                                               v6(128'hfe80_0000_0000_0001_0000_0000_0000_0000),
                                               17, 1, 2, 1), '{ACL_MISS});
    expect_search("v4 search of a v6 table", packet(0, 5,
                                                    v6(128'h2001_0db8_0001_0002_0000_0000_0000_0001),
                                                    '0, 17, 1, 2, 1), '{ACL_MISS});

    // Protocol any and exact
    model.clear_rules();
    void'(model.insert(acl_rule(rule_key(0, 6, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_ANY, 0), 5, 50)));
    void'(model.insert(acl_rule(rule_key(0, 6, '0, 0, '0, 0, 0, SPEC_ANY, 0, SPEC_ANY, 0), 6, 51)));
    void'(model.insert(acl_rule(rule_key(0, 6, '0, 0, '0, 0, ANY, SPEC_ANY, 0, SPEC_ANY, 0), 1,
                                52)));
    expect_search("proto 6", packet(0, 6, v4(1, 1, 1, 1), '0, 6, 1, 2, 1), '{hit(50, 5)});
    expect_search("proto 0 exact", packet(0, 6, v4(1, 1, 1, 1), '0, 0, 1, 2, 1), '{hit(51, 6)});
    expect_search("proto 17 falls to any", packet(0, 6, v4(1, 1, 1, 1), '0, 17, 1, 2, 1),
                  '{hit(52, 1)});
    expect_search("proto 255 falls to any", packet(0, 6, v4(1, 1, 1, 1), '0, 255, 1, 2, 0),
                  '{hit(52, 1)});

    // Port specs: exact, range checker, any, and L4-valid 0
    model.clear_rules();
    model.write_checker(POOL_DPORT, 3, {16'd2047, 16'd1024});
    model.write_checker(POOL_SPORT, 3, {16'd10, 16'd10});
    void'(model.insert(acl_rule(rule_key(0, 7, '0, 0, '0, 0, 17, SPEC_EXACT, 53, SPEC_ANY, 0), 40,
                                60)));
    void'(model.insert(acl_rule(rule_key(0, 7, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_RANGE, 3), 30,
                                61)));
    void'(model.insert(acl_rule(rule_key(0, 7, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 80), 20,
                                62)));
    void'(model.insert(acl_rule(rule_key(0, 7, '0, 0, '0, 0, 1, SPEC_ANY, 0, SPEC_ANY, 0), 10, 63)));
    void'(model.insert(acl_rule(rule_key(0, 7, '0, 0, '0, 0, 47, SPEC_RANGE, 3, SPEC_ANY, 0), 10,
                                64)));
    expect_search("sport eq 53", packet(0, 7, '0, '0, 17, 53, 9999, 1), '{hit(60, 40)});
    expect_search("sport 54", packet(0, 7, '0, '0, 17, 54, 53, 1), '{ACL_MISS});
    expect_search("sport eq 53, L4-valid 0", packet(0, 7, '0, '0, 17, 53, 9999, 0), '{ACL_MISS});
    expect_search("dport 1023 below range", packet(0, 7, '0, '0, 6, 1, 1023, 1), '{ACL_MISS});
    expect_search("dport 1024 range lo", packet(0, 7, '0, '0, 6, 1, 1024, 1), '{hit(61, 30)});
    expect_search("dport 2047 range hi", packet(0, 7, '0, '0, 6, 1, 2047, 1), '{hit(61, 30)});
    expect_search("dport 2048 above range", packet(0, 7, '0, '0, 6, 1, 2048, 1), '{ACL_MISS});
    expect_search("dport in range, L4-valid 0", packet(0, 7, '0, '0, 6, 1, 1500, 0), '{ACL_MISS});
    expect_search("dport eq 80", packet(0, 7, '0, '0, 6, 1, 80, 1), '{hit(62, 20)});
    expect_search("dport eq 80, L4-valid 0", packet(0, 7, '0, '0, 6, 1, 80, 0), '{ACL_MISS});
    expect_search("ports any, L4-valid 0", packet(0, 7, '0, '0, 1, 0, 0, 0), '{hit(63, 10)});
    expect_search("ports any, L4-valid 1", packet(0, 7, '0, '0, 1, 7, 7, 1), '{hit(63, 10)});
    expect_search("sport checker 3 of its own pool", packet(0, 7, '0, '0, 47, 10, 1500, 1),
                  '{hit(64, 10)});
    expect_search("sport pool is not the dport pool", packet(0, 7, '0, '0, 47, 1500, 10, 1),
                  '{ACL_MISS});

    // Checker at its reset value (lo 0xFFFF, hi 0) and with lo above hi
    void'(model.insert(acl_rule(rule_key(0, 7, '0, 0, '0, 0, 99, SPEC_ANY, 0, SPEC_RANGE, 5), 50,
                                65)));
    expect_search("reset checker, port 0", packet(0, 7, '0, '0, 99, 1, 0, 1), '{ACL_MISS});
    expect_search("reset checker, port 65535", packet(0, 7, '0, '0, 99, 1, 65535, 1), '{ACL_MISS});
    expect_search("reset checker, port 32768", packet(0, 7, '0, '0, 99, 1, 32768, 1), '{ACL_MISS});
    model.write_checker(POOL_DPORT, 5, {16'd1000, 16'd2000});
    expect_search("lo above hi", packet(0, 7, '0, '0, 99, 1, 1500, 1), '{ACL_MISS});
    model.write_checker(POOL_DPORT, 5, {16'd65535, 16'd0});
    expect_search("whole range, port 0", packet(0, 7, '0, '0, 99, 1, 0, 1), '{hit(65, 50)});
    expect_search("whole range, port 65535", packet(0, 7, '0, '0, 99, 1, 65535, 1),
                  '{hit(65, 50)});
    model.write_checker(POOL_DPORT, 5, {16'd443, 16'd443});
    expect_search("single-port range", packet(0, 7, '0, '0, 99, 1, 443, 1), '{hit(65, 50)});
    expect_search("single-port range, next", packet(0, 7, '0, '0, 99, 1, 444, 1), '{ACL_MISS});

    // A checker rewritten while a search is in flight: 1024-2047 to
    // 6000-6100. Port 3000 is in neither range, though it is in the mix of
    // the old lo and the new hi.
    model.checker_write_answers(packet(0, 7, '0, '0, 6, 1, 3000, 1), POOL_DPORT, 3,
                                {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("port 3000 under the old range", old_list, '{ACL_MISS});
    expect_list("port 3000 under the new range", new_list, '{ACL_MISS});
    model.checker_write_answers(packet(0, 7, '0, '0, 6, 1, 1500, 1), POOL_DPORT, 3,
                                {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("port 1500 under the old range", old_list, '{hit(61, 30)});
    expect_list("port 1500 under the new range", new_list, '{ACL_MISS});
    model.checker_write_answers(packet(0, 7, '0, '0, 6, 1, 6050, 1), POOL_DPORT, 3,
                                {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("port 6050 under the old range", old_list, '{ACL_MISS});
    expect_list("port 6050 under the new range", new_list, '{hit(61, 30)});
    model.checker_write_answers(packet(0, 7, '0, '0, 6, 1, 1500, 1), POOL_SPORT, 3,
                                {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("other pool rewritten", new_list, '{hit(61, 30)});
    expect_search("nothing committed by the question", packet(0, 7, '0, '0, 6, 1, 6050, 1),
                  '{ACL_MISS});
    model.pending.push_back(command(OP_ACL_INS, rule_key(0, 7, '0, 0, v4(0, 0, 0, 0), 1, 6,
                                                          SPEC_ANY, 0, SPEC_RANGE, 3), 35, 66));
    model.checker_write_answers(packet(0, 7, '0, '0, 6, 1, 6050, 1), POOL_DPORT, 3,
                                {16'd6100, 16'd6000}, old_list, new_list);
    expect_list("old range, insert in flight", old_list, '{ACL_MISS});
    expect_list("new range, insert in flight", new_list, '{hit(61, 30), hit(66, 35)});
    model.pending.delete();

    // EXISTS, NOT_FOUND and MODIFY
    model.clear_rules();
    key = rule_key(0, 8, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0), 16, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
    expect_status("insert", model.insert(acl_rule(key, 100, 70)), ST_OK);
    expect_status("insert again", model.insert(acl_rule(key, 300, 71)), ST_EXISTS);
    expect_status("insert with host bits set",
                  model.insert(acl_rule(rule_key(0, 8, v4(10, 1, 2, 77), 24, v4(10, 9, 3, 3), 16,
                                                 6, SPEC_ANY, 0, SPEC_EXACT, 22), 300, 72)),
                  ST_EXISTS);
    expect_search("EXISTS changed nothing", packet(0, 8, v4(10, 1, 2, 5), v4(10, 9, 1, 1), 6, 5, 22,
                                                   1), '{hit(70, 100)});
    expect_status("other dport is another rule",
                  model.insert(acl_rule(rule_key(0, 8, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0), 16, 6,
                                                 SPEC_ANY, 0, SPEC_EXACT, 23), 100, 73)), ST_OK);
    expect_status("dport eq 2",
                  model.insert(acl_rule(rule_key(0, 8, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0), 16, 6,
                                                 SPEC_ANY, 0, SPEC_EXACT, 2), 100, 74)), ST_OK);
    expect_status("range checker 2 is another rule than eq 2",
                  model.insert(acl_rule(rule_key(0, 8, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0), 16, 6,
                                                 SPEC_ANY, 0, SPEC_RANGE, 2), 100, 74)), ST_OK);
    expect_status("proto any is another rule",
                  model.insert(acl_rule(rule_key(0, 8, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0), 16, ANY,
                                                 SPEC_ANY, 0, SPEC_EXACT, 22), 100, 75)), ST_OK);
    expect_status("other length is another rule",
                  model.insert(acl_rule(rule_key(0, 8, v4(10, 1, 2, 0), 23, v4(10, 9, 0, 0), 16, 6,
                                                 SPEC_ANY, 0, SPEC_EXACT, 22), 100, 76)), ST_OK);
    expect_status("other table is another rule",
                  model.insert(acl_rule(rule_key(0, 9, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0), 16, 6,
                                                 SPEC_ANY, 0, SPEC_EXACT, 22), 100, 77)), ST_OK);
    expect_status("delete absent", model.remove(rule_key(0, 8, v4(10, 1, 2, 0), 24, v4(10, 9, 0, 0),
                                                         16, 17, SPEC_ANY, 0, SPEC_EXACT, 22)),
                  ST_NOT_FOUND);
    expect_status("modify absent", model.modify(rule_key(0, 10, v4(10, 1, 2, 0), 24,
                                                         v4(10, 9, 0, 0), 16, 6, SPEC_ANY, 0,
                                                         SPEC_EXACT, 22), 1, 1), ST_NOT_FOUND);
    expect_status("modify", model.modify(key, 500, 78), ST_OK);
    expect_search("modified", packet(0, 8, v4(10, 1, 2, 5), v4(10, 9, 1, 1), 6, 5, 22, 1),
                  '{hit(78, 500)});
    expect_status("modify to a lower priority", model.modify(key, 99, 79), ST_OK);
    expect_search("lower priority loses to the proto-any and /23 rules",
                  packet(0, 8, v4(10, 1, 2, 5), v4(10, 9, 1, 1), 6, 5, 22, 1),
                  '{hit(75, 100), hit(76, 100)});
    expect_status("delete", model.remove(key), ST_OK);
    expect_status("delete again", model.remove(key), ST_NOT_FOUND);
    expect_status("insert after delete", model.insert(acl_rule(key, 1, 80)), ST_OK);
    expect_mask("status of an insert of a present rule",
                model.allowed_status(command(OP_ACL_INS, key, 1, 1)), 1 << ST_EXISTS);
    expect_mask("status of a delete of an absent rule",
                model.allowed_status(command(OP_ACL_DEL, rule_key(0, 8, '0, 0, '0, 0, ANY,
                                                                     SPEC_ANY, 0, SPEC_ANY, 0), 0,
                                             0)), 1 << ST_NOT_FOUND);
    expect_mask("status of a modify of a present rule",
                model.allowed_status(command(OP_ACL_MOD, key, 1, 1)), 1 << ST_OK);

    // One rule in many tables, then FLUSH_ACL of one table
    model.clear_rules();
    for (int t = 0; t < ACL_TABLES; t++) begin
      void'(model.insert(acl_rule(dst_key(0, t, v4(10, 0, 0, 0), 8), 1, t)));
      void'(model.insert(acl_rule(dst_key(1, t, v6(128'h2001_0db8 << 96), 32), 1, t + 1)));
    end
    expect_int("rules in every table", model.rules.num(), 2 * ACL_TABLES);
    expect_search("table 0", packet(0, 0, v4(10, 0, 0, 1), '0, 6, 1, 2, 1), '{hit(0, 1)});
    expect_search("table 97", packet(0, 97, v4(10, 0, 0, 1), '0, 6, 1, 2, 1), '{hit(97, 1)});
    expect_search("table 255", packet(0, 255, v4(10, 0, 0, 1), '0, 6, 1, 2, 1), '{hit(255, 1)});
    expect_search("table 255, v6", packet(1, 255, v6(128'h2001_0db8_0001 << 80), '0, 6, 1, 2, 1),
                  '{hit(256, 1)});
    expect_status("delete in table 97", model.remove(dst_key(0, 97, v4(10, 0, 0, 0), 8)), ST_OK);
    expect_search("table 97 after delete", packet(0, 97, v4(10, 0, 0, 1), '0, 6, 1, 2, 1),
                  '{ACL_MISS});
    expect_search("table 96 kept", packet(0, 96, v4(10, 0, 0, 1), '0, 6, 1, 2, 1), '{hit(96, 1)});
    model.apply(command(OP_ACL_FLUSH, dst_key(0, 98, '0, 0), 0, 0), ST_OK);
    expect_search("flushed v4", packet(0, 98, v4(10, 0, 0, 1), '0, 6, 1, 2, 1), '{ACL_MISS});
    expect_search("flushed v6", packet(1, 98, v6(128'h2001_0db8 << 96), '0, 6, 1, 2, 1),
                  '{ACL_MISS});
    expect_search("table 99 kept", packet(1, 99, v6(128'h2001_0db8 << 96), '0, 6, 1, 2, 1),
                  '{hit(100, 1)});
    expect_int("rules after the flush", model.rules.num(), 2 * ACL_TABLES - 3);

    // In-flight commands: a search sees each one done or not started
    model.clear_rules();
    void'(model.insert(acl_rule(dst_key(0, 11, v4(10, 0, 0, 0), 8), 10, 90)));
    model.pending.push_back(command(OP_ACL_INS, dst_key(0, 11, v4(10, 1, 0, 0), 16), 20, 91));
    model.pending.push_back(command(OP_ACL_MOD, dst_key(0, 11, v4(10, 0, 0, 0), 8), 30, 92));
    model.answers(packet(0, 11, v4(10, 1, 1, 1), '0, 6, 1, 2, 1), list);
    expect_list("insert then modify in flight", list, '{hit(90, 10), hit(91, 20), hit(92, 30)});
    model.pending.push_back(command(OP_ACL_FLUSH, dst_key(0, 11, '0, 0), 0, 0));
    model.answers(packet(0, 11, v4(10, 1, 1, 1), '0, 6, 1, 2, 1), list);
    expect_list("and a flush", list, '{hit(90, 10), hit(91, 20), hit(92, 30), ACL_MISS});
    model.pending.delete();
    model.en_state = 2;
    model.answers(packet(0, 11, v4(10, 1, 1, 1), '0, 6, 1, 2, 1), list);
    expect_list("disable in transition", list, '{hit(90, 10), ACL_MISS});
    model.en_state = 0;
    expect_search("disabled", packet(0, 11, v4(10, 1, 1, 1), '0, 6, 1, 2, 1), '{ACL_MISS});
    expect_mask("command while disabled",
                model.allowed_status(command(OP_ACL_DEL, dst_key(0, 11, v4(10, 0, 0, 0), 8), 0,
                                             0)), 1 << ST_DISABLED);
    model.en_state = 1;
    begin
      acl_cmd_t cmd;
      cmd = command(OP_ACL_INS, dst_key(0, 11, v4(10, 0, 0, 0), 8), 0, 0);
      cmd.malformed = 1;
      expect_mask("malformed", model.allowed_status(cmd), 1 << ST_BAD_COMMAND);
    end
    expect_int("degraded: a lower matching rule", model.degraded_ok(
               packet(0, 11, v4(10, 1, 1, 1), '0, 6, 1, 2, 1), hit(90, 10)), 1);
    expect_int("degraded: no such rule", model.degraded_ok(
               packet(0, 11, v4(10, 1, 1, 1), '0, 6, 1, 2, 1), hit(91, 10)), 0);

    // Class choice
    model.clear_rules();
    model.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{8, 9, 10, 11});
    model.set_class(1, FAMILY_V4, 0, 32, 0, 32, 1, 0, 0, '{12, 13});
    model.set_class(2, FAMILY_V6, 0, 64, 0, 64, 0, 0, 0, '{14});
    model.set_class(3, FAMILY_V4, 0, 32, 16, 32, 0, 1, 1, '{15});
    expect_int("v4 /24, proto any", model.class_of(dst_key(0, 1, v4(10, 1, 2, 0), 24)), 0);
    expect_int("v4 /32 meets every class, lowest wins",
               model.class_of(rule_key(0, 1, v4(10, 1, 2, 3), 32, v4(10, 1, 0, 0), 16, 6,
                                       SPEC_EXACT, 1, SPEC_EXACT, 2)), 0);
    expect_int("v4 /8 exact proto", model.class_of(rule_key(0, 1, v4(10, 0, 0, 0), 8, '0, 0, 6,
                                                            SPEC_ANY, 0, SPEC_ANY, 0)), 1);
    expect_int("v4 /23 proto any", model.class_of(dst_key(0, 1, v4(10, 0, 0, 0), 23)), -1);
    expect_int("v4 exact ports and src /16",
               model.class_of(rule_key(0, 1, v4(10, 0, 0, 0), 8, v4(10, 1, 0, 0), 16, ANY,
                                       SPEC_EXACT, 53, SPEC_EXACT, 80)), 3);
    expect_int("v4 exact ports and src /15",
               model.class_of(rule_key(0, 1, v4(10, 0, 0, 0), 8, v4(10, 0, 0, 0), 15, ANY,
                                       SPEC_EXACT, 53, SPEC_EXACT, 80)), -1);
    expect_int("dport range is not exact",
               model.class_of(rule_key(0, 1, v4(10, 0, 0, 0), 8, v4(10, 1, 0, 0), 16, ANY,
                                       SPEC_EXACT, 53, SPEC_RANGE, 1)), -1);
    expect_int("sport any is not exact",
               model.class_of(rule_key(0, 1, v4(10, 0, 0, 0), 8, v4(10, 1, 0, 0), 16, ANY,
                                       SPEC_ANY, 0, SPEC_EXACT, 80)), -1);
    expect_int("v6 /48 any", model.class_of(dst_key(1, 1, v6(128'h2001_0db8_0001 << 80), 48)), 2);
    expect_int("v6 /64 and /64",
               model.class_of(rule_key(1, 1, v6(128'h2001_0db8_0001 << 80), 64,
                                       v6(128'hfe80 << 112), 64, ANY, SPEC_ANY, 0, SPEC_ANY, 0)), 2);
    expect_int("v6 /65 outside the class",
               model.class_of(dst_key(1, 1, v6(128'h2001_0db8_0001 << 80), 65)), -1);
    expect_int("v4 rule never in a v6 class",
               model.class_of(rule_key(0, 1, v4(10, 0, 0, 0), 8, '0, 0, ANY, SPEC_ANY, 0,
                                       SPEC_ANY, 0)), -1);
    model.disable_class(0);
    expect_int("disabled class skipped, next one proto exact",
               model.class_of(rule_key(0, 1, v4(10, 1, 2, 0), 24, '0, 0, 6, SPEC_ANY, 0,
                                       SPEC_ANY, 0)), 1);
    expect_int("disabled class skipped, none left",
               model.class_of(dst_key(0, 1, v4(10, 1, 2, 0), 24)), -1);

    // Stored shapes and the overflow store for the others
    model.set_class(2, FAMILY_V6, 0, 128, 0, 128, 0, 0, 0, '{14});
    expect_int("v6 /128 and any", model.class_of(dst_key(1, 1, v6(128'h1), 128)), 2);
    expect_int("v6 any and /128",
               model.class_of(rule_key(1, 1, '0, 0, v6(128'h1), 128, ANY, SPEC_ANY, 0, SPEC_ANY,
                                       0)), 2);
    expect_int("v6 /64 and /64 again",
               model.class_of(rule_key(1, 1, v6(128'h2 << 64), 64, v6(128'h3 << 64), 64, ANY,
                                       SPEC_ANY, 0, SPEC_ANY, 0)), 2);
    expect_int("v6 /65 and /1 to the overflow store",
               model.class_of(rule_key(1, 1, v6(128'h2 << 64), 65, v6(128'h8 << 124), 1, ANY,
                                       SPEC_ANY, 0, SPEC_ANY, 0)), -1);
    expect_int("v6 /64 and /65 to the overflow store",
               model.class_of(rule_key(1, 1, v6(128'h2 << 64), 64, v6(128'h3 << 64), 65, ANY,
                                       SPEC_ANY, 0, SPEC_ANY, 0)), -1);
    expect_int("v6 /128 and /128 to the overflow store",
               model.class_of(rule_key(1, 1, v6(128'h2), 128, v6(128'h3), 128, ANY, SPEC_ANY, 0,
                                       SPEC_ANY, 0)), -1);
    expect_int("v4 /32 and /32 stored", acl_storable(rule_key(0, 1, v4(1, 2, 3, 4), 32,
                                                              v4(5, 6, 7, 8), 32, 6, SPEC_EXACT, 1,
                                                              SPEC_EXACT, 2)), 1);
    expect_int("v6 /100 and /0 stored", acl_storable(dst_key(1, 1, v6(128'h2 << 28), 100)), 1);
    expect_int("v6 /100 and /64 not stored",
               acl_storable(rule_key(1, 1, v6(128'h2 << 28), 100, v6(128'h3 << 64), 64, ANY,
                                     SPEC_ANY, 0, SPEC_ANY, 0)), 0);

    // Fixed material: table 0x5A, dst cut at 24, src at 8, protocol and sport fixed
    model.set_class(3, FAMILY_V4, 24, 32, 8, 32, 1, 0, 1, '{15});
    key = rule_key(0, 'h5A, v4(10, 1, 2, 3), 32, v4(192, 168, 7, 0), 24, 6, SPEC_EXACT, 53,
                   SPEC_EXACT, 80);
    checks++;
    if (model.material(3, key) != {8'h5A, 32'h0A01_0200, 96'h0, 32'hC000_0000, 96'h0, 8'd6, 16'd0,
                                   16'd53})
      fail($sformatf("material of class 3: %h", model.material(3, key)));
    model.set_class(3, FAMILY_V4, 0, 32, 32, 32, 0, 1, 0, '{15});
    checks++;
    if (model.material(3, key) != {8'h5A, 128'h0, 32'hC0A8_0700, 96'h0, 8'd0, 16'd80, 16'd0})
      fail($sformatf("material of class 3, src /32: %h", model.material(3, key)));
    model.set_class(2, FAMILY_V6, 48, 128, 0, 128, 0, 0, 0, '{14});
    checks++;
    if (model.material(2, dst_key(1, 3, v6(128'h2001_0db8_0001_0002_0003_0004_0005_0006), 128)) !=
        {8'h03, 128'h2001_0db8_0001_0000_0000_0000_0000_0000, 128'h0, 40'h0})
      fail("material of a v6 /128 cut at 48");

    // The ACL overflow store and the sharing limit: four banks hold four
    // rules of one fixed material, a fifth goes to the ACL overflow store, and
    // with that store full a further one completes FULL
    model.clear_rules();
    model.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{8, 9, 10, 11});
    for (int i = 0; i < ACL_OVF_DEPTH - 1; i++) begin
      key = rule_key(1, 12, v6(128'h2001_0db8 << 96 | 128'(i) << 64), 65, v6(128'h1), 128, ANY,
                     SPEC_ANY, 0, SPEC_ANY, 0);
      expect_mask($sformatf("unstorable rule %0d", i),
                  model.allowed_status(command(OP_ACL_INS, key, i, i)), 1 << ST_OK);
      model.apply(command(OP_ACL_INS, key, i, i), ST_OK);
    end
    for (int i = 0; i < 4; i++) begin
      key = rule_key(0, 12, v4(10, 1, 2, 0), 24, v4(i, 0, 0, 0), 8, ANY, SPEC_ANY, 0, SPEC_ANY, 0);
      expect_mask($sformatf("rule %0d of one material", i),
                  model.allowed_status(command(OP_ACL_INS, key, i, i)), 1 << ST_OK);
      model.apply(command(OP_ACL_INS, key, i, i), ST_OK);
    end
    begin
      int low, high;
      model.occupancy_bounds(0, low, high);
      expect_int("ACL_OCC low", low, 16);
      expect_int("ACL_OCC high", high, 16);
      model.ovf_count_bounds(low, high);
      expect_int("ACL_OVF_COUNT low", low, ACL_OVF_DEPTH - 1);
      expect_int("ACL_OVF_COUNT high", high, ACL_OVF_DEPTH - 1);
      key = rule_key(0, 12, v4(10, 1, 2, 0), 24, v4(4, 0, 0, 0), 8, ANY, SPEC_ANY, 0, SPEC_ANY, 0);
      expect_mask("fifth rule of one material",
                  model.allowed_status(command(OP_ACL_INS, key, 4, 4)), 1 << ST_OK);
      model.apply(command(OP_ACL_INS, key, 4, 4), ST_OK);
      model.ovf_count_bounds(low, high);
      expect_int("fifth rule in the ACL overflow store", low, ACL_OVF_DEPTH);
      model.occupancy_bounds(0, low, high);
      expect_int("ACL_OCC kept", high, 16);
    end
    expect_mask("sixth rule of one material",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 12, v4(10, 1, 2, 0), 24), 1,
                                             1)), 1 << ST_FULL);
    expect_mask("unstorable rule, store full",
                model.allowed_status(command(OP_ACL_INS, rule_key(1, 12, v6(128'h7 << 64), 65,
                                                                     v6(128'h1), 128, ANY, SPEC_ANY,
                                                                     0, SPEC_ANY, 0), 1, 1)),
                1 << ST_FULL);
    expect_mask("rule of another material, store full",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 12, v4(10, 1, 3, 0), 24), 1,
                                             1)), 1 << ST_OK);
    expect_mask("same material in another table",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 13, v4(10, 1, 2, 0), 24), 1,
                                             1)), 1 << ST_OK);
    expect_status("delete an unstorable rule",
                  model.remove(rule_key(1, 12, v6(128'h2001_0db8 << 96), 65, v6(128'h1), 128, ANY,
                                        SPEC_ANY, 0, SPEC_ANY, 0)), ST_OK);
    expect_mask("sixth rule after a delete",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 12, v4(10, 1, 2, 0), 24), 1,
                                             1)), 1 << ST_OK);

    // With the store full again and the row bounds off, only the density
    // figure refuses FULL: below 85% of the sets of a class of four banks
    // whose fixed material is drawn uniformly, not otherwise
    model.apply(command(OP_ACL_INS, rule_key(1, 12, v6(128'h7 << 64), 65, v6(128'h1), 128, ANY,
                                             SPEC_ANY, 0, SPEC_ANY, 0), 1, 1), ST_OK);
    model.rows_known = 0;
    expect_mask("class of no stated material",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 12, v4(10, 1, 3, 0), 24), 1,
                                             1)), (1 << ST_OK) | (1 << ST_FULL));
    model.uniform[0] = 1;
    expect_mask("uniform material",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 12, v4(10, 1, 3, 0), 24), 1,
                                             1)), 1 << ST_OK);
    model.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{8, 9});
    model.uniform[0] = 1;
    expect_mask("uniform material on two banks",
                model.allowed_status(command(OP_ACL_INS, dst_key(0, 12, v4(10, 1, 3, 0), 24), 1,
                                             1)), (1 << ST_OK) | (1 << ST_FULL));
    model.rows_known = 1;

    // Rule layout: IPv4 table 0x5A, 198.51.100.0/24 from 10.11.0.0/16, tcp,
    // sport eq 53, dport range checker 3, priority 1000, result 0x12345
    begin
      acl_rule_t rule;
      acl_row_t row;
      acl_stored_t stored;
      bit [239:0] wanted;
      beat_t beats[$];
      cmd_t cmd;
      bit valid;
      rule = acl_rule(rule_key(0, 'h5A, v4(198, 51, 100, 77), 24, v4(10, 11, 0, 0), 16, 6,
                               SPEC_EXACT, 53, SPEC_RANGE, 3), 1000, 'h12345);
      wanted = {8'h5A, 8'd24, 8'd16, 8'd6, 2'd1, 2'd2, 2'd1, 16'd3, 16'd53, 16'd1000, 20'h12345,
                32'hC633_6400, 32'h0A0B_0000, 70'd0};
      checks++;
      if (acl_payload(rule) != wanted) fail($sformatf("IPv4 payload %h", acl_payload(rule)));
      row = acl_row(rule);
      for (int w = 0; w < 4; w++) begin
        checks++;
        if (row[w] != {1'b1, 3'd1, wanted[239-60*w-:60]})
          fail($sformatf("IPv4 rule way %0d: %h", w, row[w]));
      end
      expect_int("rule row", acl_row_state(row, stored), ROW_RULE);
      checks++;
      if (acl_stored_rule(stored) != rule) fail("IPv4 rule read back");

      // The same rule in the ACL overflow store and in an ACL_INSERT packet
      acl_ovf_beats(1, rule, beats);
      checks++;
      if (beats.size() != 7 || beats[0] != 64'h8000_005A_0000_0000 ||
          beats[1] != 64'hC633_6400_0000_0000 || beats[2] != 0 ||
          beats[3] != 64'h0A0B_0000_0000_0000 || beats[4] != 0 ||
          beats[5] != 64'h1810_0619_0003_0035 || beats[6] != 64'h03E8_0000_0001_2345)
        fail($sformatf("ACL overflow entry %p", beats));
      checks++;
      if (acl_ovf_rule(beats, valid) != rule || !valid) fail("ACL overflow entry read back");
      cmd = acl_packet(command(OP_ACL_INS, rule.key, 1000, 'h12345), 'h77);
      checks++;
      if (cmd.beats.size() != 5 || cmd.beats[0] != 64'h7000_005A_0000_0077 ||
          cmd.beats[1] != 64'hC633_6400_0000_0000 || cmd.beats[2] != 64'h0A0B_0000_0000_0000 ||
          cmd.beats[3] != 64'h1810_0619_0003_0035 || cmd.beats[4] != 64'h03E8_0000_0001_2345 ||
          cmd.lasts[3] || !cmd.lasts[4])
        fail($sformatf("ACL_INSERT packet %p", cmd.beats));
      cmd = acl_packet(command(OP_ACL_DEL, rule.key, 0, 0), 2);
      checks++;
      if (cmd.beats.size() != 4 || cmd.beats[0] != 64'h8000_005A_0000_0002 ||
          cmd.beats[3] != 64'h1810_0619_0003_0035 || !cmd.lasts[3])
        fail($sformatf("ACL_DELETE packet %p", cmd.beats));
      cmd = acl_packet(command(OP_ACL_FLUSH, dst_key(0, 99, '0, 0), 0, 0), 1);
      checks++;
      if (cmd.beats.size() != 1 || cmd.beats[0] != 64'hA000_0063_0000_0001 || !cmd.lasts[0])
        fail($sformatf("FLUSH_ACL packet %p", cmd.beats));

      // IPv6 shapes: host destination (type 3), short (type 2), source only (type 4)
      rule = acl_rule(rule_key(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0001), 128, '0, 0,
                               6, SPEC_ANY, 0, SPEC_EXACT, 22), 7, 9);
      expect_int("type 3 shape", acl_shape(rule.key), 3);
      checks++;
      if (acl_payload(rule) != {8'h03, 8'd128, 8'd0, 8'd6, 2'd1, 2'd1, 2'd0, 16'd22, 16'd0, 16'd7,
                                20'd9, 128'h2001_0db8_0000_0000_0000_0000_0000_0001, 6'd0})
        fail($sformatf("type 3 payload %h", acl_payload(rule)));
      checks++;
      if (acl_row(rule)[3][63:60] != 4'b1011) fail("type 3 way 3 valid and type");
      cmd = acl_packet(command(OP_ACL_MOD, rule.key, 7, 9), 5);
      checks++;
      if (cmd.beats.size() != 7 || cmd.beats[0] != 64'h9800_0003_0000_0005 ||
          cmd.beats[1] != 64'h2001_0db8_0000_0000 || cmd.beats[2] != 64'h0000_0000_0000_0001 ||
          cmd.beats[3] != 0 || cmd.beats[4] != 0 || cmd.beats[5] != 64'h8000_0614_0016_0000 ||
          cmd.beats[6] != 64'h0007_0000_0000_0009)
        fail($sformatf("IPv6 ACL_MODIFY packet %p", cmd.beats));
      rule = acl_rule(rule_key(1, 4, v6(128'h2001_0db8_0001 << 80), 48,
                               v6(128'h2001_0db8_0002 << 80), 64, ANY, SPEC_ANY, 0, SPEC_ANY, 0),
                      65535, 'hFFFFF);
      expect_int("type 2 shape", acl_shape(rule.key), 2);
      checks++;
      if (acl_payload(rule) != {8'h04, 8'd48, 8'd64, 8'd0, 2'd0, 2'd0, 2'd0, 16'd0, 16'd0,
                                16'hFFFF, 20'hFFFFF, 64'h2001_0db8_0001_0000,
                                64'h2001_0db8_0002_0000, 6'd0})
        fail($sformatf("type 2 payload %h", acl_payload(rule)));
      rule = acl_rule(rule_key(1, 5, '0, 0, v6(128'hfe80_0000_0000_0000_0000_0000_0000_0001),
                               128, 17, SPEC_EXACT, 546, SPEC_EXACT, 547), 1, 1);
      expect_int("type 4 shape", acl_shape(rule.key), 4);
      checks++;
      if (acl_payload(rule) != {8'h05, 8'd0, 8'd128, 8'd17, 2'd1, 2'd1, 2'd1, 16'd547, 16'd546,
                                16'd1, 20'd1, 128'hfe80_0000_0000_0000_0000_0000_0000_0001, 6'd0})
        fail($sformatf("type 4 payload %h", acl_payload(rule)));
      expect_int("short shape first, destination only",
                 acl_shape(dst_key(1, 0, v6(128'h2001 << 112), 16)), 2);
      expect_int("short shape first, source only",
                 acl_shape(rule_key(1, 0, '0, 0, v6(128'hfe80 << 112), 10, ANY, SPEC_ANY, 0,
                                    SPEC_ANY, 0)), 2);
      expect_int("IPv6 /65 and any", acl_shape(dst_key(1, 0, v6(128'h2001 << 112), 65)), 3);
      expect_int("IPv6 any and /65", acl_shape(rule_key(1, 0, '0, 0, v6(128'hfe80 << 112), 65, ANY,
                                                        SPEC_ANY, 0, SPEC_ANY, 0)), 4);
      expect_int("IPv6 /65 and /1", acl_shape(rule_key(1, 0, v6(128'h2001 << 112), 65,
                                                       v6(128'h1 << 127), 1, ANY, SPEC_ANY, 0,
                                                       SPEC_ANY, 0)), 0);

      // Sets that are not a rule
      foreach (row[w]) row[w] = '0;
      expect_int("free set", acl_row_state(row, stored), ROW_FREE);
      row[2][63] = 1;
      expect_int("one valid way", acl_row_state(row, stored), ROW_OTHER);
      row = acl_row(rule);
      row[1][62:60] = 3'd3;
      expect_int("mixed types", acl_row_state(row, stored), ROW_OTHER);
      foreach (row[w]) row[w][62:60] = 3'd5;
      expect_int("type 5", acl_row_state(row, stored), ROW_OTHER);

      // Stored rules as they stand, as WRITE_SLOT can leave them
      model.write_checker(POOL_DPORT, 1, {16'd100, 16'd0});
      stored = acl_stored(acl_rule(rule_key(1, 6, v6(128'h2001_0db8_0001_0002 << 64), 64, '0, 0,
                                            ANY, SPEC_ANY, 0, SPEC_ANY, 0), 1, 1));
      stored.dst_len = 100;
      expect_int("type 2 of /100 compares 64 bits",
                 acl_stored_match(stored, packet(1, 6,
                                                 v6(128'h2001_0db8_0001_0002_ffff_0000_0000_0000),
                                                 '0, 6, 1, 2, 1), model.checkers[POOL_SPORT],
                                  model.checkers[POOL_DPORT]), 1);
      stored = acl_stored(acl_rule(dst_key(1, 6, v6(128'h2001_0db8 << 96), 100), 1, 1));
      stored.src_len = 8;
      expect_int("type 3 leaves the source open",
                 acl_stored_match(stored, packet(1, 6, v6(128'h2001_0db8 << 96),
                                                 v6(128'hff << 120), 6, 1, 2, 1),
                                  model.checkers[POOL_SPORT], model.checkers[POOL_DPORT]), 1);
      expect_int("type 3 checks its destination",
                 acl_stored_match(stored, packet(1, 6, v6(128'h2001_0db9 << 96),
                                                 v6(128'hff << 120), 6, 1, 2, 1),
                                  model.checkers[POOL_SPORT], model.checkers[POOL_DPORT]), 0);
      stored = acl_stored(acl_rule(rule_key(0, 6, '0, 0, '0, 0, ANY, SPEC_ANY, 0, SPEC_RANGE, 1),
                                   1, 1));
      expect_int("stored range", acl_stored_match(stored, packet(0, 6, '0, '0, 6, 1, 50, 1),
                                                  model.checkers[POOL_SPORT],
                                                  model.checkers[POOL_DPORT]), 1);
      expect_int("stored rule of IPv4 against an IPv6 search",
                 acl_stored_match(stored, packet(1, 6, '0, '0, 6, 1, 50, 1),
                                  model.checkers[POOL_SPORT], model.checkers[POOL_DPORT]), 0);
      stored.dport = RANGE_CHECKERS;
      expect_int("checker number out of range",
                 acl_stored_match(stored, packet(0, 6, '0, '0, 6, 1, 50, 1),
                                  model.checkers[POOL_SPORT], model.checkers[POOL_DPORT]), 0);
      stored.dport = 1;
      stored.dport_kind = 3;
      expect_int("port kind 3", acl_stored_match(stored, packet(0, 6, '0, '0, 6, 1, 50, 1),
                                                 model.checkers[POOL_SPORT],
                                                 model.checkers[POOL_DPORT]), 0);
      stored.dport_kind = SPEC_RANGE;
      stored.proto_kind = 2;
      expect_int("protocol kind 2", acl_stored_match(stored, packet(0, 6, '0, '0, 6, 1, 50, 1),
                                                     model.checkers[POOL_SPORT],
                                                     model.checkers[POOL_DPORT]), 0);
    end

    // Worked example of the set function: table 3, IPv4 class with dst_min
    // 24, 198.51.100.0/24, protocol 6 and dport 22 left out of X
    checks++;
    if (mix32(32'h6200_0000) != 32'h1F9E_CD4D || mix32(32'h6200_0001) != 32'h1F1F_C94E)
      fail("mix32 of the worked example");
    model.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{0, 1});
    key = rule_key(0, 3, v4(198, 51, 100, 0), 24, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
    checks++;
    if (model.material(0, key) != {8'h03, 32'hC633_6400, 264'h0})
      fail($sformatf("worked example X %h", model.material(0, key)));
    checks++;
    if (acl_matrix_row(0, 0) !=
        304'h12F24E8EAB5071EB724DAB0F2668E816212BAFC8E0E31C0471F54AFCC14615414656FCC825D9 ||
        acl_matrix_row(1, 0) !=
        304'hE752CDEF978BA1392DFF2B2F26AFD5021C4E536AD658E49CE837E80D81731C94699843C945C6)
      fail("row 0 of A_0 or A_1 of the worked example");
    expect_int("worked example, bank 0", int'(model.rule_set(0, key, 0)), 'hD6C);
    expect_int("worked example, bank 1", int'(model.rule_set(0, key, 1)), 'h9E0);
    model.set_class(0, FAMILY_V4, 0, 32, 0, 32, 0, 0, 0, '{0, 1});
    expect_int("worked example, table only", int'(model.rule_set(0, key, 0)), 'h9CB);

    // Example layout of the specification, rules written source first
    model.clear_rules();
    model.set_class(0, FAMILY_V4, 24, 32, 0, 32, 0, 0, 0, '{4, 5, 6, 7});
    model.set_class(1, FAMILY_V4, 0, 23, 8, 32, 0, 0, 0, '{8, 9});
    model.set_class(2, FAMILY_V4, 0, 32, 0, 32, 1, 0, 0, '{10, 11, 12, 13});
    model.set_class(3, FAMILY_V6, 32, 128, 0, 128, 0, 0, 0, '{14, 15});
    expect_int("permit tcp any host A eq 22",
               model.class_of(rule_key(0, 1, v4(192, 0, 2, 1), 32, '0, 0, 6, SPEC_ANY, 0,
                                       SPEC_EXACT, 22)), 0);
    expect_int("permit tcp any 192.0.2.0/24 range 6000 6010",
               model.class_of(rule_key(0, 1, v4(192, 0, 2, 0), 24, '0, 0, 6, SPEC_ANY, 0,
                                       SPEC_RANGE, 0)), 0);
    expect_int("deny ip 10.0.0.0/8 any",
               model.class_of(rule_key(0, 1, '0, 0, v4(10, 0, 0, 0), 8, ANY, SPEC_ANY, 0,
                                       SPEC_ANY, 0)), 1);
    expect_int("permit udp any any eq 53",
               model.class_of(rule_key(0, 1, '0, 0, '0, 0, 17, SPEC_ANY, 0, SPEC_EXACT, 53)), 2);
    expect_int("permit icmp any any",
               model.class_of(rule_key(0, 1, '0, 0, '0, 0, 1, SPEC_ANY, 0, SPEC_ANY, 0)), 2);
    expect_int("permit tcp any any range 6000 6010",
               model.class_of(rule_key(0, 1, '0, 0, '0, 0, 6, SPEC_ANY, 0, SPEC_RANGE, 0)), 2);
    expect_int("IPv6 /48 to /64 short",
               model.class_of(rule_key(1, 1, v6(128'h2001_0db8_0001 << 80), 48,
                                       v6(128'h2001_0db8_0002 << 80), 64, ANY, SPEC_ANY, 0,
                                       SPEC_ANY, 0)), 3);
    expect_int("permit tcp any host 2001:db8::1 eq 22",
               model.class_of(rule_key(1, 1, v6(128'h2001_0db8 << 96 | 128'h1), 128, '0, 0, 6,
                                       SPEC_ANY, 0, SPEC_EXACT, 22)), 3);
    expect_int("IPv6 source host, destination any",
               model.class_of(rule_key(1, 1, '0, 0, v6(128'h2001_0db8 << 96 | 128'h1), 128, ANY,
                                       SPEC_ANY, 0, SPEC_ANY, 0)), -1);
    expect_int("deny ip any any is no class",
               model.class_of(dst_key(0, 1, '0, 0)), -1);

    // Five permit udp any any lines in one table: the fifth goes to the ACL
    // overflow store. Three source /8 lines on class 1's two banks: the third.
    begin
      int low, high;
      int ports[5];
      ports = '{53, 123, 161, 500, 514};
      foreach (ports[i]) begin
        key = rule_key(0, 1, '0, 0, '0, 0, 17, SPEC_ANY, 0, SPEC_EXACT, ports[i]);
        expect_mask($sformatf("udp eq %0d", ports[i]),
                    model.allowed_status(command(OP_ACL_INS, key, 1, i)), 1 << ST_OK);
        model.apply(command(OP_ACL_INS, key, 1, i), ST_OK);
        model.ovf_count_bounds(low, high);
        expect_int($sformatf("ACL_OVF_COUNT after udp eq %0d", ports[i]), high, i == 4);
        expect_int($sformatf("ACL_OVF_COUNT low after udp eq %0d", ports[i]), low, i == 4);
      end
      for (int i = 0; i < 3; i++) begin
        key = rule_key(0, 1, v4(i, 0, 0, 0), 8 + i, v4(10, 0, 0, 0), 8, ANY, SPEC_ANY, 0, SPEC_ANY,
                       0);
        model.apply(command(OP_ACL_INS, key, 1, i), ST_OK);
      end
      model.ovf_count_bounds(low, high);
      expect_int("ACL_OVF_COUNT with the third source /8", low, 2);
      model.occupancy_bounds(1, low, high);
      expect_int("ACL_OCC of class 1", low, 2 * WAYS);
    end

    // Rows a search reads: one per bank of each ACL class of its family, the
    // set of every rule it can match in that class
    begin
      int rows[$];
      model.search_rows(packet(0, 1, v4(192, 0, 2, 1), v4(10, 1, 1, 1), 17, 5, 53, 0), rows);
      expect_int("IPv4 search rows", rows.size(), 10);
      key = rule_key(0, 1, v4(192, 0, 2, 1), 32, '0, 0, 6, SPEC_ANY, 0, SPEC_EXACT, 22);
      expect_int("row of class 0, bank 4", rows[0], 4 * SETS + int'(model.rule_set(0, key, 4)));
      key = rule_key(0, 1, '0, 0, v4(10, 0, 0, 0), 8, ANY, SPEC_ANY, 0, SPEC_ANY, 0);
      expect_int("row of class 1, bank 9", rows[5], 9 * SETS + int'(model.rule_set(1, key, 9)));
      key = rule_key(0, 1, '0, 0, '0, 0, 17, SPEC_ANY, 0, SPEC_EXACT, 53);
      expect_int("row of class 2, bank 13", rows[9], 13 * SETS + int'(model.rule_set(2, key, 13)));
      model.search_rows(packet(1, 1, '0, '0, 17, 5, 53, 0), rows);
      expect_int("IPv6 search rows", rows.size(), 2);
    end
`else
    // Reduced size: 8-bit addresses, IPv6 halves of 4 bits, 2-bit table ids
    void'(model.insert(acl_rule(dst_key(0, 3, '0, 0), 1, 1)));
    void'(model.insert(acl_rule(dst_key(0, 3, 8'h80, 1), 2, 2)));
    void'(model.insert(acl_rule(dst_key(0, 3, 8'hA5, 8), 3, 3)));
    void'(model.insert(acl_rule(dst_key(1, 3, 8'hA0, 4), 4, 4)));
    expect_search("reduced /0", packet(0, 3, 8'h12, '0, 6, 1, 2, 1), '{hit(1, 1)});
    expect_search("reduced /1", packet(0, 3, 8'hC0, '0, 6, 1, 2, 1), '{hit(2, 2)});
    expect_search("reduced /8", packet(0, 3, 8'hA5, '0, 6, 1, 2, 1), '{hit(3, 3)});
    expect_search("reduced /8 neighbour", packet(0, 3, 8'hA4, '0, 6, 1, 2, 1), '{hit(2, 2)});
    expect_search("reduced v6 /4", packet(1, 3, 8'hAF, '0, 6, 1, 2, 1), '{hit(4, 4)});
    expect_search("reduced other table", packet(0, 2, 8'hA5, '0, 6, 1, 2, 1), '{ACL_MISS});
    expect_int("reduced v6 /4 and /4 stored",
               acl_storable(rule_key(1, 0, 8'hA0, 4, 8'h50, 4, ANY, SPEC_ANY, 0, SPEC_ANY, 0)), 1);
    expect_int("reduced v6 /5 and /1 not stored",
               acl_storable(rule_key(1, 0, 8'hA0, 5, 8'h80, 1, ANY, SPEC_ANY, 0, SPEC_ANY, 0)), 0);
    expect_int("reduced v6 /8 and any stored", acl_storable(dst_key(1, 0, 8'hA5, 8)), 1);
    model.set_class(0, FAMILY_V6, 0, 8, 0, 8, 0, 0, 0, '{1});
    checks++;
    if (model.material(0, rule_key(1, 2, 8'hA5, 8, 8'h3C, 4, 17, SPEC_EXACT, 7, SPEC_EXACT, 9)) !=
        {2'd2, 8'h00, 8'h00, 8'd0, 16'd0, 16'd0})
      fail("reduced material with nothing but the table fixed");
    model.set_class(0, FAMILY_V6, 3, 8, 2, 8, 1, 1, 1, '{1});
    checks++;
    if (model.material(0, rule_key(1, 2, 8'hA5, 8, 8'h3C, 4, 17, SPEC_EXACT, 7, SPEC_EXACT, 9)) !=
        {2'd2, 8'hA0, 8'h00, 8'd17, 16'd9, 16'd7})
      fail("reduced material cut at 3 and 2");
    begin
      acl_stored_t stored;
      acl_rule_t rule;
      rule = acl_rule(rule_key(0, 1, 8'hC0, 2, 8'h30, 4, 6, SPEC_EXACT, 7, SPEC_RANGE, 1), 9, 5);
      checks++;
      if (acl_payload(rule) != {8'h01, 8'd2, 8'd4, 8'd6, 2'd1, 2'd2, 2'd1, 16'd1, 16'd7, 16'd9, 4'd5,
                                8'hC0, 8'h30, 14'd0})
        fail($sformatf("reduced IPv4 payload %h", acl_payload(rule)));
      rule = acl_rule(rule_key(1, 1, 8'hC0, 4, 8'h30, 4, ANY, SPEC_ANY, 0, SPEC_ANY, 0), 9, 5);
      checks++;
      if (acl_payload(rule) != {8'h01, 8'd4, 8'd4, 8'd0, 2'd0, 2'd0, 2'd0, 16'd0, 16'd0, 16'd9, 4'd5,
                                4'hC, 4'h3, 22'd0})
        fail($sformatf("reduced type 2 payload %h", acl_payload(rule)));
      stored = acl_stored(rule);
      expect_int("reduced stored rule", acl_stored_match(stored, packet(1, 1, 8'hCF, 8'h3F, 6, 1,
                                                                          2, 0),
                                                         model.checkers[POOL_SPORT],
                                                         model.checkers[POOL_DPORT]), 1);
      stored.table_field = 8'h05;
      expect_int("table field upper bits", acl_stored_match(stored, packet(1, 1, 8'hCF, 8'h3F, 6,
                                                                             1, 2, 0),
                                                            model.checkers[POOL_SPORT],
                                                            model.checkers[POOL_DPORT]), 0);
    end
`endif

    check_given_pools();
    check_small_parts();
    check_stored_encoding();
    check_written_sets();
    check_rules_as_they_stand();
    check_faulty_ways();

    // Set function against the independent vectors
    vectors = "dv/tests/cases/acl_hash_vectors.txt";
    void'($value$plusargs("vectors=%s", vectors));
    check_vectors(vectors);

    $display("ACL model checks %0d, failures %0d", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #1_000_000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end
endmodule
