// wtn_del on ACL commands, FLUSH_VRF beside ACL banks and ACL overflow slot
// access, against a responder built from the rule layout and set function
module tb_acl_del #(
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
    parameter RANDOM_COMMANDS = 300
);
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

  // Shared constants come from the packages, which hold the sizes of
  // WTN_REDUCED; the parameters above must agree with them

  localparam int RESPONSE_DELAY = 7;
  localparam int COMMAND_TIMEOUT = 400_000;
  localparam int NO_CLASS = -1;
  localparam logic [1:0] LOC_BANK_ALIAS = 2'b10;
  localparam logic [1:0] LOC_OVF = LOC_ROUTE_OVF;

  typedef bit [1:0] err_row_t[WAYS];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;

  function automatic void fail(string what);
    errors++;
    $display("FAIL %0t: %s", $time, what);
    if (errors > 30) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // DUT

  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  logic del_start_valid = 1'b0;
  logic del_start_ready;
  logic [3:0] cmd_op;
  logic cmd_family;
  logic [VRF_BITS-1:0] cmd_vrf;
  logic [LEN_BITS-1:0] cmd_len;
  logic [ADDR_BITS-1:0] cmd_addr;
  logic [NH_BITS-1:0] cmd_nh;
  logic [1:0] cmd_loc_space;
  logic [BANK_BITS-1:0] cmd_loc_bank;
  logic [LOC_INDEX_BITS-1:0] cmd_loc_index;
  logic [WAY_BITS-1:0] cmd_loc_way;
  logic [SLOT_DATA_BITS-1:0] cmd_wdata;
  logic [ACL_KEY_BITS-1:0] cmd_acl_key;
  logic [PRIORITY_BITS-1:0] cmd_prio;
  logic cmd_evalid;
  logic del_done_valid;
  logic [3:0] del_done_status;
  logic [SLOT_DATA_BITS-1:0] del_rd_data;
  logic [SLOT_CHECK_BITS-1:0] del_rd_check;
  logic [1:0] del_rd_err;
  logic [ADDR_BITS-1:0] del_rd_prefix;
  logic [AOR_BITS-1:0] del_rd_aoe;
  logic del_fault_valid;
  logic [BANK_BITS-1:0] del_fault_bank;
  logic [SET_BITS-1:0] del_fault_set;
  logic [WAYS-1:0] del_fault_ways;
  logic del_mq_valid;
  logic del_mq_ready;
  logic del_mq_last;
  logic [MQ_BITS-1:0] del_mq_data;
  logic mrsp_valid = 1'b0;
  logic [AGENT_BITS-1:0] mrsp_agent;
  logic [MOP_BITS-1:0] mrsp_op;
  logic [MR_BITS-1:0] mrsp_data;

  wtn_del #(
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
  ) u_del (
      .clk            (clk),
      .rst_n          (rst_n),
      .class_cfg      (class_cfg),
      .acl_class_cfg  (acl_class_cfg),
      .bank_owner     (bank_owner),
      .del_start_valid(del_start_valid),
      .del_start_ready(del_start_ready),
      .cmd_op         (cmd_op),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_loc_space  (cmd_loc_space),
      .cmd_loc_bank   (cmd_loc_bank),
      .cmd_loc_index  (cmd_loc_index),
      .cmd_loc_way    (cmd_loc_way),
      .cmd_wdata      (cmd_wdata),
      .cmd_acl_key    (cmd_acl_key),
      .cmd_prio       (cmd_prio),
      .cmd_evalid     (cmd_evalid),
      .del_done_valid (del_done_valid),
      .del_done_status(del_done_status),
      .del_rd_data    (del_rd_data),
      .del_rd_check   (del_rd_check),
      .del_rd_err     (del_rd_err),
      .del_rd_prefix  (del_rd_prefix),
      .del_rd_aoe     (del_rd_aoe),
      .del_fault_valid(del_fault_valid),
      .del_fault_bank (del_fault_bank),
      .del_fault_set  (del_fault_set),
      .del_fault_ways (del_fault_ways),
      .del_mq_valid   (del_mq_valid),
      .del_mq_ready   (del_mq_ready),
      .del_mq_last    (del_mq_last),
      .del_mq_data    (del_mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  // ---------------------------------------------------------------------------
  // Layout: route classes, ACL classes and bank owners

  wtn_acl_model model;
  int route_class[NUM_BANKS];
  int acl_owner[NUM_BANKS];

  // Every bank unowned, every class off
  function automatic void clear_layout();
    class_cfg = '0;
    acl_class_cfg = '0;
    foreach (route_class[b]) route_class[b] = NO_CLASS;
    foreach (acl_owner[b]) acl_owner[b] = NO_CLASS;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) model.disable_class(c);
    drive_owners();
  endfunction

  function automatic void drive_owners();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (acl_owner[b] != NO_CLASS)
        bank_owner[b*BO_BITS+:BO_BITS] = {1'b1, 4'(ACL_OWNER_BASE + acl_owner[b])};
      else if (route_class[b] != NO_CLASS) bank_owner[b*BO_BITS+:BO_BITS] = {1'b1, 4'(route_class[b])};
      else bank_owner[b*BO_BITS+:BO_BITS] = '0;
    end
  endfunction

  // Route class c with {valid, P, max, min}
  function automatic void route_layout(int c, int min_len, int max_len, int index_end,
                                       int first_bank, int last_bank);
    class_cfg[c*CC_BITS+:CC_BITS] = {1'b1, 8'(index_end), 8'(max_len), 8'(min_len)};
    for (int b = first_bank; b <= last_bank; b++) route_class[b] = c;
    drive_owners();
  endfunction

  function automatic void acl_layout(int c, bit family, int dst_min, int dst_max, int src_min,
                                     int src_max, bit exact_proto, bit exact_dport,
                                     bit exact_sport, int first_bank, int last_bank);
    int banks[$];
    logic [ACC_BITS-1:0] word = '0;
    word[ACC_ENABLED_BIT] = 1'b1;
    word[ACC_FAMILY_BIT] = family;
    word[ACC_PROTO_BIT] = exact_proto;
    word[ACC_DPORT_BIT] = exact_dport;
    word[ACC_SPORT_BIT] = exact_sport;
    word[ACC_DMIN_LSB+:LEN_BITS] = 8'(dst_min);
    word[ACC_DMAX_LSB+:LEN_BITS] = 8'(dst_max);
    word[ACC_SMIN_LSB+:LEN_BITS] = 8'(src_min);
    word[ACC_SMAX_LSB+:LEN_BITS] = 8'(src_max);
    acl_class_cfg[c*ACC_BITS+:ACC_BITS] = word;
    for (int b = first_bank; b <= last_bank; b++) begin
      acl_owner[b] = c;
      banks.push_back(b);
    end
    model.set_class(c, family, dst_min, dst_max, src_min, src_max, exact_proto, exact_dport,
                    exact_sport, banks);
    drive_owners();
  endfunction

  function automatic void class_banks(int c, ref int banks[$]);
    banks.delete();
    for (int b = 0; b < NUM_BANKS; b++) if (acl_owner[b] == c) banks.push_back(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Banks and the ACL overflow store. Rows not in the table are empty and
  // clean. A correctable way holds its corrected data in rows and the
  // flipped word in flipped, which the responder never shows.

  acl_row_t rows[int];
  err_row_t errs[int];
  acl_row_t flipped[int];
  bit ovf_valid[ACL_OVF_DEPTH];
  acl_rule_t ovf_rule[ACL_OVF_DEPTH];

  // Responder quirk: raise the identity flag of a rule even with an
  // uncorrectable way, which the engine must ignore
  bit flag_broken_rows = 0;

  function automatic int row_index(int bank, int set);
    return bank * SETS + set;
  endfunction

  function automatic void clear_store();
    rows.delete();
    errs.delete();
    flipped.delete();
    foreach (ovf_valid[i]) ovf_valid[i] = 0;
    flag_broken_rows = 0;
  endfunction

  function automatic acl_row_t row_at(int row);
    acl_row_t empty;
    foreach (empty[w]) empty[w] = '0;
    return rows.exists(row) ? rows[row] : empty;
  endfunction

  function automatic err_row_t err_at(int row);
    err_row_t clean;
    foreach (clean[w]) clean[w] = ERR_NONE;
    return errs.exists(row) ? errs[row] : clean;
  endfunction

  function automatic void put_row(int row, acl_row_t data);
    err_row_t clean;
    foreach (clean[w]) clean[w] = ERR_NONE;
    rows[row] = data;
    errs[row] = clean;
  endfunction

  function automatic void set_err(int row, int way, bit [1:0] err);
    err_row_t now = err_at(row);
    acl_row_t data = row_at(row);
    now[way] = err;
    errs[row] = now;
    if (err == ERR_CORR) begin
      data[way][$urandom_range(SLOT_DATA_BITS-1)] ^= 1'b1;
      flipped[row] = data;
    end
  endfunction

  // Candidate row of a rule in bank b of class c
  function automatic int candidate(int c, acl_key_t key, int b);
    return row_index(b, int'(model.rule_set(c, key, b)));
  endfunction

  // A set holds the identity when it is a rule with no uncorrectable way
  // whose stored fields, priority and result aside, are what ACL_INSERT
  // stores for the key
  function automatic bit holds_identity(acl_row_t data, err_row_t err, acl_key_t key,
                                        bit ignore_errors);
    acl_stored_t stored;
    acl_stored_t want;
    if (!ignore_errors) foreach (err[w]) if (err[w] == ERR_UNC) return 0;
    if (acl_row_state(data, stored) != ROW_RULE) return 0;
    want = acl_stored(acl_rule(key, 0, 0));
    stored.acl_priority = '0;
    stored.acl_result = '0;
    return stored == want;
  endfunction

  function automatic bit ovf_identity(int entry, acl_key_t key);
    return ovf_valid[entry] && acl_norm(ovf_rule[entry].key) == acl_norm(key);
  endfunction

  // ---------------------------------------------------------------------------
  // Request and response fields

  function automatic logic [ACL_KEY_BITS-1:0] key_bits(acl_key_t key);
    logic [ACL_KEY_BITS-1:0] bits = '0;
    key = acl_norm(key);
    bits[ACLK_TABLE_LSB+:ACL_ID_BITS] = key.table_id;
    bits[ACLK_SRC_LSB+:V6_BITS] = key.src;
    bits[ACLK_SLEN_LSB+:LEN_BITS] = key.src_len;
    bits[ACLK_PROTO_LSB+:8] = key.proto;
    bits[ACLK_PKIND_LSB+:2] = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
    bits[ACLK_DKIND_LSB+:2] = key.dport_kind;
    bits[ACLK_SKIND_LSB+:2] = key.sport_kind;
    bits[ACLK_DPORT_LSB+:16] = key.dport;
    bits[ACLK_SPORT_LSB+:16] = key.sport;
    return bits;
  endfunction

  function automatic acl_key_t key_of(logic [MQ_BITS-1:0] mq);
    acl_key_t key = '0;
    logic [ACL_KEY_BITS-1:0] bits = mq[MQ_ACL_KEY_LSB+:ACL_KEY_BITS];
    key.family = mq[MQ_FAMILY_LSB];
    key.dst = mq[MQ_ADDR_LSB+:ADDR_BITS];
    key.dst_len = mq[MQ_LEN_LSB+:LEN_BITS];
    key.table_id = bits[ACLK_TABLE_LSB+:ACL_ID_BITS];
    key.src = bits[ACLK_SRC_LSB+:V6_BITS];
    key.src_len = bits[ACLK_SLEN_LSB+:LEN_BITS];
    key.proto = bits[ACLK_PROTO_LSB+:8];
    key.proto_exact = bits[ACLK_PKIND_LSB+:2] == SPEC_EXACT;
    key.dport_kind = bits[ACLK_DKIND_LSB+:2];
    key.sport_kind = bits[ACLK_SKIND_LSB+:2];
    key.dport = bits[ACLK_DPORT_LSB+:16];
    key.sport = bits[ACLK_SPORT_LSB+:16];
    return key;
  endfunction

  // The ACL overflow entry read, as the response slice from MR_AOE_VALID up
  function automatic logic [AOR_BITS-1:0] aoe_bits(int entry);
    logic [AOR_BITS-1:0] bits = '0;
    acl_key_t key = ovf_rule[entry].key;
    bits[AOR_VALID_BIT] = ovf_valid[entry];
    bits[AOR_FAMILY_BIT] = key.family;
    bits[AOR_LEN_LSB+:LEN_BITS] = key.dst_len;
    bits[AOR_ADDR_LSB+:ADDR_BITS] = key.dst;
    bits[AOR_KEY_LSB+:ACL_KEY_BITS] = key_bits(key);
    bits[AOR_PRIO_LSB+:PRIORITY_BITS] = ovf_rule[entry].acl_priority;
    bits[AOR_RES_LSB+:NH_BITS] = ovf_rule[entry].acl_result;
    return bits;
  endfunction

  function automatic logic [MR_BITS-1:0] random_bits();
    logic [MR_BITS-1:0] value;
    for (int i = 0; i < MR_BITS; i += 32) value = (value << 32) | MR_BITS'($urandom);
    return value;
  endfunction

  function automatic int mask_bank(logic [NUM_BANKS-1:0] mask);
    int bank = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (mask[b]) begin
        if (bank >= 0) fail("write names more than one bank");
        bank = b;
      end
    end
    if (bank < 0) fail("write names no bank");
    return bank < 0 ? 0 : bank;
  endfunction

  // Response fields of one bank row as the decoder gives them: corrected
  // data, any check bits, the error class and a free exact flag on every way
  // but way 0
  function automatic void fill_row(ref logic [MR_BITS-1:0] rsp, input int bank, input int set,
                                   input bit way0_exact);
    acl_row_t data = row_at(row_index(bank, set));
    err_row_t err = err_at(row_index(bank, set));
    for (int w = 0; w < WAYS; w++) begin
      int base = (bank * WAYS + w) * MR_WAY_BITS;
      rsp[base+MR_WAY_DATA_LSB+:SLOT_DATA_BITS] = data[w];
      rsp[base+MR_WAY_ERR_LSB+:2] = err[w];
      if (w == 0) rsp[base+MR_WAY_EXACT] = way0_exact;
    end
    rsp[MR_READ_LSB+bank] = 1'b1;
    rsp[MR_SETS_LSB+bank*SET_BITS+:SET_BITS] = SET_BITS'(set);
  endfunction

  // ---------------------------------------------------------------------------
  // Responder

  typedef struct {
    longint due;
    logic [MOP_BITS-1:0] op;
    logic [MR_BITS-1:0] data;
  } response_t;

  response_t responses[$];
  longint cycle = 0;
  int stall_percent = 20;
  bit slot_ok = 1'b1;

  // What the running command issued
  logic [MOP_BITS-1:0] ops_seen[$];
  bit last_seen[$];
  int written_rows[$];
  bit flush_cmd = 0;
  bit acl_cmd = 0;
  acl_key_t cur_key;
  int cur_class;
  logic [NUM_BANKS-1:0] acl_key_mask_want;

  assign del_mq_ready = slot_ok && del_mq_valid;

  task automatic apply_op(input logic [MQ_BITS-1:0] mq);
    logic [MOP_BITS-1:0] op = mq[MQ_OP_LSB+:MOP_BITS];
    logic [NUM_BANKS-1:0] mask = mq[MQ_MASK_LSB+:NUM_BANKS];
    logic evalid = mq[MQ_EVALID_LSB];
    logic [NH_BITS-1:0] nh = mq[MQ_NH_LSB+:NH_BITS];
    logic [PRIORITY_BITS-1:0] prio = mq[MQ_PRIO_LSB+:PRIORITY_BITS];
    int acl_idx = int'(mq[MQ_ACL_IDX_LSB+:ACL_OVF_IDX_BITS]);
    acl_key_t key = key_of(mq);
    logic [MR_BITS-1:0] rsp = random_bits();
    response_t item;

    ops_seen.push_back(op);
    last_seen.push_back(del_mq_last);
    for (int b = 0; b < NUM_BANKS; b++) rsp[MR_READ_LSB+b] = 1'b0;

    case (op)
      MOP_ACL_KEY: begin
        bit exact;
        if (!acl_cmd) fail("ACL_KEY outside an ACL command");
        if (acl_norm(key) != acl_norm(cur_key))
          fail($sformatf("ACL_KEY of %s, the command is %s", acl_key_str(key),
                         acl_key_str(cur_key)));
        if (mask != acl_key_mask_want)
          fail($sformatf("ACL_KEY mask %b, expected %b", mask, acl_key_mask_want));
        for (int b = 0; b < NUM_BANKS; b++) begin
          int row;
          if (!mask[b] || acl_owner[b] == NO_CLASS) continue;
          row = candidate(acl_owner[b], key, b);
          exact = holds_identity(row_at(row), err_at(row), key, flag_broken_rows);
          fill_row(rsp, b, row % SETS, exact);
        end
        exact = 0;
        foreach (ovf_valid[i]) if (ovf_identity(i, key)) exact = 1;
        rsp[MR_AOVF_EXACT] = exact;
      end

      MOP_READ_SETS: begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!mask[b]) continue;
          if (flush_cmd && acl_owner[b] != NO_CLASS)
            fail($sformatf("FLUSH_VRF read ACL bank %0d", b));
          fill_row(rsp, b, int'(mq[MQ_SETS_LSB+b*SET_BITS+:SET_BITS]), $urandom % 2);
        end
      end

      MOP_WRITE_ROW: begin
        int bank = mask_bank(mask);
        int set = int'(mq[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS]);
        int row = row_index(bank, set);
        acl_row_t old_data = row_at(row);
        err_row_t err = err_at(row);
        acl_row_t after;
        if (flush_cmd && acl_owner[bank] != NO_CLASS)
          fail($sformatf("FLUSH_VRF wrote ACL bank %0d", bank));
        for (int w = 0; w < WAYS; w++) begin
          logic [SLOT_BITS-1:0] word = mq[MQ_ROW_LSB+w*SLOT_BITS+:SLOT_BITS];
          if (mq[MQ_OLDV_LSB+w] != old_data[w][SLOT_VALID_BIT])
            fail($sformatf("old_valid of bank %0d set %0d way %0d is wrong", bank, set, w));
          if (mq[MQ_RAW_LSB+w]) begin
            if (err[w] != ERR_UNC) fail("raw write of a way without an uncorrectable error");
            after[w] = old_data[w];
          end else begin
            after[w] = word[SLOT_DATA_BITS-1:0];
            err[w] = ERR_NONE;
          end
        end
        rows[row] = after;
        errs[row] = err;
        if (flipped.exists(row)) flipped.delete(row);
        written_rows.push_back(row);
        acl_key_mask_want[bank] = 1'b0;
      end

      MOP_ACL_OVF_UPDATE: begin
        foreach (ovf_valid[i]) begin
          if (!ovf_identity(i, key)) continue;
          if (evalid) begin
            ovf_rule[i].acl_priority = prio;
            ovf_rule[i].acl_result = nh;
          end else begin
            ovf_valid[i] = 0;
          end
        end
      end

      MOP_ACL_OVF_WRITE: begin
        if (acl_idx >= ACL_OVF_DEPTH) fail("ACL_OVF_WRITE past the store");
        else begin
          ovf_valid[acl_idx] = evalid;
          ovf_rule[acl_idx].key = key;
          ovf_rule[acl_idx].acl_priority = prio;
          ovf_rule[acl_idx].acl_result = nh;
        end
      end

      MOP_ACL_OVF_READ: begin
        if (acl_idx >= ACL_OVF_DEPTH) fail("ACL_OVF_READ past the store");
        else rsp[MR_AOE_VALID+:AOR_BITS] = aoe_bits(acl_idx);
      end

      MOP_OVF_READ: begin
        rsp[MR_OVE_VALID] = 1'b1;
        rsp[MR_OVE_FAMILY] = 1'b0;
        rsp[MR_OVE_VRF_LSB+:VRF_BITS] = VRF_BITS'(3);
        rsp[MR_OVE_LEN_LSB+:LEN_BITS] = 8'(V4_BITS / 2);
        rsp[MR_OVE_ADDR_LSB+:ADDR_BITS] = prefix_mask(V4_BITS / 2);
        rsp[MR_OVE_NH_LSB+:NH_BITS] = NH_BITS'(5);
      end

      MOP_FLUSH, MOP_OVF_FLUSH, MOP_DEF_WRITE, MOP_NOP: ;

      default: fail($sformatf("unexpected operation %0d", op));
    endcase

    item.due = cycle + RESPONSE_DELAY;
    item.op = op;
    item.data = rsp;
    responses.push_back(item);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    slot_ok <= ($urandom % 100) >= stall_percent;
    if (!rst_n) begin
      responses.delete();
      mrsp_valid <= 1'b0;
    end else begin
      if (del_mq_valid && del_mq_ready) apply_op(del_mq_data);

      // Own responses, with other agents' in between
      if (responses.size() > 0 && responses[0].due == cycle + 1) begin
        mrsp_valid <= 1'b1;
        mrsp_agent <= AGENT_DEL;
        mrsp_op <= responses[0].op;
        mrsp_data <= responses[0].data;
        void'(responses.pop_front());
      end else if ($urandom % 5 == 0) begin
        mrsp_valid <= 1'b1;
        mrsp_agent <= ($urandom % 2) ? AGENT_ECC : AGENT_INS;
        mrsp_op <= ($urandom % 2) ? MOP_ACL_KEY : MOP_ACL_OVF_READ;
        mrsp_data <= random_bits();
      end else begin
        mrsp_valid <= 1'b0;
      end
    end
  end

  // No test here makes a row read back wrong
  always @(posedge clk) if (rst_n && del_fault_valid) fail("check fault reported");

  // ---------------------------------------------------------------------------
  // Commands

  task automatic start_command(input int op);
    ops_seen.delete();
    last_seen.delete();
    written_rows.delete();
    cmd_op = 4'(op);
    flush_cmd = (op == OP_FLUSH_VRF);
    acl_cmd = (op == OP_ACL_DEL) || (op == OP_ACL_MOD);
    @(negedge clk);
    del_start_valid = 1'b1;
    @(posedge clk);
    while (!del_start_ready) @(posedge clk);
    @(negedge clk);
    del_start_valid = 1'b0;
  endtask

  task automatic wait_done(output int status);
    int waited = 0;
    while (!del_done_valid) begin
      @(posedge clk);
      waited++;
      if (waited > COMMAND_TIMEOUT) $fatal(1, "command %0d did not complete", cmd_op);
    end
    status = int'(del_done_status);
    @(negedge clk);
  endtask

  // Only the last operation closes the transaction
  function automatic void check_one_transaction(string what);
    foreach (last_seen[i])
    if (last_seen[i] != (i == last_seen.size() - 1))
      fail($sformatf("%s: mq_last %0d on operation %0d of %0d", what, last_seen[i], i,
                     last_seen.size()));
  endfunction

  function automatic bit same_ops(logic [MOP_BITS-1:0] want[$]);
    if (want.size() != ops_seen.size()) return 0;
    foreach (want[i]) if (want[i] != ops_seen[i]) return 0;
    return 1;
  endfunction

  function automatic string ops_str();
    string text = "";
    foreach (ops_seen[i]) text = {text, $sformatf(" %0d", ops_seen[i])};
    return text;
  endfunction

  // ACL_DELETE or ACL_MODIFY of key, checked against the state the bench
  // predicts: every candidate set holding the identity emptied or patched,
  // every ACL overflow entry with it emptied or updated, nothing else
  // touched, NOT_FOUND when there is none, and the operations of the plan
  task automatic acl_command(input int op, input acl_key_t key, input int new_prio,
                             input int new_result, output int status);
    acl_row_t want_rows[int];
    err_row_t want_errs[int];
    bit want_valid[ACL_OVF_DEPTH];
    acl_rule_t want_rule[ACL_OVF_DEPTH];
    int banks[$];
    int held_banks[$];
    bit ovf_held = 0;
    int want_status;
    int want_ops;
    logic [MOP_BITS-1:0] want_seq[$];
    string what;

    key = acl_norm(key);
    cur_key = key;
    cur_class = model.class_of(key);
    if (cur_class != NO_CLASS) class_banks(cur_class, banks);
    acl_key_mask_want = '0;
    foreach (banks[i]) acl_key_mask_want[banks[i]] = 1'b1;

    // Prediction
    want_rows = rows;
    want_errs = errs;
    want_valid = ovf_valid;
    want_rule = ovf_rule;
    foreach (banks[i]) begin
      int row = candidate(cur_class, key, banks[i]);
      if (!holds_identity(row_at(row), err_at(row), key, 0)) continue;
      held_banks.push_back(banks[i]);
      if (op == OP_ACL_DEL) begin
        acl_row_t empty;
        foreach (empty[w]) empty[w] = '0;
        want_rows[row] = empty;
      end else begin
        acl_stored_t stored;
        void'(acl_row_state(row_at(row), stored));
        stored.acl_priority = PRIORITY_BITS'(new_prio);
        stored.acl_result = NH_BITS'(new_result);
        want_rows[row] = acl_stored_row(stored);
      end
      want_errs[row] = '{default: ERR_NONE};
    end
    foreach (ovf_valid[i]) begin
      if (!ovf_identity(i, key)) continue;
      ovf_held = 1;
      if (op == OP_ACL_DEL) want_valid[i] = 0;
      else begin
        want_rule[i].acl_priority = PRIORITY_BITS'(new_prio);
        want_rule[i].acl_result = NH_BITS'(new_result);
      end
    end
    want_status = (held_banks.size() > 0 || ovf_held) ? ST_OK : ST_NOT_FOUND;
    want_seq.push_back(MOP_ACL_KEY);
    foreach (held_banks[i]) begin
      if (i > 0) want_seq.push_back(MOP_ACL_KEY);
      want_seq.push_back(MOP_WRITE_ROW);
    end
    if (ovf_held) want_seq.push_back(MOP_ACL_OVF_UPDATE);
    if (want_status == ST_NOT_FOUND) want_seq.push_back(MOP_NOP);

    // Run
    cmd_family = key.family;
    cmd_vrf = VRF_BITS'(key.table_id);
    cmd_len = key.dst_len;
    cmd_addr = key.dst;
    cmd_nh = NH_BITS'(new_result);
    cmd_prio = PRIORITY_BITS'(new_prio);
    cmd_acl_key = key_bits(key);
    cmd_evalid = $urandom % 2;
    cmd_loc_space = 2'($urandom);
    start_command(op);
    wait_done(status);

    // Checks
    what = $sformatf("%s of %s", op == OP_ACL_DEL ? "ACL_DELETE" : "ACL_MODIFY",
                     acl_key_str(key));
    checks++;
    if (status != want_status)
      fail($sformatf("%s completed %0d, expected %0d", what, status, want_status));
    if (!same_ops(want_seq))
      fail($sformatf("%s issued%s, expected %0d operations", what, ops_str(), want_seq.size()));
    check_one_transaction(what);
    foreach (written_rows[i]) begin
      int bank = written_rows[i] / SETS;
      if (acl_owner[bank] != cur_class || cur_class == NO_CLASS ||
          written_rows[i] != candidate(cur_class, key, bank))
        fail($sformatf("%s wrote bank %0d set %0d, no candidate set of the rule", what, bank,
                       written_rows[i] % SETS));
    end
    foreach (want_rows[row]) begin
      if (row_at(row) != want_rows[row] || err_at(row) != want_errs[row])
        fail($sformatf("%s: bank %0d set %0d holds %p, expected %p", what, row / SETS,
                       row % SETS, row_at(row), want_rows[row]));
    end
    foreach (rows[row])
    if (!want_rows.exists(row)) fail($sformatf("%s wrote an unexpected row %0d", what, row));
    foreach (want_valid[i]) begin
      if (ovf_valid[i] != want_valid[i] || (want_valid[i] && ovf_rule[i] != want_rule[i]))
        fail($sformatf("%s: ACL overflow entry %0d is wrong", what, i));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rules

  function automatic addr_t random_prefix(bit family, int len);
    return random_addr(family) & prefix_mask(len);
  endfunction

  // A rule of class c (c = NO_CLASS for an IPv6 rule with no stored shape)
  function automatic acl_key_t random_key(int c);
    acl_key_t key = '0;
    int width;
    if (c == NO_CLASS) begin
      key.family = FAMILY_V6;
      key.dst_len = 8'(V6_HALF + 1 + $urandom_range(V6_BITS - V6_HALF - 1));
      key.src_len = 8'(1 + $urandom_range(V6_BITS - 1));
    end else begin
      key.family = model.classes[c].family;
      key.dst_len = 8'($urandom_range(model.classes[c].dst_max, model.classes[c].dst_min));
      key.src_len = 8'($urandom_range(model.classes[c].src_max, model.classes[c].src_min));
    end
    width = family_bits(key.family);
    if (int'(key.dst_len) > width) key.dst_len = 8'(width);
    if (int'(key.src_len) > width) key.src_len = 8'(width);
    key.table_id = ACL_ID_BITS'($urandom);
    key.dst = random_prefix(key.family, int'(key.dst_len));
    key.src = random_prefix(key.family, int'(key.src_len));
    key.proto_exact = $urandom % 2;
    key.proto = 8'($urandom);
    key.dport_kind = 2'($urandom_range(2));
    key.sport_kind = 2'($urandom_range(2));
    key.dport = key.dport_kind == SPEC_RANGE ? 16'($urandom_range(RANGE_CHECKERS - 1)) :
        16'($urandom);
    key.sport = key.sport_kind == SPEC_RANGE ? 16'($urandom_range(RANGE_CHECKERS - 1)) :
        16'($urandom);
    key = acl_norm(key);
    if (c != NO_CLASS && model.class_of(key) != c) $fatal(1, "drew a rule outside class %0d", c);
    return key;
  endfunction

  // Backdoor placement
  function automatic int place_bank(acl_key_t key, int bank, int prio, int result);
    int row = candidate(model.class_of(key), key, bank);
    put_row(row, acl_row(acl_rule(key, prio, result)));
    return row;
  endfunction

  function automatic void place_ovf(acl_key_t key, int entry, int prio, int result);
    ovf_valid[entry] = 1;
    ovf_rule[entry] = acl_rule(key, prio, result);
  endfunction

  // Another identity of the same class with the same candidate sets: only
  // the ports differ, which the class does not fix
  function automatic acl_key_t near_key(acl_key_t key);
    acl_key_t other = key;
    other.sport_kind = SPEC_EXACT;
    other.sport = key.sport_kind == SPEC_EXACT ? key.sport + 16'd1 : 16'd7;
    return acl_norm(other);
  endfunction

  // ---------------------------------------------------------------------------
  // Layouts of the tests

  int acl_first;
  int acl_last;

  // One IPv4 ACL class on the upper banks, and at full size an IPv6 class
  // and a route class beside it
  function automatic void standard_layout();
    clear_layout();
    if (NUM_BANKS >= 16) begin
      acl_first = 4;
      acl_last = 7;
      route_layout(0, 8, 32, 24, 0, 3);
      acl_layout(0, FAMILY_V4, V4_BITS / 2, V4_BITS, 0, V4_BITS, 0, 0, 0, acl_first, acl_last);
      acl_layout(1, FAMILY_V6, 0, V6_HALF, 0, V6_HALF, 0, 0, 0, 8, 9);
    end else begin
      acl_first = 0;
      acl_last = NUM_BANKS - 1;
      acl_layout(0, FAMILY_V4, V4_BITS / 2, V4_BITS, 0, V4_BITS, 0, 0, 0, acl_first, acl_last);
    end
  endfunction

  function automatic int random_acl_bank();
    return $urandom_range(acl_last, acl_first);
  endfunction

  function automatic int other_acl_bank(int bank);
    int other;
    do other = random_acl_bank(); while (other == bank);
    return other;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases

  task automatic expect_status(input int status, input int want, input string what);
    if (status != want) fail($sformatf("%s: status %0d, expected %0d", what, status, want));
  endtask

  task automatic bank_cases();
    acl_key_t key;
    int status;
    int bank;
    standard_layout();
    clear_store();

    // Delete from one bank, then again
    key = random_key(0);
    bank = random_acl_bank();
    void'(place_bank(key, bank, 100, 7));
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_OK, "ACL_DELETE in a bank");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_NOT_FOUND, "second ACL_DELETE");

    // Modify in one bank with a neighbour in another bank's candidate set
    key = random_key(0);
    bank = random_acl_bank();
    void'(place_bank(key, bank, 100, 7));
    void'(place_bank(near_key(key), other_acl_bank(bank), 200, 9));
    acl_command(OP_ACL_MOD, key, 300, 3, status);
    expect_status(status, ST_OK, "ACL_MODIFY in a bank");
    acl_command(OP_ACL_MOD, near_key(key), 301, 4, status);
    expect_status(status, ST_OK, "ACL_MODIFY of the neighbour");

    // NOT_FOUND with only near identities in the candidate sets and the store
    key = random_key(0);
    void'(place_bank(near_key(key), random_acl_bank(), 5, 5));
    place_ovf(near_key(key), 0, 5, 5);
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_NOT_FOUND, "ACL_DELETE of an absent rule");
    acl_command(OP_ACL_MOD, key, 1, 1, status);
    expect_status(status, ST_NOT_FOUND, "ACL_MODIFY of an absent rule");

    if (NUM_BANKS >= 16) begin
      // An IPv6 rule in the second class
      key = random_key(1);
      void'(place_bank(key, 8 + $urandom % 2, 40, 2));
      acl_command(OP_ACL_MOD, key, 41, 3, status);
      expect_status(status, ST_OK, "ACL_MODIFY of an IPv6 rule");
      acl_command(OP_ACL_DEL, key, 0, 0, status);
      expect_status(status, ST_OK, "ACL_DELETE of an IPv6 rule");
    end
  endtask

  task automatic ovf_cases();
    acl_key_t key;
    int status;
    standard_layout();
    clear_store();

    // In the store only
    key = random_key(0);
    place_ovf(key, ACL_OVF_DEPTH - 1, 10, 1);
    acl_command(OP_ACL_MOD, key, 11, 2, status);
    expect_status(status, ST_OK, "ACL_MODIFY in the store");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_OK, "ACL_DELETE in the store");

    // A rule no class takes
    key = random_key(NO_CLASS);
    place_ovf(key, 1, 12, 3);
    acl_command(OP_ACL_MOD, key, 13, 4, status);
    expect_status(status, ST_OK, "ACL_MODIFY of a rule with no class");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_OK, "ACL_DELETE of a rule with no class");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_NOT_FOUND, "second ACL_DELETE of a rule with no class");

    // In a bank and the store, then in two banks and two entries
    key = random_key(0);
    void'(place_bank(key, random_acl_bank(), 20, 1));
    place_ovf(key, 0, 20, 1);
    acl_command(OP_ACL_MOD, key, 21, 2, status);
    expect_status(status, ST_OK, "ACL_MODIFY in a bank and the store");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_OK, "ACL_DELETE in a bank and the store");

    key = random_key(0);
    begin
      int bank = random_acl_bank();
      void'(place_bank(key, bank, 30, 1));
      void'(place_bank(key, other_acl_bank(bank), 31, 2));
    end
    place_ovf(key, 0, 32, 3);
    place_ovf(key, ACL_OVF_DEPTH - 1, 33, 4);
    acl_command(OP_ACL_MOD, key, 34, 5, status);
    expect_status(status, ST_OK, "ACL_MODIFY of a rule in two banks and two entries");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_OK, "ACL_DELETE of a rule in two banks and two entries");

    // In every bank of the class
    key = random_key(0);
    for (int b = acl_first; b <= acl_last; b++) void'(place_bank(key, b, 50 + b, b));
    acl_command(OP_ACL_MOD, key, 60, 6, status);
    expect_status(status, ST_OK, "ACL_MODIFY in every bank");
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_OK, "ACL_DELETE in every bank");
  endtask

  // Single-bit flips are rewritten from corrected data with fresh check bits;
  // a rule with an uncorrectable way is absent, even when its flag is raised
  task automatic error_cases();
    acl_key_t key;
    int status;
    int row;
    standard_layout();
    clear_store();

    for (int w = 0; w < WAYS; w++) begin
      key = random_key(0);
      row = place_bank(key, random_acl_bank(), 70, 1);
      set_err(row, w, ERR_CORR);
      acl_command(w % 2 ? OP_ACL_DEL : OP_ACL_MOD, key, 71, 2, status);
      expect_status(status, ST_OK, "command on a rule with a single-bit flip");
      if (flipped.exists(row)) fail("the flipped row was not rewritten");
    end

    key = random_key(0);
    row = place_bank(key, random_acl_bank(), 80, 1);
    set_err(row, WAYS - 1, ERR_UNC);
    acl_command(OP_ACL_MOD, key, 81, 2, status);
    expect_status(status, ST_NOT_FOUND, "ACL_MODIFY of a rule with an uncorrectable way");
    flag_broken_rows = 1;
    acl_command(OP_ACL_DEL, key, 0, 0, status);
    expect_status(status, ST_NOT_FOUND, "ACL_DELETE with the flag of a broken rule raised");

    // A broken copy beside a good one and an entry of the store
    key = random_key(0);
    row = place_bank(key, acl_first, 90, 1);
    set_err(row, 0, ERR_UNC);
    void'(place_bank(key, acl_last, 91, 2));
    place_ovf(key, 1, 92, 3);
    acl_command(OP_ACL_MOD, key, 93, 4, status);
    expect_status(status, ST_OK, "ACL_MODIFY beside a broken copy");
    flag_broken_rows = 0;
  endtask

  // FLUSH_VRF clears route banks only. The ACL rows carry the VRF in the
  // position a route slot keeps it, so a flush that looked would take them.
  task automatic flush_cases();
    int status;
    int vrf = 1;
    int route_first;
    int route_last;
    int sets[$];
    acl_row_t kept[int];

    clear_layout();
    if (NUM_BANKS >= 16) begin
      route_first = 0;
      route_last = 3;
      route_layout(0, 8, 32, 24, 0, 3);
      acl_layout(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, 4, 7);
      acl_layout(1, FAMILY_V6, 0, V6_HALF, 0, V6_HALF, 0, 0, 0, 12, 15);
    end else begin
      route_first = 0;
      route_last = 0;
      route_layout(0, 1, V4_BITS, SET_BITS, 0, 0);
      acl_layout(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, 1, 1);
    end
    clear_store();

    sets.push_back(0);
    sets.push_back(SETS / 2);
    sets.push_back(SETS - 1);
    foreach (sets[i]) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        acl_row_t data;
        for (int w = 0; w < WAYS; w++) begin
          data[w] = {1'b1, TYPE_V4, 60'($urandom)};
          data[w][SLOT_PAYLOAD_BITS-1-:VRF_BITS] = VRF_BITS'(w == 1 ? vrf + 1 : vrf);
        end
        put_row(row_index(b, sets[i]), data);
        if (route_class[b] == NO_CLASS) kept[row_index(b, sets[i])] = data;
      end
    end

    cmd_vrf = VRF_BITS'(vrf);
    cmd_acl_key = '1;
    stall_percent = 0;
    start_command(OP_FLUSH_VRF);
    wait_done(status);
    stall_percent = 20;
    checks++;
    expect_status(status, ST_OK, "FLUSH_VRF");
    foreach (sets[i]) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        acl_row_t data = row_at(row_index(b, sets[i]));
        if (route_class[b] == NO_CLASS) begin
          if (data != kept[row_index(b, sets[i])])
            fail($sformatf("FLUSH_VRF changed bank %0d set %0d of no route class", b, sets[i]));
        end else begin
          for (int w = 0; w < WAYS; w++) begin
            if ((w == 1) != data[w][SLOT_VALID_BIT])
              fail($sformatf("FLUSH_VRF left bank %0d set %0d way %0d wrong", b, sets[i], w));
          end
        end
      end
    end
  endtask

  // READ_SLOT and WRITE_SLOT of the ACL overflow space are one operation each
  task automatic slot_cases();
    int status;
    acl_key_t key;
    int entry;
    logic [AOR_BITS-1:0] want;
    standard_layout();
    clear_store();

    for (int round = 0; round < 2 * ACL_OVF_DEPTH; round++) begin
      key = random_key(round % 3 == 0 ? NO_CLASS : 0);
      entry = $urandom_range(ACL_OVF_DEPTH - 1);
      cmd_family = key.family;
      cmd_len = key.dst_len;
      cmd_addr = key.dst;
      cmd_acl_key = key_bits(key);
      cmd_prio = PRIORITY_BITS'($urandom);
      cmd_nh = NH_BITS'($urandom);
      cmd_evalid = round % 4 != 3;
      cmd_loc_space = SPACE_ACL_OVF;
      cmd_loc_index = LOC_INDEX_BITS'(entry);
      cmd_loc_bank = BANK_BITS'($urandom);
      cmd_loc_way = WAY_BITS'($urandom);
      cmd_wdata = {$urandom, $urandom};
      start_command(OP_WRITE_SLOT);
      wait_done(status);
      checks++;
      expect_status(status, ST_OK, "WRITE_SLOT of an ACL overflow entry");
      if (ops_seen.size() != 1 || ops_seen[0] != MOP_ACL_OVF_WRITE)
        fail($sformatf("ACL overflow WRITE_SLOT issued%s", ops_str()));
      check_one_transaction("ACL overflow WRITE_SLOT");
      if (ovf_valid[entry] != cmd_evalid || ovf_rule[entry].key != key ||
          ovf_rule[entry].acl_priority != cmd_prio || ovf_rule[entry].acl_result != cmd_nh)
        fail($sformatf("ACL overflow entry %0d not written as commanded", entry));

      entry = $urandom_range(ACL_OVF_DEPTH - 1);
      want = aoe_bits(entry);
      cmd_loc_index = LOC_INDEX_BITS'(entry);
      start_command(OP_READ_SLOT);
      wait_done(status);
      checks++;
      expect_status(status, ST_OK, "READ_SLOT of an ACL overflow entry");
      if (ops_seen.size() != 1 || ops_seen[0] != MOP_ACL_OVF_READ)
        fail($sformatf("ACL overflow READ_SLOT issued%s", ops_str()));
      if (del_rd_aoe !== want)
        fail($sformatf("READ_SLOT of ACL overflow entry %0d gave %h, expected %h", entry,
                       del_rd_aoe, want));
    end

    // The other spaces keep their operations; bit 62 counts only with bit 63
    cmd_loc_space = LOC_OVF;
    cmd_loc_index = '0;
    start_command(OP_READ_SLOT);
    wait_done(status);
    checks++;
    if (ops_seen.size() != 1 || ops_seen[0] != MOP_OVF_READ || status != ST_OK ||
        del_rd_prefix != prefix_mask(V4_BITS / 2) || del_rd_data[OVE_NH_LSB+:NH_BITS] != 5)
      fail($sformatf("route overflow READ_SLOT issued%s", ops_str()));
    for (int space = 0; space < 2; space++) begin
      acl_row_t data;
      int bank = random_acl_bank();
      int set = $urandom_range(SETS - 1);
      int way = $urandom_range(WAYS - 1);
      foreach (data[w]) data[w] = {$urandom, $urandom};
      put_row(row_index(bank, set), data);
      cmd_loc_space = space ? LOC_BANK_ALIAS : LOC_BANK;
      cmd_loc_bank = BANK_BITS'(bank);
      cmd_loc_index = LOC_INDEX_BITS'(set);
      cmd_loc_way = WAY_BITS'(way);
      start_command(OP_READ_SLOT);
      wait_done(status);
      checks++;
      if (ops_seen.size() != 1 || ops_seen[0] != MOP_READ_SETS || status != ST_OK ||
          del_rd_data != data[way])
        fail($sformatf("bank READ_SLOT in space %0d issued%s", space, ops_str()));
      cmd_wdata = {$urandom, $urandom};
      start_command(OP_WRITE_SLOT);
      wait_done(status);
      checks++;
      data[way] = cmd_wdata;
      if (ops_seen.size() != 2 || ops_seen[0] != MOP_READ_SETS || ops_seen[1] != MOP_WRITE_ROW ||
          status != ST_OK || row_at(row_index(bank, set)) != data)
        fail($sformatf("bank WRITE_SLOT in space %0d issued%s", space, ops_str()));
    end
  endtask

  // Random rules in one, several or no banks and the store, with random
  // deletes and modifies
  task automatic random_cases();
    acl_key_t pool[$];
    int status;
    int found = 0;
    int absent = 0;
    standard_layout();
    clear_store();
    for (int i = 0; i < 24; i++) pool.push_back(random_key(i % 6 == 5 ? NO_CLASS : 0));

    for (int n = 0; n < RANDOM_COMMANDS; n++) begin
      acl_key_t key = pool[$urandom_range(pool.size() - 1)];
      int placing = $urandom % 4;
      if (placing != 0) begin
        if (model.class_of(key) != NO_CLASS && $urandom % 3 != 0)
          void'(place_bank(key, random_acl_bank(), $urandom, $urandom));
        if ($urandom % 3 == 0) place_ovf(key, $urandom_range(ACL_OVF_DEPTH - 1), $urandom,
                                         $urandom);
        if ($urandom % 8 == 0) begin
          int row = candidate(0, key, random_acl_bank());
          if (rows.exists(row)) set_err(row, $urandom_range(WAYS - 1), $urandom % 2 ? ERR_CORR :
                                        ERR_UNC);
        end
      end
      acl_command($urandom % 2 ? OP_ACL_DEL : OP_ACL_MOD, key, $urandom, $urandom, status);
      if (status == ST_OK) found++;
      else absent++;
    end
    $display("random: %0d commands, %0d found, %0d not found", RANDOM_COMMANDS, found, absent);
    if (found < RANDOM_COMMANDS / 4 || absent < RANDOM_COMMANDS / 10)
      fail("random commands missed one of the outcomes");
  endtask

  bind wtn_del wtn_flush_chk #(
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
  ) u_flush_chk (.*);

  // ---------------------------------------------------------------------------

  initial begin
    model = new();
    clear_layout();
    clear_store();
    cmd_op = '0;
    cmd_family = 1'b0;
    cmd_vrf = '0;
    cmd_len = '0;
    cmd_addr = '0;
    cmd_nh = '0;
    cmd_loc_space = '0;
    cmd_loc_bank = '0;
    cmd_loc_index = '0;
    cmd_loc_way = '0;
    cmd_wdata = '0;
    cmd_acl_key = '0;
    cmd_prio = '0;
    cmd_evalid = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    bank_cases();
    ovf_cases();
    error_cases();
    flush_cases();
    slot_cases();
    random_cases();

    $display("acl_del: %0d commands checked, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
