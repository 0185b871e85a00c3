// ACL classification reference model
package wtn_acl_pkg;
  import wtn_tb_pkg::*;

  // ACL sizes and codes
`ifdef WTN_REDUCED
  localparam int ACL_ID_BITS = 2;
  localparam int RANGE_CHECKERS = 2;
  localparam int ACL_OVF_DEPTH = 4;
`else
  localparam int ACL_ID_BITS = 8;
  localparam int RANGE_CHECKERS = 16;
  localparam int ACL_OVF_DEPTH = 32;
`endif
  localparam int ACL_RESULT_BITS = NH_BITS;
  localparam int ACL_TABLES = 1 << ACL_ID_BITS;
  localparam int ACL_MATERIAL_BITS = ACLM_TABLE_LSB + ACL_ID_BITS;

  // Range checker pools
  localparam int POOL_SPORT = 0;
  localparam int POOL_DPORT = 1;

  // Where the model knows a rule to be
  localparam int PLACE_BANKS = 0;
  localparam int PLACE_OVF = 1;
  localparam int PLACE_UNSURE = 2;

  typedef bit [ACL_MATERIAL_BITS-1:0] material_t;
  typedef bit [31:0] checker_pool_t[RANGE_CHECKERS];

  // Rule identity. Every field that the identity leaves open is held at 0
  // (prefix bits past the length, the protocol when any, a port value when
  // any), so two equal identities have equal bits; see acl_norm.
  typedef struct packed {
    bit family;
    bit [ACL_ID_BITS-1:0] table_id;
    addr_t dst;
    bit [7:0] dst_len;
    addr_t src;
    bit [7:0] src_len;
    bit proto_exact;
    bit [7:0] proto;
    bit [1:0] sport_kind;
    bit [15:0] sport;
    bit [1:0] dport_kind;
    bit [15:0] dport;
  } acl_key_t;

  typedef struct packed {
    acl_key_t key;
    bit [PRIORITY_BITS-1:0] acl_priority;
    bit [ACL_RESULT_BITS-1:0] acl_result;
  } acl_rule_t;

  typedef struct packed {
    bit family;
    bit [ACL_ID_BITS-1:0] table_id;
    addr_t dst;
    addr_t src;
    bit [7:0] proto;
    bit [15:0] sport;
    bit [15:0] dport;
    bit l4_valid;
  } acl_search_t;

  typedef struct packed {
    bit acl_hit;
    bit [ACL_RESULT_BITS-1:0] acl_result;
    bit [PRIORITY_BITS-1:0] acl_priority;
  } acl_answer_t;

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
    int banks[$];
  } acl_class_t;

  typedef struct {
    int op;
    acl_rule_t rule;
    bit family;
    int table_id;
    bit malformed;
  } acl_cmd_t;

  localparam acl_answer_t ACL_MISS = '{0, 0, 0};

  function automatic acl_key_t acl_norm(acl_key_t key);
    key.dst &= prefix_mask(int'(key.dst_len));
    key.src &= prefix_mask(int'(key.src_len));
    if (!key.proto_exact) key.proto = '0;
    if (key.sport_kind == SPEC_ANY) key.sport = '0;
    if (key.dport_kind == SPEC_ANY) key.dport = '0;
    return key;
  endfunction

  function automatic acl_rule_t acl_rule(acl_key_t key, int acl_priority, int acl_result);
    acl_rule_t rule;
    rule.key = acl_norm(key);
    rule.acl_priority = PRIORITY_BITS'(acl_priority);
    rule.acl_result = ACL_RESULT_BITS'(acl_result);
    return rule;
  endfunction

  function automatic string port_str(int kind, int value);
    case (kind)
      SPEC_ANY: return "any";
      SPEC_EXACT: return $sformatf("eq %0d", value);
      SPEC_RANGE: return $sformatf("range checker %0d", value);
      default: return $sformatf("kind %0d", kind);
    endcase
  endfunction

  function automatic string acl_key_str(acl_key_t key);
    return $sformatf("table %0d dst %s/%0d src %s/%0d proto %s sport %s dport %s", key.table_id,
                     addr_str(key.family, key.dst), key.dst_len, addr_str(key.family, key.src),
                     key.src_len, key.proto_exact ? $sformatf("%0d", key.proto) : "any",
                     port_str(key.sport_kind, key.sport), port_str(key.dport_kind, key.dport));
  endfunction

  function automatic string acl_answer_str(acl_answer_t answer);
    if (!answer.acl_hit) return "miss";
    return $sformatf("hit result %0d priority %0d", answer.acl_result, answer.acl_priority);
  endfunction

  // Checker register: [15:0] lo, [31:16] hi, inclusive
  function automatic bit checker_hit(bit [31:0] bounds, bit [15:0] port);
    return port >= bounds[15:0] && port <= bounds[31:16];
  endfunction

  function automatic bit port_match(int kind, int value, bit [15:0] port, bit l4_valid,
                                    checker_pool_t pool);
    if (kind == SPEC_ANY) return 1;
    if (!l4_valid) return 0;
    if (kind == SPEC_EXACT) return port == 16'(value);
    if (kind == SPEC_RANGE) return value < RANGE_CHECKERS && checker_hit(pool[value], port);
    return 0;
  endfunction

  function automatic bit acl_match(acl_key_t key, acl_search_t search, checker_pool_t sport_pool,
                                   checker_pool_t dport_pool);
    if (key.family != search.family || key.table_id != search.table_id) return 0;
    if ((search.dst & prefix_mask(int'(key.dst_len))) != key.dst) return 0;
    if ((search.src & prefix_mask(int'(key.src_len))) != key.src) return 0;
    if (key.proto_exact && key.proto != search.proto) return 0;
    return port_match(int'(key.sport_kind), int'(key.sport), search.sport, search.l4_valid,
                      sport_pool) &&
        port_match(int'(key.dport_kind), int'(key.dport), search.dport, search.l4_valid,
                   dport_pool);
  endfunction

  // Stored shape (slot type 1 to 4) of a rule, the first that fits, or 0
  // for an IPv6 rule with both lengths above 0 and one above V6_BITS/2
  function automatic int acl_shape(acl_key_t key);
    if (key.family == FAMILY_V4) return TYPE_ACL_V4;
    if (key.dst_len <= V6_HALF && key.src_len <= V6_HALF) return TYPE_ACL_V6_SHORT;
    if (key.src_len == 0) return TYPE_ACL_V6_DST;
    if (key.dst_len == 0) return TYPE_ACL_V6_SRC;
    return 0;
  endfunction

  function automatic bit acl_storable(acl_key_t key);
    return acl_shape(key) != 0;
  endfunction

  // Set function

  function automatic bit [31:0] mix32(bit [31:0] value);
    value = value ^ (value >> 16);
    value = value * 32'h85EB_CA6B;
    value = value ^ (value >> 13);
    value = value * 32'hC2B2_AE35;
    value = value ^ (value >> 16);
    return value;
  endfunction

  // Row j of A_b: bit k is bit 0 of mix32(ACL_MIX_BASE + 65536 b + 1024 j + k)
  function automatic material_t acl_matrix_row(int b, int j);
    material_t row;
    bit [31:0] mixed;
    for (int k = 0; k < ACL_MATERIAL_BITS; k++) begin
      mixed = mix32(ACL_MIX_BASE + 32'(ACL_MIX_BANK_STEP * b + ACL_MIX_ROW_STEP * j + k));
      row[k] = mixed[0];
    end
    return row;
  endfunction

  function automatic bit [SET_BITS-1:0] acl_hash(int b, material_t material);
    bit [SET_BITS-1:0] set;
    for (int j = 0; j < SET_BITS; j++) set[j] = ^(acl_matrix_row(b, j) & material);
    return set;
  endfunction

  // Material word X, from the most significant end: table id, dst and src
  // cut at the class's minimum lengths, then protocol, dport and sport where
  // the class flags require them
  function automatic material_t acl_material(int table_id, addr_t dst, int dst_min, addr_t src,
                                             int src_min, bit exact_proto, int proto,
                                             bit exact_dport, int dport, bit exact_sport,
                                             int sport);
    return {ACL_ID_BITS'(table_id), dst & prefix_mask(dst_min), src & prefix_mask(src_min),
            exact_proto ? 8'(proto) : 8'd0, exact_dport ? 16'(dport) : 16'd0,
            exact_sport ? 16'(sport) : 16'd0};
  endfunction

  // Rule layout in a bank set

  typedef bit [ACL_RULE_BITS-1:0] acl_payload_t;
  typedef bit [SLOT_DATA_BITS-1:0] acl_row_t[WAYS];

  // A set of an ACL bank as it stands: free, a rule, or anything else
  localparam int ROW_FREE = 0;
  localparam int ROW_RULE = 1;
  localparam int ROW_OTHER = 2;

  // The fields of a stored rule as they stand, which WRITE_SLOT can make
  // other than ACL_INSERT would
  typedef struct packed {
    bit [2:0] shape;
    bit [ACL_TABLE_FIELD-1:0] table_field;
    bit [7:0] dst_len;
    bit [7:0] src_len;
    bit [7:0] proto;
    bit [1:0] proto_kind;
    bit [1:0] dport_kind;
    bit [1:0] sport_kind;
    bit [15:0] dport;
    bit [15:0] sport;
    bit [PRIORITY_BITS-1:0] acl_priority;
    bit [ACL_RESULT_BITS-1:0] acl_result;
    addr_t dst;
    addr_t src;
  } acl_stored_t;

  function automatic acl_payload_t acl_payload(acl_rule_t rule);
    acl_payload_t payload;
    acl_key_t key;
    localparam int TOP = ACL_RULE_BITS - 1;
    localparam int PREFIX = TOP - ACLR_PREFIX_OFF;
    key = acl_norm(rule.key);
    payload = '0;
    payload[TOP-ACLR_TABLE_OFF-:ACL_TABLE_FIELD] = ACL_TABLE_FIELD'(key.table_id);
    payload[TOP-ACLR_DLEN_OFF-:LEN_BITS] = key.dst_len;
    payload[TOP-ACLR_SLEN_OFF-:LEN_BITS] = key.src_len;
    payload[TOP-ACLR_PROTO_OFF-:ACL_PROTO_BITS] = key.proto;
    payload[TOP-ACLR_PKIND_OFF-:ACL_KIND_BITS] = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
    payload[TOP-ACLR_DKIND_OFF-:ACL_KIND_BITS] = key.dport_kind;
    payload[TOP-ACLR_SKIND_OFF-:ACL_KIND_BITS] = key.sport_kind;
    payload[TOP-ACLR_DPORT_OFF-:ACL_PORT_BITS] = key.dport;
    payload[TOP-ACLR_SPORT_OFF-:ACL_PORT_BITS] = key.sport;
    payload[TOP-ACLR_PRIO_OFF-:PRIORITY_BITS] = rule.acl_priority;
    payload[TOP-ACLR_RESULT_OFF-:NH_BITS] = rule.acl_result;
    case (acl_shape(key))
      TYPE_ACL_V4: begin
        payload[PREFIX-:V4_BITS] = key.dst[ADDR_BITS-1-:V4_BITS];
        payload[PREFIX-V4_BITS-:V4_BITS] = key.src[ADDR_BITS-1-:V4_BITS];
      end
      TYPE_ACL_V6_SHORT: begin
        payload[PREFIX-:V6_HALF] = key.dst[ADDR_BITS-1-:V6_HALF];
        payload[PREFIX-V6_HALF-:V6_HALF] = key.src[ADDR_BITS-1-:V6_HALF];
      end
      TYPE_ACL_V6_DST: payload[PREFIX-:V6_BITS] = key.dst;
      TYPE_ACL_V6_SRC: payload[PREFIX-:V6_BITS] = key.src;
      default: ;
    endcase
    return payload;
  endfunction

  function automatic acl_stored_t acl_unpack(int shape, acl_payload_t payload);
    acl_stored_t stored;
    localparam int TOP = ACL_RULE_BITS - 1;
    localparam int PREFIX = TOP - ACLR_PREFIX_OFF;
    stored = '0;
    stored.shape = 3'(shape);
    stored.table_field = payload[TOP-ACLR_TABLE_OFF-:ACL_TABLE_FIELD];
    stored.dst_len = payload[TOP-ACLR_DLEN_OFF-:LEN_BITS];
    stored.src_len = payload[TOP-ACLR_SLEN_OFF-:LEN_BITS];
    stored.proto = payload[TOP-ACLR_PROTO_OFF-:ACL_PROTO_BITS];
    stored.proto_kind = payload[TOP-ACLR_PKIND_OFF-:ACL_KIND_BITS];
    stored.dport_kind = payload[TOP-ACLR_DKIND_OFF-:ACL_KIND_BITS];
    stored.sport_kind = payload[TOP-ACLR_SKIND_OFF-:ACL_KIND_BITS];
    stored.dport = payload[TOP-ACLR_DPORT_OFF-:ACL_PORT_BITS];
    stored.sport = payload[TOP-ACLR_SPORT_OFF-:ACL_PORT_BITS];
    stored.acl_priority = payload[TOP-ACLR_PRIO_OFF-:PRIORITY_BITS];
    stored.acl_result = payload[TOP-ACLR_RESULT_OFF-:NH_BITS];
    case (shape)
      TYPE_ACL_V4: begin
        stored.dst[ADDR_BITS-1-:V4_BITS] = payload[PREFIX-:V4_BITS];
        stored.src[ADDR_BITS-1-:V4_BITS] = payload[PREFIX-V4_BITS-:V4_BITS];
      end
      TYPE_ACL_V6_SHORT: begin
        stored.dst[ADDR_BITS-1-:V6_HALF] = payload[PREFIX-:V6_HALF];
        stored.src[ADDR_BITS-1-:V6_HALF] = payload[PREFIX-V6_HALF-:V6_HALF];
      end
      TYPE_ACL_V6_DST: stored.dst = payload[PREFIX-:V6_BITS];
      TYPE_ACL_V6_SRC: stored.src = payload[PREFIX-:V6_BITS];
      default: ;
    endcase
    return stored;
  endfunction

  // Data words of the ways of a set holding the rule, way 0 first
  function automatic acl_row_t acl_row(acl_rule_t rule);
    acl_row_t row;
    acl_payload_t payload;
    payload = acl_payload(rule);
    for (int w = 0; w < WAYS; w++)
      row[w] = {1'b1, 3'(acl_shape(rule.key)),
                payload[ACL_RULE_BITS-1-w*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]};
    return row;
  endfunction

  // Sort a set's data words into free, a rule (then stored holds it) or other
  function automatic int acl_row_state(acl_row_t row, output acl_stored_t stored);
    acl_payload_t payload;
    bit [2:0] shape;
    int valid;
    valid = 0;
    shape = row[0][SLOT_TYPE_MSB:SLOT_TYPE_LSB];
    stored = '0;
    for (int w = 0; w < WAYS; w++) begin
      valid += row[w][SLOT_VALID_BIT];
      if (row[w][SLOT_TYPE_MSB:SLOT_TYPE_LSB] != shape) shape = 0;
      payload[ACL_RULE_BITS-1-w*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
          row[w][SLOT_PAYLOAD_BITS-1:0];
    end
    if (valid == 0) return ROW_FREE;
    if (valid != WAYS || shape < TYPE_ACL_V4 || shape > TYPE_ACL_V6_SRC) return ROW_OTHER;
    stored = acl_unpack(shape, payload);
    return ROW_RULE;
  endfunction

  // What ACL_INSERT stores for a rule
  function automatic acl_stored_t acl_stored(acl_rule_t rule);
    return acl_unpack(acl_shape(rule.key), acl_payload(rule));
  endfunction

  // The rule a stored rule stands for. Only a stored rule equal to
  // acl_stored() of the result is one that ACL commands find.
  function automatic acl_rule_t acl_stored_rule(acl_stored_t stored);
    acl_rule_t rule;
    rule = '0;
    rule.key.family = stored.shape != TYPE_ACL_V4;
    rule.key.table_id = ACL_ID_BITS'(stored.table_field);
    rule.key.dst = stored.dst;
    rule.key.dst_len = stored.dst_len;
    rule.key.src = stored.src;
    rule.key.src_len = stored.src_len;
    rule.key.proto_exact = stored.proto_kind == SPEC_EXACT;
    rule.key.proto = stored.proto;
    rule.key.sport_kind = stored.sport_kind;
    rule.key.sport = stored.sport;
    rule.key.dport_kind = stored.dport_kind;
    rule.key.dport = stored.dport;
    rule.acl_priority = stored.acl_priority;
    rule.acl_result = stored.acl_result;
    return rule;
  endfunction

  // Command packets and ACL overflow entry beats

  function automatic beat_t acl_rule_beat(acl_key_t key);
    beat_t beat;
    key = acl_norm(key);
    beat = '0;
    beat[63:56] = key.dst_len;
    beat[55:48] = key.src_len;
    beat[47:40] = key.proto;
    beat[37:36] = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
    beat[35:34] = key.dport_kind;
    beat[33:32] = key.sport_kind;
    beat[31:16] = key.dport;
    beat[15:0] = key.sport;
    return beat;
  endfunction

  function automatic beat_t acl_data_beat(int acl_priority, int acl_result);
    beat_t beat;
    beat = '0;
    beat[63:48] = 16'(acl_priority);
    beat[NH_BITS-1:0] = NH_BITS'(acl_result);
    return beat;
  endfunction

  // The packet of an ACL command, as cmd_t of the testbench package (the
  // table id goes in the VRF field)
  function automatic cmd_t acl_packet(acl_cmd_t acl, int tag);
    cmd_t cmd;
    acl_key_t key;
    key = acl_norm(acl.rule.key);
    cmd.op = acl.op;
    cmd.family = acl.op == OP_ACL_FLUSH ? acl.family : key.family;
    cmd.vrf = acl.op == OP_ACL_FLUSH ? acl.table_id : int'(key.table_id);
    cmd.tag = tag & 16'hffff;
    cmd.malformed = acl.malformed;
    cmd.beats.push_back(header_beat(acl.op, cmd.family, cmd.vrf, 0, cmd.tag));
    if (acl.op != OP_ACL_FLUSH) begin
      address_beats(key.family, key.dst, cmd.beats);
      address_beats(key.family, key.src, cmd.beats);
      cmd.beats.push_back(acl_rule_beat(key));
      if (acl.op != OP_ACL_DEL)
        cmd.beats.push_back(acl_data_beat(int'(acl.rule.acl_priority), int'(acl.rule.acl_result)));
    end
    close_packet(cmd);
    return cmd;
  endfunction

  // ACL overflow entry beats A to G
  function automatic void acl_ovf_beats(bit valid, acl_rule_t rule, ref beat_t beats[$]);
    bit [127:0] wide;
    acl_key_t key;
    key = acl_norm(rule.key);
    beats.delete();
    beats.push_back({valid, key.family, 14'd0, 16'(key.table_id), 32'd0});
    wide = 128'(key.dst) << (128 - ADDR_BITS);
    beats.push_back(wide[127:64]);
    beats.push_back(wide[63:0]);
    wide = 128'(key.src) << (128 - ADDR_BITS);
    beats.push_back(wide[127:64]);
    beats.push_back(wide[63:0]);
    beats.push_back(acl_rule_beat(key));
    beats.push_back(acl_data_beat(int'(rule.acl_priority), int'(rule.acl_result)));
  endfunction

  // Rule of an ACL overflow entry; valid is bit 63 of beat A
  function automatic acl_rule_t acl_ovf_rule(beat_t beats[$], output bit valid);
    acl_rule_t rule;
    bit [127:0] wide;
    rule = '0;
    valid = beats[0][AOE_VALID_BIT];
    rule.key.family = beats[0][AOE_FAMILY_BIT];
    rule.key.table_id = ACL_ID_BITS'(beats[0][AOE_TABLE_LSB+:16]);
    wide = {beats[1], beats[2]};
    rule.key.dst = addr_t'(wide >> (128 - ADDR_BITS));
    wide = {beats[3], beats[4]};
    rule.key.src = addr_t'(wide >> (128 - ADDR_BITS));
    rule.key.dst_len = beats[5][63:56];
    rule.key.src_len = beats[5][55:48];
    rule.key.proto = beats[5][47:40];
    rule.key.proto_exact = beats[5][37:36] == SPEC_EXACT;
    rule.key.dport_kind = beats[5][35:34];
    rule.key.sport_kind = beats[5][33:32];
    rule.key.dport = beats[5][31:16];
    rule.key.sport = beats[5][15:0];
    rule.acl_priority = beats[6][63:48];
    rule.acl_result = beats[6][NH_BITS-1:0];
    return rule;
  endfunction

  // A stored rule against a search, as the banks compare it: the 8-bit
  // table field, each prefix on its first min(length, stored width) bits
  // (the side that type 3 or 4 leaves out matching every address), and a
  // kind code not listed, or a checker number of RANGE_CHECKERS or more,
  // matching nothing
  function automatic bit acl_stored_match(acl_stored_t stored, acl_search_t search,
                                          checker_pool_t sport_pool, checker_pool_t dport_pool);
    int width, dst_bits, src_bits;
    if (stored.shape < TYPE_ACL_V4 || stored.shape > TYPE_ACL_V6_SRC) return 0;
    if (search.family != (stored.shape != TYPE_ACL_V4)) return 0;
    if (stored.table_field != ACL_TABLE_FIELD'(search.table_id)) return 0;
    width = stored.shape == TYPE_ACL_V4 ? V4_BITS : stored.shape == TYPE_ACL_V6_SHORT ? V6_HALF :
        V6_BITS;
    dst_bits = stored.shape == TYPE_ACL_V6_SRC ? 0 : int'(stored.dst_len) < width ?
        int'(stored.dst_len) : width;
    src_bits = stored.shape == TYPE_ACL_V6_DST ? 0 : int'(stored.src_len) < width ?
        int'(stored.src_len) : width;
    if (((search.dst ^ stored.dst) & prefix_mask(dst_bits)) != '0) return 0;
    if (((search.src ^ stored.src) & prefix_mask(src_bits)) != '0) return 0;
    if (stored.proto_kind > SPEC_EXACT || stored.dport_kind > SPEC_RANGE ||
        stored.sport_kind > SPEC_RANGE)
      return 0;
    if (stored.proto_kind == SPEC_EXACT && stored.proto != search.proto) return 0;
    return port_match(int'(stored.sport_kind), int'(stored.sport), search.sport, search.l4_valid,
                      sport_pool) &&
        port_match(int'(stored.dport_kind), int'(stored.dport), search.dport, search.l4_valid,
                   dport_pool);
  endfunction

  class wtn_acl_model;

    // Committed rules by identity, and the identities of each table
    // (family * ACL_TABLES + table id)
    acl_rule_t rules[acl_key_t];
    bit table_keys[int][acl_key_t];

    checker_pool_t checkers[2];
    acl_class_t classes[NUM_ACL_CLASSES];
    material_t matrix[NUM_BANKS][SET_BITS];

    // Enable as software sees it: 0 off, 1 on, 2 in transition
    int en_state;

    // Commands accepted and not yet completed, oldest first
    acl_cmd_t pending[$];

    // Where each committed rule is, as far as the model can tell. A rule
    // that no class takes is certainly in the ACL overflow store. A class
    // rule sits in one of its candidate rows (one per bank of its class) or,
    // when its insert found no room, in the ACL overflow store, and rules
    // never move between the two. Each row holds one rule, so the committed
    // rules naming a row bound what it can hold; see room_certain and
    // no_room_certain. A rule placed where neither is certain is unsure.
    int place[acl_key_t];
    int rule_class[acl_key_t];
    int rule_rows[acl_key_t][$];
    bit row_keys[int][acl_key_t];
    int ovf_rules;
    int unsure_rules;
    int class_rules[NUM_ACL_CLASSES];
    int bank_class[NUM_ACL_CLASSES];
    int unsure_class[NUM_ACL_CLASSES];

    // Cleared by a test that writes sets with WRITE_SLOT or leaves
    // uncorrectable ways, which the row bounds do not know about
    bit rows_known = 1;

    // Set by a test whose rules of a class have fixed material drawn
    // uniformly from at least 2^(SET_BITS + 8) values, the condition of the
    // density figure. FULL is refused below the figure only in such a class.
    bit uniform[NUM_ACL_CLASSES];

    function new();
      foreach (matrix[b, j]) matrix[b][j] = acl_matrix_row(b, j);
      foreach (classes[c]) disable_class(c);
      reset();
    endfunction

    // Reset empties the rules and returns the checkers to their reset value;
    // the class plan is kept
    function void reset();
      foreach (checkers[p, n]) checkers[p][n] = RANGE_RESET;
      pending.delete();
      en_state = 0;
      clear_rules();
    endfunction

    function void clear_rules();
      rules.delete();
      table_keys.delete();
      place.delete();
      rule_class.delete();
      rule_rows.delete();
      row_keys.delete();
      ovf_rules = 0;
      unsure_rules = 0;
      foreach (class_rules[c]) class_rules[c] = 0;
      foreach (unsure_class[c]) unsure_class[c] = 0;
      foreach (bank_class[c]) bank_class[c] = 0;
    endfunction

    // Class setup: c is the ACL class (0 to 3), banks its owned banks
    function void set_class(int c, bit family, int dst_min, int dst_max, int src_min,
                            int src_max, bit exact_proto, bit exact_dport, bit exact_sport,
                            int banks[$]);
      classes[c] = '{1, family, dst_min, dst_max, src_min, src_max, exact_proto, exact_dport,
                     exact_sport, banks};
      uniform[c] = 0;
    endfunction

    function void disable_class(int c);
      classes[c].enabled = 0;
      classes[c].banks.delete();
    endfunction

    function void write_checker(int pool, int n, bit [31:0] value);
      checkers[pool][n] = value;
    endfunction

    // Class of a rule, or -1 for the ACL overflow store
    function int class_of(acl_key_t key);
      if (!acl_storable(key)) return -1;
      foreach (classes[c]) begin
        if (!classes[c].enabled || classes[c].family != key.family) continue;
        if (key.dst_len < classes[c].dst_min || key.dst_len > classes[c].dst_max) continue;
        if (key.src_len < classes[c].src_min || key.src_len > classes[c].src_max) continue;
        if (classes[c].exact_proto && !key.proto_exact) continue;
        if (classes[c].exact_dport && key.dport_kind != SPEC_EXACT) continue;
        if (classes[c].exact_sport && key.sport_kind != SPEC_EXACT) continue;
        return c;
      end
      return -1;
    endfunction

    function material_t material(int c, acl_key_t key);
      return acl_material(int'(key.table_id), key.dst, classes[c].dst_min, key.src,
                          classes[c].src_min, classes[c].exact_proto, int'(key.proto),
                          classes[c].exact_dport, int'(key.dport), classes[c].exact_sport,
                          int'(key.sport));
    endfunction

    // Set of a rule of class c in bank b, through the kept matrices
    function bit [SET_BITS-1:0] rule_set(int c, acl_key_t key, int b);
      return rule_set_of(b, material(c, key));
    endfunction

    function bit [SET_BITS-1:0] rule_set_of(int b, material_t x);
      bit [SET_BITS-1:0] set;
      for (int j = 0; j < SET_BITS; j++) set[j] = ^(matrix[b][j] & x);
      return set;
    endfunction

    // Candidate rows (bank * SETS + set), one per bank of the class
    function void candidate_rows(int c, acl_key_t key, ref int rows[$]);
      rows.delete();
      foreach (classes[c].banks[i])
        rows.push_back(classes[c].banks[i] * SETS + int'(rule_set(c, key, classes[c].banks[i])));
    endfunction

    function int class_capacity(int c);
      return classes[c].banks.size() * SETS;
    endfunction

    // Rows a search reads in the ACL banks: its set in every bank of each
    // enabled ACL class of its family, formed with its ports whatever l4_valid
    function void search_rows(acl_search_t search, ref int rows[$]);
      material_t x;
      rows.delete();
      foreach (classes[c]) begin
        if (!classes[c].enabled || classes[c].family != search.family) continue;
        x = acl_material(int'(search.table_id), search.dst, classes[c].dst_min, search.src,
                         classes[c].src_min, classes[c].exact_proto, int'(search.proto),
                         classes[c].exact_dport, int'(search.dport), classes[c].exact_sport,
                         int'(search.sport));
        foreach (classes[c].banks[i])
          rows.push_back(classes[c].banks[i] * SETS + int'(rule_set_of(classes[c].banks[i], x)));
      end
    endfunction

    // Bounds of ACL_OCC (slots) and ACL_OVF_COUNT, which depend on placement
    // only through the unsure rules
    function void occupancy_bounds(int c, output int low, output int high);
      low = bank_class[c] * WAYS;
      high = (bank_class[c] + unsure_class[c]) * WAYS;
    endfunction

    function void ovf_count_bounds(output int low, output int high);
      low = ovf_rules;
      high = ovf_rules + unsure_rules < ACL_OVF_DEPTH ? ovf_rules + unsure_rules : ACL_OVF_DEPTH;
    endfunction

    // The density figure holds for a class of at least four banks whose rules
    // have fixed material drawn uniformly
    function bit dense(int c);
      return uniform[c] && classes[c].banks.size() >= ACL_MIN_BANKS;
    endfunction

    // Some candidate row of the rule is certainly free: no committed rule
    // names it, or fewer rules name any of the rows than there are rows
    function bit room_certain(acl_key_t key);
      int c;
      int rows[$];
      bit naming[acl_key_t];
      c = class_of(key);
      if (c < 0 || !rows_known) return 0;
      candidate_rows(c, key, rows);
      if (rows.size() == 0) return 0;
      foreach (rows[i]) begin
        if (!row_keys.exists(rows[i]) || row_keys[rows[i]].num() == 0) return 1;
        foreach (row_keys[rows[i]][k]) naming[k] = 1;
      end
      return naming.num() < rows.size();
    endfunction

    // Every candidate row of the rule is certainly taken: as many rules as
    // there are rows are certainly in the banks with all their candidate
    // rows among these, as rules sharing all fixed material are. A walk
    // cannot move them out, so the rule goes to the ACL overflow store.
    function bit no_room_certain(acl_key_t key);
      int c, held;
      int rows[$];
      bit own[int];
      bit counted[acl_key_t];
      c = class_of(key);
      if (c < 0) return 1;
      if (!rows_known) return 0;
      candidate_rows(c, key, rows);
      foreach (rows[i]) own[rows[i]] = 1;
      held = 0;
      foreach (rows[i]) begin
        if (!row_keys.exists(rows[i])) continue;
        foreach (row_keys[rows[i]][k]) begin
          bit enclosed;
          if (counted.exists(k) || place[k] != PLACE_BANKS) continue;
          counted[k] = 1;
          enclosed = 1;
          foreach (rule_rows[k][j]) if (!own.exists(rule_rows[k][j])) enclosed = 0;
          held += enclosed;
        end
      end
      return held >= own.num();
    endfunction

    function bit present(acl_key_t key);
      return rules.exists(acl_norm(key));
    endfunction

    function int table_index(bit family, int table_id);
      return int'(family) * ACL_TABLES + table_id;
    endfunction

    // Rule commands on the committed state, returning the status
    function int insert(acl_rule_t rule);
      acl_key_t key;
      int c;
      key = acl_norm(rule.key);
      rule.key = key;
      if (rules.exists(key)) return ST_EXISTS;
      c = class_of(key);
      rule_class[key] = c;
      if (c >= 0) class_rules[c]++;
      if (room_certain(key)) place[key] = PLACE_BANKS;
      else if (no_room_certain(key)) place[key] = PLACE_OVF;
      else place[key] = PLACE_UNSURE;
      if (place[key] == PLACE_OVF) ovf_rules++;
      if (place[key] == PLACE_BANKS) bank_class[c]++;
      if (place[key] == PLACE_UNSURE) begin
        unsure_rules++;
        unsure_class[c]++;
      end
      if (place[key] != PLACE_OVF) begin
        int rows[$];
        candidate_rows(c, key, rows);
        rule_rows[key] = rows;
        foreach (rows[i]) row_keys[rows[i]][key] = 1;
      end
      rules[key] = rule;
      table_keys[table_index(key.family, int'(key.table_id))][key] = 1;
      return ST_OK;
    endfunction

    function int remove(acl_key_t key);
      int c;
      key = acl_norm(key);
      if (!rules.exists(key)) return ST_NOT_FOUND;
      rules.delete(key);
      table_keys[table_index(key.family, int'(key.table_id))].delete(key);
      c = rule_class[key];
      if (c >= 0) class_rules[c]--;
      if (place[key] == PLACE_OVF) ovf_rules--;
      if (place[key] == PLACE_BANKS) bank_class[c]--;
      if (place[key] == PLACE_UNSURE) begin
        unsure_rules--;
        unsure_class[c]--;
      end
      if (rule_rows.exists(key)) begin
        foreach (rule_rows[key][i]) row_keys[rule_rows[key][i]].delete(key);
        rule_rows.delete(key);
      end
      place.delete(key);
      rule_class.delete(key);
      return ST_OK;
    endfunction

    function int modify(acl_key_t key, int acl_priority, int acl_result);
      key = acl_norm(key);
      if (!rules.exists(key)) return ST_NOT_FOUND;
      rules[key].acl_priority = PRIORITY_BITS'(acl_priority);
      rules[key].acl_result = ACL_RESULT_BITS'(acl_result);
      return ST_OK;
    endfunction

    // FLUSH_ACL removes every rule of the table in both families
    function void flush(int table_id);
      acl_key_t keys[$];
      for (int family = 0; family < 2; family++)
        if (table_keys.exists(table_index(family[0], table_id)))
          foreach (table_keys[table_index(family[0], table_id)][k]) keys.push_back(k);
      foreach (keys[i]) void'(remove(keys[i]));
    endfunction

    // Statuses the engine may return for cmd, given the committed state.
    // FULL needs a full ACL overflow store, so it is refused while the
    // certain and unsure entries together are fewer than ACL_OVF_DEPTH, and
    // for a class rule that certainly has a free candidate row.
    function bit [NUM_STATUS-1:0] allowed_status(acl_cmd_t cmd);
      if (cmd.malformed) return 1 << ST_BAD_COMMAND;
      if (en_state == 0) return 1 << ST_DISABLED;
      if (en_state == 2) return (1 << ST_DISABLED) | rule_status(cmd);
      return rule_status(cmd);
    endfunction

    function bit [NUM_STATUS-1:0] rule_status(acl_cmd_t cmd);
      acl_key_t key;
      int c;
      if (cmd.op == OP_ACL_FLUSH) return 1 << ST_OK;
      key = acl_norm(cmd.rule.key);
      if (cmd.op != OP_ACL_INS) return present(key) ? 1 << ST_OK : 1 << ST_NOT_FOUND;
      if (present(key)) return 1 << ST_EXISTS;
      c = class_of(key);
      if (c >= 0 && room_certain(key)) return 1 << ST_OK;
      if (no_room_certain(key) && ovf_rules >= ACL_OVF_DEPTH) return 1 << ST_FULL;
      if (ovf_rules + unsure_rules < ACL_OVF_DEPTH) return 1 << ST_OK;
      if (c >= 0 && !no_room_certain(key) && dense(c) &&
          class_rules[c] + 1 <= FULL_FILL * class_capacity(c))
        return 1 << ST_OK;
      return (1 << ST_OK) | (1 << ST_FULL);
    endfunction

    // Commit a completed command
    function void apply(acl_cmd_t cmd, int status);
      if (status != ST_OK) return;
      case (cmd.op)
        OP_ACL_INS: void'(insert(cmd.rule));
        OP_ACL_DEL: void'(remove(cmd.rule.key));
        OP_ACL_MOD: void'(modify(cmd.rule.key, int'(cmd.rule.acl_priority),
                                    int'(cmd.rule.acl_result)));
        OP_ACL_FLUSH: flush(cmd.table_id);
        default: ;
      endcase
    endfunction

    // Matching rules of the committed state with the first upto pending
    // commands applied, the inserts among them skipped when skip_inserts
    // is set (an insert may yet complete FULL)
    function void matching_after(acl_search_t search, int upto, bit skip_inserts,
                                 checker_pool_t sport_pool, checker_pool_t dport_pool,
                                 ref acl_rule_t found[acl_key_t]);
      int t;
      found.delete();
      t = table_index(search.family, int'(search.table_id));
      if (table_keys.exists(t))
        foreach (table_keys[t][k])
          if (acl_match(k, search, sport_pool, dport_pool)) found[k] = rules[k];
      for (int i = 0; i < upto; i++) begin
        acl_cmd_t cmd;
        acl_key_t key;
        cmd = pending[i];
        if (cmd.malformed) continue;
        if (cmd.op == OP_ACL_FLUSH) begin
          if (cmd.table_id == int'(search.table_id)) found.delete();
          continue;
        end
        key = acl_norm(cmd.rule.key);
        if (!acl_match(key, search, sport_pool, dport_pool)) continue;
        case (cmd.op)
          OP_ACL_INS: if (!found.exists(key) && !skip_inserts) found[key] = acl_rule(
              key, int'(cmd.rule.acl_priority), int'(cmd.rule.acl_result));
          OP_ACL_DEL: found.delete(key);
          OP_ACL_MOD:
          if (found.exists(key)) begin
            found[key].acl_priority = cmd.rule.acl_priority;
            found[key].acl_result = cmd.rule.acl_result;
          end
          default: ;
        endcase
      end
    endfunction

    // Every highest-priority rule of found, added to list once each
    function void add_best(ref acl_rule_t found[acl_key_t], ref acl_answer_t list[$]);
      int best;
      best = -1;
      foreach (found[k]) if (int'(found[k].acl_priority) > best) best = int'(found[k].acl_priority);
      if (best < 0) add_answer(ACL_MISS, list);
      else
        foreach (found[k])
          if (int'(found[k].acl_priority) == best)
            add_answer('{1, found[k].acl_result, found[k].acl_priority}, list);
    endfunction

    function void add_answer(acl_answer_t answer, ref acl_answer_t list[$]);
      foreach (list[i]) if (list[i] == answer) return;
      list.push_back(answer);
    endfunction

    // Acceptable results of a search on the committed state: the highest
    // priority matching rule, every one of a tie
    function void lookup(acl_search_t search, ref acl_answer_t list[$]);
      acl_rule_t found[acl_key_t];
      list.delete();
      if (en_state == 0) begin
        list.push_back(ACL_MISS);
        return;
      end
      matching_after(search, 0, 0, checkers[POOL_SPORT], checkers[POOL_DPORT], found);
      add_best(found, list);
    endfunction

    // Every result a search may see, given the commands still in flight
    function void answers(acl_search_t search, ref acl_answer_t list[$]);
      acl_rule_t found[acl_key_t];
      list.delete();
      if (en_state != 1) list.push_back(ACL_MISS);
      if (en_state == 0) return;
      for (int upto = 0; upto <= pending.size(); upto++)
        for (int skip = 0; skip < 2; skip++) begin
          matching_after(search, upto, skip[0], checkers[POOL_SPORT], checkers[POOL_DPORT], found);
          add_best(found, list);
        end
    endfunction

    // A search accepted while a write of value to checker n of pool is
    // outstanding sees the whole old or the whole new register, so its result
    // is in old_list or in new_list, never from a mix of the two. Both lists
    // allow for the commands in flight, as answers does.
    function void checker_write_answers(acl_search_t search, int pool, int n, bit [31:0] value,
                                        ref acl_answer_t old_list[$],
                                        ref acl_answer_t new_list[$]);
      checker_pool_t moved[2];
      acl_rule_t found[acl_key_t];
      old_list.delete();
      new_list.delete();
      if (en_state != 1) begin
        old_list.push_back(ACL_MISS);
        new_list.push_back(ACL_MISS);
      end
      if (en_state == 0) return;
      moved = checkers;
      moved[pool][n] = value;
      for (int upto = 0; upto <= pending.size(); upto++)
        for (int skip = 0; skip < 2; skip++) begin
          matching_after(search, upto, skip[0], checkers[POOL_SPORT], checkers[POOL_DPORT], found);
          add_best(found, old_list);
          matching_after(search, upto, skip[0], moved[POOL_SPORT], moved[POOL_DPORT], found);
          add_best(found, new_list);
        end
    endfunction

    function bit acceptable(acl_answer_t seen, acl_answer_t list[$]);
      foreach (list[i]) if (list[i] == seen) return 1;
      return 0;
    endfunction

    // A result seen with acl_error may have lost the rules of an
    // uncorrectable set, so it is a miss or some matching rule
    function bit degraded_ok(acl_search_t search, acl_answer_t seen);
      acl_rule_t found[acl_key_t];
      if (!seen.acl_hit) return 1;
      matching_after(search, 0, 0, checkers[POOL_SPORT], checkers[POOL_DPORT], found);
      foreach (found[k])
        if (found[k].acl_priority == seen.acl_priority && found[k].acl_result == seen.acl_result)
          return 1;
      return 0;
    endfunction

  endclass

endpackage
