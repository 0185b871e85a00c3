// Displacement walk checker: every entry a walk moves stays in a candidate row
module wtn_walk_chk #(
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
    clk,
    rst_n,
    class_cfg,
    bank_owner,
    issue_maint,
    issue_agent,
    ins_mq_data,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    mrsp_data,
    s3_valid,
    s3_search,
    s3_op,
    s3_written_bank,
    s3_written_set,
    s3_row
);

  `include "wtn_defs.vh"

  localparam ISSUE_DELAY = 3;
  localparam KEY_BITS = VRF_BITS + TAG_BITS;

  input logic clk;
  input logic rst_n;
  input logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input logic issue_maint;
  input logic [AGENT_BITS-1:0] issue_agent;
  input logic [MQ_BITS-1:0] ins_mq_data;
  input logic mrsp_valid;
  input logic [AGENT_BITS-1:0] mrsp_agent;
  input logic [MOP_BITS-1:0] mrsp_op;
  input logic [MR_BITS-1:0] mrsp_data;
  input logic s3_valid;
  input logic s3_search;
  input logic [MOP_BITS-1:0] s3_op;
  input logic [BANK_BITS-1:0] s3_written_bank;
  input logic [SET_BITS-1:0] s3_written_set;
  input logic [ROW_BITS-1:0] s3_row;

  // Class of a bank: entry ways, fixed-tag bits and stored field widths
  function automatic int bank_class(int bank);
    return int'(bank_owner[bank*BO_BITS+:CLASS_BITS]);
  endfunction

  function automatic int class_ways(int class_id);
    logic [CC_BITS-1:0] cfg;
    cfg = class_cfg[class_id*CC_BITS+:CC_BITS];
    if (class_id < FAMILY_CLASSES) return 1;
    if (int'(cfg[CC_MAX_LSB+:LEN_BITS]) <= V6_HALF) return 2;
    return 4;
  endfunction

  function automatic int class_fixed_bits(int class_id);
    logic [CC_BITS-1:0] cfg;
    int base;
    cfg  = class_cfg[class_id*CC_BITS+:CC_BITS];
    base = int'(cfg[CC_MIN_LSB+:LEN_BITS]);
    if (int'(cfg[CC_P_LSB+:LEN_BITS]) > base) base = int'(cfg[CC_P_LSB+:LEN_BITS]);
    return (base > SET_BITS) ? base - SET_BITS : 0;
  endfunction

  function automatic int len_bits(int ways);
    return (ways == 1) ? V4_LEN_BITS : (ways == 2) ? V6S_LEN_BITS : V6L_LEN_BITS;
  endfunction

  function automatic int tag_bits(int ways);
    return (ways == 1) ? V4_TAG_BITS : (ways == 2) ? V6S_TAG_BITS : V6L_TAG_BITS;
  endfunction

  // Hash of an entry in a bank from the skew of the specification: the fold
  // of its VRF and fixed tag times the bank's matrix over GF(2)
  function automatic logic [31:0] mix32(logic [31:0] value);
    logic [31:0] mixed;
    mixed = value ^ (value >> 16);
    mixed = mixed * 32'h85EB_CA6B;
    mixed = mixed ^ (mixed >> 13);
    mixed = mixed * 32'hC2B2_AE35;
    return mixed ^ (mixed >> 16);
  endfunction

  function automatic logic [SET_BITS-1:0] skew(int bank, logic [VRF_BITS-1:0] vrf,
                                               logic [TAG_BITS-1:0] tag, int fixed, int ways);
    logic [TAG_BITS-1:0] fixed_tag;
    logic [KEY_BITS-1:0] key;
    logic [SET_BITS-1:0] fold;
    logic [31:0] mixed;
    int width;
    fixed_tag = tag & ~({TAG_BITS{1'b1}} >> fixed);
    width = VRF_BITS + tag_bits(ways);
    key = '0;
    for (int i = 0; i < tag_bits(ways); i++) key[i] = fixed_tag[TAG_BITS-tag_bits(ways)+i];
    for (int i = 0; i < VRF_BITS; i++) key[tag_bits(ways)+i] = vrf[i];
    fold = '0;
    for (int i = 0; i < width; i++) fold[i%SET_BITS] ^= key[i];
    skew = '0;
    for (int row = 0; row < SET_BITS; row++) begin
      for (int column = 0; column < SET_BITS; column++) begin
        mixed = mix32(32'(bank * 65536 + row * 256 + column));
        skew[row] ^= mixed[0] & fold[column];
      end
    end
  endfunction

  // Shadow of the rows read in the current copy, data words only. Each
  // READ_MOVE names a victim, found in its shadow row. After every row write
  // of the copy each victim must still be held whole, with its own next hop,
  // in one of its candidate rows.
  logic [ROW_DATA_BITS-1:0] shadow[int];

  function automatic int row_key(int bank, int set);
    return bank * SETS + set;
  endfunction

  // Entry at an aligned position of a row: its ways' words, lowest first
  function automatic logic [ROW_DATA_BITS-1:0] entry_words(logic [ROW_DATA_BITS-1:0] row,
                                                           int position, int ways);
    logic [ROW_DATA_BITS-1:0] words;
    words = '0;
    for (int i = 0; i < ways; i++) begin
      words[i*SLOT_DATA_BITS+:SLOT_DATA_BITS] = row[(position+i)*SLOT_DATA_BITS+:SLOT_DATA_BITS];
    end
    return words;
  endfunction

  // Stored VRF, length and tag of an entry. The result is 0 when the ways
  // hold no valid entry of the width.
  function automatic bit entry_key(logic [ROW_DATA_BITS-1:0] words, int ways,
                                   output logic [VRF_BITS-1:0] vrf, output int len,
                                   output logic [TAG_BITS-1:0] tag);
    logic [V6L_PAYLOAD_BITS-1:0] payload;
    logic [SLOT_DATA_BITS-1:0] word;
    logic [2:0] expected;
    int top;
    payload = '0;
    for (int i = 0; i < ways; i++) begin
      word = words[i*SLOT_DATA_BITS+:SLOT_DATA_BITS];
      expected = (ways == 1) ? TYPE_V4 : (ways == 2) ? TYPE_V6S_0 + 3'(i) : TYPE_V6L_0 + 3'(i);
      if (!word[SLOT_VALID_BIT] || word[SLOT_TYPE_MSB:SLOT_TYPE_LSB] != expected) return 0;
      payload[V6L_PAYLOAD_BITS-1-i*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
          word[SLOT_PAYLOAD_BITS-1:0];
    end
    top = V6L_PAYLOAD_BITS - 1;
    vrf = payload[top-:VRF_BITS];
    top -= VRF_BITS;
    len = 0;
    for (int i = 0; i < len_bits(ways); i++) len = len * 2 + int'(payload[top-i]);
    top -= len_bits(ways);
    tag = '0;
    for (int i = 0; i < tag_bits(ways); i++) tag[TAG_BITS-1-i] = payload[top-i];
    return 1;
  endfunction

  // Victims of the current copy
  logic [ROW_DATA_BITS-1:0] victim_words[WALK_DEPTH];
  int victim_ways[WALK_DEPTH];
  int victim_class[WALK_DEPTH];
  logic [SET_BITS-1:0] victim_rows[WALK_DEPTH][NUM_BANKS];
  int victims;

  function automatic bit victim_present(int victim);
    logic [ROW_DATA_BITS-1:0] row;
    int key;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      key = row_key(bank, int'(victim_rows[victim][bank]));
      if (!bank_owner[bank*BO_BITS+BO_BITS-1]) continue;
      if (bank_class(bank) != victim_class[victim] || !shadow.exists(key)) continue;
      row = shadow[key];
      for (int way = 0; way + victim_ways[victim] <= WAYS; way += victim_ways[victim]) begin
        if (entry_words(row, way, victim_ways[victim]) == victim_words[victim]) return 1;
      end
    end
    return 0;
  endfunction

  // Insert operations, delayed to their cycle 3
  logic [ISSUE_DELAY-1:0] ins_valid_pipe;
  logic [MQ_BITS-1:0] ins_data_pipe[ISSUE_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ins_valid_pipe <= '0;
    end else begin
      ins_valid_pipe <= {ins_valid_pipe[ISSUE_DELAY-2:0], issue_maint && issue_agent == AGENT_INS};
    end
    ins_data_pipe[0] <= ins_mq_data;
    for (int i = 1; i < ISSUE_DELAY; i++) ins_data_pipe[i] <= ins_data_pipe[i-1];
  end

  wire ins3_valid = ins_valid_pipe[ISSUE_DELAY-1];
  wire [MQ_BITS-1:0] ins3_data = ins_data_pipe[ISSUE_DELAY-1];
  wire [MOP_BITS-1:0] ins3_op = ins3_data[MQ_OP_LSB+:MOP_BITS];
  wire row_write = s3_valid && !s3_search && (s3_op == MOP_WRITE_ROW);
  wire row_init = s3_valid && !s3_search && (s3_op == MOP_INIT_ROW);
  wire own_read = mrsp_valid && (mrsp_agent == AGENT_INS) &&
      ((mrsp_op == MOP_READ_KEY) || (mrsp_op == MOP_READ_MOVE));

  // Results of the model, registered for the assertions
  logic checked;
  logic lost;
  logic victim_missing;
  logic move_pending;
  logic move_row_wrong;
  logic [SET_BITS-1:0] move_rows[NUM_BANKS];
  int move_class;
  int walk_writes;
  int moved_checks;

  // ACL_INSERTs that found victims of a route walk still recorded
  int acl_keys_after_walk;

  // The shadow is a model updated in place, so this block assigns it and
  // its temporaries with blocking statements
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk) begin
    checked <= 1'b0;
    lost <= 1'b0;
    victim_missing <= 1'b0;
    move_row_wrong <= 1'b0;
    if (!rst_n) begin
      shadow.delete();
      victims <= 0;
      move_pending <= 1'b0;
      walk_writes <= 0;
      moved_checks <= 0;
      acl_keys_after_walk <= 0;
    end else begin
      // Responses: the rows read, and for a move read its rows by the skew
      if (own_read) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (mrsp_data[MR_READ_LSB+bank]) begin
            logic [ROW_DATA_BITS-1:0] row;
            logic [SET_BITS-1:0] set;
            bit in_move_class;
            set = mrsp_data[MR_SETS_LSB+bank*SET_BITS+:SET_BITS];
            for (int way = 0; way < WAYS; way++) begin
              row[way*SLOT_DATA_BITS+:SLOT_DATA_BITS] =
                  mrsp_data[(bank*WAYS+way)*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS];
            end
            shadow[row_key(bank, int'(set))] = row;
            in_move_class = bank_class(bank) == move_class;
            if (mrsp_op == MOP_READ_MOVE && move_pending && in_move_class &&
                set != move_rows[bank]) begin
              move_row_wrong <= 1'b1;
            end
          end
        end
        if (mrsp_op == MOP_READ_MOVE) move_pending <= 1'b0;
      end

      // Cycle 3 of the insert's own operations. A route copy starts with
      // READ_KEY and an ACL_INSERT with ACL_KEY, and neither may see the
      // victims or rows of an earlier command.
      if (ins3_valid && (ins3_op == MOP_READ_KEY || ins3_op == MOP_ACL_KEY)) begin
        shadow.delete();
        victims <= 0;
        if (ins3_op == MOP_ACL_KEY && victims != 0) acl_keys_after_walk <= acl_keys_after_walk + 1;
      end

      if (ins3_valid && ins3_op == MOP_READ_MOVE) begin
        logic [NUM_BANKS-1:0] mask;
        int bank;
        int set;
        int ways;
        int fixed;
        int found;
        logic [VRF_BITS-1:0] vrf;
        logic [TAG_BITS-1:0] tag;
        logic [VRF_BITS-1:0] stored_vrf;
        logic [TAG_BITS-1:0] stored_tag;
        int stored_len;
        logic [SET_BITS-1:0] index;
        logic [TAG_BITS-1:0] tag_mask;
        logic [ROW_DATA_BITS-1:0] row;
        bit is_entry;
        int len;

        mask = ins3_data[MQ_MASK_LSB+:NUM_BANKS];
        bank = 0;
        for (int i = 0; i < NUM_BANKS; i++) if (mask[i]) bank = i;
        set = int'(ins3_data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS]);
        vrf = ins3_data[MQ_VRF_LSB+:VRF_BITS];
        tag = ins3_data[MQ_ADDR_LSB+ADDR_BITS-TAG_BITS+:TAG_BITS];
        len = int'(ins3_data[MQ_LEN_LSB+:LEN_BITS]);
        ways = class_ways(bank_class(bank));
        fixed = class_fixed_bits(bank_class(bank));
        found = -1;
        tag_mask = ~({TAG_BITS{1'b1}} >> tag_bits(ways));
        if (shadow.exists(row_key(bank, set))) begin
          row = shadow[row_key(bank, set)];
          for (int way = WAYS - ways; way >= 0; way -= ways) begin
            is_entry =
                entry_key(entry_words(row, way, ways), ways, stored_vrf, stored_len, stored_tag);
            if (is_entry && stored_vrf == vrf && stored_len == len &&
                (stored_tag & tag_mask) == (tag & tag_mask)) begin
              found = way;
            end
          end
        end

        if (found < 0 || victims >= WALK_DEPTH) begin
          victim_missing <= 1'b1;
        end else begin
          index = SET_BITS'(set) ^ skew(bank, vrf, tag, fixed, ways);
          victim_words[victims] <= entry_words(row, found, ways);
          victim_ways[victims]  <= ways;
          victim_class[victims] <= bank_class(bank);
          for (int other = 0; other < NUM_BANKS; other++) begin
            victim_rows[victims][other] <= index ^ skew(other, vrf, tag, fixed, ways);
            move_rows[other] <= index ^ skew(other, vrf, tag, fixed, ways);
          end
          victims <= victims + 1;
          move_class <= bank_class(bank);
          move_pending <= 1'b1;
        end
      end

      // Row writes of any agent keep the shadow current; after each write of
      // the insert's copy every victim so far must still be in place
      if (row_init) begin
        shadow.delete();
      end
      if (row_write) begin
        logic [ROW_DATA_BITS-1:0] row;
        for (int way = 0; way < WAYS; way++) begin
          row[way*SLOT_DATA_BITS+:SLOT_DATA_BITS] = s3_row[way*SLOT_BITS+:SLOT_DATA_BITS];
        end
        shadow[row_key(int'(s3_written_bank), int'(s3_written_set))] = row;
        if (ins3_valid && victims != 0) begin
          checked <= 1'b1;
          walk_writes <= walk_writes + 1;
          moved_checks <= moved_checks + victims;
          for (int victim = 0; victim < victims; victim++) begin
            if (!victim_present(victim)) lost <= 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // The insert's operations reach cycle 3 in the slot they were issued in
  a_insert_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins3_valid |-> s3_valid && !s3_search && s3_op == ins3_op);

  // Every victim is an entry of the row it was picked from
  a_victim_known :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_missing);

  // A move read returns the victim's rows under the skew of the specification
  a_move_rows :
  assert property (@(posedge clk) disable iff (!rst_n) !move_row_wrong);

  // No moved entry is missing from its candidate rows after any write
  a_moved_present :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> !lost);

  c_moved_checked :
  cover property (@(posedge clk) disable iff (!rst_n) checked && !lost);

  final begin
    if (walk_writes != 0) begin
      $display("wtn_walk_chk: %0d walk row writes checked, %0d moved-entry checks", walk_writes,
               moved_checks);
    end
  end

endmodule

bind wtn_top wtn_walk_chk #(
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
) u_walk_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .class_cfg      (class_cfg),
    .bank_owner     (bank_owner),
    .issue_maint    (issue_maint),
    .issue_agent    (issue_agent),
    .ins_mq_data    (ins_mq_data),
    .mrsp_valid     (mrsp_valid),
    .mrsp_agent     (mrsp_agent),
    .mrsp_op        (mrsp_op),
    .mrsp_data      (mrsp_data),
    .s3_valid       (s3_valid),
    .s3_search      (s3_search),
    .s3_op          (s3_op),
    .s3_written_bank(s3_written_bank),
    .s3_written_set (s3_written_set),
    .s3_row         (s3_row)
);
