// Search choice in wtn_cmp (best entry per bank, rule of each ACL bank) and wtn_ovf (longest entry)
module wtn_search_chk #(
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
    parameter ACL_OVF_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [8*25-1:0] class_cfg,
    input logic [NUM_BANKS*5-1:0] bank_owner,
    input logic s6_valid,
    input logic s6_search,
    input logic s6_family,
    input logic [VRF_BITS-1:0] s6_vrf,
    input logic [4*(V6_BITS-SET_BITS)-1:0] s6_class_tag,
    input logic s6_hide_valid,
    input logic [7:0] s6_hide_len,
    input logic [NUM_BANKS-1:0] s6_read,
    input logic [NUM_BANKS*WAYS*64-1:0] s6_data,
    input logic [NUM_BANKS*WAYS*2-1:0] s6_err,
    input logic [NUM_BANKS-1:0] s7_bank_hit,
    input logic [NUM_BANKS*8-1:0] s7_bank_len,
    input logic [NUM_BANKS*NH_BITS-1:0] s7_bank_nh,
    input logic [NUM_BANKS-1:0] s7_rpt_valid,
    input logic [NUM_BANKS*WAYS-1:0] s7_rpt_corr,
    input logic [NUM_BANKS*WAYS-1:0] s7_rpt_unc,
    input logic [7:0] s7_corr_count,
    input logic [7:0] s7_unc_count
);

  `include "wtn_defs.vh"

  localparam ENTRY_BITS = 4 * SLOT_PAYLOAD_BITS;

  // One entry starting at a way, decoded for the width of its class
  function automatic logic [LEN_BITS+NH_BITS:0] entry_match(
      input logic [1:0] kind, input logic [ENTRY_BITS-1:0] payload,
      input logic [TAG_BITS-1:0] search_tag, input logic [LEN_BITS-1:0] base_len,
      input logic [VRF_BITS-1:0] vrf, input logic hide_valid, input logic [LEN_BITS-1:0] hide_len);
    int len_bits;
    int tag_bits;
    logic [LEN_BITS-1:0] length;
    logic [NH_BITS-1:0] next_hop;
    logic match;
    logic [LEN_BITS-1:0] longer;
    int compared;
    int tag_top;
    case (kind)
      KIND_V4: begin
        len_bits = V4_LEN_BITS;
        tag_bits = V4_TAG_BITS;
      end
      KIND_V6S: begin
        len_bits = V6S_LEN_BITS;
        tag_bits = V6S_TAG_BITS;
      end
      default: begin
        len_bits = V6L_LEN_BITS;
        tag_bits = V6L_TAG_BITS;
      end
    endcase
    length = '0;
    for (int bit_index = 0; bit_index < len_bits; bit_index++)
    length[len_bits-1-bit_index] = payload[ENTRY_BITS-1-VRF_BITS-bit_index];
    tag_top  = ENTRY_BITS - 1 - VRF_BITS - len_bits;
    next_hop = '0;
    for (int bit_index = 0; bit_index < NH_BITS; bit_index++)
    next_hop[NH_BITS-1-bit_index] = payload[tag_top-tag_bits-bit_index];
    longer = (length > base_len) ? length : base_len;
    compared = int'(longer) - SET_BITS;
    match = payload[ENTRY_BITS-1-:VRF_BITS] == vrf && !(hide_valid && length == hide_len);
    for (int bit_index = 0; bit_index < tag_bits; bit_index++) begin
      if (bit_index < compared && payload[tag_top-bit_index] != search_tag[TAG_BITS-1-bit_index])
        match = 1'b0;
    end
    return {match, length, next_hop};
  endfunction

  // Expected best per bank: longest match, lowest way on a tie
  logic [NUM_BANKS-1:0] best_hit;
  logic [NUM_BANKS*LEN_BITS-1:0] best_len;
  logic [NUM_BANKS*NH_BITS-1:0] best_nh;

  logic [4:0] owner;
  logic [24:0] cfg;
  logic [1:0] kind;
  logic [LEN_BITS-1:0] base_len;
  logic live;
  int span;
  logic ok;
  logic [ENTRY_BITS-1:0] payload;
  logic [LEN_BITS+NH_BITS:0] found;
  logic [63:0] data;
  logic [2:0] slot_type;

  always_comb begin
    owner = '0;
    cfg = '0;
    kind = '0;
    base_len = '0;
    live = 1'b0;
    span = 1;
    ok = 1'b0;
    payload = '0;
    found = '0;
    data = '0;
    slot_type = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owner = bank_owner[bank*BO_BITS+:BO_BITS];
      cfg = class_cfg[owner[2:0]*25+:25];
      kind = !owner[2] ? KIND_V4 : (cfg[CC_MAX_LSB+:8] > 8'(V6_HALF)) ? KIND_V6L : KIND_V6S;
      base_len = (cfg[CC_MIN_LSB+:8] > cfg[CC_P_LSB+:8]) ? cfg[CC_MIN_LSB+:8] : cfg[CC_P_LSB+:8];
      live = s6_read[bank] && owner[BO_BITS-1] && !owner[BO_ACL_BIT] && cfg[CC_VALID_BIT] &&
          owner[2] == s6_family;
      best_hit[bank] = 1'b0;
      best_len[bank*LEN_BITS+:LEN_BITS] = '0;
      best_nh[bank*NH_BITS+:NH_BITS] = '0;
      for (int way = 0; way < WAYS; way++) begin
        span = (kind == KIND_V4) ? 1 : (kind == KIND_V6S) ? 2 : 4;
        ok = live && (way % span == 0) && (way + span <= WAYS);
        payload = '0;
        for (int part = 0; part < 4; part++) begin
          if (part < span && way + part < WAYS) begin
            data = s6_data[(bank*WAYS+way+part)*64+:64];
            slot_type = (kind == KIND_V4) ? TYPE_V4 : (kind == KIND_V6S) ?
                TYPE_V6S_0 + 3'(part) : TYPE_V6L_0 + 3'(part);
            if (!data[SLOT_VALID_BIT] || data[SLOT_TYPE_LSB+:3] != slot_type ||
                s6_err[(bank*WAYS+way+part)*2+:2] == ERR_UNC)
              ok = 1'b0;
            payload[ENTRY_BITS-1-part*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
                data[SLOT_PAYLOAD_BITS-1:0];
          end
        end
        found = entry_match(
          kind,
          payload,
          s6_class_tag[owner[1:0]*TAG_BITS+:TAG_BITS],
          base_len,
          s6_vrf,
          s6_hide_valid,
          s6_hide_len
        );
        if (ok && found[LEN_BITS+NH_BITS] && (!best_hit[bank] ||
            found[NH_BITS+:LEN_BITS] > best_len[bank*LEN_BITS+:LEN_BITS])) begin
          best_hit[bank] = 1'b1;
          best_len[bank*LEN_BITS+:LEN_BITS] = found[NH_BITS+:LEN_BITS];
          best_nh[bank*NH_BITS+:NH_BITS] = found[NH_BITS-1:0];
        end
      end
    end
  end

  a_bank_best :
  assert property (@(posedge clk) disable iff (!rst_n)
      s6_valid && s6_search |=> s7_bank_hit == $past(
      best_hit
  ) && s7_bank_len == $past(
      best_len
  ) && s7_bank_nh == $past(
      best_nh
  ));

  // Error counts come only from banks with a valid report in the same cycle,
  // so a reset leaves no count behind
  logic [7:0] reported_corr;
  logic [7:0] reported_unc;

  always_comb begin
    reported_corr = '0;
    reported_unc  = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (s7_rpt_valid[bank]) begin
        reported_corr += 8'($countones(s7_rpt_corr[bank*WAYS+:WAYS]));
        reported_unc  += 8'($countones(s7_rpt_unc[bank*WAYS+:WAYS]));
      end
    end
  end

  a_error_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      s7_corr_count == reported_corr && s7_unc_count == reported_unc);

endmodule

// Overflow store: longest covering entry, lowest entry on a tie
module wtn_search_ovf_chk #(
    parameter OVF_DEPTH = 128,
    parameter ADDR_BITS = 128,
    parameter VRF_BITS  = 10,
    parameter NH_BITS   = 20
) (
    input logic clk,
    input logic rst_n,
    input logic s3_valid,
    input logic s3_search,
    input logic s3_family,
    input logic [VRF_BITS-1:0] s3_vrf,
    input logic [ADDR_BITS-1:0] s3_addr,
    input logic [OVF_DEPTH-1:0] entry_valid,
    input logic [OVF_DEPTH-1:0] entry_family,
    input logic [OVF_DEPTH*VRF_BITS-1:0] entry_vrf,
    input logic [OVF_DEPTH*8-1:0] entry_len,
    input logic [OVF_DEPTH*ADDR_BITS-1:0] entry_prefix,
    input logic [OVF_DEPTH*NH_BITS-1:0] entry_nh,
    input logic s7_hit,
    input logic [7:0] s7_len,
    input logic [NH_BITS-1:0] s7_nh
);

  logic best_hit;
  logic [7:0] best_len;
  logic [NH_BITS-1:0] best_nh;
  logic covers;
  logic [7:0] length;

  always_comb begin
    best_hit = 1'b0;
    best_len = '0;
    best_nh  = '0;
    covers   = 1'b0;
    length   = '0;
    for (int entry = 0; entry < OVF_DEPTH; entry++) begin
      length = entry_len[entry*8+:8];
      covers = entry_valid[entry] && entry_family[entry] == s3_family &&
          entry_vrf[entry*VRF_BITS+:VRF_BITS] == s3_vrf;
      for (int position = 0; position < ADDR_BITS; position++) begin
        if (position < length &&
            entry_prefix[entry*ADDR_BITS+ADDR_BITS-1-position] != s3_addr[ADDR_BITS-1-position])
          covers = 1'b0;
      end
      if (covers && (!best_hit || length > best_len)) begin
        best_hit = 1'b1;
        best_len = length;
        best_nh  = entry_nh[entry*NH_BITS+:NH_BITS];
      end
    end
  end

  a_ovf_longest :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_search |-> ##4 s7_hit == $past(
      best_hit, 4
  ) && s7_len == $past(
      best_len, 4
  ) && s7_nh == $past(
      best_nh, 4
  ));

endmodule

// ACL banks in wtn_cmp: each bank's rule compared as the Rule layout of the
// specification reads it, and acl_error from the ACL banks read
module wtn_search_acl_chk #(
    parameter NUM_BANKS      = 16,
    parameter SET_BITS       = 12,
    parameter WAYS           = 4,
    parameter V4_BITS        = 32,
    parameter V6_BITS        = 128,
    parameter VRF_BITS       = 10,
    parameter NH_BITS        = 20,
    parameter OVF_DEPTH      = 128,
    parameter REPAIR_DEPTH   = 4,
    parameter ACL_ID_BITS    = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH  = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [4*37-1:0] acl_class_cfg,
    input logic [NUM_BANKS*5-1:0] bank_owner,
    input logic s6_valid,
    input logic s6_search,
    input logic s6_family,
    input logic [V6_BITS-1:0] s6_addr,
    input logic [ACL_ID_BITS+V6_BITS+55-1:0] s6_acl_key,
    input logic [RANGE_CHECKERS-1:0] s6_sport_hit,
    input logic [RANGE_CHECKERS-1:0] s6_dport_hit,
    input logic [NUM_BANKS-1:0] s6_read,
    input logic [NUM_BANKS*WAYS*64-1:0] s6_data,
    input logic [NUM_BANKS*WAYS*2-1:0] s6_err,
    input logic [NUM_BANKS-1:0] s7_acl_bank_hit,
    input logic [NUM_BANKS*16-1:0] s7_acl_bank_prio,
    input logic [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result,
    input logic s7_acl_error
);

  `include "wtn_defs.vh"

  localparam int TOP = ACL_RULE_BITS - 1;
  localparam int PREFIX = TOP - ACLR_PREFIX_OFF;

  function automatic logic port_ok(input logic [1:0] kind, input logic [15:0] value,
                                   input logic [15:0] port, input logic l4_valid,
                                   input logic [RANGE_CHECKERS-1:0] hits);
    if (kind == SPEC_ANY) return 1'b1;
    if (!l4_valid) return 1'b0;
    if (kind == SPEC_EXACT) return value == port;
    if (kind == SPEC_RANGE) return int'(value) < RANGE_CHECKERS && hits[value];
    return 1'b0;
  endfunction

  // First bits of a stored prefix against the search's address
  function automatic logic prefix_ok(input logic [ADDR_BITS-1:0] stored,
                                     input logic [ADDR_BITS-1:0] address, input int length);
    for (int position = 0; position < ADDR_BITS; position++)
      if (position < length && stored[ADDR_BITS-1-position] != address[ADDR_BITS-1-position])
        return 1'b0;
    return 1'b1;
  endfunction

  logic [NUM_BANKS-1:0] want_hit;
  logic [NUM_BANKS*16-1:0] want_prio;
  logic [NUM_BANKS*NH_BITS-1:0] want_result;
  logic want_error;

  always_comb begin
    want_hit = '0;
    want_prio = '0;
    want_result = '0;
    want_error = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [4:0] owner;
      logic [36:0] cfg;
      logic [ACL_RULE_BITS-1:0] payload;
      logic [2:0] shape;
      logic rule;
      logic [ADDR_BITS-1:0] dst;
      logic [ADDR_BITS-1:0] src;
      int width;
      int dst_bits;
      int src_bits;
      int dst_len;
      int src_len;
      logic [1:0] proto_kind;
      logic match;
      owner = bank_owner[bank*BO_BITS+:BO_BITS];
      cfg = acl_class_cfg[owner[1:0]*ACC_BITS+:ACC_BITS];
      if (s6_read[bank] && owner[BO_BITS-1] && owner[BO_ACL_BIT])
        for (int way = 0; way < WAYS; way++)
          if (s6_err[(bank*WAYS+way)*2+:2] != ERR_NONE) want_error = 1'b1;

      // A rule fills the set: every way valid, of one type, none uncorrectable
      shape = s6_data[bank*WAYS*64+SLOT_TYPE_LSB+:3];
      rule = shape >= TYPE_ACL_V4 && shape <= TYPE_ACL_V6_SRC;
      payload = '0;
      for (int way = 0; way < WAYS; way++) begin
        logic [63:0] data;
        data = s6_data[(bank*WAYS+way)*64+:64];
        if (!data[SLOT_VALID_BIT] || data[SLOT_TYPE_LSB+:3] != shape ||
            s6_err[(bank*WAYS+way)*2+:2] == ERR_UNC)
          rule = 1'b0;
        payload[TOP-way*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] = data[SLOT_PAYLOAD_BITS-1:0];
      end

      dst = '0;
      src = '0;
      case (shape)
        TYPE_ACL_V4: begin
          dst[ADDR_BITS-1-:V4_BITS] = payload[PREFIX-:V4_BITS];
          src[ADDR_BITS-1-:V4_BITS] = payload[PREFIX-V4_BITS-:V4_BITS];
        end
        TYPE_ACL_V6_SHORT: begin
          dst[ADDR_BITS-1-:V6_HALF] = payload[PREFIX-:V6_HALF];
          src[ADDR_BITS-1-:V6_HALF] = payload[PREFIX-V6_HALF-:V6_HALF];
        end
        TYPE_ACL_V6_DST: dst = payload[PREFIX-:V6_BITS];
        TYPE_ACL_V6_SRC: src = payload[PREFIX-:V6_BITS];
        default: ;
      endcase
      width = shape == TYPE_ACL_V4 ? V4_BITS : shape == TYPE_ACL_V6_SHORT ? V6_HALF : V6_BITS;
      dst_len = int'(payload[TOP-ACLR_DLEN_OFF-:LEN_BITS]);
      src_len = int'(payload[TOP-ACLR_SLEN_OFF-:LEN_BITS]);
      dst_bits = shape == TYPE_ACL_V6_SRC ? 0 : (dst_len < width ? dst_len : width);
      src_bits = shape == TYPE_ACL_V6_DST ? 0 : (src_len < width ? src_len : width);
      proto_kind = payload[TOP-ACLR_PKIND_OFF-:ACL_KIND_BITS];

      match = s6_read[bank] && owner[BO_BITS-1] && owner[BO_ACL_BIT] && !owner[2] &&
          cfg[ACC_ENABLED_BIT] && rule && (shape != TYPE_ACL_V4) == s6_family &&
          payload[TOP-ACLR_TABLE_OFF-:ACL_TABLE_FIELD] ==
          ACL_TABLE_FIELD'(s6_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS]) &&
          prefix_ok(dst, s6_addr, dst_bits) &&
          prefix_ok(src, s6_acl_key[ACLK_SRC_LSB+:V6_BITS], src_bits) &&
          (proto_kind == SPEC_ANY || (proto_kind == SPEC_EXACT &&
           payload[TOP-ACLR_PROTO_OFF-:ACL_PROTO_BITS] == s6_acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS])) &&
          port_ok(payload[TOP-ACLR_SKIND_OFF-:ACL_KIND_BITS], payload[TOP-ACLR_SPORT_OFF-:ACL_PORT_BITS],
                  s6_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS], s6_acl_key[ACLK_L4_BIT], s6_sport_hit) &&
          port_ok(payload[TOP-ACLR_DKIND_OFF-:ACL_KIND_BITS], payload[TOP-ACLR_DPORT_OFF-:ACL_PORT_BITS],
                  s6_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS], s6_acl_key[ACLK_L4_BIT], s6_dport_hit);
      want_hit[bank] = match;
      if (match) begin
        want_prio[bank*16+:16] = payload[TOP-ACLR_PRIO_OFF-:PRIORITY_BITS];
        want_result[bank*NH_BITS+:NH_BITS] = payload[TOP-ACLR_RESULT_OFF-:NH_BITS];
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_acl_bank
    a_acl_bank_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        s6_valid && s6_search |=> s7_acl_bank_hit[bank] == $past(want_hit[bank]) &&
        (!s7_acl_bank_hit[bank] ||
         (s7_acl_bank_prio[bank*16+:16] == $past(want_prio[bank*16+:16]) &&
          s7_acl_bank_result[bank*NH_BITS+:NH_BITS] == $past(want_result[bank*NH_BITS+:NH_BITS]))));
  end

  a_acl_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      s6_valid && s6_search |=> s7_acl_error == $past(want_error));

endmodule

bind wtn_cmp wtn_search_chk #(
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
) u_search_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .class_cfg    (class_cfg),
    .bank_owner   (bank_owner),
    .s6_valid     (s6_valid_reg),
    .s6_search    (s6_search_reg),
    .s6_family    (s6_family_reg),
    .s6_vrf       (s6_vrf_reg),
    .s6_class_tag (s6_class_tag_reg),
    .s6_hide_valid(s6_hide_valid_reg),
    .s6_hide_len  (s6_hide_len_reg),
    .s6_read      (s6_read_reg),
    .s6_data      (s6_data_reg),
    .s6_err       (s6_err_reg),
    .s7_bank_hit  (s7_bank_hit),
    .s7_bank_len  (s7_bank_len),
    .s7_bank_nh   (s7_bank_nh),
    .s7_rpt_valid (s7_rpt_valid),
    .s7_rpt_corr  (s7_rpt_corr),
    .s7_rpt_unc   (s7_rpt_unc),
    .s7_corr_count(s7_corr_count),
    .s7_unc_count (s7_unc_count)
);

bind wtn_ovf wtn_search_ovf_chk #(
    .OVF_DEPTH(OVF_DEPTH),
    .ADDR_BITS(ADDR_BITS),
    .VRF_BITS (VRF_BITS),
    .NH_BITS  (NH_BITS)
) u_search_ovf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s3_valid    (s3_valid),
    .s3_search   (s3_search),
    .s3_family   (s3_family),
    .s3_vrf      (s3_vrf),
    .s3_addr     (s3_addr),
    .entry_valid (entry_valid),
    .entry_family(entry_family),
    .entry_vrf   (entry_vrf),
    .entry_len   (entry_len),
    .entry_prefix(entry_prefix),
    .entry_nh    (entry_nh),
    .s7_hit      (s7_hit),
    .s7_len      (s7_len),
    .s7_nh       (s7_nh)
);

bind wtn_cmp wtn_search_acl_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .SET_BITS      (SET_BITS),
    .WAYS          (WAYS),
    .V4_BITS       (V4_BITS),
    .V6_BITS       (V6_BITS),
    .VRF_BITS      (VRF_BITS),
    .NH_BITS       (NH_BITS),
    .OVF_DEPTH     (OVF_DEPTH),
    .REPAIR_DEPTH  (REPAIR_DEPTH),
    .ACL_ID_BITS   (ACL_ID_BITS),
    .RANGE_CHECKERS(RANGE_CHECKERS),
    .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
) u_search_acl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .acl_class_cfg     (acl_class_cfg),
    .bank_owner        (bank_owner),
    .s6_valid          (s6_valid_reg),
    .s6_search         (s6_search_reg),
    .s6_family         (s6_family_reg),
    .s6_addr           (s6_addr_reg),
    .s6_acl_key        (s6_acl_key_reg),
    .s6_sport_hit      (s6_sport_hit_reg),
    .s6_dport_hit      (s6_dport_hit_reg),
    .s6_read           (s6_read_reg),
    .s6_data           (s6_data_reg),
    .s6_err            (s6_err_reg),
    .s7_acl_bank_hit   (s7_acl_bank_hit),
    .s7_acl_bank_prio  (s7_acl_bank_prio),
    .s7_acl_bank_result(s7_acl_bank_result),
    .s7_acl_error      (s7_acl_error)
);
