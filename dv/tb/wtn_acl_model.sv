// ACL classification reference model
package wtn_acl_pkg;
  import wtn_tb_pkg::*;

  // ACL sizes and codes; ACL_ID_BITS, RANGE_CHECKERS and ACL_OVF_DEPTH come from wtn_tb_pkg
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

  // Payload bits of a stored rule as it stands
  function automatic acl_payload_t acl_stored_payload(acl_stored_t stored);
    acl_payload_t payload;
    localparam int TOP = ACL_RULE_BITS - 1;
    localparam int PREFIX = TOP - ACLR_PREFIX_OFF;
    payload = '0;
    payload[TOP-ACLR_TABLE_OFF-:ACL_TABLE_FIELD] = stored.table_field;
    payload[TOP-ACLR_DLEN_OFF-:LEN_BITS] = stored.dst_len;
    payload[TOP-ACLR_SLEN_OFF-:LEN_BITS] = stored.src_len;
    payload[TOP-ACLR_PROTO_OFF-:ACL_PROTO_BITS] = stored.proto;
    payload[TOP-ACLR_PKIND_OFF-:ACL_KIND_BITS] = stored.proto_kind;
    payload[TOP-ACLR_DKIND_OFF-:ACL_KIND_BITS] = stored.dport_kind;
    payload[TOP-ACLR_SKIND_OFF-:ACL_KIND_BITS] = stored.sport_kind;
    payload[TOP-ACLR_DPORT_OFF-:ACL_PORT_BITS] = stored.dport;
    payload[TOP-ACLR_SPORT_OFF-:ACL_PORT_BITS] = stored.sport;
    payload[TOP-ACLR_PRIO_OFF-:PRIORITY_BITS] = stored.acl_priority;
    payload[TOP-ACLR_RESULT_OFF-:NH_BITS] = stored.acl_result;
    case (stored.shape)
      TYPE_ACL_V4: begin
        payload[PREFIX-:V4_BITS] = stored.dst[ADDR_BITS-1-:V4_BITS];
        payload[PREFIX-V4_BITS-:V4_BITS] = stored.src[ADDR_BITS-1-:V4_BITS];
      end
      TYPE_ACL_V6_SHORT: begin
        payload[PREFIX-:V6_HALF] = stored.dst[ADDR_BITS-1-:V6_HALF];
        payload[PREFIX-V6_HALF-:V6_HALF] = stored.src[ADDR_BITS-1-:V6_HALF];
      end
      TYPE_ACL_V6_DST: payload[PREFIX-:V6_BITS] = stored.dst;
      TYPE_ACL_V6_SRC: payload[PREFIX-:V6_BITS] = stored.src;
      default: ;
    endcase
    return payload;
  endfunction

  // Payload bits that ACL_INSERT stores for a rule
  function automatic acl_payload_t acl_payload(acl_rule_t rule);
    acl_stored_t stored;
    acl_key_t key;
    key = acl_norm(rule.key);
    stored = '0;
    stored.shape = 3'(acl_shape(key));
    stored.table_field = ACL_TABLE_FIELD'(key.table_id);
    stored.dst_len = key.dst_len;
    stored.src_len = key.src_len;
    stored.proto = key.proto;
    stored.proto_kind = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
    stored.dport_kind = key.dport_kind;
    stored.sport_kind = key.sport_kind;
    stored.dport = key.dport;
    stored.sport = key.sport;
    stored.acl_priority = rule.acl_priority;
    stored.acl_result = rule.acl_result;
    stored.dst = key.dst;
    stored.src = key.src;
    return acl_stored_payload(stored);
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
    cmd.acl = 1;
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

  // Data words of a set holding stored as it stands, way 0 first; the
  // inverse of acl_row_state for a rule, and acl_row for what ACL_INSERT stores
  function automatic acl_row_t acl_stored_row(acl_stored_t stored);
    acl_row_t row;
    acl_payload_t payload;
    payload = acl_stored_payload(stored);
    for (int w = 0; w < WAYS; w++)
      row[w] = {1'b1, stored.shape,
                payload[ACL_RULE_BITS-1-w*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]};
    return row;
  endfunction

  // A rule beat (and the table id of its header or beat A) that ACL_INSERT,
  // ACL_DELETE, ACL_MODIFY and WRITE_SLOT of an ACL overflow entry accept;
  // any other completes BAD_COMMAND
  function automatic bit acl_rule_beat_ok(bit family, int table_id, beat_t beat);
    if (table_id < 0 || table_id >= ACL_TABLES) return 0;
    if (int'(beat[63:56]) > family_bits(family) || int'(beat[55:48]) > family_bits(family))
      return 0;
    if (beat[37:36] > SPEC_EXACT || beat[35:34] > SPEC_RANGE || beat[33:32] > SPEC_RANGE) return 0;
    if (beat[35:34] == SPEC_RANGE && int'(beat[31:16]) >= RANGE_CHECKERS) return 0;
    if (beat[33:32] == SPEC_RANGE && int'(beat[15:0]) >= RANGE_CHECKERS) return 0;
    return 1;
  endfunction

  // acl_error of a search: must be 0, must be 1, or either while a repair
  // may be under way
  localparam int ACL_ERROR_NEVER = 0;
  localparam int ACL_ERROR_MUST = 1;
  localparam int ACL_ERROR_EITHER = 2;

  // Fault of one way of an ACL bank set, as a test injects and sees it
  // repaired: WAY_REPAIRING from when a repair may have rewritten the way
  // until no search in flight can have read the old word
  localparam int WAY_CLEAN = 0;
  localparam int WAY_CORRECTABLE = 1;
  localparam int WAY_UNCORRECTABLE = 2;
  localparam int WAY_REPAIRING = 3;

  // One copy of a rule that a search can match. Only a findable copy is
  // seen by ACL commands, and then its key is the identity.
  typedef struct packed {
    acl_rule_t rule;
    bit findable;
  } acl_copy_t;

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

    // Cleared by a test whose sets hold what the model is not told of, so
    // that no candidate row is taken as certainly free or certainly full
    bit rows_known = 1;

    // Stored-row view, for tests that use WRITE_SLOT or inject faults. The
    // first write_way, write_row, load_row, write_ovf_entry, load_ovf_entry
    // or set_way_fault turns it on, and it stays on, empty after
    // clear_rules. Recorded sets (row = bank * SETS + set) and ACL overflow
    // entries are then held as written, and searches, commands, flushes,
    // bounds and the error flag take them as they stand. Tests that never
    // call these keep the committed-rule view unchanged.
    //
    // A rule placed by ACL_INSERT stays in rules, with no set. Before a test
    // writes a way of, or marks a fault in, a set that may hold such a rule,
    // it records the set from the backdoor with load_row, which takes the
    // rule into the set (load_ovf_entry does the same for an ACL overflow
    // entry). An insert may move a recorded rule of its class, so after one
    // the bounds take that rule to be in its own set or any of its candidate
    // sets (unsettled), and a test loads a set again before writing a way of
    // it.
    bit stored_view;
    acl_row_t slot_rows[int];
    bit unsettled[int];
    int way_faults[int];
    acl_rule_t ovf_slots[int];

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
      slot_rows.delete();
      unsettled.delete();
      way_faults.delete();
      ovf_slots.delete();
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
      low = bank_class[c] * WAYS + stored_slots(c);
      high = (bank_class[c] + unsure_class[c]) * WAYS + stored_slots(c);
    endfunction

    function void ovf_count_bounds(output int low, output int high);
      low = ovf_used();
      high = ovf_used() + unsure_rules < ACL_OVF_DEPTH ? ovf_used() + unsure_rules : ACL_OVF_DEPTH;
    endfunction

    // ACL overflow entries certainly taken
    function int ovf_used();
      return ovf_rules + ovf_slots.num();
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
      if (stored_view) return stored_room_certain(rows);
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
      if (stored_view) held += stored_held(own);
      return held >= own.num();
    endfunction

    // The identity is found by ACL commands: committed by ACL_INSERT, or
    // recorded in one of its candidate sets or in an ACL overflow entry
    function bit present(acl_key_t key);
      int rows[$];
      int entries[$];
      key = acl_norm(key);
      if (rules.exists(key)) return 1;
      if (!stored_view) return 0;
      find_copies(key, rows, entries);
      return rows.size() + entries.size() > 0;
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
      if (present(key)) return ST_EXISTS;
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
      if (stored_view && c >= 0 && place[key] != PLACE_OVF) after_insert(c);
      return ST_OK;
    endfunction

    // ACL_DELETE removes every copy that ACL commands find
    function int remove(acl_key_t key);
      int rows[$];
      int entries[$];
      bit found;
      key = acl_norm(key);
      found = rules.exists(key);
      if (found) drop_unplaced(key);
      if (stored_view) begin
        find_copies(key, rows, entries);
        foreach (rows[i]) clear_row(rows[i]);
        foreach (entries[i]) ovf_slots.delete(entries[i]);
        if (rows.size() + entries.size() > 0) found = 1;
      end
      return found ? ST_OK : ST_NOT_FOUND;
    endfunction

    // Forget a committed rule that has no recorded place
    function void drop_unplaced(acl_key_t key);
      int c;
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
    endfunction

    // ACL_MODIFY rewrites every copy that ACL commands find
    function int modify(acl_key_t key, int acl_priority, int acl_result);
      int rows[$];
      int entries[$];
      bit found;
      key = acl_norm(key);
      found = rules.exists(key);
      if (found) begin
        rules[key].acl_priority = PRIORITY_BITS'(acl_priority);
        rules[key].acl_result = ACL_RESULT_BITS'(acl_result);
      end
      if (stored_view) begin
        find_copies(key, rows, entries);
        foreach (rows[i]) begin
          bit moved;
          moved = unsettled.exists(rows[i]);
          clear_row(rows[i]);
          slot_rows[rows[i]] = acl_row(acl_rule(key, acl_priority, acl_result));
          if (moved) unsettled[rows[i]] = 1;
        end
        foreach (entries[i]) ovf_slots[entries[i]] = acl_rule(key, acl_priority, acl_result);
        if (rows.size() + entries.size() > 0) found = 1;
      end
      return found ? ST_OK : ST_NOT_FOUND;
    endfunction

    // FLUSH_ACL removes every rule of the table in both families. Recorded
    // sets of ACL banks holding a rule whose table field is the table are
    // emptied, wherever they are, and any other set is left as it stands.
    function void flush(int table_id);
      acl_key_t keys[$];
      int rows[$];
      int entries[$];
      for (int family = 0; family < 2; family++)
        if (table_keys.exists(table_index(family[0], table_id)))
          foreach (table_keys[table_index(family[0], table_id)][k]) keys.push_back(k);
      foreach (keys[i]) void'(remove(keys[i]));
      foreach (slot_rows[r]) begin
        acl_stored_t stored;
        if (owner_of(r / SETS) >= 0 && stored_state(r, stored) == ROW_RULE &&
            int'(stored.table_field) == table_id)
          rows.push_back(r);
      end
      foreach (ovf_slots[e]) if (int'(ovf_slots[e].key.table_id) == table_id) entries.push_back(e);
      foreach (rows[i]) clear_row(rows[i]);
      foreach (entries[i]) ovf_slots.delete(entries[i]);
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
      if (no_room_certain(key) && ovf_used() >= ACL_OVF_DEPTH) return 1 << ST_FULL;
      if (ovf_used() + unsure_rules < ACL_OVF_DEPTH) return 1 << ST_OK;
      if (c >= 0 && !no_room_certain(key) && dense(c) &&
          class_rules[c] + stored_rules(c) + 1 <= FULL_FILL * class_capacity(c))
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
      acl_copy_t base[$];
      list.delete();
      if (en_state == 0) begin
        list.push_back(ACL_MISS);
        return;
      end
      if (stored_view) base_copies(search, checkers[POOL_SPORT], checkers[POOL_DPORT], base);
      prefix_answers(search, 0, 0, checkers[POOL_SPORT], checkers[POOL_DPORT], base, list);
    endfunction

    // Every result a search may see, given the commands still in flight
    function void answers(acl_search_t search, ref acl_answer_t list[$]);
      answers_in(search, checkers[POOL_SPORT], checkers[POOL_DPORT], list);
    endfunction

    // As answers, with the checker pools given, so that a harness can ask for
    // the sets of the old and of the new range without touching checkers
    function void answers_in(acl_search_t search, checker_pool_t sport_pool,
                             checker_pool_t dport_pool, ref acl_answer_t list[$]);
      acl_copy_t base[$];
      list.delete();
      if (en_state != 1) list.push_back(ACL_MISS);
      if (en_state == 0) return;
      if (stored_view) base_copies(search, sport_pool, dport_pool, base);
      for (int upto = 0; upto <= pending.size(); upto++)
        for (int skip = 0; skip < 2; skip++)
          prefix_answers(search, upto, skip[0], sport_pool, dport_pool, base, list);
    endfunction

    // Results with exactly the first upto commands in flight applied, with
    // and without their inserts, for checking a search's route and ACL
    // results as a pair taken from one prefix of the harness's own list
    function void answers_upto(acl_search_t search, int upto, checker_pool_t sport_pool,
                               checker_pool_t dport_pool, ref acl_answer_t list[$]);
      acl_copy_t base[$];
      list.delete();
      if (en_state != 1) list.push_back(ACL_MISS);
      if (en_state == 0) return;
      if (stored_view) base_copies(search, sport_pool, dport_pool, base);
      for (int skip = 0; skip < 2; skip++)
        prefix_answers(search, upto, skip[0], sport_pool, dport_pool, base, list);
    endfunction

    // Best answers after the first upto pending commands, added to list. In
    // the stored-row view base holds the copies of base_copies.
    function void prefix_answers(acl_search_t search, int upto, bit skip_inserts,
                                 checker_pool_t sport_pool, checker_pool_t dport_pool,
                                 acl_copy_t base[$], ref acl_answer_t list[$]);
      if (stored_view) begin
        acl_copy_t found[$];
        found = base;
        copies_after(search, upto, skip_inserts, sport_pool, dport_pool, found);
        add_best_copies(found, list);
      end
      else begin
        acl_rule_t found[acl_key_t];
        matching_after(search, upto, skip_inserts, sport_pool, dport_pool, found);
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
      checker_write_answers_in(search, checkers[POOL_SPORT], checkers[POOL_DPORT], pool, n, value,
                               old_list, new_list);
    endfunction

    // As checker_write_answers, from the old pools given
    function void checker_write_answers_in(acl_search_t search, checker_pool_t sport_pool,
                                           checker_pool_t dport_pool, int pool, int n,
                                           bit [31:0] value, ref acl_answer_t old_list[$],
                                           ref acl_answer_t new_list[$]);
      answers_in(search, sport_pool, dport_pool, old_list);
      if (pool == POOL_SPORT) sport_pool[n] = value;
      else dport_pool[n] = value;
      answers_in(search, sport_pool, dport_pool, new_list);
    endfunction

    function bit acceptable(acl_answer_t seen, acl_answer_t list[$]);
      foreach (list[i]) if (list[i] == seen) return 1;
      return 0;
    endfunction

    // A result seen with acl_error may have lost the rules of an
    // uncorrectable set, so it is a miss or some matching rule
    function bit degraded_ok(acl_search_t search, acl_answer_t seen);
      if (!seen.acl_hit) return 1;
      if (stored_view) begin
        acl_copy_t copies[$];
        base_copies(search, checkers[POOL_SPORT], checkers[POOL_DPORT], copies);
        foreach (copies[i])
          if (copies[i].rule.acl_priority == seen.acl_priority &&
              copies[i].rule.acl_result == seen.acl_result)
            return 1;
      end
      else begin
        acl_rule_t found[acl_key_t];
        matching_after(search, 0, 0, checkers[POOL_SPORT], checkers[POOL_DPORT], found);
        foreach (found[k])
          if (found[k].acl_priority == seen.acl_priority && found[k].acl_result == seen.acl_result)
            return 1;
      end
      return 0;
    endfunction

    // Stored-row view

    function int row_index(int bank, int set);
      return bank * SETS + set;
    endfunction

    // ACL class owning a bank, or -1
    function int owner_of(int bank);
      foreach (classes[c])
        if (classes[c].enabled)
          foreach (classes[c].banks[i]) if (classes[c].banks[i] == bank) return c;
      return -1;
    endfunction

    // WRITE_SLOT of one way: new data and fresh check bits
    function void write_way(int bank, int set, int way, bit [SLOT_DATA_BITS-1:0] data);
      int row;
      row = record_row(bank, set);
      slot_rows[row][way] = data;
      way_faults.delete(row * WAYS + way);
      unsettled.delete(row);
    endfunction

    // WAYS WRITE_SLOTs, way 0 first
    function void write_row(int bank, int set, acl_row_t data);
      for (int w = 0; w < WAYS; w++) write_way(bank, set, w, data[w]);
    endfunction

    // A set as the backdoor shows it (corrected data), faults kept. A rule
    // committed by ACL_INSERT that the set holds is taken into it.
    function void load_row(int bank, int set, acl_row_t data);
      acl_stored_t stored;
      acl_key_t key;
      int row;
      row = record_row(bank, set);
      slot_rows[row] = data;
      unsettled.delete(row);
      if (stored_state(row, stored) == ROW_RULE && row_findable(row, stored, key) &&
          rules.exists(key) && place[key] != PLACE_OVF)
        drop_unplaced(key);
    endfunction

    // WRITE_SLOT of a well-formed ACL overflow entry, stored as ACL_INSERT
    // stores the rule; valid 0 empties the entry
    function void write_ovf_entry(int entry, bit valid, acl_rule_t rule);
      stored_view = 1;
      if (valid) ovf_slots[entry] = acl_rule(rule.key, int'(rule.acl_priority),
                                             int'(rule.acl_result));
      else ovf_slots.delete(entry);
    endfunction

    // An ACL overflow entry as the backdoor shows it. A rule committed by
    // ACL_INSERT that it holds is taken into it.
    function void load_ovf_entry(int entry, bit valid, acl_rule_t rule);
      acl_key_t key;
      write_ovf_entry(entry, valid, rule);
      key = acl_norm(rule.key);
      if (valid && rules.exists(key) && place[key] != PLACE_BANKS) drop_unplaced(key);
    endfunction

    // Fault of a way, WAY_CLEAN once the backdoor shows it repaired and no
    // search in flight can have read it before
    function void set_way_fault(int bank, int set, int way, int fault);
      int row;
      row = record_row(bank, set);
      if (fault == WAY_CLEAN) way_faults.delete(row * WAYS + way);
      else way_faults[row*WAYS+way] = fault;
    endfunction

    function int way_fault(int row, int way);
      return way_faults.exists(row * WAYS + way) ? way_faults[row*WAYS+way] : WAY_CLEAN;
    endfunction

    function int record_row(int bank, int set);
      acl_row_t empty;
      int row;
      stored_view = 1;
      row = row_index(bank, set);
      foreach (empty[w]) empty[w] = '0;
      if (!slot_rows.exists(row)) slot_rows[row] = empty;
      return row;
    endfunction

    // A row write (delete, modify, flush, insert) gives every way fresh
    // check bits
    function void clear_row(int row);
      unsettled.delete(row);
      foreach (slot_rows[row][w]) begin
        slot_rows[row][w] = '0;
        way_faults.delete(row * WAYS + w);
      end
    endfunction

    // A recorded set as it stands: free, a rule (then stored holds it) or
    // other. A set with an uncorrectable way is neither free nor a rule.
    function int stored_state(int row, output acl_stored_t stored);
      int state;
      stored = '0;
      if (!slot_rows.exists(row)) return ROW_FREE;
      state = acl_row_state(slot_rows[row], stored);
      for (int w = 0; w < WAYS; w++) if (way_fault(row, w) == WAY_UNCORRECTABLE) state = ROW_OTHER;
      return state;
    endfunction

    function int row_state(int bank, int set);
      acl_stored_t stored;
      return stored_state(row_index(bank, set), stored);
    endfunction

    // A recorded rule that ACL commands find: stored exactly as ACL_INSERT
    // stores its identity, in one of that identity's candidate sets
    function bit row_findable(int row, acl_stored_t stored, output acl_key_t key);
      acl_rule_t rule;
      int c;
      rule = acl_stored_rule(stored);
      key = acl_norm(rule.key);
      if (acl_stored(rule) != stored) return 0;
      c = class_of(key);
      if (c < 0) return 0;
      foreach (classes[c].banks[i])
        if (classes[c].banks[i] == row / SETS)
          return row % SETS == int'(rule_set(c, key, classes[c].banks[i]));
      return 0;
    endfunction

    // A recorded rule that an insert may move: its own fields give the
    // class that owns its bank
    function bit row_movable(int row, acl_stored_t stored);
      acl_rule_t rule;
      int c;
      c = owner_of(row / SETS);
      rule = acl_stored_rule(stored);
      return c >= 0 && class_of(rule.key) == c;
    endfunction

    // Sets where a movable recorded rule may be by now: its own, and after
    // an insert of its class its candidate sets as well
    function void movable_places(int row, acl_stored_t stored, ref int places[$]);
      if (unsettled.exists(row)) movable_reach(row, stored, places);
      else begin
        places.delete();
        places.push_back(row);
      end
    endfunction

    // Sets that a movable recorded rule may be in or be moved to
    function void movable_reach(int row, acl_stored_t stored, ref int places[$]);
      acl_rule_t rule;
      rule = acl_stored_rule(stored);
      candidate_rows(owner_of(row / SETS), acl_norm(rule.key), places);
      places.push_back(row);
    endfunction

    // A recorded set that an insert neither fills nor empties
    function bit row_fixed(int row);
      acl_stored_t stored;
      int state;
      state = stored_state(row, stored);
      if (state == ROW_FREE) return 0;
      return state == ROW_OTHER || !row_movable(row, stored);
    endfunction

    // Recorded copies that ACL commands find: candidate sets and entries
    function void find_copies(acl_key_t key, ref int rows[$], ref int entries[$]);
      int candidates[$];
      int c;
      rows.delete();
      entries.delete();
      key = acl_norm(key);
      c = class_of(key);
      if (c >= 0) candidate_rows(c, key, candidates);
      foreach (candidates[i]) begin
        acl_stored_t stored;
        acl_key_t held;
        if (stored_state(candidates[i], stored) == ROW_RULE &&
            row_findable(candidates[i], stored, held) && held == key)
          rows.push_back(candidates[i]);
      end
      foreach (ovf_slots[e]) if (ovf_slots[e].key == key) entries.push_back(e);
    endfunction

    // Some candidate row is certainly free. Rows held by fixed sets are out;
    // of the others, each committed rule with no set and each movable
    // recorded rule takes one of the rows it may be in.
    function bit stored_room_certain(int rows[$]);
      bit open[int];
      bit named[int];
      bit counted[acl_key_t];
      int occupants;
      foreach (rows[i]) if (!row_fixed(rows[i])) open[rows[i]] = 1;
      if (open.num() == 0) return 0;
      occupants = 0;
      foreach (open[r]) begin
        if (!row_keys.exists(r)) continue;
        foreach (row_keys[r][k]) begin
          if (counted.exists(k)) continue;
          counted[k] = 1;
          occupants++;
          foreach (rule_rows[k][j]) named[rule_rows[k][j]] = 1;
        end
      end
      foreach (slot_rows[r]) begin
        acl_stored_t stored;
        int places[$];
        bit near;
        if (stored_state(r, stored) != ROW_RULE || !row_movable(r, stored)) continue;
        movable_places(r, stored, places);
        near = 0;
        foreach (places[j]) if (open.exists(places[j])) near = 1;
        if (!near) continue;
        occupants++;
        foreach (places[j]) named[places[j]] = 1;
      end
      foreach (open[r]) if (!named.exists(r)) return 1;
      return occupants < open.num();
    endfunction

    // Rows of own certainly taken by recorded sets: fixed ones, and one for
    // each movable recorded rule that can only be among them
    function int stored_held(bit own[int]);
      int held;
      held = 0;
      foreach (own[r]) held += row_fixed(r);
      foreach (slot_rows[r]) begin
        acl_stored_t stored;
        int places[$];
        bit enclosed;
        if (stored_state(r, stored) != ROW_RULE || !row_movable(r, stored)) continue;
        movable_reach(r, stored, places);
        enclosed = 1;
        foreach (places[j]) if (!own.exists(places[j])) enclosed = 0;
        held += enclosed;
      end
      return held;
    endfunction

    // Valid ways of recorded sets in the banks of class c
    function int stored_slots(int c);
      int slots;
      slots = 0;
      foreach (slot_rows[r])
        if (owner_of(r / SETS) == c)
          foreach (slot_rows[r][w]) slots += slot_rows[r][w][SLOT_VALID_BIT];
      return slots;
    endfunction

    // Recorded rules of class c in its banks; other contents are no rule
    function int stored_rules(int c);
      int count;
      count = 0;
      foreach (slot_rows[r]) begin
        acl_stored_t stored;
        if (owner_of(r / SETS) == c && stored_state(r, stored) == ROW_RULE &&
            row_movable(r, stored))
          count++;
      end
      return count;
    endfunction

    // An insert of class c may have moved a rule of the class, and may have
    // written a free set or the old set of a moved rule, in which case a
    // correctable way there got fresh check bits
    function void after_insert(int c);
      foreach (slot_rows[r]) begin
        acl_stored_t stored;
        int state;
        if (owner_of(r / SETS) != c) continue;
        state = stored_state(r, stored);
        if (state == ROW_OTHER || (state == ROW_RULE && !row_movable(r, stored))) continue;
        if (state == ROW_RULE) unsettled[r] = 1;
        for (int w = 0; w < WAYS; w++)
          if (way_fault(r, w) == WAY_CORRECTABLE) way_faults[r*WAYS+w] = WAY_REPAIRING;
      end
    endfunction

    // Copies on the committed state that match the search: committed rules
    // with no set, recorded rules in the sets the search reads (an
    // uncorrectable way hides a rule), and recorded ACL overflow entries
    function void base_copies(acl_search_t search, checker_pool_t sport_pool,
                              checker_pool_t dport_pool, ref acl_copy_t found[$]);
      int rows[$];
      int t;
      found.delete();
      t = table_index(search.family, int'(search.table_id));
      if (table_keys.exists(t))
        foreach (table_keys[t][k])
          if (acl_match(k, search, sport_pool, dport_pool)) found.push_back('{rules[k], 1'b1});
      search_rows(search, rows);
      foreach (rows[i]) begin
        acl_stored_t stored;
        acl_key_t key;
        if (stored_state(rows[i], stored) == ROW_RULE &&
            acl_stored_match(stored, search, sport_pool, dport_pool))
          found.push_back('{acl_stored_rule(stored), row_findable(rows[i], stored, key)});
      end
      foreach (ovf_slots[e])
        if (acl_match(ovf_slots[e].key, search, sport_pool, dport_pool))
          found.push_back('{ovf_slots[e], 1'b1});
    endfunction

    // The first upto pending commands applied to copies, as matching_after
    // does to rules. Only findable copies take part in commands, and an
    // insert adds a copy only when no findable one has its identity, since
    // every findable copy of an identity that matches the search is seen.
    function void copies_after(acl_search_t search, int upto, bit skip_inserts,
                               checker_pool_t sport_pool, checker_pool_t dport_pool,
                               ref acl_copy_t found[$]);
      for (int i = 0; i < upto; i++) begin
        acl_cmd_t cmd;
        acl_key_t key;
        bit held;
        cmd = pending[i];
        if (cmd.malformed) continue;
        if (cmd.op == OP_ACL_FLUSH) begin
          if (cmd.table_id == int'(search.table_id)) found.delete();
          continue;
        end
        key = acl_norm(cmd.rule.key);
        if (!acl_match(key, search, sport_pool, dport_pool)) continue;
        held = 0;
        for (int j = found.size() - 1; j >= 0; j--) begin
          if (!found[j].findable || acl_norm(found[j].rule.key) != key) continue;
          held = 1;
          if (cmd.op == OP_ACL_DEL) found.delete(j);
          else if (cmd.op == OP_ACL_MOD) begin
            found[j].rule.acl_priority = cmd.rule.acl_priority;
            found[j].rule.acl_result = cmd.rule.acl_result;
          end
        end
        if (cmd.op == OP_ACL_INS && !held && !skip_inserts)
          found.push_back('{acl_rule(key, int'(cmd.rule.acl_priority),
                                     int'(cmd.rule.acl_result)), 1'b1});
      end
    endfunction

    function void add_best_copies(ref acl_copy_t found[$], ref acl_answer_t list[$]);
      int best;
      best = -1;
      foreach (found[i])
        if (int'(found[i].rule.acl_priority) > best) best = int'(found[i].rule.acl_priority);
      if (best < 0) add_answer(ACL_MISS, list);
      else
        foreach (found[i])
          if (int'(found[i].rule.acl_priority) == best)
            add_answer('{1, found[i].rule.acl_result, found[i].rule.acl_priority}, list);
    endfunction

    // acl_error of a search: 1 when a set it reads holds a faulty way, 0
    // when none does or the engine is disabled, and either while a repair
    // may be under way or the enable is changing
    function int error_expect(acl_search_t search);
      int rows[$];
      int level;
      if (en_state == 0) return ACL_ERROR_NEVER;
      level = ACL_ERROR_NEVER;
      search_rows(search, rows);
      foreach (rows[i])
        for (int w = 0; w < WAYS; w++)
          case (way_fault(rows[i], w))
            WAY_CORRECTABLE, WAY_UNCORRECTABLE: level = ACL_ERROR_MUST;
            WAY_REPAIRING: if (level == ACL_ERROR_NEVER) level = ACL_ERROR_EITHER;
            default: ;
          endcase
      if (en_state == 2 && level == ACL_ERROR_MUST) level = ACL_ERROR_EITHER;
      return level;
    endfunction

    // Whether a seen acl_error is allowed by error_expect
    function bit error_ok(int expected, bit seen);
      return expected == ACL_ERROR_EITHER || seen == (expected == ACL_ERROR_MUST);
    endfunction

    // Rules certainly in the ACL overflow store: committed with no class or
    // no room, and recorded entries
    function void ovf_certain(ref acl_rule_t list[$]);
      list.delete();
      foreach (place[k]) if (place[k] == PLACE_OVF) list.push_back(rules[k]);
      foreach (ovf_slots[e]) list.push_back(ovf_slots[e]);
    endfunction

    // Register words of the class plan

    function bit [31:0] acl_cfg_word(int c);
      bit [31:0] word;
      word = '0;
      word[ACFG_FAMILY_BIT] = classes[c].family;
      word[ACFG_PROTO_BIT] = classes[c].exact_proto;
      word[ACFG_DPORT_BIT] = classes[c].exact_dport;
      word[ACFG_SPORT_BIT] = classes[c].exact_sport;
      word[ACFG_ENABLED_BIT] = classes[c].enabled;
      return word;
    endfunction

    function bit [31:0] acl_len_word(int c);
      bit [31:0] word;
      word = '0;
      word[ALEN_DMIN_LSB+:8] = 8'(classes[c].dst_min);
      word[ALEN_DMAX_LSB+:8] = 8'(classes[c].dst_max);
      word[ALEN_SMIN_LSB+:8] = 8'(classes[c].src_min);
      word[ALEN_SMAX_LSB+:8] = 8'(classes[c].src_max);
      return word;
    endfunction

    // BANK_OWNER of a bank that an ACL class lists, or 0
    function bit [31:0] bank_owner_word(int bank);
      foreach (classes[c])
        foreach (classes[c].banks[i])
          if (classes[c].banks[i] == bank) return {1'b1, 27'd0, 4'(ACL_OWNER_BASE + c)};
      return '0;
    endfunction

    // STATUS[19:16]: enabled ACL classes below the four banks of the
    // density figure
    function bit [NUM_ACL_CLASSES-1:0] acl_warn_bits();
      bit [NUM_ACL_CLASSES-1:0] bits;
      bits = '0;
      foreach (classes[c]) bits[c] = classes[c].enabled && classes[c].banks.size() < ACL_MIN_BANKS;
      return bits;
    endfunction

    // The ACL part of the enable check. A bank listed by a disabled class
    // stands for a BANK_OWNER naming it.
    function bit acl_enable_ok();
      foreach (classes[c]) begin
        int width;
        if (!classes[c].enabled) begin
          if (classes[c].banks.size() != 0) return 0;
          continue;
        end
        width = family_bits(classes[c].family);
        if (classes[c].dst_min > classes[c].dst_max || classes[c].src_min > classes[c].src_max)
          return 0;
        if (classes[c].dst_max > width || classes[c].src_max > width) return 0;
        if (classes[c].banks.size() == 0) return 0;
        if (classes[c].family == FAMILY_V6 && classes[c].dst_min > 0 && classes[c].src_min > 0 &&
            (classes[c].dst_min > V6_HALF || classes[c].src_min > V6_HALF))
          return 0;
      end
      return 1;
    endfunction

  endclass

endpackage
