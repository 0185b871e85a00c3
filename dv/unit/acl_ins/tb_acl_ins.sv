// wtn_ins on ACL_INSERT against a responder that holds the ACL banks and the ACL overflow store

module tb_acl_ins #(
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
    parameter RANDOM_RULES   = 600
);

  `include "wtn_defs.vh"

  import wtn_acl_pkg::acl_key_t;
  import wtn_acl_pkg::acl_rule_t;
  import wtn_acl_pkg::acl_row_t;
  import wtn_acl_pkg::acl_stored_t;

  localparam RESPONSE_DELAY = 7;
  localparam COMMAND_TIMEOUT = 2000;
  localparam NO_CLASS = -1;

  // Expected outcomes
  localparam OUT_EXISTS = 0;
  localparam OUT_PLACE = 1;
  localparam OUT_SPILL = 2;
  localparam OUT_FULL = 3;

  typedef logic [ACL_KEY_BITS-1:0] key_bits_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int checks = 0;

  always #5 clk = !clk;

  // DUT
  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg = '0;
  logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  logic ins_start_valid = 1'b0;
  logic ins_start_ready;
  logic [3:0] cmd_op = OP_ACL_INS;
  logic cmd_family = 1'b0;
  logic [VRF_BITS-1:0] cmd_vrf = '0;
  logic [LEN_BITS-1:0] cmd_len = '0;
  logic [ADDR_BITS-1:0] cmd_addr = '0;
  logic [NH_BITS-1:0] cmd_nh = '0;
  key_bits_t cmd_acl_key = '0;
  logic [PRIORITY_BITS-1:0] cmd_prio = '0;
  logic ins_done_valid;
  logic [3:0] ins_done_status;
  logic ins_mq_valid;
  logic ins_mq_ready = 1'b0;
  logic ins_mq_last;
  logic [MQ_BITS-1:0] ins_mq_data;
  logic mrsp_valid = 1'b0;
  logic [AGENT_BITS-1:0] mrsp_agent = '0;
  logic [MOP_BITS-1:0] mrsp_op = '0;
  logic [MR_BITS-1:0] mrsp_data = '0;

  wtn_ins #(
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
  ) u_ins (
      .clk            (clk),
      .rst_n          (rst_n),
      .class_cfg      (class_cfg),
      .bank_owner     (bank_owner),
      .acl_class_cfg  (acl_class_cfg),
      .ins_start_valid(ins_start_valid),
      .ins_start_ready(ins_start_ready),
      .cmd_op         (cmd_op),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_acl_key    (cmd_acl_key),
      .cmd_prio       (cmd_prio),
      .ins_done_valid (ins_done_valid),
      .ins_done_status(ins_done_status),
      .ins_mq_valid   (ins_mq_valid),
      .ins_mq_ready   (ins_mq_ready),
      .ins_mq_last    (ins_mq_last),
      .ins_mq_data    (ins_mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  wtn_acl_pkg::wtn_acl_model model;

  function automatic void fail(string message);
    errors++;
    $display("FAIL %0t: %s", $time, message);
    if (errors > 30) $fatal(1, "too many errors");
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Storage as the banks and the ACL overflow store hold it

  acl_row_t rows[int];
  logic [1:0] way_err[int][WAYS];
  bit store_valid[ACL_OVF_DEPTH];
  acl_rule_t store_rule[ACL_OVF_DEPTH];
  int owner_class[NUM_BANKS];

  function automatic acl_row_t row_at(int bank, int set);
    acl_row_t row;
    if (rows.exists(bank * SETS + set)) return rows[bank*SETS+set];
    foreach (row[w]) row[w] = '0;
    return row;
  endfunction

  function automatic logic [1:0] err_at(int bank, int set, int way);
    if (way_err.exists(bank * SETS + set)) return way_err[bank*SETS+set][way];
    return ERR_NONE;
  endfunction

  function automatic void clear_storage();
    rows.delete();
    way_err.delete();
    foreach (store_valid[i]) store_valid[i] = 0;
  endfunction

  function automatic void put_err(int bank, int set, int way, logic [1:0] err);
    logic [1:0] errs[WAYS];
    for (int w = 0; w < WAYS; w++) errs[w] = err_at(bank, set, w);
    errs[way] = err;
    way_err[bank*SETS+set] = errs;
  endfunction

  // Set of a rule in a bank of its class, from the specification's matrices
  function automatic int set_of(int bank, acl_key_t key);
    return int'(model.rule_set(owner_class[bank], key, bank));
  endfunction

  function automatic bit set_free(int bank, int set);
    acl_row_t row = row_at(bank, set);
    for (int w = 0; w < WAYS; w++) begin
      if (row[w][SLOT_VALID_BIT] || err_at(bank, set, w) == ERR_UNC) return 0;
    end
    return 1;
  endfunction

  // Identity of a rule: what ACL_INSERT stores, less the priority and result
  function automatic acl_stored_t identity(acl_rule_t rule);
    acl_stored_t stored = wtn_acl_pkg::acl_stored(rule);
    stored.acl_priority = '0;
    stored.acl_result = '0;
    return stored;
  endfunction

  // A set holds the identity when it holds a rule with no uncorrectable way
  // and that rule's stored fields are those of the key
  function automatic bit set_holds(int bank, int set, acl_rule_t rule);
    acl_stored_t stored;
    if (wtn_acl_pkg::acl_row_state(row_at(bank, set), stored) != wtn_acl_pkg::ROW_RULE) return 0;
    for (int w = 0; w < WAYS; w++) if (err_at(bank, set, w) == ERR_UNC) return 0;
    stored.acl_priority = '0;
    stored.acl_result = '0;
    return stored == identity(rule);
  endfunction

  function automatic bit store_holds(acl_rule_t rule);
    foreach (store_valid[i]) begin
      if (store_valid[i] && identity(store_rule[i]) == identity(rule)) return 1;
    end
    return 0;
  endfunction

  function automatic int store_free();
    foreach (store_valid[i]) if (!store_valid[i]) return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Classes

  // c, family, dst_min, dst_max, src_min, src_max, flags, banks
  task automatic set_class(int c, bit family, int dst_min, int dst_max, int src_min, int src_max,
                           bit exact_proto, int first_bank, int bank_count);
    int banks[$];
    for (int b = first_bank; b < first_bank + bank_count; b++) begin
      banks.push_back(b);
      owner_class[b] = c;
    end
    model.set_class(c, family, dst_min, dst_max, src_min, src_max, exact_proto, 0, 0, banks);
  endtask

  // Drive the class bus and the bank owners from the model's plan. Banks of
  // no ACL class are owned by route class 0 or not owned at all.
  task automatic load_classes();
    acl_class_cfg = '0;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      acl_class_cfg[c*ACC_BITS+ACC_ENABLED_BIT] = model.classes[c].enabled;
      acl_class_cfg[c*ACC_BITS+ACC_FAMILY_BIT] = model.classes[c].family;
      acl_class_cfg[c*ACC_BITS+ACC_PROTO_BIT] = model.classes[c].exact_proto;
      acl_class_cfg[c*ACC_BITS+ACC_DPORT_BIT] = model.classes[c].exact_dport;
      acl_class_cfg[c*ACC_BITS+ACC_SPORT_BIT] = model.classes[c].exact_sport;
      acl_class_cfg[c*ACC_BITS+ACC_DMIN_LSB+:LEN_BITS] = LEN_BITS'(model.classes[c].dst_min);
      acl_class_cfg[c*ACC_BITS+ACC_DMAX_LSB+:LEN_BITS] = LEN_BITS'(model.classes[c].dst_max);
      acl_class_cfg[c*ACC_BITS+ACC_SMIN_LSB+:LEN_BITS] = LEN_BITS'(model.classes[c].src_min);
      acl_class_cfg[c*ACC_BITS+ACC_SMAX_LSB+:LEN_BITS] = LEN_BITS'(model.classes[c].src_max);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (owner_class[b] >= 0)
        bank_owner[b*BO_BITS+:BO_BITS] = {1'b1, OWNER_CLASS_BITS'(ACL_OWNER_BASE + owner_class[b])};
      else bank_owner[b*BO_BITS+:BO_BITS] = {b[0], 4'd0};
    end
  endtask

  task automatic clear_classes();
    for (int c = 0; c < NUM_ACL_CLASSES; c++) model.disable_class(c);
    foreach (owner_class[b]) owner_class[b] = NO_CLASS;
  endtask

  function automatic logic [NUM_BANKS-1:0] class_mask(int c);
    logic [NUM_BANKS-1:0] mask = '0;
    if (c == NO_CLASS) return mask;
    foreach (model.classes[c].banks[i]) mask[model.classes[c].banks[i]] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Rules and their bus fields

  function automatic key_bits_t key_bits(acl_key_t key);
    key_bits_t bits = '0;
    bits[ACLK_TABLE_LSB+:ACL_ID_BITS] = key.table_id;
    bits[ACLK_SRC_LSB+:ADDR_BITS] = key.src;
    bits[ACLK_SLEN_LSB+:LEN_BITS] = key.src_len;
    bits[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = key.proto;
    bits[ACLK_PKIND_LSB+:ACL_KIND_BITS] = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
    bits[ACLK_DKIND_LSB+:ACL_KIND_BITS] = key.dport_kind;
    bits[ACLK_SKIND_LSB+:ACL_KIND_BITS] = key.sport_kind;
    bits[ACLK_DPORT_LSB+:ACL_PORT_BITS] = key.dport;
    bits[ACLK_SPORT_LSB+:ACL_PORT_BITS] = key.sport;
    return bits;
  endfunction

  function automatic acl_key_t key_of(logic family, logic [ADDR_BITS-1:0] dst,
                                      logic [LEN_BITS-1:0] dst_len, key_bits_t bits);
    acl_key_t key = '0;
    key.family = family;
    key.table_id = bits[ACLK_TABLE_LSB+:ACL_ID_BITS];
    key.dst = dst;
    key.dst_len = dst_len;
    key.src = bits[ACLK_SRC_LSB+:ADDR_BITS];
    key.src_len = bits[ACLK_SLEN_LSB+:LEN_BITS];
    key.proto = bits[ACLK_PROTO_LSB+:ACL_PROTO_BITS];
    key.proto_exact = bits[ACLK_PKIND_LSB+:ACL_KIND_BITS] == SPEC_EXACT;
    key.dport_kind = bits[ACLK_DKIND_LSB+:ACL_KIND_BITS];
    key.sport_kind = bits[ACLK_SKIND_LSB+:ACL_KIND_BITS];
    key.dport = bits[ACLK_DPORT_LSB+:ACL_PORT_BITS];
    key.sport = bits[ACLK_SPORT_LSB+:ACL_PORT_BITS];
    return key;
  endfunction

  function automatic wtn_tb_pkg::addr_t random_prefix();
    bit [ADDR_BITS+31:0] draw = '0;
    for (int i = 0; i < ADDR_BITS; i += 32) draw = {draw[ADDR_BITS-1:0], 32'($urandom)};
    return draw[ADDR_BITS-1:0];
  endfunction

  function automatic int random_kind(bit allow_range);
    int draw = $urandom_range(allow_range ? 2 : 1);
    return draw;
  endfunction

  // A normalized rule with the given lengths and random fields
  function automatic acl_rule_t make_rule(bit family, int table_id, int dst_len, int src_len,
                                          bit proto_exact);
    acl_key_t key = '0;
    int width = family ? V6_BITS : V4_BITS;
    key.family = family;
    key.table_id = ACL_ID_BITS'(table_id);
    key.dst = random_prefix() & wtn_tb_pkg::prefix_mask(width);
    key.src = random_prefix() & wtn_tb_pkg::prefix_mask(width);
    key.dst_len = 8'(dst_len);
    key.src_len = 8'(src_len);
    key.proto_exact = proto_exact;
    key.proto = 8'($urandom);
    key.dport_kind = 2'(random_kind(1));
    key.sport_kind = 2'(random_kind(1));
    key.dport = key.dport_kind == SPEC_RANGE ? 16'($urandom_range(RANGE_CHECKERS - 1)) :
        16'($urandom);
    key.sport = key.sport_kind == SPEC_RANGE ? 16'($urandom_range(RANGE_CHECKERS - 1)) :
        16'($urandom);
    return wtn_acl_pkg::acl_rule(key, int'($urandom_range(16'hFFFF)), int'($urandom));
  endfunction

  // Same fixed material (and so the same candidate sets), other identity:
  // every class here leaves the destination port out of its material
  function automatic acl_rule_t sibling(acl_rule_t rule, int n);
    acl_key_t key = rule.key;
    key.dport_kind = SPEC_EXACT;
    key.dport = 16'(n * 7 + 1);
    return wtn_acl_pkg::acl_rule(key, int'($urandom_range(16'hFFFF)), int'($urandom));
  endfunction

  function automatic string rule_str(acl_rule_t rule);
    return $sformatf("IPv%0d %s", rule.key.family ? 6 : 4, wtn_acl_pkg::acl_key_str(rule.key));
  endfunction

  // ---------------------------------------------------------------------------
  // Responder: requests, backpressure and responses

  typedef struct {
    logic [MOP_BITS-1:0] op;
    logic last;
    logic [MQ_BITS-1:0] data;
  } request_t;

  request_t requests[$];
  logic [MR_BITS-1:0] due_data[$];
  logic [MOP_BITS-1:0] due_op[$];
  longint due_cycle[$];
  longint cycle = 0;
  int ready_percent = 100;
  bit read_out = 0;
  int foreign_percent = 0;

  function automatic logic [MR_BITS-1:0] random_bits();
    logic [MR_BITS-1:0] bits;
    for (int i = 0; i < MR_BITS; i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  // The response wtn_top gives an ACL_KEY: the masked banks read at the sets
  // the set function gives under each bank's owner, every other bank and
  // route field left random, and the ACL overflow store's identity and first
  // free entry
  function automatic logic [MR_BITS-1:0] acl_key_response(logic [MQ_BITS-1:0] data);
    logic [MR_BITS-1:0] rsp = random_bits();
    logic [NUM_BANKS-1:0] mask = data[MQ_MASK_LSB+:NUM_BANKS];
    acl_key_t key;
    acl_rule_t rule;
    acl_row_t row;
    int set;
    int slot;
    int free;
    key = key_of(data[MQ_FAMILY_LSB], data[MQ_ADDR_LSB+:ADDR_BITS], data[MQ_LEN_LSB+:LEN_BITS],
                 data[MQ_ACL_KEY_LSB+:ACL_KEY_BITS]);
    rule = '0;
    rule.key = key;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsp[MR_READ_LSB+b] = mask[b] && owner_class[b] >= 0;
      if (!rsp[MR_READ_LSB+b]) continue;
      set = set_of(b, key);
      rsp[MR_SETS_LSB+b*SET_BITS+:SET_BITS] = SET_BITS'(set);
      row = row_at(b, set);
      for (int w = 0; w < WAYS; w++) begin
        slot = (b * WAYS + w) * MR_WAY_BITS;
        rsp[slot+MR_WAY_DATA_LSB+:SLOT_DATA_BITS] = row[w];
        rsp[slot+MR_WAY_CHK_LSB+:SLOT_CHECK_BITS] = '0;
        rsp[slot+MR_WAY_ERR_LSB+:2] = err_at(b, set, w);
        rsp[slot+MR_WAY_EXACT] = (w == 0) && set_holds(b, set, rule);
      end
    end
    free = store_free();
    rsp[MR_AOVF_EXACT] = store_holds(rule);
    rsp[MR_AOVF_FREE] = free >= 0;
    rsp[MR_AOVF_FIDX_LSB+:ACL_OVF_IDX_BITS] = free >= 0 ? ACL_OVF_IDX_BITS'(free) : '0;
    return rsp;
  endfunction

  // A route READ_KEY finds nothing and offers overflow entry 0
  function automatic logic [MR_BITS-1:0] route_key_response();
    logic [MR_BITS-1:0] rsp = random_bits();
    rsp[MR_READ_LSB+:NUM_BANKS] = '0;
    rsp[MR_OVF_HIT_LSB] = 1'b0;
    rsp[MR_OVF_FREE_LSB] = 1'b1;
    rsp[MR_OVF_FIDX_LSB+:OVF_IDX_BITS] = '0;
    return rsp;
  endfunction

  // Writes land in the storage when they issue
  function automatic void apply_write(logic [MQ_BITS-1:0] data);
    logic [MOP_BITS-1:0] op = data[MQ_OP_LSB+:MOP_BITS];
    logic [NUM_BANKS-1:0] mask = data[MQ_MASK_LSB+:NUM_BANKS];
    acl_row_t row;
    int set;
    int index;
    if (op == MOP_WRITE_ROW) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!mask[b]) continue;
        set = int'(data[MQ_SETS_LSB+b*SET_BITS+:SET_BITS]);
        for (int w = 0; w < WAYS; w++) begin
          row[w] = data[MQ_ROW_LSB+w*SLOT_BITS+:SLOT_DATA_BITS];
          if (!data[MQ_RAW_LSB+w]) put_err(b, set, w, ERR_NONE);
        end
        rows[b*SETS+set] = row;
      end
    end else if (op == MOP_ACL_OVF_WRITE) begin
      index = int'(data[MQ_ACL_IDX_LSB+:ACL_OVF_IDX_BITS]);
      if (index < ACL_OVF_DEPTH) begin
        store_valid[index] = data[MQ_EVALID_LSB];
        store_rule[index].key = key_of(data[MQ_FAMILY_LSB], data[MQ_ADDR_LSB+:ADDR_BITS],
                                       data[MQ_LEN_LSB+:LEN_BITS],
                                       data[MQ_ACL_KEY_LSB+:ACL_KEY_BITS]);
        store_rule[index].acl_priority = data[MQ_PRIO_LSB+:PRIORITY_BITS];
        store_rule[index].acl_result = data[MQ_NH_LSB+:NH_BITS];
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    mrsp_valid <= 1'b0;
    mrsp_data <= random_bits();
    ins_mq_ready <= $urandom_range(99) < ready_percent;

    if (!rst_n) begin
      due_data.delete();
      due_op.delete();
      due_cycle.delete();
      read_out <= 0;
    end else begin
      if (ins_mq_valid && ins_mq_ready) begin
        request_t request;
        request.op = ins_mq_data[MQ_OP_LSB+:MOP_BITS];
        request.last = ins_mq_last;
        request.data = ins_mq_data;
        requests.push_back(request);
        check(!read_out, "request issued while a read was outstanding");
        if (request.op == MOP_ACL_KEY || request.op == MOP_READ_KEY) begin
          due_data.push_back(request.op == MOP_ACL_KEY ? acl_key_response(ins_mq_data) :
                                 route_key_response());
          due_op.push_back(request.op);
          due_cycle.push_back(cycle + RESPONSE_DELAY);
          read_out <= 1;
        end else begin
          apply_write(ins_mq_data);
        end
      end

      // The engine must take only its own response, so other agents'
      // responses of the same operation come in between
      if (due_cycle.size() != 0 && due_cycle[0] <= cycle) begin
        mrsp_valid <= 1'b1;
        mrsp_agent <= AGENT_INS;
        mrsp_op <= due_op[0];
        mrsp_data <= due_data[0];
        void'(due_data.pop_front());
        void'(due_op.pop_front());
        void'(due_cycle.pop_front());
        read_out <= 0;
      end else if ($urandom_range(99) < foreign_percent) begin
        mrsp_valid <= 1'b1;
        mrsp_agent <= $urandom_range(1) ? AGENT_DEL : AGENT_ECC;
        mrsp_op <= MOP_ACL_KEY;
      end
    end
  end

  // Requests held until taken
  logic held_valid = 1'b0;
  logic [MQ_BITS-1:0] held_data;
  logic held_last;
  always @(posedge clk) begin
    if (rst_n && held_valid) begin
      check(ins_mq_valid && ins_mq_data == held_data && ins_mq_last == held_last,
            "request changed or withdrawn before it was taken");
    end
    held_valid <= rst_n && ins_mq_valid && !ins_mq_ready;
    held_data  <= ins_mq_data;
    held_last  <= ins_mq_last;
  end

  // ---------------------------------------------------------------------------
  // One ACL_INSERT against the expected outcome

  int outcome_count[4];
  int bank_places[NUM_BANKS];

  // The bench drives and samples on the falling edge. With aligned set the
  // caller is already on one, so the command is offered at the next rising
  // edge (the first cycle after a reset, say).
  task automatic start_command(bit aligned);
    if (!aligned) @(negedge clk);
    while (!ins_start_ready) @(negedge clk);
    ins_start_valid = 1'b1;
    @(negedge clk);
    ins_start_valid = 1'b0;
  endtask

  task automatic run_command(acl_rule_t rule, bit aligned, output int status,
                             output bit timed_out);
    int waited = 0;
    cmd_op = OP_ACL_INS;
    cmd_family = rule.key.family;
    cmd_vrf = VRF_BITS'($urandom);
    cmd_len = rule.key.dst_len;
    cmd_addr = rule.key.dst;
    cmd_nh = rule.acl_result;
    cmd_acl_key = key_bits(rule.key);
    cmd_prio = rule.acl_priority;
    start_command(aligned);
    cmd_acl_key = key_bits_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                               $urandom});
    cmd_addr = ADDR_BITS'(random_prefix());
    timed_out = 0;
    while (!ins_done_valid) begin
      @(negedge clk);
      if (++waited > COMMAND_TIMEOUT) begin
        timed_out = 1;
        break;
      end
    end
    status = int'(ins_done_status);
  endtask

  task automatic insert(string name, acl_rule_t rule, int want, bit aligned = 0);
    int c = model.class_of(rule.key);
    logic [NUM_BANKS-1:0] mask = class_mask(c);
    int outcome;
    int bank = -1;
    int set = 0;
    int free = store_free();
    int status;
    bit timed_out;
    acl_row_t row;
    request_t request;
    string what = $sformatf("%s (%s)", name, rule_str(rule));

    // Expected outcome from the storage before the command
    outcome = OUT_FULL;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b] && set_free(b, set_of(b, rule.key))) bank = b;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (mask[b] && set_holds(b, set_of(b, rule.key), rule)) outcome = OUT_EXISTS;
    end
    if (store_holds(rule)) outcome = OUT_EXISTS;
    if (outcome != OUT_EXISTS) begin
      if (bank >= 0) outcome = OUT_PLACE;
      else if (free >= 0) outcome = OUT_SPILL;
    end
    if (bank >= 0) set = set_of(bank, rule.key);
    if (want >= 0 && outcome != want) begin
      fail($sformatf("%s: the case does not set up outcome %0d (it gives %0d)", what, want,
                     outcome));
    end
    outcome_count[outcome]++;

    requests.delete();
    run_command(rule, aligned, status, timed_out);
    if (timed_out) begin
      fail($sformatf("%s: no completion", what));
      return;
    end

    // The key read
    check(requests.size() == 2, $sformatf("%s: %0d requests, wanted 2", what, requests.size()));
    if (requests.size() == 0) return;
    request = requests[0];
    check(request.op == MOP_ACL_KEY && !request.last, $sformatf(
          "%s: first request op %0d last %0d, wanted ACL_KEY not last", what, request.op,
          request.last));
    check(request.data[MQ_FAMILY_LSB] == rule.key.family &&
          request.data[MQ_LEN_LSB+:LEN_BITS] == rule.key.dst_len &&
          request.data[MQ_ADDR_LSB+:ADDR_BITS] == rule.key.dst &&
          request.data[MQ_ACL_KEY_LSB+:ACL_KEY_BITS] == key_bits(rule.key), $sformatf(
          "%s: ACL_KEY fields differ from the rule", what));
    check(request.data[MQ_MASK_LSB+:NUM_BANKS] == mask, $sformatf(
          "%s: ACL_KEY mask %b, wanted %b", what, request.data[MQ_MASK_LSB+:NUM_BANKS], mask));
    if (requests.size() < 2) return;

    // The write or NOP that ends it
    request = requests[1];
    check(request.last, $sformatf("%s: second request is not last", what));
    case (outcome)
      OUT_EXISTS, OUT_FULL: begin
        check(request.op == MOP_NOP, $sformatf("%s: op %0d, wanted NOP", what, request.op));
        check(status == (outcome == OUT_EXISTS ? ST_EXISTS : ST_FULL), $sformatf(
              "%s: status %0d, wanted %s", what, status, outcome == OUT_EXISTS ? "EXISTS" :
              "FULL"));
      end
      OUT_PLACE: begin
        bank_places[bank]++;
        row = wtn_acl_pkg::acl_row(rule);
        check(request.op == MOP_WRITE_ROW, $sformatf("%s: op %0d, wanted WRITE_ROW", what,
                                                      request.op));
        check(request.data[MQ_MASK_LSB+:NUM_BANKS] == (1 << bank), $sformatf(
              "%s: write mask %b, wanted bank %0d", what, request.data[MQ_MASK_LSB+:NUM_BANKS],
              bank));
        check(request.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS] == SET_BITS'(set), $sformatf(
              "%s: write set %0d, wanted %0d", what,
              request.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS], set));
        for (int w = 0; w < WAYS; w++) begin
          check(request.data[MQ_ROW_LSB+w*SLOT_BITS+:SLOT_DATA_BITS] == row[w], $sformatf(
                "%s: way %0d data %h, wanted %h", what, w,
                request.data[MQ_ROW_LSB+w*SLOT_BITS+:SLOT_DATA_BITS], row[w]));
        end

        // Fresh check bits on every way, and the set was empty
        check(request.data[MQ_RAW_LSB+:WAYS] == '0, $sformatf(
              "%s: raw %b, every way wants fresh check bits", what,
              request.data[MQ_RAW_LSB+:WAYS]));
        check(request.data[MQ_OLDV_LSB+:WAYS] == '0, $sformatf(
              "%s: old_valid %b, wanted 0", what, request.data[MQ_OLDV_LSB+:WAYS]));
        check(status == ST_OK, $sformatf("%s: status %0d, wanted OK", what, status));
      end
      default: begin
        check(request.op == MOP_ACL_OVF_WRITE, $sformatf("%s: op %0d, wanted ACL_OVF_WRITE",
                                                          what, request.op));
        check(request.data[MQ_ACL_IDX_LSB+:ACL_OVF_IDX_BITS] == ACL_OVF_IDX_BITS'(free),
              $sformatf("%s: entry %0d, wanted %0d", what,
                        request.data[MQ_ACL_IDX_LSB+:ACL_OVF_IDX_BITS], free));
        check(request.data[MQ_EVALID_LSB] && request.data[MQ_FAMILY_LSB] == rule.key.family &&
              request.data[MQ_LEN_LSB+:LEN_BITS] == rule.key.dst_len &&
              request.data[MQ_ADDR_LSB+:ADDR_BITS] == rule.key.dst &&
              request.data[MQ_ACL_KEY_LSB+:ACL_KEY_BITS] == key_bits(rule.key) &&
              request.data[MQ_PRIO_LSB+:PRIORITY_BITS] == rule.acl_priority &&
              request.data[MQ_NH_LSB+:NH_BITS] == rule.acl_result, $sformatf(
              "%s: ACL_OVF_WRITE fields differ from the rule", what));
        check(status == ST_OK, $sformatf("%s: status %0d, wanted OK", what, status));
      end
    endcase
  endtask

  // A route INSERT right after ACL commands still takes the route path
  task automatic route_insert();
    requests.delete();
    cmd_op = OP_INSERT;
    cmd_family = FAMILY_V4;
    cmd_len = LEN_BITS'(V4_BITS);
    start_command(0);
    repeat (200) begin
      if (ins_done_valid) break;
      @(negedge clk);
    end
    check(requests.size() == 2 && requests[0].op == MOP_READ_KEY &&
          requests[1].op == MOP_OVF_WRITE && requests[1].last, $sformatf(
          "route insert after ACL inserts: %0d requests, first op %0d", requests.size(),
          requests.size() != 0 ? requests[0].op : 0));
    check(ins_done_valid && ins_done_status == ST_OK, "route insert did not complete OK");
    cmd_op = OP_ACL_INS;
  endtask

  // ---------------------------------------------------------------------------
  // Layouts and cases

  // The example layout at full size; at the reduced size one IPv4 class on
  // both banks
  task automatic layout_v4();
    clear_classes();
    clear_storage();
    if (NUM_BANKS >= 16) begin
      set_class(0, 0, 24, 32, 0, 32, 0, 4, 4);
      set_class(1, 0, 0, 23, 8, 32, 0, 8, 2);
      set_class(2, 0, 0, 32, 0, 32, 1, 10, 4);
      set_class(3, 1, 32, 128, 0, 128, 0, 14, 2);
    end else begin
      set_class(0, 0, V4_BITS / 2, V4_BITS, 0, V4_BITS, 0, 0, NUM_BANKS);
    end
    load_classes();
    @(negedge clk);
  endtask

  // One IPv6 class taking every shape; at full size an IPv4 class beside it
  task automatic layout_v6();
    clear_classes();
    clear_storage();
    if (NUM_BANKS >= 16) begin
      set_class(0, 1, 0, V6_BITS, 0, V6_BITS, 0, 4, 4);
      set_class(1, 0, 0, V4_BITS, 0, V4_BITS, 0, 8, 2);
    end else begin
      set_class(0, 1, 0, V6_BITS, 0, V6_BITS, 0, 0, NUM_BANKS);
    end
    load_classes();
    @(negedge clk);
  endtask

  // Fill every candidate set of one fixed material, then the store, then
  // FULL; EXISTS for a rule in a bank and one in the store
  task automatic fill_material(string name, acl_rule_t first);
    int c = model.class_of(first.key);
    int banks = model.classes[c].banks.size();
    int n = 0;
    acl_rule_t rule;
    acl_rule_t spilled;
    first.key.dport_kind = SPEC_ANY;
    first = wtn_acl_pkg::acl_rule(first.key, int'(first.acl_priority), int'(first.acl_result));
    if (c == NO_CLASS) begin
      fail($sformatf("%s: rule has no class", name));
      return;
    end
    insert($sformatf("%s first", name), first, OUT_PLACE);
    rule = first;
    rule.acl_priority = ~rule.acl_priority;
    rule.acl_result = ~rule.acl_result;
    insert($sformatf("%s again with other data", name), rule, OUT_EXISTS);
    for (int b = 1; b < banks; b++) insert($sformatf("%s sibling %0d", name, b), sibling(first,
                                                                                           b),
                                           OUT_PLACE);
    insert($sformatf("%s sibling %0d again", name, banks - 1), sibling(first, banks - 1),
           OUT_EXISTS);
    n = banks;
    spilled = sibling(first, n);
    while (store_free() >= 0) begin
      insert($sformatf("%s spill %0d", name, n), sibling(first, n), OUT_SPILL);
      n++;
    end
    insert($sformatf("%s spilled rule again", name), spilled, OUT_EXISTS);
    insert($sformatf("%s with both full", name), sibling(first, n), OUT_FULL);
    insert($sformatf("%s first again with both full", name), first, OUT_EXISTS);
  endtask

  // A poisoned way keeps a set from being free; a correctable error on an
  // empty way does not
  task automatic poisoned_sets(acl_rule_t rule);
    int c = model.class_of(rule.key);
    int first_bank = model.classes[c].banks[0];
    int second_bank = model.classes[c].banks[1];
    clear_storage();
    put_err(first_bank, set_of(first_bank, rule.key), WAYS - 1, ERR_UNC);
    put_err(second_bank, set_of(second_bank, rule.key), 0, ERR_CORR);
    insert("uncorrectable way in the lowest bank", rule, OUT_PLACE);
    check(bank_places[second_bank] > 0 && set_holds(second_bank, set_of(second_bank, rule.key),
                                                    rule), "rule not placed past the poisoned set");

    // Only poisoned sets left: the rule spills
    clear_storage();
    foreach (model.classes[c].banks[i])
      put_err(model.classes[c].banks[i], set_of(model.classes[c].banks[i], rule.key), 0, ERR_UNC);
    insert("every candidate set poisoned", rule, OUT_SPILL);

    // The same with the last way poisoned, and with a stray valid last way
    // such as WRITE_SLOT leaves: a set is free only when every way is
    clear_storage();
    foreach (model.classes[c].banks[i])
      put_err(model.classes[c].banks[i], set_of(model.classes[c].banks[i], rule.key), WAYS - 1,
              ERR_UNC);
    insert("every candidate set with its last way poisoned", rule, OUT_SPILL);
    clear_storage();
    foreach (model.classes[c].banks[i]) begin
      acl_row_t stray;
      foreach (stray[w]) stray[w] = '0;
      stray[WAYS-1] = {1'b1, TYPE_ACL_V4, 60'h123};
      rows[model.classes[c].banks[i]*SETS+set_of(model.classes[c].banks[i], rule.key)] = stray;
    end
    insert("every candidate set with a stray valid way", rule, OUT_SPILL);

    // A poisoned copy of the rule itself is absent
    clear_storage();
    rows[first_bank*SETS+set_of(first_bank, rule.key)] = wtn_acl_pkg::acl_row(rule);
    put_err(first_bank, set_of(first_bank, rule.key), 0, ERR_UNC);
    insert("poisoned copy of the rule", rule, OUT_PLACE);
    clear_storage();
  endtask

  // A rule matching the command except in one field is another rule
  task automatic near_identities(acl_rule_t rule);
    acl_rule_t other;
    int exists_before;
    clear_storage();
    insert("near identity: original", rule, OUT_PLACE);
    exists_before = outcome_count[OUT_EXISTS];
    other = rule;
    other.key.sport_kind = rule.key.sport_kind == SPEC_ANY ? SPEC_EXACT : SPEC_ANY;
    other = wtn_acl_pkg::acl_rule(other.key, 5, 6);
    insert("near identity: source port spec", other, -1);
    other = rule;
    other.key.src_len = other.key.src_len == 0 ? 8'd1 : other.key.src_len - 8'd1;
    other = wtn_acl_pkg::acl_rule(other.key, 5, 6);
    insert("near identity: source length", other, -1);
    check(outcome_count[OUT_EXISTS] == exists_before, "a near identity was taken as the rule");
    clear_storage();
  endtask

  task automatic directed();
    int half = V6_BITS / 2;
    acl_rule_t rule;

    // IPv4
    layout_v4();
    if (NUM_BANKS >= 16) begin
      fill_material("class 0 destination /24", make_rule(0, 3, 24, 0, 0));
      clear_storage();
      fill_material("class 1 source /8", make_rule(0, 4, 0, 8, 0));
      clear_storage();
      fill_material("class 2 protocol", make_rule(0, 5, 0, 0, 1));
      clear_storage();
      poisoned_sets(make_rule(0, 6, 32, 16, 0));
      near_identities(make_rule(0, 7, 28, 20, 0));
      insert("IPv4 rule of no class", make_rule(0, 8, 16, 0, 0), OUT_SPILL);
      insert("IPv6 rule with no stored shape", make_rule(1, 9, 80, 48, 0), OUT_SPILL);
      insert("IPv6 source host with destination any", make_rule(1, 9, 0, 128, 0), OUT_SPILL);
      insert("IPv6 short in class 3", make_rule(1, 10, 48, 40, 0), OUT_PLACE);
      insert("IPv6 destination in class 3", make_rule(1, 10, 128, 0, 0), OUT_PLACE);
    end else begin
      fill_material("IPv4 class", make_rule(0, 1, V4_BITS, 0, 0));
      clear_storage();
      poisoned_sets(make_rule(0, 2, V4_BITS - 1, 3, 0));
      near_identities(make_rule(0, 3, V4_BITS, V4_BITS / 2, 0));
      insert("IPv4 rule of no class", make_rule(0, 0, V4_BITS / 2 - 1, 0, 0), OUT_SPILL);
      insert("IPv6 rule with no class", make_rule(1, 0, 2, 2, 0), OUT_SPILL);
    end
    clear_storage();
    rule = make_rule(0, 1, V4_BITS, 0, 0);
    insert("IPv4 exact rule before the route insert", rule, OUT_PLACE);
    route_insert();
    insert("IPv4 exact rule after the route insert", rule, OUT_EXISTS);

    // IPv6 shapes
    layout_v6();
    insert("IPv6 short", make_rule(1, 1, half, half, 0), OUT_PLACE);
    insert("IPv6 short, one side any", make_rule(1, 1, half - 1, 0, 0), OUT_PLACE);
    insert("IPv6 destination, source any", make_rule(1, 2, V6_BITS, 0, 0), OUT_PLACE);
    insert("IPv6 source, destination any", make_rule(1, 3, 0, V6_BITS, 0), OUT_PLACE);
    insert("IPv6 destination host again", make_rule(1, 2, V6_BITS, 0, 0), -1);
    insert("IPv6 with no stored shape", make_rule(1, 1, half + 1, 1, 0), OUT_SPILL);
    insert("IPv6 with no stored shape, long source", make_rule(1, 1, 2, V6_BITS, 0), OUT_SPILL);
    clear_storage();
    fill_material("IPv6 class, destination host", make_rule(1, 0, V6_BITS, 0, 0));
    clear_storage();
    fill_material("IPv6 class, source host", make_rule(1, 1, 0, V6_BITS, 0));
    clear_storage();
    near_identities(make_rule(1, 2, half, half, 0));
    poisoned_sets(make_rule(1, 3, 0, V6_BITS, 0));
  endtask

  // Random rules from a small pool of materials and repeats, with
  // backpressure and other agents' responses
  task automatic random_rules();
    acl_rule_t seen[$];
    acl_rule_t rule;
    bit family;
    int width;
    int tables = ACL_ID_BITS > 2 ? 4 : 1 << ACL_ID_BITS;
    ready_percent = 60;
    foreign_percent = 20;
    for (int n = 0; n < RANDOM_RULES; n++) begin
      if (n % (RANDOM_RULES / 3) == 0) begin
        if ((n / (RANDOM_RULES / 3)) % 2 == 0) layout_v4();
        else layout_v6();
        seen.delete();
      end

      // A small store fills at once, so the storage starts over now and then
      if (n % 40 == 39) clear_storage();
      family = model.classes[0].family;
      if ($urandom_range(5) == 0) family = !family;
      width = family ? V6_BITS : V4_BITS;
      if (seen.size() != 0 && $urandom_range(4) == 0) begin
        rule = seen[$urandom_range(seen.size() - 1)];
        rule.acl_priority = 16'($urandom);
      end else begin
        case ($urandom_range(4))
          0: rule = make_rule(family, $urandom_range(tables - 1), $urandom_range(width),
                              $urandom_range(width), $urandom_range(1));
          default: begin
            rule = make_rule(family, $urandom_range(tables - 1), width, 0, 0);
            if (family) rule.key.dst_len = $urandom_range(1) ? 8'(width) : 8'(width / 2);
            rule = wtn_acl_pkg::acl_rule(rule.key, int'(rule.acl_priority),
                                         int'(rule.acl_result));
            if ($urandom_range(3) != 0 && seen.size() != 0) begin
              rule = sibling(seen[$urandom_range(seen.size() - 1)], $urandom_range(30));
            end
          end
        endcase
        seen.push_back(rule);
      end
      insert($sformatf("random rule %0d", n), rule, -1);
    end
    ready_percent = 100;
    foreign_percent = 0;
  endtask

  // Reset in the middle of an insert, and a command in the first cycle
  // after it
  task automatic reset_mid_command();
    acl_rule_t rule;
    int status;
    bit timed_out;
    layout_v4();
    rule = make_rule(0, 1, V4_BITS, 0, 0);
    cmd_op = OP_ACL_INS;
    cmd_family = rule.key.family;
    cmd_len = rule.key.dst_len;
    cmd_addr = rule.key.dst;
    cmd_acl_key = key_bits(rule.key);
    start_command(0);
    while (!read_out) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(ins_start_ready && !ins_mq_valid && !ins_done_valid,
          "engine not idle in reset after a command was cut off");
    rst_n = 1'b1;
    clear_storage();
    insert("first command after reset", rule, OUT_PLACE, 1);
    repeat (20) @(negedge clk);
    check(!ins_done_valid && !ins_mq_valid, "engine still active after its command");
    requests.delete();
    run_command(rule, 0, status, timed_out);
    check(!timed_out && status == ST_EXISTS, "rule placed after reset not found");
  endtask

  initial begin
    foreach (owner_class[b]) owner_class[b] = NO_CLASS;
    foreach (outcome_count[i]) outcome_count[i] = 0;
    foreach (bank_places[b]) bank_places[b] = 0;
    acl_class_cfg = '0;
    bank_owner = '0;
    clear_storage();

    checks++;
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || V6_BITS != wtn_tb_pkg::V6_BITS ||
        WAYS != wtn_tb_pkg::WAYS || ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS) begin
      fail("testbench and model sizes differ; build the reduced size with WTN_REDUCED");
    end else begin
      model = new();
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      directed();
      random_rules();
      reset_mid_command();
    end

    $display("acl_ins: %0d checks, outcomes EXISTS %0d placed %0d spilled %0d FULL %0d", checks,
             outcome_count[OUT_EXISTS], outcome_count[OUT_PLACE], outcome_count[OUT_SPILL],
             outcome_count[OUT_FULL]);
    if (outcome_count[OUT_EXISTS] < 10 || outcome_count[OUT_PLACE] < 10 ||
        outcome_count[OUT_SPILL] < 10 || outcome_count[OUT_FULL] < 3)
      fail("some outcome was met too rarely");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
