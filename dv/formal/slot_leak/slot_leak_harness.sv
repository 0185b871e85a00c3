// No slot leaks, and no committed route missing a copy, for a symbolic route

module slot_leak_harness #(
    parameter NUM_BANKS    = 2,
    parameter SET_BITS     = 3,
    parameter WAYS         = 2,
    parameter V4_BITS      = 8,
    parameter V6_BITS      = 8,
    parameter VRF_BITS     = 2,
    parameter NH_BITS      = 4,
    parameter OVF_DEPTH    = 4,
    parameter REPAIR_DEPTH = 2,
    parameter ACL_ID_BITS = 2,
    parameter RANGE_CHECKERS = 2,
    parameter ACL_OVF_DEPTH = 4,
    parameter RESIDENT     = 0
) (
    input wire clk,
    input wire rst_n,

    input wire m_cpl_tready,

    // Next command, taken when one may start
    input wire                cmd_start,
    input wire [         1:0] cmd_pick,
    input wire [VRF_BITS-1:0] cmd_vrf,
    input wire [         7:0] cmd_len,
    input wire [ V4_BITS-1:0] cmd_addr,
    input wire [ NH_BITS-1:0] cmd_nh,

    // Symbolic route and slot, held constant
    input wire [         VRF_BITS-1:0] route_vrf,
    input wire [                  7:0] route_len,
    input wire [          V4_BITS-1:0] route_addr,
    input wire [$clog2(NUM_BANKS)-1:0] slot_bank,
    input wire [         SET_BITS-1:0] slot_set,
    input wire [     $clog2(WAYS)-1:0] slot_way
);

  `include "wtn_defs.vh"

  // Class 0 holds IPv4 /4 to /8 with index end 5 in both banks, so a /4
  // expands to two copies and shorter routes go to the overflow store.
  localparam [7:0] CLASS_MIN = 8'd4;
  localparam [7:0] CLASS_MAX = 8'd8;
  localparam [7:0] CLASS_P = 8'd5;
  localparam [CC_BITS-1:0] CLASS_CFG = {1'b1, CLASS_P, CLASS_MAX, CLASS_MIN};
  localparam [NUM_CLASSES*CC_BITS-1:0] LAYOUT_CFG = {
    {((NUM_CLASSES - 1) * CC_BITS) {1'b0}}, CLASS_CFG
  };
  localparam [BO_BITS-1:0] OWNER_CLASS0 = {1'b1, 1'b0, {CLASS_BITS{1'b0}}};
  localparam [NUM_BANKS*BO_BITS-1:0] LAYOUT_OWNER = {NUM_BANKS{OWNER_CLASS0}};

  // Address bits outside the index field (prefix bits P-SET_BITS to P-1)
  localparam [V4_BITS-1:0] INDEX_FIELD = ({V4_BITS{1'b1}} >> (CLASS_P - SET_BITS)) &
      ~({V4_BITS{1'b1}} >> CLASS_P);
  localparam [V4_BITS-1:0] OUTSIDE_INDEX = ~INDEX_FIELD;
  localparam TAG_HEAD = CLASS_P - SET_BITS;
  localparam TAG_TAIL = V4_BITS - CLASS_P;

  // Searches idle
  wire                s_search_valid = 1'b0;
  wire [VRF_BITS-1:0] s_search_vrf = {VRF_BITS{1'b0}};
  wire                s_search_family = 1'b0;
  wire [ V6_BITS-1:0] s_search_addr = {V6_BITS{1'b0}};
  wire [        15:0] s_search_tag = 16'd0;
  wire                m_result_ready = 1'b1;

  wire        s_cmd_tvalid;
  wire        s_cmd_tready;
  wire [63:0] s_cmd_tdata;
  wire        s_cmd_tlast;
  wire        m_cpl_tvalid;
  wire [63:0] m_cpl_tdata;
  wire        m_cpl_tlast;

  `include "slot_leak_top.vh"

  // One reset cycle, then run
  always @(*) begin
    assume (rst_n == started_reg);
  end

  // Symbolic route and slot
  reg [VRF_BITS-1:0] route_vrf_reg;
  reg [7:0] route_len_reg;
  reg [V4_BITS-1:0] route_addr_reg;
  reg [BANK_BITS-1:0] slot_bank_reg;
  reg [SET_BITS-1:0] slot_set_reg;
  reg [WAY_BITS-1:0] slot_way_reg;

  always @(posedge clk) begin
    route_vrf_reg  <= route_vrf;
    route_len_reg  <= route_len;
    route_addr_reg <= route_addr;
    slot_bank_reg  <= slot_bank;
    slot_set_reg   <= slot_set;
    slot_way_reg   <= slot_way;
  end

  wire [V4_BITS-1:0] route_mask = ~({V4_BITS{1'b1}} >> route_len);

  always @(*) begin
    assume (route_len <= V4_BITS);
    assume ((route_addr & ~route_mask) == {V4_BITS{1'b0}});
    assume (slot_bank < NUM_BANKS);
    if (started_reg) begin
      assume (route_vrf == route_vrf_reg);
      assume (route_len == route_len_reg);
      assume (route_addr == route_addr_reg);
      assume (slot_bank == slot_bank_reg);
      assume (slot_set == slot_set_reg);
      assume (slot_way == slot_way_reg);
    end
  end

  // Layout and register block
  // The register block is cut: the layout is held, the engine enabled, and
  // no clearing sweep or default-table access is requested.
  always @(*) begin
    assume (u_top.class_cfg == LAYOUT_CFG);
    assume (u_top.bank_owner == LAYOUT_OWNER);
    assume (u_top.enabled);
    assume (!u_top.clear_req);
    assume (!u_top.fault_pop);
    assume (!u_top.csr_mq_valid);
  end

  reg [31:0] scrub_rate_reg;

  always @(posedge clk) begin
    scrub_rate_reg <= u_top.scrub_rate;
  end

  always @(*) begin
    if (started_reg) begin
      assume (u_top.scrub_rate == scrub_rate_reg);
    end
  end

  // Command packets
  // A header may be sent once the previous command has been taken, so two
  // commands can be outstanding: one executing, one waiting for m_cpl.
  reg pkt_active_reg;
  reg [1:0] pkt_beat_reg;
  reg [3:0] pkt_op_reg;
  reg [VRF_BITS-1:0] pkt_vrf_reg;
  reg [7:0] pkt_len_reg;
  reg [V4_BITS-1:0] pkt_addr_reg;
  reg [NH_BITS-1:0] pkt_nh_reg;
  reg [1:0] queue_count_reg;

  wire [3:0] pick_op = cmd_pick == 2'd0 ? OP_DELETE : cmd_pick == 2'd1 ? OP_MODIFY : OP_INSERT;
  wire start_now = !pkt_active_reg && (queue_count_reg != 2'd2) && cmd_start;
  wire [3:0] pkt_op = pkt_active_reg ? pkt_op_reg : pick_op;
  wire [VRF_BITS-1:0] pkt_vrf = pkt_active_reg ? pkt_vrf_reg : cmd_vrf;
  wire [7:0] pkt_len = pkt_active_reg ? pkt_len_reg : cmd_len;
  wire [V4_BITS-1:0] pkt_addr = pkt_active_reg ? pkt_addr_reg : cmd_addr;
  wire [NH_BITS-1:0] pkt_nh = pkt_active_reg ? pkt_nh_reg : cmd_nh;
  wire [1:0] pkt_beat = pkt_active_reg ? pkt_beat_reg : 2'd0;
  wire [V4_BITS-1:0] pkt_mask = ~({V4_BITS{1'b1}} >> pkt_len);

  wire [63:0] header = {
    pkt_op, FAMILY_V4, 3'd0, pkt_len, {(HDR_VRF_FIELD - VRF_BITS) {1'b0}}, pkt_vrf, 32'd0
  };
  wire [63:0] addr_beat = {pkt_addr, {(64 - V4_BITS) {1'b0}}};
  wire [63:0] data_beat = {{(64 - NH_BITS) {1'b0}}, pkt_nh};

  assign s_cmd_tvalid = pkt_active_reg || start_now;
  assign s_cmd_tdata  = pkt_beat == 2'd0 ? header : pkt_beat == 2'd1 ? addr_beat : data_beat;
  assign s_cmd_tlast  = pkt_beat == (pkt_op == OP_DELETE ? 2'd1 : 2'd2);

  wire cmd_beat = s_cmd_tvalid && s_cmd_tready;
  wire header_taken = cmd_beat && pkt_beat == 2'd0;

  // Routes that share VRF, length and every prefix bit outside the index
  // field with the symbolic route are that route, so a slot can be matched
  // to it without the skew.
  wire pkt_same_key = pkt_vrf == route_vrf && pkt_len == route_len &&
      ((pkt_addr ^ route_addr) & pkt_mask & OUTSIDE_INDEX) == {V4_BITS{1'b0}};
  wire pkt_is_route = pkt_same_key && ((pkt_addr ^ route_addr) & pkt_mask) == {V4_BITS{1'b0}};

  always @(*) begin
    assume (cmd_pick != 2'd3);
    assume (cmd_len <= V4_BITS);
    if (start_now) begin
      assume (!pkt_same_key || pkt_is_route);
    end
  end

  // With RESIDENT set the stream is DELETEs of the symbolic route
  always @(*) begin
    if (RESIDENT && start_now) begin
      assume (pick_op == OP_DELETE && pkt_is_route);
    end
  end

  // Outstanding commands, oldest first
  reg cpl_first_reg;
  reg [1:0] queue_route_reg;
  reg [7:0] queue_op_reg;
  wire cpl_header = m_cpl_tvalid && m_cpl_tready && cpl_first_reg;
  wire [3:0] cpl_status = m_cpl_tdata[CPL_STATUS_LSB+:4];
  wire [1:0] queue_held = queue_count_reg == 2'd2 ? 2'b11 : queue_count_reg == 2'd1 ? 2'b01 : 2'b00;
  wire head_is_route = queue_route_reg[0];
  wire [3:0] head_op = queue_op_reg[3:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_active_reg  <= 1'b0;
      pkt_beat_reg    <= 2'd0;
      queue_count_reg <= 2'd0;
      cpl_first_reg   <= 1'b1;
    end else begin
      if (cmd_beat && s_cmd_tlast) begin
        pkt_active_reg <= 1'b0;
        pkt_beat_reg   <= 2'd0;
      end else if (cmd_beat) begin
        pkt_active_reg <= 1'b1;
        pkt_beat_reg   <= pkt_beat + 2'd1;
      end else if (start_now) begin
        pkt_active_reg <= 1'b1;
      end
      queue_count_reg <= queue_count_reg + {1'b0, header_taken} - {1'b0, cpl_header};
      if (m_cpl_tvalid && m_cpl_tready) begin
        cpl_first_reg <= m_cpl_tlast;
      end
    end
  end

  always @(posedge clk) begin
    if (start_now) begin
      pkt_op_reg   <= pick_op;
      pkt_vrf_reg  <= cmd_vrf;
      pkt_len_reg  <= cmd_len;
      pkt_addr_reg <= cmd_addr;
      pkt_nh_reg   <= cmd_nh;
    end
    if (cpl_header) begin
      queue_route_reg[0] <= queue_route_reg[1];
      queue_op_reg[3:0]  <= queue_op_reg[7:4];
    end
    if (header_taken) begin
      if (queue_count_reg == 2'd0 || (queue_count_reg == 2'd1 && cpl_header)) begin
        queue_route_reg[0] <= pkt_is_route;
        queue_op_reg[3:0]  <= pkt_op;
      end else begin
        queue_route_reg[1] <= pkt_is_route;
        queue_op_reg[7:4]  <= pkt_op;
      end
    end
  end

  // Committed and in-flight state of the symbolic route
  reg committed_reg;
  reg deleted_reg;
  reg [1:0] route_in_flight;
  reg [1:0] route_changing;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < 2; entry = entry + 1) begin
      route_in_flight[entry] = queue_held[entry] && queue_route_reg[entry] &&
          (queue_op_reg[entry*4+:4] == OP_INSERT || queue_op_reg[entry*4+:4] == OP_DELETE);
      route_changing[entry] = queue_held[entry] && queue_route_reg[entry] &&
          (queue_op_reg[entry*4+:4] == OP_DELETE || queue_op_reg[entry*4+:4] == OP_MODIFY);
    end
  end

  wire in_flight = |route_in_flight;
  wire changing = |route_changing;

  always @(posedge clk) begin
    if (!rst_n) begin
      committed_reg <= RESIDENT;
      deleted_reg   <= 1'b0;
    end else if (cpl_header && head_is_route && cpl_status == ST_OK) begin
      if (head_op == OP_INSERT) begin
        committed_reg <= 1'b1;
      end
      if (head_op == OP_DELETE) begin
        committed_reg <= 1'b0;
        deleted_reg   <= committed_reg;
      end
    end
  end

  // Slot decoding
  localparam VRF_MSB = SLOT_PAYLOAD_BITS - 1;
  localparam LEN_MSB = VRF_MSB - VRF_BITS;
  localparam TAG_MSB = LEN_MSB - V4_LEN_BITS;

  function holds_route;
    input [SLOT_DATA_BITS-1:0] data;
    input [VRF_BITS-1:0] vrf;
    input [7:0] len;
    input [V4_BITS-1:0] addr;
    reg [V4_TAG_BITS-1:0] tag;
    reg [V4_BITS-1:0] stored_addr;
    reg [V4_BITS-1:0] mask;
    begin
      tag = data[TAG_MSB-:V4_TAG_BITS];
      stored_addr = {tag[V4_TAG_BITS-1-:TAG_HEAD], {SET_BITS{1'b0}}, tag[TAG_TAIL-1:0]};
      mask = ~({V4_BITS{1'b1}} >> len);
      holds_route = data[SLOT_VALID_BIT] && data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == TYPE_V4 &&
          data[VRF_MSB-:VRF_BITS] == vrf &&
          {{(8 - V4_LEN_BITS) {1'b0}}, data[LEN_MSB-:V4_LEN_BITS]} == len &&
          ((stored_addr ^ addr) & mask & OUTSIDE_INDEX) == {V4_BITS{1'b0}};
    end
  endfunction

  // Symbolic slot
  wire [ROW_BITS-1:0] row0 = u_top.g_bank[0].u_bank.u_ram.mem[slot_set];
  wire [ROW_BITS-1:0] row1 = u_top.g_bank[1].u_bank.u_ram.mem[slot_set];
  wire [ROW_BITS-1:0] row = slot_bank == 1'b0 ? row0 : row1;
  wire [SLOT_DATA_BITS-1:0] data = row[slot_way*SLOT_BITS+:SLOT_DATA_BITS];
  wire slot_valid = data[SLOT_VALID_BIT];
  wire slot_holds_route = holds_route(data, route_vrf, route_len, route_addr);

  // Candidate rows of the symbolic route, from the skew of the
  // specification. A route of the class shorter than P has 2^(P - len)
  // copies that differ in the index field only.
  localparam [LEN_BITS-1:0] SET_LEN = SET_BITS;
  localparam [TAG_BITS-1:0] V4_TAG_MASK = {V4_TAG_BITS{1'b1}} << (TAG_BITS - V4_TAG_BITS);
  localparam [TAG_BITS-1:0] V6S_TAG_MASK = {V6S_TAG_BITS{1'b1}} << (TAG_BITS - V6S_TAG_BITS);
  localparam [LEN_BITS-1:0] FIXED_BITS = (CLASS_MIN > CLASS_P ? CLASS_MIN : CLASS_P) - SET_LEN;
  localparam COPIES = 1 << (CLASS_P - CLASS_MIN);

  `include "walk_visible_skew.vh"

  wire [ADDR_BITS-1:0] route_prefix = {route_addr, {ADDR_BITS{1'b0}}} >> V4_BITS;
  wire [TAG_BITS-1:0] route_tag = prefix_tag(route_prefix, CLASS_P, 1'b0);
  wire [SET_BITS-1:0] route_fold = fold_key(route_vrf, route_tag, FIXED_BITS, 1'b0);
  wire route_in_class = route_len >= CLASS_MIN && route_len <= CLASS_MAX;
  wire [7:0] route_gap = route_len < CLASS_P ? CLASS_P - route_len : 8'd0;

  wire [COPIES-1:0] copy_present;
  wire [COPIES*NUM_BANKS*WAYS-1:0] copy_found;
  wire [NUM_BANKS*SETS*COPIES-1:0] copy_rows;
  genvar copy;
  genvar member_set;
  genvar bank;
  genvar way;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      wire [ADDR_BITS-1:0] copy_prefix = route_prefix | (copy << (ADDR_BITS - CLASS_P));
      wire [ADDR_BITS-1:0] index_window = copy_prefix >> (ADDR_BITS - CLASS_P);
      wire [NUM_BANKS*WAYS-1:0] found;
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
        localparam [SET_BITS*SET_BITS-1:0] MATRIX = bank_matrix(bank);
        wire [SET_BITS-1:0] hash;
        for (way = 0; way < SET_BITS; way = way + 1) begin : g_hash
          assign hash[way] = ^(route_fold & MATRIX[way*SET_BITS+:SET_BITS]);
        end
        wire [SET_BITS-1:0] set = index_window[SET_BITS-1:0] ^ hash;
        for (member_set = 0; member_set < SETS; member_set = member_set + 1) begin : g_member
          assign copy_rows[(bank*SETS+member_set)*COPIES+copy] = (set == member_set) &&
              ((copy >> route_gap) == 0);
        end
        wire [ROW_BITS-1:0] candidate = u_top.g_bank[bank].u_bank.u_ram.mem[set];
        for (way = 0; way < WAYS; way = way + 1) begin : g_way
          assign found[bank*WAYS+way] = holds_route(
              candidate[way*SLOT_BITS+:SLOT_DATA_BITS], route_vrf, route_len, route_addr
          );
        end
      end
      assign copy_present[copy] = (copy >> route_gap) != 0 || |found;
      assign copy_found[copy*NUM_BANKS*WAYS+:NUM_BANKS*WAYS] = found;
    end
  endgenerate

  // The overflow store holds the route unexpanded
  wire [OVF_DEPTH-1:0] ovf_found;
  genvar ovf_index;
  generate
    for (ovf_index = 0; ovf_index < OVF_DEPTH; ovf_index = ovf_index + 1) begin : g_ovf
      assign ovf_found[ovf_index] = u_top.u_ovf.g_entry[ovf_index].u_entry.valid_reg &&
          u_top.u_ovf.g_entry[ovf_index].u_entry.family_reg == FAMILY_V4 &&
          u_top.u_ovf.g_entry[ovf_index].u_entry.vrf_reg == route_vrf &&
          u_top.u_ovf.g_entry[ovf_index].u_entry.len_reg == route_len &&
          u_top.u_ovf.g_entry[ovf_index].u_entry.prefix_reg == route_prefix;
    end
  endgenerate

  wire ovf_holds_route = |ovf_found;
  wire route_whole = (route_in_class && &copy_present) || ovf_holds_route;

  // Banks and sweep agent
  // wtn_ecc is cut by the script, so there is no init sweep, repair or
  // scrub. The rows are held empty in the first cycle after reset instead,
  // which is what the init sweep leaves. With RESIDENT set the symbolic
  // route starts committed instead: each of its copies sits in exactly one
  // way of its candidate rows, written as an insert writes it, no other slot
  // holds its key, and the other slots may hold anything.
  reg after_reset_reg = 1'b0;
  integer set_index;

  always @(posedge clk) begin
    after_reset_reg <= started_reg;
  end

  wire first_cycle = started_reg && !after_reset_reg;

  always @(*) begin
    assume (u_top.init_done);
    assume (!u_top.sweeping);
    assume (!u_top.ecc_mq_valid);
    if (first_cycle && !RESIDENT) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        assume (u_top.g_bank[0].u_bank.u_ram.mem[set_index] == {ROW_BITS{1'b0}});
        assume (u_top.g_bank[1].u_bank.u_ram.mem[set_index] == {ROW_BITS{1'b0}});
      end
    end
  end

  // Resident start
  wire [NUM_BANKS*SETS*WAYS-1:0] holds_anywhere;
  wire [NUM_BANKS*SETS*WAYS-1:0] candidate_position;
  wire [NUM_BANKS*SETS*WAYS-1:0] well_formed;
  wire [V4_TAG_BITS-1:0] route_stored_tag = {
    route_addr[V4_BITS-1-:TAG_HEAD], route_addr[TAG_TAIL-1:0]
  };
  genvar start_set;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_start_bank
      for (start_set = 0; start_set < SETS; start_set = start_set + 1) begin : g_start_set
        wire [ROW_BITS-1:0] start_row = u_top.g_bank[bank].u_bank.u_ram.mem[start_set];
        for (way = 0; way < WAYS; way = way + 1) begin : g_start_way
          localparam POSITION = (bank * SETS + start_set) * WAYS + way;
          wire [SLOT_DATA_BITS-1:0] start_data = start_row[way*SLOT_BITS+:SLOT_DATA_BITS];
          assign holds_anywhere[POSITION] = holds_route(
              start_data, route_vrf, route_len, route_addr
          );
          assign well_formed[POSITION] = start_data[TAG_MSB-:V4_TAG_BITS] == route_stored_tag &&
              start_data[SLOT_PAYLOAD_BITS-V4_USED_BITS-1:0] == {(SLOT_PAYLOAD_BITS - V4_USED_BITS) {1'b0}};
          assign candidate_position[POSITION] = |copy_rows[(bank*SETS+start_set)*COPIES+:COPIES];
        end
      end
    end
  endgenerate

  integer copy_index;
  reg [NUM_BANKS*WAYS-1:0] copy_slots;

  always @(*) begin
    copy_slots = {(NUM_BANKS * WAYS) {1'b0}};
    if (RESIDENT && first_cycle) begin
      assume (route_in_class);
      assume ((holds_anywhere & ~(candidate_position & well_formed)) ==
              {(NUM_BANKS * SETS * WAYS) {1'b0}});
      for (copy_index = 0; copy_index < COPIES; copy_index = copy_index + 1) begin
        copy_slots = copy_found[copy_index*NUM_BANKS*WAYS+:NUM_BANKS*WAYS];
        if ((copy_index >> route_gap) == 0) begin
          assume (copy_slots != {(NUM_BANKS * WAYS) {1'b0}});
          assume ((copy_slots & (copy_slots - 1'b1)) == {(NUM_BANKS * WAYS) {1'b0}});
        end
      end
    end
  end

  // No leak, and no committed route missing a copy
  always @(*) begin
    if (rst_n && slot_holds_route) begin
      assert (committed_reg || in_flight);
    end
    if (rst_n && committed_reg && !changing && route_len != 8'd0) begin
      assert (route_whole);
    end
  end

  // Reachability, for the cover run
  always @(*) begin
    if (rst_n) begin
      cover (slot_valid);
      cover (committed_reg && !changing && route_in_class);
      cover (slot_holds_route && committed_reg && queue_count_reg == 2'd0);
      cover (deleted_reg && queue_count_reg == 2'd0);
      cover (deleted_reg && queue_count_reg == 2'd0 && route_len < CLASS_P);
    end
  end

endmodule
