// wtn_key and wtn_skew against a model of the class, skew and ACL set rules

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
    parameter HASH_INPUTS  = 200,
    parameter MASK_DRAWS   = 4,
    parameter RANGE_DRAWS  = 400
);

  `include "wtn_defs.vh"

  import wtn_tb_pkg::addr_t;
  import wtn_tb_pkg::prefix_mask;
  import wtn_acl_pkg::material_t;

  localparam POOL_BITS = RANGE_CHECKERS * 32;
  localparam int ACL_CLASS_BASE = NUM_CLASSES;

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
  logic [           ACL_KEY_BITS-1:0] s1_acl_key;
  logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  logic [            2*POOL_BITS-1:0] range_cfg;
  logic [              NUM_BANKS-1:0] s3_en;
  logic [              NUM_BANKS-1:0] s3_we;
  logic [     NUM_BANKS*SET_BITS-1:0] s3_set;
  logic [FAMILY_CLASSES*TAG_BITS-1:0] s3_class_tag;
  logic [         RANGE_CHECKERS-1:0] s3_sport_hit;
  logic [         RANGE_CHECKERS-1:0] s3_dport_hit;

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
      .s1_acl_key  (s1_acl_key),
      .class_cfg   (class_cfg),
      .bank_owner  (bank_owner),
      .acl_class_cfg(acl_class_cfg),
      .range_cfg   (range_cfg),
      .s3_en       (s3_en),
      .s3_we       (s3_we),
      .s3_set      (s3_set),
      .s3_class_tag(s3_class_tag),
      .s3_sport_hit(s3_sport_hit),
      .s3_dport_hit(s3_dport_hit)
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
  int sanity_checks = 0;

  localparam logic [MOP_BITS-1:0] GIVEN_OPS[3] = '{MOP_READ_SETS, MOP_WRITE_ROW, MOP_INIT_ROW};
  localparam logic [MOP_BITS-1:0] QUIET_OPS[12] = '{
      MOP_OVF_WRITE,
      MOP_OVF_UPDATE,
      MOP_OVF_READ,
      MOP_OVF_CLEAR,
      MOP_DEF_WRITE,
      MOP_FLUSH,
      MOP_NOP,
      MOP_ACL_OVF_WRITE,
      MOP_ACL_OVF_READ,
      MOP_ACL_OVF_UPDATE,
      MOP_ACL_OVF_FLUSH,
      MOP_ACL_FLUSH
  };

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

  // ACL class registers as the specification names them
  typedef struct {
    bit enabled;
    bit family;
    int dst_min;
    int dst_max;
    int src_min;
    int src_max;
    bit exact_proto;
    bit exact_dport;
    bit exact_sport;
  } acl_t;

  // An owner is a class number of BANK_OWNER: route classes 0 to 7, ACL
  // classes 8 to 11, and 12 to 15, which names neither
  class_t classes[NUM_CLASSES];
  acl_t   acl_classes[NUM_ACL_CLASSES];
  bit     owned  [  NUM_BANKS];
  int     owner  [  NUM_BANKS];

  wtn_acl_pkg::wtn_acl_model acl_model;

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

  // Minimums of every kind, past the family's width too
  function automatic int random_min();
    int specials[$] = '{0, 1, V4_BITS - 1, V4_BITS, V4_BITS + 1, V6_HALF, V6_BITS - 1, V6_BITS,
                        V6_BITS + 1, 255};
    case ($urandom_range(3))
      0: return int'($urandom_range(255));
      1: return specials[$urandom_range(specials.size()-1)];
      default: return int'($urandom_range(V6_BITS));
    endcase
  endfunction

  task automatic random_acl_class(int number);
    acl_classes[number].enabled = $urandom_range(4) != 0;
    acl_classes[number].family = 1'($urandom);
    acl_classes[number].dst_min = random_min();
    acl_classes[number].dst_max = int'($urandom_range(255));
    acl_classes[number].src_min = random_min();
    acl_classes[number].src_max = int'($urandom_range(255));
    acl_classes[number].exact_proto = 1'($urandom);
    acl_classes[number].exact_dport = 1'($urandom);
    acl_classes[number].exact_sport = 1'($urandom);
  endtask

  function automatic int random_owner();
    case ($urandom_range(9))
      0, 1, 2, 3, 4: return int'($urandom_range(NUM_CLASSES - 1));
      5, 6, 7, 8: return ACL_CLASS_BASE + int'($urandom_range(NUM_ACL_CLASSES - 1));
      default: return int'($urandom_range(15, 12));
    endcase
  endfunction

  function automatic logic [31:0] random_checker();
    logic [15:0] low = 16'($urandom);
    case ($urandom_range(3))
      0: return {16'($urandom), 16'($urandom)};
      1: return {16'(random_range(int'(low), 65535)), low};
      2: return {low, low};
      default: return {16'(random_range(int'(low), int'(low) > 65519 ? 65535 : int'(low) + 16)), low};
    endcase
  endfunction

  // Checker values wait here until the next slot boundary
  logic [2*POOL_BITS-1:0] next_range_cfg;

  task automatic random_ranges();
    for (int n = 0; n < 2 * RANGE_CHECKERS; n++) next_range_cfg[n*32+:32] = random_checker();
  endtask

  // Drives the registers from the tables above
  task automatic apply_layout();
    for (int number = 0; number < NUM_CLASSES; number++) begin
      class_cfg[number*CC_BITS+:CC_BITS] = '0;
      class_cfg[number*CC_BITS+CC_VALID_BIT] = classes[number].valid;
      class_cfg[number*CC_BITS+CC_MIN_LSB+:8] = 8'(classes[number].min_len);
      class_cfg[number*CC_BITS+CC_MAX_LSB+:8] = 8'(classes[number].max_len);
      class_cfg[number*CC_BITS+CC_P_LSB+:8] = 8'(classes[number].index_end);
    end
    for (int number = 0; number < NUM_ACL_CLASSES; number++) begin
      acl_t entry = acl_classes[number];
      logic [ACC_BITS-1:0] word = '0;
      word[ACC_DMIN_LSB+:8] = 8'(entry.dst_min);
      word[ACC_DMAX_LSB+:8] = 8'(entry.dst_max);
      word[ACC_SMIN_LSB+:8] = 8'(entry.src_min);
      word[ACC_SMAX_LSB+:8] = 8'(entry.src_max);
      word[ACC_SPORT_BIT] = entry.exact_sport;
      word[ACC_DPORT_BIT] = entry.exact_dport;
      word[ACC_PROTO_BIT] = entry.exact_proto;
      word[ACC_FAMILY_BIT] = entry.family;
      word[ACC_ENABLED_BIT] = entry.enabled;
      acl_class_cfg[number*ACC_BITS+:ACC_BITS] = word;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_owner[bank*BO_BITS+:BO_BITS] = {owned[bank], 4'(owner[bank])};
    end
    range_cfg = next_range_cfg;
  endtask

  task automatic random_tables();
    for (int number = 0; number < NUM_CLASSES; number++) random_class(number);
    for (int number = 0; number < NUM_ACL_CLASSES; number++) random_acl_class(number);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = $urandom_range(6) != 0;
      owner[bank] = random_owner();
    end
    random_ranges();
  endtask

  task automatic random_layout();
    random_tables();
    apply_layout();
  endtask

  // Banks that the route rules and the ACL rules see
  function automatic bit route_bank(int bank);
    return owned[bank] && owner[bank] < NUM_CLASSES;
  endfunction

  function automatic bit acl_owner(int bank);
    return owner[bank] >= ACL_CLASS_BASE && owner[bank] < ACL_CLASS_BASE + NUM_ACL_CLASSES;
  endfunction

  function automatic bit acl_bank(int bank);
    return owned[bank] && acl_owner(bank) && acl_classes[owner[bank]-ACL_CLASS_BASE].enabled;
  endfunction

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

  // ACL set of the slot in a bank owned by ACL class number, from the
  // material word of the specification. An IPv4 slot's address bits past
  // V4_BITS are ignored.
  function automatic int model_acl_set(int bank, int number);
    acl_t entry = acl_classes[number];
    addr_t dst = s1_addr;
    addr_t src = s1_acl_key[ACLK_SRC_LSB+:V6_BITS];
    material_t material;
    if (s1_family == FAMILY_V4) begin
      dst &= prefix_mask(V4_BITS);
      src &= prefix_mask(V4_BITS);
    end
    material = wtn_acl_pkg::acl_material(
        int'(s1_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS]),
        dst,
        entry.dst_min,
        src,
        entry.src_min,
        entry.exact_proto,
        int'(s1_acl_key[ACLK_PROTO_LSB+:8]),
        entry.exact_dport,
        int'(s1_acl_key[ACLK_DPORT_LSB+:16]),
        entry.exact_sport,
        int'(s1_acl_key[ACLK_SPORT_LSB+:16])
    );
    return int'(acl_model.rule_set_of(bank, material));
  endfunction

  // Expected outputs of one slot. Fixed sets come from the specification's
  // example or the vector file and are checked beside the model's.
  typedef struct {
    bit valid;
    bit [NUM_BANKS-1:0] en;
    bit [NUM_BANKS-1:0] we;
    bit [NUM_BANKS-1:0] set_known;
    int set[NUM_BANKS];
    bit [NUM_BANKS-1:0] acl_taken;
    bit [NUM_BANKS-1:0] fixed_known;
    int fixed_set[NUM_BANKS];
    bit [FAMILY_CLASSES-1:0] tag_valid;
    logic [TAG_BITS-1:0] tag[FAMILY_CLASSES];
    bit [RANGE_CHECKERS-1:0] sport_hit;
    bit [RANGE_CHECKERS-1:0] dport_hit;
  } expect_t;

  function automatic expect_t model_slot();
    expect_t result;
    bit key_slot = s1_valid && ((s1_search && s1_enabled) || (!s1_search && s1_op == MOP_READ_KEY));
    bit op_slot = s1_valid && !s1_search;
    bit move_slot = op_slot && s1_op == MOP_READ_MOVE;
    bit acl_search = s1_valid && s1_search && s1_enabled;
    bit acl_key_slot = op_slot && s1_op == MOP_ACL_KEY;
    int victim = 0;
    int move_index = 0;
    result.valid = s1_valid;
    result.en = '0;
    result.we = '0;
    result.set_known = '0;
    result.acl_taken = '0;
    result.fixed_known = '0;
    result.tag_valid = '0;
    for (int lane = 0; lane < FAMILY_CLASSES; lane++) begin
      class_t class_entry = classes[s1_family*FAMILY_CLASSES+lane];
      result.tag[lane] = move_slot ? s1_addr[ADDR_BITS-1-:TAG_BITS] :
          model_tag(s1_addr, s1_family, class_entry.index_end);
      result.tag_valid[lane] = (key_slot || move_slot) && class_entry.valid;
    end
    for (int n = 0; n < RANGE_CHECKERS; n++) begin
      result.sport_hit[n] = wtn_acl_pkg::checker_hit(range_cfg[n*32+:32],
                                                      s1_acl_key[ACLK_SPORT_LSB+:16]);
      result.dport_hit[n] = wtn_acl_pkg::checker_hit(range_cfg[POOL_BITS+n*32+:32],
                                                      s1_acl_key[ACLK_DPORT_LSB+:16]);
    end

    // A move read names one bank of a route class; its index comes back
    // through that bank's hash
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
      result.fixed_set[bank] = 0;
      if (op_slot && (s1_op == MOP_READ_SETS || s1_op == MOP_WRITE_ROW) && s1_mask[bank]) begin
        result.en[bank]  = 1'b1;
        result.we[bank]  = s1_op == MOP_WRITE_ROW;
        result.set[bank] = s1_sets[bank*SET_BITS+:SET_BITS];
      end else if (op_slot && s1_op == MOP_INIT_ROW) begin
        result.en[bank]  = 1'b1;
        result.we[bank]  = 1'b1;
        result.set[bank] = s1_sets[0+:SET_BITS];
      end else if (key_slot && route_bank(bank) && owner[bank] / FAMILY_CLASSES == s1_family &&
                   classes[owner[bank]].valid) begin
        class_t class_entry = classes[owner[bank]];
        logic [1:0] kind = model_kind(s1_family, class_entry);
        logic [TAG_BITS-1:0] fixed_tag = keep_first(
            model_tag(s1_addr, s1_family, class_entry.index_end), fixed_count(class_entry)
        );
        result.en[bank] = 1'b1;
        result.set[bank] = model_index(s1_addr, s1_family, class_entry.index_end) ^
            model_hash(bank, kind, s1_vrf, fixed_tag);
      end else if (move_slot && route_bank(bank) && owner[bank] / FAMILY_CLASSES == s1_family &&
                   classes[owner[bank]].valid && owner[bank] == owner[victim]) begin
        class_t class_entry = classes[owner[bank]];
        logic [TAG_BITS-1:0] fixed_tag = keep_first(
            s1_addr[ADDR_BITS-1-:TAG_BITS], fixed_count(class_entry)
        );
        result.en[bank] = 1'b1;
        result.set[bank] = move_index ^
            model_hash(bank, model_kind(s1_family, class_entry), s1_vrf, fixed_tag);
      end else if ((acl_search && acl_bank(bank) &&
                    acl_classes[owner[bank]-ACL_CLASS_BASE].family == s1_family) ||
                   (acl_key_slot && s1_mask[bank])) begin
        // An ACL_KEY may name a bank of no ACL class, whose set the
        // specification leaves open
        result.en[bank] = 1'b1;
        result.acl_taken[bank] = 1'b1;
        if (owned[bank] && acl_owner(bank))
          result.set[bank] = model_acl_set(bank, owner[bank] - ACL_CLASS_BASE);
        else result.set[bank] = -1;
      end
      result.set_known[bank] = result.en[bank] && result.set[bank] >= 0;
    end
    return result;
  endfunction

  int acl_set_checks = 0;
  int fixed_checks = 0;
  int hit_checks = 0;

  task automatic compare_slot(expect_t expected, string context_name);
    checks++;
    if (s3_en !== expected.en)
      fail($sformatf("%s: en %h, expected %h", context_name, s3_en, expected.en));
    if (s3_we !== expected.we)
      fail($sformatf("%s: we %h, expected %h", context_name, s3_we, expected.we));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (expected.set_known[bank] && expected.acl_taken[bank]) acl_set_checks++;
      if (expected.set_known[bank] &&
          s3_set[bank*SET_BITS+:SET_BITS] !== SET_BITS'(expected.set[bank]))
        fail($sformatf(
             "%s: bank %0d set %h, expected %h",
             context_name,
             bank,
             s3_set[bank*SET_BITS+:SET_BITS],
             expected.set[bank]
             ));
      if (expected.fixed_known[bank]) begin
        fixed_checks++;
        if (!s3_en[bank] || s3_set[bank*SET_BITS+:SET_BITS] !== SET_BITS'(expected.fixed_set[bank]))
          fail($sformatf(
               "%s: bank %0d en %b set %h, specification %h",
               context_name,
               bank,
               s3_en[bank],
               s3_set[bank*SET_BITS+:SET_BITS],
               expected.fixed_set[bank]
               ));
      end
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
    if (expected.valid) begin
      hit_checks++;
      if (s3_sport_hit !== expected.sport_hit || s3_dport_hit !== expected.dport_hit)
        fail($sformatf(
             "%s: checker hits source %b destination %b, expected %b and %b",
             context_name,
             s3_sport_hit,
             s3_dport_hit,
             expected.sport_hit,
             expected.dport_hit
             ));
    end
  endtask

  function automatic logic [ADDR_BITS-1:0] random_address();
    logic [ADDR_BITS+31:0] value;
    for (int chunk = 0; chunk < ADDR_BITS; chunk += 32) value[chunk+:32] = $urandom;
    return value[ADDR_BITS-1:0];
  endfunction

  // ACL key with every field random, ports sometimes on a checker bound
  function automatic logic [ACL_KEY_BITS-1:0] random_acl_key();
    logic [ACL_KEY_BITS+31:0] value;
    for (int chunk = 0; chunk < ACL_KEY_BITS; chunk += 32) value[chunk+:32] = $urandom;
    if ($urandom_range(1)) value[ACLK_SPORT_LSB+:16] = bound_port(0);
    if ($urandom_range(1)) value[ACLK_DPORT_LSB+:16] = bound_port(1);
    return value[ACL_KEY_BITS-1:0];
  endfunction

  function automatic logic [15:0] bound_port(int pool);
    logic [31:0] bounds = next_range_cfg[pool*POOL_BITS+$urandom_range(RANGE_CHECKERS-1)*32+:32];
    case ($urandom_range(3))
      0: return bounds[15:0];
      1: return bounds[31:16];
      2: return bounds[15:0] - 16'd1;
      default: return bounds[31:16] + 16'd1;
    endcase
  endfunction

  task automatic random_slot();
    int choice = $urandom_range(21);
    s1_valid   = $urandom_range(9) != 0;
    s1_search  = choice < 10;
    s1_family  = $urandom_range(1);
    s1_vrf     = VRF_BITS'($urandom);
    s1_addr    = random_address();
    s1_enabled = $urandom_range(9) != 0;
    s1_mask    = NUM_BANKS'($urandom);
    s1_acl_key = random_acl_key();
    for (int bank = 0; bank < NUM_BANKS; bank++)
      s1_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'($urandom);
    case (choice)
      10, 11, 12: s1_op = MOP_READ_KEY;
      13, 14: s1_op = MOP_READ_SETS;
      15, 16: s1_op = MOP_WRITE_ROW;
      17: s1_op = MOP_INIT_ROW;
      18: s1_op = MOP_READ_MOVE;
      19, 20: s1_op = MOP_ACL_KEY;
      default: s1_op = MOP_BITS'($urandom_range(MOP_READ_SETS + 3, (1 << MOP_BITS) - 1));
    endcase

    // A move read names exactly one bank, of a route class
    if (!s1_search && s1_op == MOP_READ_MOVE) begin
      int victim = $urandom_range(NUM_BANKS - 1);
      for (int step = 0; step < NUM_BANKS && owner[victim] >= NUM_CLASSES; step++)
        victim = (victim + 1) % NUM_BANKS;
      if (owner[victim] >= NUM_CLASSES) s1_op = MOP_READ_KEY;
      s1_mask = '0;
      s1_mask[victim] = 1'b1;
    end
    if (s1_search) s1_op = MOP_BITS'($urandom);
  endtask

  // One slot per call: the slot issued two calls ago is checked, and the
  // caller drives the next one and queues its expectation
  expect_t pending[$];
  string pending_name[$];

  task automatic next_slot();
    @(negedge clk);
    if (pending.size() == 2) compare_slot(pending.pop_front(), pending_name.pop_front());
  endtask

  function automatic void queue_slot(string name, expect_t expected);
    pending.push_back(expected);
    pending_name.push_back(name);
  endfunction

  task automatic idle_slot();
    next_slot();
    s1_valid = 1'b0;
    queue_slot("idle", model_slot());
  endtask

  // The owner copy in wtn_key lags the registers by a cycle, and the
  // specification changes them only while idle, so the tables go to the
  // registers with an empty slot
  task automatic new_layout();
    next_slot();
    apply_layout();
    s1_valid = 1'b0;
    queue_slot("layout", model_slot());
  endtask

  task automatic drain();
    repeat (2) idle_slot();
  endtask

  // Phase 1: random slots every cycle, checked two cycles later
  task automatic run_pipeline();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot % 97 == 0) begin
        random_tables();
        new_layout();
      end
      next_slot();
      if (slot % 13 == 0) begin
        random_ranges();
        range_cfg = next_range_cfg;
      end
      random_slot();
      queue_slot($sformatf("slot %0d", slot), model_slot());
    end
    drain();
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
      if (number >= NUM_CLASSES) continue;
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
      if (number >= NUM_CLASSES) continue;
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

  // Phase 4: the ACL side through wtn_key, in the one-slot-a-cycle pipeline
  localparam bit FULL_SIZE = ACL_MAT_BITS == 304 && SET_BITS == 12;
  localparam int EXAMPLE_LEN = V4_BITS < 24 ? V4_BITS : 24;

  task automatic clear_layout();
    for (int number = 0; number < NUM_CLASSES; number++)
      classes[number] = '{1'b0, SET_BITS, SET_BITS, SET_BITS};
    for (int number = 0; number < NUM_ACL_CLASSES; number++)
      acl_classes[number] = '{1'b0, 1'b0, 0, 0, 0, 0, 1'b0, 1'b0, 1'b0};
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = 1'b0;
      owner[bank] = 0;
    end
  endtask

  task automatic own_all(int number);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = 1'b1;
      owner[bank] = number;
    end
  endtask

  // An address given by its top 32 bits (its top V6_BITS at the reduced
  // size), the rest random
  function automatic addr_t top_address(logic [31:0] top);
    logic [ADDR_BITS+31:0] value = {top, random_address()};
    return value[ADDR_BITS+31-:ADDR_BITS];
  endfunction

  function automatic logic [ACL_KEY_BITS-1:0] acl_key_of(int table_id, addr_t source, int proto,
                                                         int dport, int sport);
    logic [ACL_KEY_BITS-1:0] key = random_acl_key();
    key[ACLK_TABLE_LSB+:ACL_ID_BITS] = ACL_ID_BITS'(table_id);
    key[ACLK_SRC_LSB+:V6_BITS] = source;
    key[ACLK_PROTO_LSB+:8] = 8'(proto);
    key[ACLK_DPORT_LSB+:16] = 16'(dport);
    key[ACLK_SPORT_LSB+:16] = 16'(sport);
    return key;
  endfunction

  task automatic search_slot(bit family);
    s1_valid = 1'b1;
    s1_search = 1'b1;
    s1_enabled = 1'b1;
    s1_family = family;
    s1_op = MOP_BITS'($urandom);
  endtask

  task automatic acl_key_slot(bit family, logic [NUM_BANKS-1:0] mask);
    s1_valid = 1'b1;
    s1_search = 1'b0;
    s1_enabled = 1'($urandom);
    s1_family = family;
    s1_op = MOP_ACL_KEY;
    s1_mask = mask;
  endtask

  // The worked example of the specification: table 3, an IPv4 class with
  // dst_min 24 and no flag, the rule 198.51.100.0/24 any, protocol 6, port
  // 22, and a search that it matches
  task automatic run_acl_example();
    expect_t expected;
    logic [NUM_BANKS-1:0] example_banks = NUM_BANKS'(3);
    for (int table_only = 0; table_only < 2; table_only++) begin
      clear_layout();
      acl_classes[0] = '{1'b1, FAMILY_V4, table_only ? 0 : EXAMPLE_LEN, V4_BITS, 0, V4_BITS, 1'b0,
                         1'b0, 1'b0};
      own_all(ACL_CLASS_BASE);
      new_layout();
      for (int kind = 0; kind < 2; kind++) begin
        next_slot();
        random_slot();
        if (kind == 0) begin
          search_slot(FAMILY_V4);
          s1_addr = top_address(32'hC633_644D);
          s1_acl_key = acl_key_of(3, random_address(), 6, 22, int'($urandom_range(65535)));
        end else begin
          acl_key_slot(FAMILY_V4, example_banks);
          s1_addr = top_address(32'hC633_6400) & prefix_mask(EXAMPLE_LEN);
          s1_acl_key = acl_key_of(3, '0, 6, 22, 0);
        end
        expected = model_slot();
        if (FULL_SIZE) begin
          expected.fixed_known[0] = 1'b1;
          expected.fixed_set[0] = table_only ? 'h9CB : 'hD6C;
          if (!table_only) begin
            expected.fixed_known[1] = 1'b1;
            expected.fixed_set[1] = 'h9E0;
          end
        end
        queue_slot($sformatf("example %s, %s", table_only ? "table only" : "dst_min 24",
                             kind ? "ACL_KEY" : "search"), expected);
      end
    end
    drain();
  endtask

  // Words of a vector line, a 0x prefix taken off
  function automatic void split_words(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (word.len() > 0) begin
          if (word.len() > 2 && word.substr(0, 1) == "0x") word = word.substr(2, word.len() - 1);
          words.push_back(word);
        end
        word = "";
      end else word = {word, string'(line[i])};
    end
  endfunction

  function automatic material_t hex_value(string word);
    logic [ACL_MAT_BITS-1:0] value = '0;
    void'($sscanf(word, "%h", value));
    return material_t'(value);
  endfunction

  // The independent vectors of the set function: each class and rule is
  // given to one ACL class owning the listed banks, then read by an ACL_KEY
  // and by a search of the same fields
  int vector_lines = 0;

  task automatic run_acl_vectors(input string path);
    int fd;
    int number;
    int first_bank;
    bit family;
    string line;
    string words[$];
    addr_t dst;
    addr_t src;
    material_t material;
    logic [NUM_BANKS-1:0] vector_banks;
    expect_t expected;
    string size = FULL_SIZE ? "full" : (ACL_MAT_BITS == 58 && SET_BITS == 3) ? "reduced" : "none";

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      split_words(line, words);
      if (words.size() < 25 || words[0] != "vec" || words[1] != size) continue;
      if (32'(hex_value(words[2])) != ACL_MIX_BASE) continue;
      number = vector_lines % NUM_ACL_CLASSES;
      vector_lines++;
      family = words[3] == "6";
      first_bank = words[23].atoi();
      dst = addr_t'(hex_value(words[12]));
      src = addr_t'(hex_value(words[14]));

      random_tables();
      acl_classes[number] = '{1'b1, family, words[4].atoi(), words[5].atoi(), words[6].atoi(),
                              words[7].atoi(), words[8] == "1", words[9] == "1", words[10] == "1"};
      vector_banks = '0;
      for (int i = 24; i < words.size(); i++) begin
        if (first_bank + i - 24 >= NUM_BANKS) begin
          fail($sformatf("vector set for bank %0d outside the array", first_bank + i - 24));
          continue;
        end
        vector_banks[first_bank+i-24] = 1'b1;
        owned[first_bank+i-24] = 1'b1;
        owner[first_bank+i-24] = ACL_CLASS_BASE + number;
      end

      // The vector's material word is the bench's reading of its fields
      material = wtn_acl_pkg::acl_material(
          int'(hex_value(words[11])),
          dst,
          words[4].atoi(),
          src,
          words[6].atoi(),
          words[8] == "1",
          int'(hex_value(words[17])),
          words[9] == "1",
          int'(hex_value(words[21])),
          words[10] == "1",
          int'(hex_value(words[19]))
      );
      sanity_checks++;
      if (material != hex_value(words[22]))
        fail($sformatf("vector %0d: material %h, vector %s", vector_lines, material, words[22]));
      new_layout();

      // An IPv4 search brings junk past V4_BITS, which must be ignored
      for (int kind = 0; kind < 2; kind++) begin
        next_slot();
        random_slot();
        if (kind == 0) acl_key_slot(family, vector_banks);
        else search_slot(family);
        s1_addr = dst;
        s1_acl_key = acl_key_of(int'(hex_value(words[11])), src, int'(hex_value(words[17])),
                                int'(hex_value(words[21])), int'(hex_value(words[19])));
        if (kind == 1 && family == FAMILY_V4) begin
          s1_addr |= random_address() & ~prefix_mask(V4_BITS);
          s1_acl_key[ACLK_SRC_LSB+:V6_BITS] |= random_address() & ~prefix_mask(V4_BITS);
        end
        expected = model_slot();
        for (int i = 24; i < words.size(); i++) begin
          if (first_bank + i - 24 >= NUM_BANKS) continue;
          expected.fixed_known[first_bank+i-24] = 1'b1;
          expected.fixed_set[first_bank+i-24] = int'(hex_value(words[i]));
        end
        queue_slot($sformatf("vector %0d %s", vector_lines, kind ? "search" : "ACL_KEY"),
                   expected);
      end
    end
    $fclose(fd);
    drain();
    if (vector_lines == 0) fail($sformatf("no %s vectors of seed %h in %s", size, ACL_MIX_BASE,
                                          path));
  endtask

  // Masks: each flag alone, none and all, and every minimum of each address
  // in both families, each read by searches and ACL_KEYs of random fields
  typedef struct {
    string name;
    acl_t  entry;
  } mask_case_t;

  task automatic run_acl_masks();
    mask_case_t cases[$];
    acl_t entry;
    for (int flags = 0; flags < 8; flags++) begin
      for (int family = 0; family < 2; family++) begin
        entry = '{1'b1, 1'(family), 0, 255, 0, 255, flags[0], flags[1], flags[2]};
        cases.push_back('{$sformatf("flags %b family %0d", flags[2:0], family), entry});
      end
    end
    for (int min = 0; min <= V6_BITS + 1; min++) begin
      for (int family = 0; family < 2; family++) begin
        if (family == FAMILY_V4 && min > V4_BITS + 1) continue;
        entry = '{1'b1, 1'(family), min, 255, 0, 255, 1'b0, 1'b0, 1'b0};
        cases.push_back('{$sformatf("dst_min %0d family %0d", min, family), entry});
        entry = '{1'b1, 1'(family), 0, 255, min, 255, 1'b0, 1'b0, 1'b0};
        cases.push_back('{$sformatf("src_min %0d family %0d", min, family), entry});
      end
    end
    entry = '{1'b1, FAMILY_V6, 255, 255, 255, 255, 1'b1, 1'b1, 1'b1};
    cases.push_back('{"every field kept", entry});

    foreach (cases[i]) begin
      clear_layout();
      acl_classes[i%NUM_ACL_CLASSES] = cases[i].entry;
      own_all(ACL_CLASS_BASE + i % NUM_ACL_CLASSES);
      new_layout();
      for (int draw = 0; draw < MASK_DRAWS; draw++) begin
        next_slot();
        random_slot();
        if (draw % 2 == 0) search_slot(cases[i].entry.family);
        else acl_key_slot(cases[i].entry.family, '1);
        queue_slot($sformatf("mask %s draw %0d", cases[i].name, draw), model_slot());
      end
    end
    drain();
  endtask

  // Checker hits at lo, hi, lo - 1, hi + 1, between, and with lo above hi;
  // the two pools hold different ranges, and the other checkers are random
  int bound_slots = 0;

  task automatic range_slot(string name, int sport, int dport);
    next_slot();
    range_cfg = next_range_cfg;
    random_slot();
    s1_valid = 1'b1;
    s1_acl_key[ACLK_SPORT_LSB+:16] = 16'(sport);
    s1_acl_key[ACLK_DPORT_LSB+:16] = 16'(dport);
    queue_slot(name, model_slot());
    bound_slots++;
  endtask

  task automatic run_acl_ranges();
    int low[2];
    int high[2];
    int port[2];
    random_tables();
    new_layout();

    // The reset value matches no port
    for (int n = 0; n < 2 * RANGE_CHECKERS; n++) next_range_cfg[n*32+:32] = RANGE_RESET;
    range_slot("reset value, ports 0", 0, 0);
    range_slot("reset value, ports 65535", 65535, 65535);
    range_slot("reset value, random ports", int'($urandom_range(65535)),
               int'($urandom_range(65535)));

    for (int n = 0; n < RANGE_CHECKERS; n++) begin
      for (int shape = 0; shape < 4; shape++) begin
        random_ranges();
        for (int pool = 0; pool < 2; pool++) begin
          case (shape)
            0: begin
              low[pool]  = int'($urandom_range(65534, 1));
              high[pool] = random_range(low[pool], 65534);
            end
            1: begin
              low[pool]  = int'($urandom_range(65534, 1));
              high[pool] = low[pool];
            end
            2: begin
              high[pool] = int'($urandom_range(65533, 1));
              low[pool]  = random_range(high[pool] + 1, 65534);
            end
            default: begin
              high[pool] = int'($urandom_range(65533, 1));
              low[pool]  = high[pool] + 1;
            end
          endcase
          next_range_cfg[pool*POOL_BITS+n*32+:32] = {16'(high[pool]), 16'(low[pool])};
        end
        for (int point = 0; point < 5; point++) begin
          for (int pool = 0; pool < 2; pool++) begin
            case (point)
              0: port[pool] = low[pool];
              1: port[pool] = high[pool];
              2: port[pool] = low[pool] - 1;
              3: port[pool] = high[pool] + 1;
              default:
              port[pool] = low[pool] <= high[pool] ? random_range(low[pool], high[pool]) :
                  random_range(high[pool], low[pool]);
            endcase
          end
          range_slot($sformatf("checker %0d shape %0d point %0d", n, shape, point), port[0],
                     port[1]);
          range_slot($sformatf("checker %0d shape %0d point %0d, pools crossed", n, shape, point),
                     port[1], port[0]);
        end
      end
    end

    // Whole range and its edges
    for (int n = 0; n < 2 * RANGE_CHECKERS; n++) next_range_cfg[n*32+:32] = 32'hFFFF_0000;
    range_slot("whole range, ports 0", 0, 0);
    range_slot("whole range, ports 65535", 65535, 65535);
    for (int draw = 0; draw < RANGE_DRAWS; draw++) begin
      if (draw % 8 == 0) random_ranges();
      range_slot($sformatf("random range %0d", draw), bound_port(0), bound_port(1));
    end
    drain();
  endtask

  // Enable rules on fixed layouts, with the expected enables written out
  // here as well as in the model. Even banks and odd banks are set apart:
  //   layout 0: even banks ACL class 0 (IPv4), odd banks route class 0 (IPv4)
  //   layout 1: even banks ACL class 1 (IPv6), odd banks ACL class 2 (IPv4,
  //             disabled)
  //   layout 2: even banks owned by class 12, odd banks name ACL class 0
  //             (enabled, IPv4) but are not owned
  int rule_slots = 0;

  task automatic rule_slot(string name, logic [NUM_BANKS-1:0] hand_en);
    expect_t expected = model_slot();
    sanity_checks++;
    if (expected.en != hand_en)
      fail($sformatf("bench: %s, model enables %h, written %h", name, expected.en, hand_en));
    queue_slot(name, expected);
    rule_slots++;
  endtask

  task automatic run_acl_rules();
    logic [NUM_BANKS-1:0] even;
    logic [NUM_BANKS-1:0] odd;
    logic [NUM_BANKS-1:0] all = '1;
    logic [NUM_BANKS-1:0] none = '0;
    logic [NUM_BANKS-1:0] one;
    logic [NUM_BANKS-1:0] acl_v4;
    logic [NUM_BANKS-1:0] acl_v6;
    logic [NUM_BANKS-1:0] route_v4;
    int victim;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      even[bank] = bank % 2 == 0;
      odd[bank]  = bank % 2 == 1;
    end

    for (int layout = 0; layout < 3; layout++) begin
      clear_layout();
      random_ranges();
      classes[0] = '{1'b1, V4_BITS, V4_BITS, V4_BITS};
      acl_classes[0] = '{1'b1, FAMILY_V4, 0, 255, 0, 255, 1'b1, 1'b0, 1'b1};
      acl_classes[1] = '{1'b1, FAMILY_V6, 1, 255, 0, 255, 1'b0, 1'b1, 1'b0};
      acl_classes[2] = '{1'b0, FAMILY_V4, 2, 255, 3, 255, 1'b1, 1'b1, 1'b1};
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        owned[bank] = 1'b1;
        case (layout)
          0: owner[bank] = even[bank] ? ACL_CLASS_BASE : 0;
          1: owner[bank] = even[bank] ? ACL_CLASS_BASE + 1 : ACL_CLASS_BASE + 2;
          default: begin
            owner[bank] = even[bank] ? 12 + bank % 4 : ACL_CLASS_BASE;
            owned[bank] = even[bank];
          end
        endcase
      end
      new_layout();
      acl_v4 = layout == 0 ? even : none;
      acl_v6 = layout == 1 ? even : none;
      route_v4 = layout == 0 ? odd : none;
      victim = (layout == 0 && NUM_BANKS > 1) ? 1 : -1;

      for (int family = 0; family < 2; family++) begin
        one = '0;
        one[$urandom_range(NUM_BANKS-1)] = 1'b1;

        next_slot();
        random_slot();
        search_slot(1'(family));
        rule_slot($sformatf("layout %0d family %0d search", layout, family),
                  family ? acl_v6 : (acl_v4 | route_v4));

        next_slot();
        random_slot();
        search_slot(1'(family));
        s1_enabled = 1'b0;
        rule_slot($sformatf("layout %0d family %0d search while disabled", layout, family),
                  none);

        next_slot();
        random_slot();
        search_slot(1'(family));
        s1_valid = 1'b0;
        rule_slot($sformatf("layout %0d family %0d no slot", layout, family), none);

        next_slot();
        random_slot();
        acl_key_slot(1'(family), all);
        rule_slot($sformatf("layout %0d family %0d ACL_KEY of every bank", layout, family), all);

        next_slot();
        random_slot();
        acl_key_slot(1'(family), one);
        rule_slot($sformatf("layout %0d family %0d ACL_KEY of one bank", layout, family), one);

        next_slot();
        random_slot();
        acl_key_slot(1'(family), none);
        rule_slot($sformatf("layout %0d family %0d ACL_KEY of no bank", layout, family), none);

        next_slot();
        random_slot();
        s1_valid = 1'b1;
        s1_search = 1'b0;
        s1_op = MOP_READ_KEY;
        s1_family = 1'(family);
        rule_slot($sformatf("layout %0d family %0d READ_KEY", layout, family),
                  family ? none : route_v4);

        if (victim >= 0) begin
          next_slot();
          random_slot();
          s1_valid = 1'b1;
          s1_search = 1'b0;
          s1_op = MOP_READ_MOVE;
          s1_family = 1'(family);
          s1_mask = '0;
          s1_mask[victim] = 1'b1;
          rule_slot($sformatf("layout %0d family %0d READ_MOVE", layout, family),
                    family ? none : route_v4);
        end

        foreach (GIVEN_OPS[i]) begin
          next_slot();
          random_slot();
          s1_valid = 1'b1;
          s1_search = 1'b0;
          s1_op = GIVEN_OPS[i];
          s1_family = 1'(family);
          s1_mask = $urandom_range(1) ? all : one;
          rule_slot($sformatf("layout %0d family %0d op %0d", layout, family, GIVEN_OPS[i]),
                    GIVEN_OPS[i] == MOP_INIT_ROW ? all : s1_mask);
        end

        foreach (QUIET_OPS[i]) begin
          next_slot();
          random_slot();
          s1_valid = 1'b1;
          s1_search = 1'b0;
          s1_op = QUIET_OPS[i];
          s1_family = 1'(family);
          s1_mask = all;
          rule_slot($sformatf("layout %0d family %0d op %0d", layout, family, QUIET_OPS[i]), none);
        end
      end
    end
    drain();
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

  string vectors = "dv/tests/cases/acl_hash_vectors.txt";

  initial begin
    void'($value$plusargs("vectors=%s", vectors));
    s1_valid = 1'b0;
    s1_search = 1'b0;
    s1_op = MOP_NOP;
    s1_family = 1'b0;
    s1_vrf = '0;
    s1_addr = '0;
    s1_mask = '0;
    s1_sets = '0;
    s1_enabled = 1'b0;
    s1_acl_key = '0;
    skew_fold = '0;

    // The model's package takes its size from WTN_REDUCED
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || SET_BITS != wtn_tb_pkg::SET_BITS ||
        V4_BITS != wtn_tb_pkg::V4_BITS || V6_BITS != wtn_tb_pkg::V6_BITS ||
        ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS || RANGE_CHECKERS != wtn_tb_pkg::RANGE_CHECKERS ||
        ACL_MAT_BITS != wtn_acl_pkg::ACL_MATERIAL_BITS) begin
      $display("TEST FAILED: testbench and model sizes differ; build WTN_REDUCED for the reduced size");
      $finish;
    end
    acl_model = new();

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
    run_acl_example();
    run_acl_vectors(vectors);
    run_acl_masks();
    run_acl_ranges();
    run_acl_rules();

    $display("key: %0d slot and hash checks, %0d inverse checks, %0d move checks", checks,
             inverse_checks, move_checks);
    $display("key: %0d ACL sets, %0d specification sets from %0d vectors, %0d checker hit checks",
             acl_set_checks, fixed_checks, vector_lines, hit_checks);
    $display("key: %0d bound slots, %0d rule slots, %0d bench checks, %0d errors", bound_slots,
             rule_slots, sanity_checks, errors);
    if (inverse_checks < ROUTES / 4) fail("too few inverse checks");
    if (move_checks < ROUTES / 4) fail("too few move-read checks");
    if (acl_set_checks < SLOTS * NUM_BANKS / 20) fail("too few ACL set checks");
    if (hit_checks < SLOTS * 4 / 5) fail("too few checker hit checks");
    if (vector_lines < 10 || fixed_checks < 2 * vector_lines) fail("too few vector checks");
    if (bound_slots < 40 * RANGE_CHECKERS || rule_slots < 60) fail("too few directed ACL slots");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (SLOTS + 9 * ROUTES + 40000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
