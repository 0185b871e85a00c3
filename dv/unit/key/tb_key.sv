// wtn_key and wtn_skew against a model of the class and skew rules

module tb_key #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32,
    parameter SLOTS        = 20000,
    parameter ROUTES       = 3000,
    parameter HASH_INPUTS  = 200
);

  `include "wtn_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #50 clk = ~clk;

  // DUT
  logic                               s1_valid;
  logic                               s1_search;
  logic [               MOP_BITS-1:0] s1_op;
  logic                               s1_family;
  logic [               VRF_BITS-1:0] s1_vrf;
  logic [              ADDR_BITS-1:0] s1_addr;
  logic [              NUM_BANKS-1:0] s1_mask;
  logic [     NUM_BANKS*SET_BITS-1:0] s1_sets;
  logic                               s1_enabled;
  logic [    NUM_CLASSES*CC_BITS-1:0] class_cfg;
  logic [      NUM_BANKS*BO_BITS-1:0] bank_owner;
  logic [              NUM_BANKS-1:0] s3_en;
  logic [              NUM_BANKS-1:0] s3_we;
  logic [     NUM_BANKS*SET_BITS-1:0] s3_set;
  logic [FAMILY_CLASSES*TAG_BITS-1:0] s3_class_tag;

  wtn_key #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) u_key (
      .clk         (clk),
      .rst_n       (rst_n),
      .s1_valid    (s1_valid),
      .s1_search   (s1_search),
      .s1_op       (s1_op),
      .s1_family   (s1_family),
      .s1_vrf      (s1_vrf),
      .s1_addr     (s1_addr),
      .s1_mask     (s1_mask),
      .s1_sets     (s1_sets),
      .s1_enabled  (s1_enabled),
      .class_cfg   (class_cfg),
      .bank_owner  (bank_owner),
      .s3_en       (s3_en),
      .s3_we       (s3_we),
      .s3_set      (s3_set),
      .s3_class_tag(s3_class_tag)
  );

  // One skew matrix per bank, all fed the same fold
  logic [SET_BITS-1:0] skew_fold;
  logic [SET_BITS-1:0] skew_hash [NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_skew
    wtn_skew #(
        .NUM_BANKS   (NUM_BANKS),
        .SET_BITS    (SET_BITS),
        .WAYS        (WAYS),
        .V4_BITS     (V4_BITS),
        .V6_BITS     (V6_BITS),
        .VRF_BITS    (VRF_BITS),
        .NH_BITS     (NH_BITS),
        .OVF_DEPTH   (OVF_DEPTH),
        .REPAIR_DEPTH(REPAIR_DEPTH),
        .ACL_ID_BITS(ACL_ID_BITS),
        .RANGE_CHECKERS(RANGE_CHECKERS),
        .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
        .BANK        (bank)
    ) u_skew (
        .fold(skew_fold),
        .hash(skew_hash[bank])
    );
  end

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // Class configuration, kept unpacked for the model
  typedef struct {
    bit valid;
    int min_len;
    int max_len;
    int index_end;
  } class_t;

  class_t classes[NUM_CLASSES];
  bit     owned  [  NUM_BANKS];
  int     owner  [  NUM_BANKS];

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // A class of either entry width, legal under the enable check
  task automatic random_class(int number);
    int family = number / FAMILY_CLASSES;
    int width;
    bit wide = family == 1 && WAYS >= 4 && $urandom_range(1) == 1;
    width = (family == 0) ? V4_BITS : (wide ? V6_BITS : V6_HALF);
    classes[number].valid = $urandom_range(4) != 0;
    classes[number].index_end = random_range(SET_BITS, width);
    classes[number].min_len = wide ? random_range(V6_HALF + 1, width) : random_range(1, width);
    classes[number].max_len = random_range(classes[number].min_len, width);
  endtask

  task automatic random_layout();
    for (int number = 0; number < NUM_CLASSES; number++) random_class(number);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = $urandom_range(6) != 0;
      owner[bank] = $urandom_range(NUM_CLASSES - 1);
    end
    for (int number = 0; number < NUM_CLASSES; number++) begin
      class_cfg[number*CC_BITS+:CC_BITS] = '0;
      class_cfg[number*CC_BITS+CC_VALID_BIT] = classes[number].valid;
      class_cfg[number*CC_BITS+CC_MIN_LSB+:8] = 8'(classes[number].min_len);
      class_cfg[number*CC_BITS+CC_MAX_LSB+:8] = 8'(classes[number].max_len);
      class_cfg[number*CC_BITS+CC_P_LSB+:8] = 8'(classes[number].index_end);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_owner[bank*BO_BITS+:BO_BITS] = {owned[bank], 1'b0, 3'(owner[bank])};
    end
  endtask

  // Model. Prefix bit 0 is the address MSB, and an IPv4 address has no bits
  // past V4_BITS.
  function automatic bit prefix_bit(logic [ADDR_BITS-1:0] address, bit family, int position);
    if (family == 0 && position >= V4_BITS) return 1'b0;
    return address[ADDR_BITS-1-position];
  endfunction

  function automatic int model_index(logic [ADDR_BITS-1:0] address, bit family, int index_end);
    int index = 0;
    for (int position = index_end - SET_BITS; position < index_end; position++)
    index = (index << 1) | prefix_bit(address, family, position);
    return index;
  endfunction

  // Compacted tag: every prefix bit outside the index field, left aligned
  function automatic logic [TAG_BITS-1:0] model_tag(logic [ADDR_BITS-1:0] address, bit family,
                                                    int index_end);
    logic [TAG_BITS-1:0] tag = '0;
    int next = TAG_BITS - 1;
    for (int position = 0; position < ADDR_BITS; position++) begin
      if (position < index_end - SET_BITS || position >= index_end) begin
        tag[next] = prefix_bit(address, family, position);
        next--;
      end
    end
    return tag;
  endfunction

  function automatic logic [TAG_BITS-1:0] keep_first(logic [TAG_BITS-1:0] tag, int count);
    for (int position = count; position < TAG_BITS; position++) tag[TAG_BITS-1-position] = 1'b0;
    return tag;
  endfunction

  function automatic int fixed_count(class_t class_entry);
    int base_len = (class_entry.min_len > class_entry.index_end) ? class_entry.min_len :
        class_entry.index_end;
    return base_len - SET_BITS;
  endfunction

  function automatic logic [1:0] model_kind(bit family, class_t class_entry);
    if (family == 0) return KIND_V4;
    return (class_entry.max_len <= V6_HALF) ? KIND_V6S : KIND_V6L;
  endfunction

  function automatic int tag_width(logic [1:0] kind);
    return (kind == KIND_V4) ? V4_TAG_BITS : (kind == KIND_V6S) ? V6S_TAG_BITS : V6L_TAG_BITS;
  endfunction

  // F: {VRF, fixed tag at the entry's tag width} folded in SET_BITS chunks
  // from the LSB
  function automatic int model_fold(logic [1:0] kind, logic [VRF_BITS-1:0] vrf,
                                    logic [TAG_BITS-1:0] fixed_tag);
    int width = tag_width(kind);
    bit key[$];
    int fold = 0;
    for (int position = width - 1; position >= 0; position--)
    key.push_back(fixed_tag[TAG_BITS-1-position]);
    for (int bit_index = 0; bit_index < VRF_BITS; bit_index++) key.push_back(vrf[bit_index]);
    for (int bit_index = 0; bit_index < key.size(); bit_index++)
    if (key[bit_index]) fold ^= 1 << (bit_index % SET_BITS);
    return fold;
  endfunction

  function automatic longint unsigned model_mix(longint unsigned value);
    value = value ^ (value >> 16);
    value = (value * 64'h85EB_CA6B) % (64'd1 << 32);
    value = value ^ (value >> 13);
    value = (value * 64'hC2B2_AE35) % (64'd1 << 32);
    return value ^ (value >> 16);
  endfunction

  // Entry (row, column) of M_b
  function automatic bit model_tap(int bank, int row, int column);
    return model_mix(longint'(bank) * 65536 + row * 256 + column) % 2 == 1;
  endfunction

  // H_b = M_b F over GF(2)
  function automatic int model_matrix(int bank, int fold);
    int hash = 0;
    for (int row = 0; row < SET_BITS; row++) begin
      bit parity = 1'b0;
      for (int column = 0; column < SET_BITS; column++)
      if (model_tap(bank, row, column) && fold[column]) parity = !parity;
      if (parity) hash |= 1 << row;
    end
    return hash;
  endfunction

  function automatic int model_hash(int bank, logic [1:0] kind, logic [VRF_BITS-1:0] vrf,
                                    logic [TAG_BITS-1:0] fixed_tag);
    return model_matrix(bank, model_fold(kind, vrf, fixed_tag));
  endfunction

  // Expected outputs of one slot
  typedef struct {
    bit [NUM_BANKS-1:0] en;
    bit [NUM_BANKS-1:0] we;
    int set[NUM_BANKS];
    bit [FAMILY_CLASSES-1:0] tag_valid;
    logic [TAG_BITS-1:0] tag[FAMILY_CLASSES];
  } expect_t;

  function automatic expect_t model_slot();
    expect_t result;
    bit key_slot = s1_valid && ((s1_search && s1_enabled) || (!s1_search && s1_op == MOP_READ_KEY));
    bit op_slot = s1_valid && !s1_search;
    bit move_slot = op_slot && s1_op == MOP_READ_MOVE;
    int victim = 0;
    int move_index = 0;
    result.en = '0;
    result.we = '0;
    result.tag_valid = '0;
    for (int lane = 0; lane < FAMILY_CLASSES; lane++) begin
      class_t class_entry = classes[s1_family*FAMILY_CLASSES+lane];
      result.tag[lane] = move_slot ? s1_addr[ADDR_BITS-1-:TAG_BITS] :
          model_tag(s1_addr, s1_family, class_entry.index_end);
      result.tag_valid[lane] = (key_slot || move_slot) && class_entry.valid;
    end

    // A move read names one bank; its index comes back through that bank's hash
    for (int bank = 0; bank < NUM_BANKS; bank++) if (s1_mask[bank]) victim = bank;
    if (move_slot) begin
      class_t class_entry = classes[owner[victim]];
      logic [TAG_BITS-1:0] fixed_tag = keep_first(
          s1_addr[ADDR_BITS-1-:TAG_BITS], fixed_count(class_entry)
      );
      move_index = int'(s1_sets[victim*SET_BITS+:SET_BITS]) ^
          model_hash(victim, model_kind(s1_family, class_entry), s1_vrf, fixed_tag);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      result.set[bank] = 0;
      if (op_slot && (s1_op == MOP_READ_SETS || s1_op == MOP_WRITE_ROW) && s1_mask[bank]) begin
        result.en[bank]  = 1'b1;
        result.we[bank]  = s1_op == MOP_WRITE_ROW;
        result.set[bank] = s1_sets[bank*SET_BITS+:SET_BITS];
      end else if (op_slot && s1_op == MOP_INIT_ROW) begin
        result.en[bank]  = 1'b1;
        result.we[bank]  = 1'b1;
        result.set[bank] = s1_sets[0+:SET_BITS];
      end else if (key_slot && owned[bank] && owner[bank] / FAMILY_CLASSES == s1_family &&
                   classes[owner[bank]].valid) begin
        class_t class_entry = classes[owner[bank]];
        logic [1:0] kind = model_kind(s1_family, class_entry);
        logic [TAG_BITS-1:0] fixed_tag = keep_first(
            model_tag(s1_addr, s1_family, class_entry.index_end), fixed_count(class_entry)
        );
        result.en[bank] = 1'b1;
        result.set[bank] = model_index(s1_addr, s1_family, class_entry.index_end) ^
            model_hash(bank, kind, s1_vrf, fixed_tag);
      end else if (move_slot && owned[bank] && owner[bank] / FAMILY_CLASSES == s1_family &&
                   classes[owner[bank]].valid && owner[bank] == owner[victim]) begin
        class_t class_entry = classes[owner[bank]];
        logic [TAG_BITS-1:0] fixed_tag = keep_first(
            s1_addr[ADDR_BITS-1-:TAG_BITS], fixed_count(class_entry)
        );
        result.en[bank] = 1'b1;
        result.set[bank] = move_index ^
            model_hash(bank, model_kind(s1_family, class_entry), s1_vrf, fixed_tag);
      end
    end
    return result;
  endfunction

  task automatic compare_slot(expect_t expected, string context_name);
    checks++;
    if (s3_en !== expected.en)
      fail($sformatf("%s: en %h, expected %h", context_name, s3_en, expected.en));
    if (s3_we !== expected.we)
      fail($sformatf("%s: we %h, expected %h", context_name, s3_we, expected.we));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (expected.en[bank] && s3_set[bank*SET_BITS+:SET_BITS] !== SET_BITS'(expected.set[bank]))
        fail($sformatf(
             "%s: bank %0d set %h, expected %h",
             context_name,
             bank,
             s3_set[bank*SET_BITS+:SET_BITS],
             expected.set[bank]
             ));
    end
    for (int lane = 0; lane < FAMILY_CLASSES; lane++) begin
      if (expected.tag_valid[lane] && s3_class_tag[lane*TAG_BITS+:TAG_BITS] !== expected.tag[lane])
        fail($sformatf(
             "%s: lane %0d tag %h, expected %h",
             context_name,
             lane,
             s3_class_tag[lane*TAG_BITS+:TAG_BITS],
             expected.tag[lane]
             ));
    end
  endtask

  function automatic logic [ADDR_BITS-1:0] random_address();
    logic [ADDR_BITS+31:0] value;
    for (int chunk = 0; chunk < ADDR_BITS; chunk += 32) value[chunk+:32] = $urandom;
    return value[ADDR_BITS-1:0];
  endfunction

  task automatic random_slot();
    int choice = $urandom_range(19);
    s1_valid   = $urandom_range(9) != 0;
    s1_search  = choice < 10;
    s1_family  = $urandom_range(1);
    s1_vrf     = VRF_BITS'($urandom);
    s1_addr    = random_address();
    s1_enabled = $urandom_range(9) != 0;
    s1_mask    = NUM_BANKS'($urandom);
    for (int bank = 0; bank < NUM_BANKS; bank++)
      s1_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'($urandom);
    case (choice)
      10, 11, 12: s1_op = MOP_READ_KEY;
      13, 14: s1_op = MOP_READ_SETS;
      15, 16: s1_op = MOP_WRITE_ROW;
      17: s1_op = MOP_INIT_ROW;
      18: s1_op = MOP_READ_MOVE;
      default: s1_op = MOP_BITS'($urandom_range(MOP_READ_SETS + 3, 15));
    endcase

    // A move read names exactly one bank
    if (!s1_search && s1_op == MOP_READ_MOVE) begin
      s1_mask = '0;
      s1_mask[$urandom_range(NUM_BANKS-1)] = 1'b1;
    end
    if (s1_search) s1_op = MOP_BITS'($urandom);
  endtask

  // Phase 1: random slots every cycle, checked two cycles later
  task automatic run_pipeline();
    expect_t pending[$];
    for (int slot = 0; slot < SLOTS + 2; slot++) begin
      @(negedge clk);
      if (pending.size() == 2) compare_slot(pending.pop_front(), $sformatf("slot %0d", slot - 2));
      if (slot % 97 == 0) random_layout();
      random_slot();
      pending.push_back(model_slot());
    end
  endtask

  // Phase 2: a route stored in its class gives back its index through the
  // inverse skew in every bank of the class
  int inverse_checks = 0;

  task automatic run_inverse();
    for (int route = 0; route < ROUTES; route++) begin
      int number;
      class_t class_entry;
      int length;
      int stored_len;
      logic [ADDR_BITS-1:0] prefix_mask;
      logic [TAG_BITS-1:0] stored_tag;
      logic [1:0] kind;
      int index;

      @(negedge clk);
      if (route % 31 == 0) random_layout();
      number = owner[$urandom_range(NUM_BANKS-1)];
      class_entry = classes[number];
      if (!class_entry.valid) continue;
      random_slot();
      s1_valid = 1'b1;
      s1_search = 1'b1;
      s1_enabled = 1'b1;
      s1_family = number / FAMILY_CLASSES;
      length = random_range(class_entry.min_len, class_entry.max_len);
      stored_len = (length > class_entry.index_end) ? length : class_entry.index_end;
      prefix_mask = ~({ADDR_BITS{1'b1}} >> stored_len);
      stored_tag = model_tag(s1_addr & prefix_mask, s1_family, class_entry.index_end);
      kind = model_kind(s1_family, class_entry);
      index = model_index(s1_addr, s1_family, class_entry.index_end);

      @(negedge clk);
      s1_valid = 1'b0;
      @(negedge clk);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!owned[bank] || owner[bank] != number) continue;
        if (!s3_en[bank]) begin
          fail($sformatf("route %0d: bank %0d of its class not read", route, bank));
          continue;
        end
        skew_fold =
            SET_BITS'(model_fold(kind, s1_vrf, keep_first(stored_tag, fixed_count(class_entry))));
        #1;
        inverse_checks++;
        if ((s3_set[bank*SET_BITS+:SET_BITS] ^ skew_hash[bank]) !== SET_BITS'(index))
          fail($sformatf(
               "route %0d: bank %0d recovers index %h, expected %h",
               route,
               bank,
               s3_set[bank*SET_BITS+:SET_BITS] ^ skew_hash[bank],
               index
               ));
      end
    end
  endtask

  // Phase 2b: a move read of a stored route, named by any bank of its class,
  // reads the same sets as the route's own key read
  int move_checks = 0;

  task automatic run_move();
    for (int route = 0; route < ROUTES; route++) begin
      int number;
      class_t class_entry;
      int length;
      int stored_len;
      int victim;
      logic [ADDR_BITS-1:0] prefix_mask;
      logic [ADDR_BITS-1:0] address;
      logic [TAG_BITS-1:0] stored_tag;
      logic [NUM_BANKS*SET_BITS-1:0] key_sets;
      bit [NUM_BANKS-1:0] key_en;

      @(negedge clk);
      if (route % 31 == 0) random_layout();
      victim = $urandom_range(NUM_BANKS - 1);
      number = owner[victim];
      class_entry = classes[number];
      if (!owned[victim] || !class_entry.valid) continue;
      random_slot();
      s1_valid = 1'b1;
      s1_search = 1'b0;
      s1_op = MOP_READ_KEY;
      s1_family = number / FAMILY_CLASSES;
      length = random_range(class_entry.min_len, class_entry.max_len);
      stored_len = (length > class_entry.index_end) ? length : class_entry.index_end;
      prefix_mask = ~({ADDR_BITS{1'b1}} >> stored_len);
      address = s1_addr & prefix_mask;
      s1_addr = address;
      stored_tag = model_tag(address, s1_family, class_entry.index_end);

      @(negedge clk);
      s1_valid = 1'b0;
      @(negedge clk);
      key_sets = s3_set;
      key_en = s3_en;

      // Move read of the same route from the set it has in the victim bank
      s1_valid = 1'b1;
      s1_op = MOP_READ_MOVE;
      s1_mask = '0;
      s1_mask[victim] = 1'b1;
      s1_addr = '0;
      s1_addr[ADDR_BITS-1-:TAG_BITS] = stored_tag;
      for (int bank = 0; bank < NUM_BANKS; bank++)
      s1_sets[bank*SET_BITS+:SET_BITS] = key_sets[victim*SET_BITS+:SET_BITS];
      @(negedge clk);
      s1_valid = 1'b0;
      @(negedge clk);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!owned[bank] || owner[bank] != number) continue;
        move_checks++;
        if (!s3_en[bank] || !key_en[bank])
          fail($sformatf(
               "move %0d: bank %0d of the class not read (key %b, move %b)",
               route,
               bank,
               key_en[bank],
               s3_en[bank]
               ));
        else if (s3_set[bank*SET_BITS+:SET_BITS] !== key_sets[bank*SET_BITS+:SET_BITS])
          fail($sformatf(
               "move %0d: bank %0d set %h, key read gave %h",
               route,
               bank,
               s3_set[bank*SET_BITS+:SET_BITS],
               key_sets[bank*SET_BITS+:SET_BITS]
               ));
      end
      for (int bank = 0; bank < NUM_BANKS; bank++)
      if (s3_en[bank] && !(owned[bank] && owner[bank] == number))
        fail($sformatf("move %0d: bank %0d outside the class read", route, bank));
    end
  endtask

  // Phase 3: every bank's wtn_skew against the model, on each single fold bit
  // and on random folds, and every pair of banks differs
  task automatic run_hash();
    bit differ[NUM_BANKS][NUM_BANKS];
    for (int first = 0; first < NUM_BANKS; first++)
      for (int second = 0; second < NUM_BANKS; second++) differ[first][second] = 1'b0;
    for (int input_number = 0; input_number < SET_BITS + HASH_INPUTS; input_number++) begin
      skew_fold = (input_number < SET_BITS) ? SET_BITS'(1) << input_number : SET_BITS'($urandom);
      #1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        checks++;
        if (skew_hash[bank] !== SET_BITS'(model_matrix(bank, int'(skew_fold))))
          fail($sformatf(
               "skew bank %0d fold %h: %h, expected %h",
               bank,
               skew_fold,
               skew_hash[bank],
               model_matrix(
                   bank, int'(skew_fold)
               )
               ));
      end
      for (int first = 0; first < NUM_BANKS; first++)
      for (int second = 0; second < NUM_BANKS; second++)
      if (skew_hash[first] != skew_hash[second]) differ[first][second] = 1'b1;
    end
    for (int first = 0; first < NUM_BANKS; first++)
      for (int second = first + 1; second < NUM_BANKS; second++)
        if (!differ[first][second])
          fail($sformatf("banks %0d and %0d share a hash function", first, second));

    // Worked example of the specification: F = 0x50A
    if (SET_BITS == 12 && NUM_BANKS >= 2) begin
      skew_fold = SET_BITS'('h50A);
      #1;
      checks++;
      if (skew_hash[0] !== SET_BITS'('h0DD) || skew_hash[1] !== SET_BITS'('hF9B))
        fail($sformatf(
             "F 50A: banks 0 and 1 hash %h and %h, expected 0dd and f9b", skew_hash[0], skew_hash[1]
             ));
    end
  endtask

  initial begin
    s1_valid = 1'b0;
    s1_search = 1'b0;
    s1_op = MOP_NOP;
    s1_family = 1'b0;
    s1_vrf = '0;
    s1_addr = '0;
    s1_mask = '0;
    s1_sets = '0;
    s1_enabled = 1'b0;
    skew_fold = '0;
    random_layout();
    repeat (3) @(negedge clk);
    if (s3_en !== '0 || s3_we !== '0) fail("enables not cleared by reset");
    rst_n = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (s3_en !== '0 || s3_we !== '0) fail("bank enabled after reset with no slot issued");
    end

    run_pipeline();
    run_inverse();
    run_move();
    run_hash();

    $display("key: %0d slot and hash checks, %0d inverse checks, %0d errors", checks,
             inverse_checks, errors);
    if (inverse_checks < ROUTES / 4) fail("too few inverse checks");
    if (move_checks < ROUTES / 4) fail("too few move-read checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (SLOTS + 9 * ROUTES + 1000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
