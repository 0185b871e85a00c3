// wtn_acl_ovf checker: entry updates, live count, result latency and priority, normalized rules
module wtn_acl_ovf_chk #(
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
    parameter ACL_OVF_DEPTH  = 32,
    parameter ENTRY_BITS     = 1
) (
    input logic clk,
    input logic rst_n,
    input logic s3_valid,
    input logic s3_search,
    input logic [4:0] s3_op,
    input logic s3_family,
    input logic [7:0] s3_len,
    input logic [V6_BITS-1:0] s3_addr,
    input logic [NH_BITS-1:0] s3_nh,
    input logic s3_evalid,
    // ACL_KEY_BITS and ACL_OVF_IDX_BITS, spelled out ahead of the includes
    input logic [ACL_ID_BITS+V6_BITS+55-1:0] s3_acl_key,
    input logic [15:0] s3_prio,
    input logic [((ACL_OVF_DEPTH > 1) ? $clog2(ACL_OVF_DEPTH) : 1)-1:0] s3_acl_idx,
    input logic [RANGE_CHECKERS-1:0] s3_sport_hit,
    input logic [RANGE_CHECKERS-1:0] s3_dport_hit,
    input logic [ACL_OVF_DEPTH-1:0] entry_valid,
    input logic [ACL_OVF_DEPTH*ENTRY_BITS-1:0] entry_word,
    input logic [$clog2(ACL_OVF_DEPTH+1)-1:0] count,
    input logic s7_hit,
    input logic [15:0] s7_prio,
    input logic s7_exact_hit
);

  `include "wtn_defs.vh"

  localparam int DEPTH = ACL_OVF_DEPTH;
  localparam int STORED_KEY_BITS = ACL_KEY_BITS - ACLK_SPORT_LSB;
  localparam int LATENCY = 4;

  // Entry word {valid, family, len, dst, key without l4_valid, prio, result}
  localparam int RESULT_LSB = 0;
  localparam int PRIO_LSB = RESULT_LSB + NH_BITS;
  localparam int KEY_LSB = PRIO_LSB + PRIORITY_BITS;
  localparam int DST_LSB = KEY_LSB + STORED_KEY_BITS;
  localparam int LEN_LSB = DST_LSB + ADDR_BITS;
  localparam int FAMILY_BIT = LEN_LSB + LEN_BITS;
  localparam int VALID_BIT = FAMILY_BIT + 1;
  localparam int DATA_BITS = VALID_BIT;

  // Slot kinds
  wire maintenance = s3_valid && !s3_search;
  wire search = s3_valid && s3_search;
  wire key_op = maintenance && s3_op == MOP_ACL_KEY;
  wire write_op = maintenance && s3_op == MOP_ACL_OVF_WRITE;
  wire update_op = maintenance && s3_op == MOP_ACL_OVF_UPDATE;
  wire flush_op = maintenance && s3_op == MOP_ACL_OVF_FLUSH;
  wire clear_op = maintenance && s3_op == 5'(MOP_OVF_CLEAR);
  wire removal_op = (update_op && !s3_evalid) || flush_op;

  function automatic logic [ADDR_BITS-1:0] mask_of(int bits);
    logic [ADDR_BITS-1:0] ones;
    ones = '1;
    if (bits >= ADDR_BITS) return ones;
    return ~(ones >> bits);
  endfunction

  // A port spec against the search: any, exact, or a checker of its pool
  function automatic logic port_ok(logic [1:0] kind, logic [15:0] value, logic [15:0] port,
                                   logic l4_valid, logic [RANGE_CHECKERS-1:0] hits);
    if (kind == SPEC_ANY) return 1'b1;
    if (!l4_valid) return 1'b0;
    if (kind == SPEC_EXACT) return value == port;
    if (kind == SPEC_RANGE) return int'(value) < RANGE_CHECKERS && hits[int'(value)];
    return 1'b0;
  endfunction

  // An entry against the slot, written from the rule text rather than from
  // the RTL: bit 0 the search match, bit 1 the identity, bit 2 the table
  function automatic logic [2:0] compare(logic [ENTRY_BITS-1:0] word);
    logic [STORED_KEY_BITS-1:0] key;
    logic [ADDR_BITS-1:0] src;
    int width, dst_bits, src_bits;
    logic proto_ok, table_ok, search_ok, identity_ok, dst_ok, src_ok, sport_ok, dport_ok;
    key = word[KEY_LSB+:STORED_KEY_BITS];
    src = key[ACLK_SRC_LSB-ACLK_SPORT_LSB+:ADDR_BITS];
    table_ok = word[VALID_BIT] &&
        key[ACLK_TABLE_LSB-ACLK_SPORT_LSB+:ACL_ID_BITS] == s3_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS];
    identity_ok = word[VALID_BIT] && word[FAMILY_BIT] == s3_family &&
        word[LEN_LSB+:LEN_BITS] == s3_len && word[DST_LSB+:ADDR_BITS] == s3_addr &&
        key == s3_acl_key[ACL_KEY_BITS-1:ACLK_SPORT_LSB];
    width = word[FAMILY_BIT] ? ADDR_BITS : V4_BITS;
    dst_bits = int'(word[LEN_LSB+:LEN_BITS]);
    src_bits = int'(key[ACLK_SLEN_LSB-ACLK_SPORT_LSB+:LEN_BITS]);
    if (dst_bits > width) dst_bits = width;
    if (src_bits > width) src_bits = width;
    case (key[ACLK_PKIND_LSB-ACLK_SPORT_LSB+:ACL_KIND_BITS])
      SPEC_ANY: proto_ok = 1'b1;
      SPEC_EXACT:
      proto_ok = key[ACLK_PROTO_LSB-ACLK_SPORT_LSB+:ACL_PROTO_BITS] ==
          s3_acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS];
      default: proto_ok = 1'b0;
    endcase
    dst_ok = ((word[DST_LSB+:ADDR_BITS] ^ s3_addr) & mask_of(dst_bits)) == '0;
    src_ok = ((src ^ s3_acl_key[ACLK_SRC_LSB+:ADDR_BITS]) & mask_of(src_bits)) == '0;
    sport_ok = port_ok(
        key[ACLK_SKIND_LSB-ACLK_SPORT_LSB+:ACL_KIND_BITS],
        key[0+:ACL_PORT_BITS],
        s3_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS],
        s3_acl_key[ACLK_L4_BIT],
        s3_sport_hit
    );
    dport_ok = port_ok(
        key[ACLK_DKIND_LSB-ACLK_SPORT_LSB+:ACL_KIND_BITS],
        key[ACLK_DPORT_LSB-ACLK_SPORT_LSB+:ACL_PORT_BITS],
        s3_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS],
        s3_acl_key[ACLK_L4_BIT],
        s3_dport_hit
    );
    search_ok = table_ok && word[FAMILY_BIT] == s3_family && dst_ok && src_ok && proto_ok &&
        sport_ok && dport_ok;
    return {table_ok, identity_ok, search_ok};
  endfunction

  // Everything per entry is worked out once a clock edge, on the values
  // before it, and registered. The assertions then look at single bits, so
  // the simulator's build stays small at 32 entries. A check of the entries
  // a slot changed fails one cycle after the change shows.
  logic sampled;
  logic [DEPTH-1:0] valid_last;
  logic [DEPTH*ENTRY_BITS-1:0] word_last;
  logic [ENTRY_BITS-1:0] slot_last;
  logic [DEPTH-1:0] written_last;
  logic [DEPTH-1:0] touched_last;
  logic [DEPTH-1:0] rewritten_last;
  logic [DEPTH-1:0] emptied_last;
  logic removal_last;
  logic [DEPTH-1:0] untouched_ok;
  logic [DEPTH-1:0] write_ok;
  logic [DEPTH-1:0] update_ok;
  logic [DEPTH-1:0] empty_ok;
  logic [LATENCY-1:0] search_pipe;
  logic [LATENCY-1:0] key_pipe;
  logic [LATENCY-1:0] best_hit_pipe;
  logic [LATENCY*PRIORITY_BITS-1:0] best_prio_pipe;
  logic [LATENCY-1:0] identity_pipe;
  logic update_copies;
  logic flush_removes;
  logic search_ties;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    logic [DEPTH-1:0] identity;
    logic [DEPTH-1:0] same_table;
    logic [DEPTH-1:0] search_hit;
    logic best_hit;
    logic [PRIORITY_BITS-1:0] best_prio;
    logic [ENTRY_BITS-1:0] word;
    logic [ENTRY_BITS-1:0] last;
    logic [2:0] result;

    best_hit  = 1'b0;
    best_prio = '0;
    /*verilator unroll_disable*/
    for (int e = 0; e < DEPTH; e++) begin
      word = entry_word[e*ENTRY_BITS+:ENTRY_BITS];
      last = word_last[e*ENTRY_BITS+:ENTRY_BITS];
      result = compare(word);
      search_hit[e] = result[0];
      identity[e] = result[1];
      same_table[e] = result[2];
      if (search_hit[e] && (!best_hit || word[PRIO_LSB+:PRIORITY_BITS] > best_prio)) begin
        best_hit  = 1'b1;
        best_prio = word[PRIO_LSB+:PRIORITY_BITS];
      end

      // The slot of the cycle before against what it left in the entry. The
      // flags and the last words are random up to the first reset edge, so
      // the checks pass until one has been seen. At a later reset edge they
      // hold the last slot before it, which is checked, and the edge after
      // it finds sampled low.
      untouched_ok[e] <= !reset_seen || !sampled || touched_last[e] || word == last;
      write_ok[e] <= !reset_seen || !sampled || !written_last[e] || word == slot_last;
      update_ok[e] <= !reset_seen || !sampled || !rewritten_last[e] ||
          (word[VALID_BIT] && word[DATA_BITS-1:KEY_LSB] == last[DATA_BITS-1:KEY_LSB] &&
           word[KEY_LSB-1:0] == slot_last[KEY_LSB-1:0]);
      empty_ok[e] <= !reset_seen || !sampled || !emptied_last[e] ||
          (!word[VALID_BIT] && word[DATA_BITS-1:0] == last[DATA_BITS-1:0]);

      written_last[e] <= write_op && int'(s3_acl_idx) == e;
      rewritten_last[e] <= update_op && identity[e] && s3_evalid;
      emptied_last[e] <= clear_op || (update_op && identity[e] && !s3_evalid) ||
          (flush_op && same_table[e]);
      touched_last[e] <= (write_op && int'(s3_acl_idx) == e) || clear_op ||
          (update_op && identity[e]) || (flush_op && same_table[e]);
    end

    sampled <= rst_n;
    if (!rst_n) reset_seen <= 1'b1;
    valid_last <= entry_valid;
    word_last <= entry_word;
    slot_last <= {
      s3_evalid,
      s3_family,
      s3_len,
      s3_addr,
      s3_acl_key[ACL_KEY_BITS-1:ACLK_SPORT_LSB],
      s3_prio,
      s3_nh
    };
    removal_last <= removal_op;
    if (!rst_n) begin
      search_pipe <= '0;
      key_pipe <= '0;
    end else begin
      search_pipe <= {search_pipe[LATENCY-2:0], search};
      key_pipe <= {key_pipe[LATENCY-2:0], key_op};
    end
    best_hit_pipe <= {best_hit_pipe[LATENCY-2:0], best_hit};
    best_prio_pipe <= {best_prio_pipe[(LATENCY-1)*PRIORITY_BITS-1:0], best_prio};
    identity_pipe <= {identity_pipe[LATENCY-2:0], |identity};
    update_copies <= update_op && $countones(identity) > 1;
    flush_removes <= flush_op && same_table != '0;
    search_ties <= search && $countones(search_hit) > 1;
  end

  // Entry updates: each slot changes only the entries its operation names
  untouched :
  assert property (@(posedge clk) disable iff (!rst_n) &untouched_ok)
  else $error("entries changed by a slot that does not name them: %b", ~untouched_ok);

  write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) &write_ok)
  else $error("written entry does not hold the slot's rule: %b", ~write_ok);

  update_rewrites :
  assert property (@(posedge clk) disable iff (!rst_n) &update_ok)
  else $error("updated entries: %b", ~update_ok);

  emptied :
  assert property (@(posedge clk) disable iff (!rst_n) &empty_ok)
  else $error("emptied entries: %b", ~empty_ok);

  // Live count: the valid entries, plus those emptied by an update or flush
  // in the cycle before, which the count drops one cycle late
  wire [DEPTH-1:0] dropped = valid_last & ~entry_valid;

  live_count :
  assert property (@(posedge clk) disable iff (!rst_n) sampled |-> int'(count) == $countones(
      entry_valid
  ) + (removal_last ? $countones(
      dropped
  ) : 0));

  // The first edge has no sample before it
  logic after_first = 1'b0;

  always_ff @(posedge clk) after_first <= 1'b1;

  reset_empty :
  assert property (@(posedge clk) after_first && !sampled |-> entry_valid == '0 && count == '0);

  // Results four cycles after the slot: a search hits exactly when an entry
  // matched it, with the highest priority among them
  search_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s7_hit |-> search_pipe[LATENCY-1]);

  key_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s7_exact_hit |-> key_pipe[LATENCY-1]);

  search_result :
  assert property (@(posedge clk) disable iff (!rst_n) search_pipe[LATENCY-1] |->
      s7_hit == best_hit_pipe[LATENCY-1] &&
      (!s7_hit || s7_prio == best_prio_pipe[(LATENCY-1)*PRIORITY_BITS+:PRIORITY_BITS]));

  key_result :
  assert property (@(posedge clk) disable iff (!rst_n) key_pipe[LATENCY-1] |->
      s7_exact_hit == identity_pipe[LATENCY-1]);

  // The identity compare is a plain equality, so rules must arrive
  // normalized: prefix bits past each length and values of kind any at 0
  wire [ADDR_BITS-1:0] key_src = s3_acl_key[ACLK_SRC_LSB+:ADDR_BITS];
  wire [LEN_BITS-1:0] key_src_len = s3_acl_key[ACLK_SLEN_LSB+:LEN_BITS];
  wire rule_op = key_op || (write_op && s3_evalid) || update_op;

  normalized_prefixes :
  assert property (@(posedge clk) disable iff (!rst_n) rule_op |-> (s3_addr & ~mask_of(
      int'(s3_len)
  )) == '0 && (key_src & ~mask_of(
      int'(key_src_len)
  )) == '0);

  normalized_specs :
  assert property (@(posedge clk) disable iff (!rst_n) rule_op |->
      (s3_acl_key[ACLK_PKIND_LSB+:ACL_KIND_BITS] != SPEC_ANY ||
       s3_acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS] == '0) &&
      (s3_acl_key[ACLK_DKIND_LSB+:ACL_KIND_BITS] != SPEC_ANY ||
       s3_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS] == '0) &&
      (s3_acl_key[ACLK_SKIND_LSB+:ACL_KIND_BITS] != SPEC_ANY ||
       s3_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS] == '0) && !s3_acl_key[ACLK_L4_BIT]);

  // Operations seen
  cover property (@(posedge clk) disable iff (!rst_n) update_copies);
  cover property (@(posedge clk) disable iff (!rst_n) flush_removes);
  cover property (@(posedge clk) disable iff (!rst_n) search ##1 write_op);
  cover property (@(posedge clk) disable iff (!rst_n) search_ties);

endmodule
