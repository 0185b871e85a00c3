// Slot accounting: occupancy against the valid slots, and no slot leaks
module wtn_leak_chk #(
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
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    issue_maint,
    issue_data,
    s3_valid,
    s3_search,
    s3_op,
    s3_en,
    s3_we,
    s3_set,
    s3_row,
    s3_raw,
    s3_first_set,
    class_cfg,
    bank_owner,
    class_occ_reg
);

  `include "wtn_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic s_cmd_tvalid;
  input logic s_cmd_tready;
  input logic [63:0] s_cmd_tdata;
  input logic s_cmd_tlast;
  input logic m_cpl_tvalid;
  input logic m_cpl_tready;
  input logic [63:0] m_cpl_tdata;
  input logic m_cpl_tlast;

  input logic issue_maint;
  input logic [MQ_BITS-1:0] issue_data;
  input logic s3_valid;
  input logic s3_search;
  input logic [MOP_BITS-1:0] s3_op;
  input logic [NUM_BANKS-1:0] s3_en;
  input logic [NUM_BANKS-1:0] s3_we;
  input logic [NUM_BANKS*SET_BITS-1:0] s3_set;
  input logic [ROW_BITS-1:0] s3_row;
  input logic [WAYS-1:0] s3_raw;
  input logic [SET_BITS-1:0] s3_first_set;
  input logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input logic [NUM_CLASSES*OCC_BITS-1:0] class_occ_reg;

  localparam SETS_TOTAL = NUM_BANKS * SETS;
  localparam COUNT_BITS = $clog2(SETS * WAYS + 1);
  localparam KEY_BITS = 1 + VRF_BITS + LEN_BITS + ADDR_BITS;

  typedef logic [KEY_BITS-1:0] key_t;

  // Issued operations, carried to their cycle 3
  logic [MQ_BITS-1:0] op_data_q[1:3];
  logic [3:1] op_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_q <= '0;
    end else begin
      op_valid_q <= {op_valid_q[2:1], issue_maint};
    end
    op_data_q[1] <= issue_data;
    op_data_q[2] <= op_data_q[1];
    op_data_q[3] <= op_data_q[2];
  end

  wire maint3 = s3_valid && !s3_search;
  wire init3 = maint3 && s3_op == MOP_INIT_ROW;
  wire write3 = maint3 && s3_op == MOP_WRITE_ROW;
  wire occ_clear = init3 && s3_first_set == '0;
  wire [WAYS-1:0] old_valid3 = op_data_q[3][MQ_OLDV_LSB+:WAYS];

  a_op_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint3 |-> op_valid_q[3] && op_data_q[3][MQ_OP_LSB+:MOP_BITS] == s3_op);

  a_write_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) write3 |-> $onehot(s3_we));

  function automatic [WAYS-1:0] row_valid(input logic [ROW_BITS-1:0] row);
    for (int way = 0; way < WAYS; way++) begin
      row_valid[way] = row[way*SLOT_BITS+SLOT_VALID_BIT];
    end
  endfunction

  function automatic int ones(input logic [WAYS-1:0] bits);
    ones = 0;
    for (int way = 0; way < WAYS; way++) begin
      ones += int'(bits[way]);
    end
  endfunction

  // Shadow valid bits of the swept rows
  // A row counts once an INIT_ROW has written it after the INIT_ROW of set 0
  // that zeroed the counters. A change of bank ownership stops the check
  // until the next clearing sweep. So does a way kept raw (an uncorrectable
  // slot written back as stored) for its class, because its valid bit may be
  // a flipped one, and the agent's old_valid is not compared on such a way.
  // The shadow and the swept flags take blocking writes, because a delayed
  // write to a 64k-entry array costs Verilator a copy of it every cycle.
  logic [WAYS-1:0] shadow[SETS_TOTAL];
  logic [SETS-1:0] swept;
  logic counting;
  logic [NUM_BANKS*BO_BITS-1:0] owner_seen;
  logic [NUM_BANKS-1:0] tainted;
  int bank_count[NUM_BANKS];
  logic obligation_ok;

  always @(posedge clk) begin
    obligation_ok <= 1'b1;
    if (!rst_n) begin
      counting <= 1'b0;
    end else if (occ_clear) begin
      counting <= 1'b1;
      tainted  <= '0;
      swept = SETS'(1);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_count[bank] <= 0;
        shadow[bank*SETS] = row_valid(s3_row);
      end
    end else if (bank_owner != owner_seen) begin
      counting <= 1'b0;
    end else if (counting) begin
      if (init3 && swept[s3_first_set]) begin
        obligation_ok <= 1'b0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        automatic logic [SET_BITS-1:0] set = s3_set[bank*SET_BITS+:SET_BITS];
        automatic int index = bank * SETS + int'(set);
        if (s3_en[bank] && s3_we[bank]) begin
          if (write3 && (!swept[set] || ((old_valid3 ^ shadow[index]) & ~s3_raw) != '0)) begin
            obligation_ok <= 1'b0;
          end
          if (|s3_raw) begin
            tainted[bank] <= 1'b1;
          end
          if (swept[set] || init3) begin
            bank_count[bank] <= bank_count[bank] + ones(
                row_valid(s3_row)
            ) - (swept[set] ? ones(
                shadow[index]
            ) : 0);
            shadow[index] = row_valid(s3_row);
          end
        end
      end
      if (init3) begin
        swept[s3_first_set] = 1'b1;
      end
    end
    owner_seen <= bank_owner;
  end

  // Row writes account for the row as it stood, and the sweep visits each
  // set once
  a_row_obligation :
  assert property (@(posedge clk) disable iff (!rst_n) obligation_ok);

  // Occupancy equals the valid slots of each class
  logic [NUM_CLASSES-1:0] occ_match;
  logic [NUM_CLASSES-1:0] occ_checked;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      automatic longint expected = 0;
      automatic logic   clean = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_owner[bank*BO_BITS+BO_BITS-1] && !bank_owner[bank*BO_BITS+BO_ACL_BIT] &&
            bank_owner[bank*BO_BITS+:CLASS_BITS] == CLASS_BITS'(class_index)) begin
          expected += longint'(bank_count[bank]);
          clean &= !tainted[bank];
        end
      end
      occ_checked[class_index] = counting && bank_owner == owner_seen && clean && &swept;
      occ_match[class_index] = longint'(class_occ_reg[class_index*OCC_BITS+:OCC_BITS]) == expected;
    end
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) &(~occ_checked | occ_match));

  // Checks made, so a run that checked nothing shows it
  longint entries_checked = 0;
  longint occupancy_checks = 0;

  always @(posedge clk) begin
    if (rst_n && write3 && |occ_checked) begin
      occupancy_checks++;
    end
  end

  final begin
    $display("wtn_leak_chk: %0d written entries keyed, %0d row writes with occupancy compared",
             entries_checked, occupancy_checks);
  end

  // Route keys
  // A key is family, VRF, length and the prefix bits outside the class's
  // index field. The index bits are left out so that a stored entry can be
  // keyed without inverting the skew. Routes that differ only in index bits
  // share a key, which makes the check a little weaker, never wrong.
  function automatic logic [ADDR_BITS-1:0] index_field(input int p);
    for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++) begin
      index_field[ADDR_BITS-1-bit_index] = bit_index >= p - SET_BITS && bit_index < p;
    end
  endfunction

  function automatic logic [ADDR_BITS-1:0] length_mask(input int length);
    for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++) begin
      length_mask[ADDR_BITS-1-bit_index] = bit_index < length;
    end
  endfunction

  function automatic int route_class(input logic family, input int length);
    route_class = -1;
    for (int class_index = 0; class_index < FAMILY_CLASSES; class_index++) begin
      automatic int number = int'(family) * FAMILY_CLASSES + class_index;
      automatic logic [CC_BITS-1:0] cfg = class_cfg[number*CC_BITS+:CC_BITS];
      if (cfg[CC_VALID_BIT] && length >= int'(cfg[CC_MIN_LSB+:8]) &&
          length <= int'(cfg[CC_MAX_LSB+:8])) begin
        route_class = number;
      end
    end
  endfunction

  function automatic key_t make_key(input logic family, input logic [VRF_BITS-1:0] vrf,
                                    input int length, input logic [ADDR_BITS-1:0] addr);
    automatic int number = route_class(family, length);
    automatic logic [ADDR_BITS-1:0] outside = '1;
    if (number >= 0) begin
      outside = ~index_field(int'(class_cfg[number*CC_BITS+CC_P_LSB+:8]));
    end
    make_key = {family, vrf, LEN_BITS'(length), addr & length_mask(length) & outside};
  endfunction

  // Command stream
  typedef struct {
    logic [3:0] op;
    logic family;
    logic [VRF_BITS-1:0] vrf;
    int length;
    logic [ADDR_BITS-1:0] addr;
    logic [63:0] loc;
  } command_t;

  logic leak_free;
  key_t leaked_key;
  command_t receiving;
  command_t in_flight[$];
  int beat;
  logic cpl_first;
  int committed[key_t];
  logic diagnostic = 1'b0;
  logic copies_tracked;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat = 0;
      cpl_first <= 1'b1;
      leak_free <= 1'b1;
      in_flight.delete();
    end else begin
      if (s_cmd_tvalid && s_cmd_tready) begin
        if (beat == 0) begin
          receiving.op     = s_cmd_tdata[HDR_OPCODE_LSB+:4];
          receiving.family = s_cmd_tdata[HDR_FAMILY_BIT];
          receiving.length = int'(s_cmd_tdata[HDR_LEN_LSB+:LEN_BITS]);
          receiving.vrf    = s_cmd_tdata[HDR_VRF_LSB+:VRF_BITS];
          receiving.addr   = '0;
          receiving.loc    = '0;
        end else if (beat == 1) begin
          if (receiving.family == FAMILY_V4) begin
            receiving.addr = {s_cmd_tdata[63-:V4_BITS], {(ADDR_BITS - V4_BITS) {1'b0}}};
          end else begin
            receiving.addr = ADDR_BITS'({s_cmd_tdata, 64'd0} >> (128 - ADDR_BITS));
          end
          receiving.loc = s_cmd_tdata;
        end else if (beat == 2 && receiving.family == FAMILY_V6 && ADDR_BITS > 64) begin
          receiving.addr = receiving.addr | ADDR_BITS'({64'd0, s_cmd_tdata} >> (128 - ADDR_BITS));
        end
        beat = s_cmd_tlast ? 0 : beat + 1;
        if (s_cmd_tlast) begin
          receiving.addr &= length_mask(receiving.length);
          in_flight.push_back(receiving);
        end
      end

      if (m_cpl_tvalid && m_cpl_tready) begin
        cpl_first <= m_cpl_tlast;
        if (cpl_first && in_flight.size() > 0) begin
          automatic command_t done = in_flight.pop_front();
          automatic logic [3:0] status = m_cpl_tdata[CPL_STATUS_LSB+:4];
          automatic key_t key = make_key(done.family, done.vrf, done.length, done.addr);
          if (status == ST_OK) begin
            case (done.op)
              OP_INSERT: begin
                committed[key] = committed.exists(key) ? committed[key] + 1 : 1;
                touch(key);
              end
              OP_DELETE:
              if (committed.exists(key)) begin
                committed[key] = committed[key] - 1;
                if (committed[key] == 0) committed.delete(key);
              end
              OP_FLUSH_VRF: begin
                automatic key_t gone[$];
                foreach (committed[stored]) begin
                  if (stored[KEY_BITS-2-:VRF_BITS] == done.vrf) gone.push_back(stored);
                end
                foreach (gone[i]) committed.delete(gone[i]);
              end
              // A bank WRITE_SLOT may leave entries of no command until
              // the next clearing sweep, whatever WRITE_SLOTs follow it
              OP_WRITE_SLOT: begin
                diagnostic <= diagnostic || done.loc[LOC_SPACE_BIT] == SPACE_BANK;
                copies_tracked = 1'b0;
              end
              default: ;
            endcase
          end
        end
      end

      leak_free <= 1'b1;
      check_row_writes();
    end
    track_copies();

    // Layout changes and resets end with a clearing sweep
    if (occ_clear) begin
      committed.delete();
      diagnostic <= 1'b0;
    end
  end

  // Entries written to the banks
  // Every well-formed entry in a written row must be a committed route or
  // the route of a command in flight. Raw ways are skipped, because an
  // uncorrectable slot is kept as stored and need not decode.
  function automatic logic known_route(input key_t key);
    if (committed.exists(key)) return 1'b1;
    foreach (in_flight[i]) begin
      if ((in_flight[i].op == OP_INSERT || in_flight[i].op == OP_DELETE) && make_key(
              in_flight[i].family, in_flight[i].vrf, in_flight[i].length, in_flight[i].addr
          ) == key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic slot_write_in_flight();
    foreach (in_flight[i]) begin
      if (in_flight[i].op == OP_WRITE_SLOT && in_flight[i].loc[LOC_SPACE_BIT] == SPACE_BANK) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Keys of the entries in a row of a bank, at each entry's first way.
  // Raw ways are flagged, because an uncorrectable slot is kept as stored
  // and need not decode.
  typedef logic [WAYS-1:0][KEY_BITS-1:0] row_keys_t;

  function automatic void decode_row(input int bank, input logic [ROW_BITS-1:0] row,
                                     input logic [WAYS-1:0] raw_ways, output logic [WAYS-1:0] heads,
                                     output logic [WAYS-1:0] head_raw, output row_keys_t keys);
    automatic logic [BO_BITS-1:0] owner = bank_owner[bank*BO_BITS+:BO_BITS];
    automatic int number = int'(owner[CLASS_BITS-1:0]);
    automatic logic [CC_BITS-1:0] cfg = class_cfg[number*CC_BITS+:CC_BITS];
    automatic int p = int'(cfg[CC_P_LSB+:8]);
    automatic logic family = owner[CLASS_BITS-1];
    automatic int kind = family == FAMILY_V4 ? 0 : int'(cfg[CC_MAX_LSB+:8]) > V6_HALF ? 2 : 1;
    automatic int span = kind == 0 ? 1 : kind == 1 ? 2 : 4;
    automatic int width = kind == 0 ? V4_BITS : kind == 1 ? V6_HALF : V6_BITS;
    automatic int len_bits = kind == 0 ? V4_LEN_BITS : kind == 1 ? V6S_LEN_BITS : V6L_LEN_BITS;
    automatic logic [2:0] first_type = kind == 0 ? TYPE_V4 : kind == 1 ? TYPE_V6S_0 : TYPE_V6L_0;
    heads = '0;
    head_raw = '0;
    keys = '0;
    if (owner[BO_BITS-1] && !owner[BO_ACL_BIT] && span <= WAYS) begin
      for (int way = 0; way + span <= WAYS; way += span) begin
        automatic logic [SLOT_DATA_BITS-1:0] head = row[way*SLOT_BITS+:SLOT_DATA_BITS];
        automatic logic [4*SLOT_PAYLOAD_BITS-1:0] payload = '0;
        if (head[SLOT_VALID_BIT] && head[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == first_type) begin
          automatic logic [VRF_BITS-1:0] vrf;
          automatic int length;
          automatic logic [ADDR_BITS-1:0] tag_bits;
          automatic logic [ADDR_BITS-1:0] addr = '0;
          for (int part = 0; part < span; part++) begin
            payload[(4-1-part)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS] =
                row[(way+part)*SLOT_BITS+:SLOT_PAYLOAD_BITS];
            head_raw[way] |= raw_ways[way+part];
          end
          vrf = payload[4*SLOT_PAYLOAD_BITS-1-:VRF_BITS];
          length = int'((payload << VRF_BITS) >> (4 * SLOT_PAYLOAD_BITS - len_bits));
          // Tag bits, left aligned in the address field, with a gap for the
          // index field
          tag_bits = ADDR_BITS'((payload << (VRF_BITS + len_bits)) >> (4 * SLOT_PAYLOAD_BITS - ADDR_BITS));
          for (int bit_index = 0; bit_index < width - SET_BITS; bit_index++) begin
            automatic int position = bit_index < p - SET_BITS ? bit_index : bit_index + SET_BITS;
            addr[ADDR_BITS-1-position] = tag_bits[ADDR_BITS-1-bit_index];
          end
          heads[way] = 1'b1;
          keys[way]  = make_key(family, vrf, length, addr);
        end
      end
    end
  endfunction

  task automatic check_row_writes();
    if (write3 && !diagnostic && !slot_write_in_flight()) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (s3_en[bank] && s3_we[bank]) begin
          automatic logic [WAYS-1:0] heads;
          automatic logic [WAYS-1:0] head_raw;
          automatic row_keys_t keys;
          decode_row(bank, s3_row, s3_raw, heads, head_raw, keys);
          for (int way = 0; way < WAYS; way++) begin
            if (heads[way]) begin
              entries_checked++;
              if (!head_raw[way] && !known_route(keys[way])) begin
                leak_free  <= 1'b0;
                leaked_key <= keys[way];
              end
            end
          end
        end
      end
    end
  endtask

  a_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n) leak_free)
  else
    $error("wtn_leak_chk: entry written for key %h, neither committed nor in flight", leaked_key);

  // Copies of committed routes
  // A committed route keeps every copy in the banks, or its one entry in the
  // overflow store, except while a DELETE, MODIFY or FLUSH_VRF that covers it
  // is in flight. Copies are counted per key from the rows and overflow
  // entries written, so a key shared by several committed routes needs all
  // their copies, and an entry a walk moves counts twice for a few cycles.
  // Counting stops until the next clearing sweep after a reset, a raw way, an
  // ownership change or a WRITE_SLOT, because the counts no longer follow the
  // routes then.
  localparam SLOTS_TOTAL = SETS_TOTAL * WAYS;

  key_t slot_key[SLOTS_TOTAL];
  logic [SLOTS_TOTAL-1:0] slot_keyed;
  logic [SETS-1:0] keyed_sets;
  int slot_count[key_t];
  command_t ovf_entry[OVF_DEPTH];
  logic [OVF_DEPTH-1:0] ovf_valid;
  int ovf_count[key_t];
  bit short_keys[key_t];
  logic [NUM_BANKS*BO_BITS-1:0] tracked_owner;
  logic [NUM_CLASSES*CC_BITS-1:0] tracked_cfg;
  logic routes_whole;
  key_t missing_key;
  longint whole_checks = 0;

  function automatic int bank_copies(input key_t key);
    automatic int length = int'(key[ADDR_BITS+:LEN_BITS]);
    automatic int number = route_class(key[KEY_BITS-1], length);
    automatic int p;
    bank_copies = 0;
    if (number >= 0) begin
      p = int'(class_cfg[number*CC_BITS+CC_P_LSB+:8]);
      if (length >= p) bank_copies = 1;
      else if (p - length <= MAX_EXPAND_LOG) bank_copies = 1 << (p - length);
    end
  endfunction

  function automatic logic falls_short(input key_t key);
    automatic int routes = committed.exists(key) ? committed[key] : 0;
    automatic int copies = bank_copies(key);
    automatic int in_banks = slot_count.exists(key) ? slot_count[key] : 0;
    automatic int in_store = ovf_count.exists(key) ? ovf_count[key] : 0;
    if (routes == 0 || key[ADDR_BITS+:LEN_BITS] == '0) return 1'b0;
    if (copies == 0) return in_store < routes;
    return in_banks + copies * in_store < routes * copies;
  endfunction

  function automatic void touch(input key_t key);
    if (falls_short(key)) short_keys[key] = 1'b1;
    else if (short_keys.exists(key)) short_keys.delete(key);
  endfunction

  function automatic void count_slot(input key_t key, input int step);
    slot_count[key] = (slot_count.exists(key) ? slot_count[key] : 0) + step;
    if (slot_count[key] == 0) slot_count.delete(key);
    touch(key);
  endfunction

  function automatic void count_ovf(input key_t key, input int step);
    ovf_count[key] = (ovf_count.exists(key) ? ovf_count[key] : 0) + step;
    if (ovf_count[key] == 0) ovf_count.delete(key);
    touch(key);
  endfunction

  function automatic logic being_changed(input key_t key);
    foreach (in_flight[i]) begin
      if ((in_flight[i].op == OP_DELETE || in_flight[i].op == OP_MODIFY) && make_key(
              in_flight[i].family, in_flight[i].vrf, in_flight[i].length, in_flight[i].addr
          ) == key) begin
        return 1'b1;
      end
      if (in_flight[i].op == OP_FLUSH_VRF && in_flight[i].vrf == key[KEY_BITS-2-:VRF_BITS]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic key_t ovf_key(input int index);
    ovf_key = make_key(
        ovf_entry[index].family,
        ovf_entry[index].vrf,
        ovf_entry[index].length,
        ovf_entry[index].addr
    );
  endfunction

  // The shadow arrays take blocking writes, for the reason given above
  task automatic track_copies();
    automatic logic [MQ_BITS-1:0] op3 = op_data_q[3];
    if (!rst_n) begin
      copies_tracked = 1'b0;
      ovf_valid = '0;
      routes_whole <= 1'b1;
      return;
    end

    // Overflow entries, kept whole so their keys follow a new layout
    if (maint3 && s3_op == MOP_OVF_WRITE) begin
      automatic int index = int'(op3[MQ_OVF_IDX_LSB+:OVF_IDX_BITS]);
      if (ovf_valid[index]) count_ovf(ovf_key(index), -1);
      ovf_valid[index] = op3[MQ_EVALID_LSB];
      ovf_entry[index].family = op3[MQ_FAMILY_LSB];
      ovf_entry[index].vrf = op3[MQ_VRF_LSB+:VRF_BITS];
      ovf_entry[index].length = int'(op3[MQ_LEN_LSB+:LEN_BITS]);
      ovf_entry[index].addr = op3[MQ_ADDR_LSB+:ADDR_BITS];
      if (ovf_valid[index]) count_ovf(ovf_key(index), 1);
    end

    // An emptying OVF_UPDATE clears every entry of the prefix. ovf_key leaves
    // out the index field, so the whole prefix is compared.
    if (maint3 && s3_op == MOP_OVF_UPDATE && !op3[MQ_EVALID_LSB]) begin
      automatic int length = int'(op3[MQ_LEN_LSB+:LEN_BITS]);
      automatic logic [ADDR_BITS-1:0] mask = length_mask(length);
      for (int index = 0; index < OVF_DEPTH; index++) begin
        if (ovf_valid[index] && ovf_entry[index].family == op3[MQ_FAMILY_LSB] &&
            ovf_entry[index].vrf == op3[MQ_VRF_LSB+:VRF_BITS] &&
            ovf_entry[index].length == length &&
            ((ovf_entry[index].addr ^ op3[MQ_ADDR_LSB+:ADDR_BITS]) & mask) == '0) begin
          count_ovf(ovf_key(index), -1);
          ovf_valid[index] = 1'b0;
        end
      end
    end
    if (maint3 && (s3_op == MOP_OVF_CLEAR || s3_op == MOP_OVF_FLUSH)) begin
      for (int index = 0; index < OVF_DEPTH; index++) begin
        if (ovf_valid[index] && (s3_op == MOP_OVF_CLEAR ||
                                 ovf_entry[index].vrf == op3[MQ_VRF_LSB+:VRF_BITS])) begin
          count_ovf(ovf_key(index), -1);
          ovf_valid[index] = 1'b0;
        end
      end
    end

    // A clearing sweep starts the count afresh
    if (occ_clear) begin
      slot_count.delete();
      ovf_count.delete();
      short_keys.delete();
      keyed_sets = '0;
      copies_tracked = 1'b1;
      tracked_owner = bank_owner;
      tracked_cfg = class_cfg;
      for (int index = 0; index < OVF_DEPTH; index++) begin
        if (ovf_valid[index]) count_ovf(ovf_key(index), 1);
      end
    end
    if (bank_owner != tracked_owner || class_cfg != tracked_cfg || (write3 && |s3_raw)) begin
      copies_tracked = 1'b0;
    end

    // Rows
    if (copies_tracked && init3) begin
      keyed_sets[s3_first_set] = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int way = 0; way < WAYS; way++) begin
          slot_keyed[(bank*SETS+int'(s3_first_set))*WAYS+way] = 1'b0;
        end
      end
    end
    if (copies_tracked && write3) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        automatic logic [SET_BITS-1:0] set = s3_set[bank*SET_BITS+:SET_BITS];
        if (s3_en[bank] && s3_we[bank] && keyed_sets[set]) begin
          automatic int base = (bank * SETS + int'(set)) * WAYS;
          automatic logic [WAYS-1:0] heads;
          automatic logic [WAYS-1:0] head_raw;
          automatic row_keys_t keys;
          decode_row(bank, s3_row, s3_raw, heads, head_raw, keys);
          for (int way = 0; way < WAYS; way++) begin
            if (slot_keyed[base+way]) count_slot(slot_key[base+way], -1);
            slot_keyed[base+way] = heads[way];
            slot_key[base+way]   = keys[way];
            if (heads[way]) count_slot(keys[way], 1);
          end
        end
      end
    end

    // Keys short of copies must be covered by a command in flight
    routes_whole <= 1'b1;
    if (copies_tracked && &keyed_sets && !slot_write_in_flight()) begin
      key_t settled[$];
      whole_checks++;
      foreach (short_keys[key]) begin
        if (!falls_short(key)) begin
          settled.push_back(key);
        end else if (!being_changed(key)) begin
          routes_whole <= 1'b0;
          missing_key  <= key;
        end
      end
      foreach (settled[i]) short_keys.delete(settled[i]);
    end
  endtask

  a_routes_whole :
  assert property (@(posedge clk) disable iff (!rst_n) routes_whole)
  else $error("wtn_leak_chk: committed key %h is short of copies", missing_key);

  final begin
    $display("wtn_leak_chk: %0d cycles with the copies of committed routes counted", whole_checks);
  end

  c_occupancy_checked :
  cover property (@(posedge clk) disable iff (!rst_n) write3 && occ_checked[0]);

endmodule

bind wtn_top wtn_leak_chk #(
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
) u_leak_chk (.*);
