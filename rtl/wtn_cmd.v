// Command parser and completion builder
//
// We take one command packet at a time from s_cmd, check it as its beats
// arrive and then either complete it ourselves (BAD_COMMAND, DISABLED) or
// start wtn_ins (INSERT, ACL_INSERT) or wtn_del (everything else) and wait for
// its done pulse. ACL rules are normalized before the start, so the engines
// compare identities bit for bit. Completions are built beat by beat into a
// small FIFO in front of m_cpl, so the next packet can be received while an
// earlier completion still waits for m_cpl_tready.
/* verilator lint_off UNUSEDPARAM */
module wtn_cmd #(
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
    clk,
    rst_n,
    init_done,
    sweeping,
    enabled,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    ins_start_valid,
    ins_start_ready,
    del_start_valid,
    del_start_ready,
    cmd_op,
    cmd_family,
    cmd_vrf,
    cmd_len,
    cmd_addr,
    cmd_nh,
    cmd_loc_space,
    cmd_loc_bank,
    cmd_loc_index,
    cmd_loc_way,
    cmd_wdata,
    cmd_acl_key,
    cmd_prio,
    cmd_evalid,
    ins_done_valid,
    ins_done_status,
    del_done_valid,
    del_done_status,
    del_rd_data,
    del_rd_check,
    del_rd_err,
    del_rd_prefix,
    del_rd_aoe,
    cmd_busy,
    cpl_count_valid,
    cpl_count_status
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_BITS = 64;
  localparam WIDE_BITS = 128;
  localparam CPL_DEPTH = 4;
  localparam CPL_COUNT_BITS = $clog2(CPL_DEPTH + 1);
  localparam TABLES = 1 << ACL_ID_BITS;
  localparam [3:0] ACL_WRITE_BODY_BEATS = 1 + ACL_OVF_ENTRY_BEATS;
  localparam [3:0] ACL_READ_CPL_BEATS = 1 + ACL_OVF_ENTRY_BEATS;

  localparam [2:0] STATE_HEADER = 3'd0;
  localparam [2:0] STATE_BODY = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_DECIDE = 3'd3;
  localparam [2:0] STATE_START = 3'd4;
  localparam [2:0] STATE_WAIT = 3'd5;

  // Location spaces on cmd_loc_space, {ACL, overflow}
  localparam [1:0] LOC_SPACE_BANK = {1'b0, SPACE_BANK};
  localparam [1:0] LOC_SPACE_OVF = {1'b0, SPACE_OVF};

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire sweeping;
  input wire enabled;

  input wire s_cmd_tvalid;
  output wire s_cmd_tready;
  input wire [BEAT_BITS-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;

  output wire m_cpl_tvalid;
  input wire m_cpl_tready;
  output wire [BEAT_BITS-1:0] m_cpl_tdata;
  output wire m_cpl_tlast;

  output wire ins_start_valid;
  input wire ins_start_ready;
  output wire del_start_valid;
  input wire del_start_ready;

  output wire [3:0] cmd_op;
  output wire cmd_family;
  output wire [VRF_BITS-1:0] cmd_vrf;
  output wire [LEN_BITS-1:0] cmd_len;
  output wire [ADDR_BITS-1:0] cmd_addr;
  output wire [NH_BITS-1:0] cmd_nh;
  output wire [1:0] cmd_loc_space;
  output wire [BANK_BITS-1:0] cmd_loc_bank;
  output wire [LOC_INDEX_BITS-1:0] cmd_loc_index;
  output wire [WAY_BITS-1:0] cmd_loc_way;
  output wire [SLOT_DATA_BITS-1:0] cmd_wdata;
  output reg [ACL_KEY_BITS-1:0] cmd_acl_key;
  output wire [PRIORITY_BITS-1:0] cmd_prio;
  output wire cmd_evalid;

  input wire ins_done_valid;
  input wire [3:0] ins_done_status;
  input wire del_done_valid;
  input wire [3:0] del_done_status;
  input wire [SLOT_DATA_BITS-1:0] del_rd_data;
  input wire [SLOT_CHECK_BITS-1:0] del_rd_check;
  input wire [1:0] del_rd_err;
  input wire [ADDR_BITS-1:0] del_rd_prefix;
  input wire [AOR_BITS-1:0] del_rd_aoe;

  output wire cmd_busy;
  output wire cpl_count_valid;
  output wire [3:0] cpl_count_status;

  reg [2:0] state_reg;
  reg [3:0] beat_reg;
  reg bad_reg;

  reg [3:0] op_reg;
  reg family_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [VRF_BITS-1:0] vrf_reg;
  reg [15:0] tag_reg;
  reg [ADDR_BITS-1:0] addr_reg;
  reg [1:0] space_reg;
  reg [BANK_BITS-1:0] bank_reg;
  reg [LOC_INDEX_BITS-1:0] index_reg;
  reg [WAY_BITS-1:0] way_reg;
  reg [SLOT_DATA_BITS-1:0] wdata_reg;

  reg [ACL_ID_BITS-1:0] table_reg;
  reg [ADDR_BITS-1:0] src_reg;
  reg [LEN_BITS-1:0] src_len_reg;
  reg [ACL_PROTO_BITS-1:0] proto_reg;
  reg [ACL_KIND_BITS-1:0] proto_kind_reg;
  reg [ACL_KIND_BITS-1:0] dport_kind_reg;
  reg [ACL_KIND_BITS-1:0] sport_kind_reg;
  reg [ACL_PORT_BITS-1:0] dport_reg;
  reg [ACL_PORT_BITS-1:0] sport_reg;
  reg evalid_reg;

  reg [3:0] cpl_left_reg;
  reg [2:0] cpl_index_reg;
  reg [3:0] cpl_op_reg;
  reg [3:0] cpl_status_reg;
  reg [15:0] cpl_tag_reg;
  reg [1:0] cpl_err_reg;
  reg [SLOT_CHECK_BITS-1:0] cpl_check_reg;
  reg [SLOT_DATA_BITS-1:0] cpl_data_reg;
  reg [ADDR_BITS-1:0] cpl_prefix_reg;
  reg [ADDR_BITS-1:0] cpl_src_reg;
  reg [BEAT_BITS-1:0] cpl_rule_reg;
  reg [BEAT_BITS-1:0] cpl_result_reg;
  reg count_valid_reg;
  reg [3:0] count_status_reg;

  // Ready and handshake
  wire header_open = init_done && !sweeping;
  wire ready_int = (state_reg == STATE_HEADER && header_open) ||
      state_reg == STATE_BODY || state_reg == STATE_DRAIN;
  wire beat = s_cmd_tvalid && s_cmd_tready;

  assign s_cmd_tready = ready_int && rst_n;

  // Header fields
  wire [3:0] hdr_op = s_cmd_tdata[HDR_OPCODE_LSB+:4];
  wire hdr_family = s_cmd_tdata[HDR_FAMILY_BIT];
  wire [LEN_BITS-1:0] hdr_len = s_cmd_tdata[HDR_LEN_LSB+:LEN_BITS];
  wire [HDR_VRF_FIELD-1:0] hdr_vrf = s_cmd_tdata[HDR_VRF_LSB+:HDR_VRF_FIELD];
  wire [HDR_TABLE_FIELD-1:0] hdr_table = s_cmd_tdata[HDR_TABLE_LSB+:HDR_TABLE_FIELD];
  wire [15:0] hdr_tag = s_cmd_tdata[HDR_TAG_LSB+:16];

  // ACL headers carry a table id where routes have a VRF, and no length
  wire hdr_known = hdr_op >= OP_INSERT && hdr_op <= OP_ACL_FLUSH;
  wire hdr_acl = hdr_op >= OP_ACL_INS;
  wire hdr_len_bad = hdr_family ? ({24'd0, hdr_len} > V6_BITS) : ({24'd0, hdr_len} > V4_BITS);
  wire hdr_vrf_bad = {16'd0, hdr_vrf} >= VRFS;
  wire hdr_table_bad = {16'd0, hdr_table} >= TABLES;
  wire hdr_bad = !hdr_known || (hdr_acl ? hdr_table_bad : (hdr_len_bad || hdr_vrf_bad));
  wire hdr_alone = hdr_op == OP_FLUSH_VRF || hdr_op == OP_ACL_FLUSH;

  // Location fields
  wire loc_ovf = s_cmd_tdata[LOC_SPACE_BIT];
  wire [1:0] loc_space = {loc_ovf && s_cmd_tdata[LOC_ACL_BIT], loc_ovf};
  wire [7:0] loc_bank = s_cmd_tdata[LOC_BANK_LSB+:8];
  wire [31:0] loc_index = s_cmd_tdata[LOC_INDEX_LSB+:32];
  wire [7:0] loc_way = s_cmd_tdata[LOC_WAY_LSB+:8];

  wire loc_bank_bad = {24'd0, loc_bank} >= NUM_BANKS || loc_index >= SETS ||
      {24'd0, loc_way} >= WAYS;
  wire loc_ovf_bad = loc_index >= OVF_DEPTH;
  wire loc_acl_bad = loc_index >= ACL_OVF_DEPTH;
  wire loc_bad = loc_space == SPACE_ACL_OVF ? loc_acl_bad : (loc_ovf ? loc_ovf_bad : loc_bank_bad);

  // ACL overflow entry beat A and the rule beat
  wire [HDR_TABLE_FIELD-1:0] entry_table = s_cmd_tdata[AOE_TABLE_LSB+:HDR_TABLE_FIELD];
  wire entry_table_bad = {16'd0, entry_table} >= TABLES;

  wire [LEN_BITS-1:0] rule_dst_len = s_cmd_tdata[ARULE_DLEN_LSB+:LEN_BITS];
  wire [LEN_BITS-1:0] rule_src_len = s_cmd_tdata[ARULE_SLEN_LSB+:LEN_BITS];
  wire [ACL_KIND_BITS-1:0] rule_proto_kind = s_cmd_tdata[ARULE_PKIND_LSB+:ACL_KIND_BITS];
  wire [ACL_KIND_BITS-1:0] rule_dport_kind = s_cmd_tdata[ARULE_DKIND_LSB+:ACL_KIND_BITS];
  wire [ACL_KIND_BITS-1:0] rule_sport_kind = s_cmd_tdata[ARULE_SKIND_LSB+:ACL_KIND_BITS];
  wire [ACL_PORT_BITS-1:0] rule_dport = s_cmd_tdata[ARULE_DPORT_LSB+:ACL_PORT_BITS];
  wire [ACL_PORT_BITS-1:0] rule_sport = s_cmd_tdata[ARULE_SPORT_LSB+:ACL_PORT_BITS];

  wire rule_len_bad = family_reg ?
      ({24'd0, rule_dst_len} > V6_BITS || {24'd0, rule_src_len} > V6_BITS) :
      ({24'd0, rule_dst_len} > V4_BITS || {24'd0, rule_src_len} > V4_BITS);
  wire rule_kind_bad = rule_proto_kind > SPEC_EXACT || rule_dport_kind > SPEC_RANGE ||
      rule_sport_kind > SPEC_RANGE;
  wire rule_checker_bad =
      (rule_dport_kind == SPEC_RANGE && {16'd0, rule_dport} >= RANGE_CHECKERS) ||
      (rule_sport_kind == SPEC_RANGE && {16'd0, rule_sport} >= RANGE_CHECKERS);
  wire rule_bad = rule_len_bad || rule_kind_bad || rule_checker_bad;

  // Body beat roles
  wire route_op = op_reg == OP_INSERT || op_reg == OP_DELETE || op_reg == OP_MODIFY;
  wire acl_op = op_reg == OP_ACL_INS || op_reg == OP_ACL_DEL || op_reg == OP_ACL_MOD;
  wire slot_op = op_reg == OP_READ_SLOT || op_reg == OP_WRITE_SLOT;
  wire acl_space = space_reg == SPACE_ACL_OVF;
  wire acl_write = op_reg == OP_WRITE_SLOT && acl_space;
  wire [3:0] addr_beats = family_reg ? 4'd2 : 4'd1;
  wire [3:0] rule_index = addr_beats + addr_beats;

  reg [3:0] body_total;
  always @(*) begin
    case (op_reg)
      OP_INSERT, OP_MODIFY: body_total = addr_beats + 4'd1;
      OP_DELETE: body_total = addr_beats;
      OP_READ_SLOT: body_total = 4'd1;
      OP_WRITE_SLOT: begin
        case (space_reg)
          SPACE_ACL_OVF: body_total = ACL_WRITE_BODY_BEATS;
          LOC_SPACE_OVF: body_total = 4'd4;
          default: body_total = 4'd2;
        endcase
      end
      OP_ACL_INS, OP_ACL_MOD: body_total = rule_index + 4'd2;
      OP_ACL_DEL: body_total = rule_index + 4'd1;
      default: body_total = 4'd0;
    endcase
  end

  wire body_last = (beat_reg + 4'd1) == body_total;
  wire is_loc = slot_op && beat_reg == 4'd0;
  wire is_addr_high = ((route_op || acl_op) && beat_reg == 4'd0) ||
      (op_reg == OP_WRITE_SLOT && beat_reg == 4'd2);
  wire is_addr_low = ((route_op || acl_op) && family_reg && beat_reg == 4'd1) ||
      (op_reg == OP_WRITE_SLOT && beat_reg == 4'd3);
  wire is_src_high = (acl_op && beat_reg == addr_beats) || (acl_write && beat_reg == 4'd4);
  wire is_src_low = (acl_op && family_reg && beat_reg == addr_beats + 4'd1) ||
      (acl_write && beat_reg == 4'd5);
  wire is_entry = acl_write && beat_reg == 4'd1;
  wire is_rule = (acl_op && beat_reg == rule_index) || (acl_write && beat_reg == 4'd6);
  wire is_data = ((op_reg == OP_INSERT || op_reg == OP_MODIFY) && beat_reg == addr_beats) ||
      ((op_reg == OP_ACL_INS || op_reg == OP_ACL_MOD) && beat_reg == rule_index + 4'd1) ||
      (op_reg == OP_WRITE_SLOT && beat_reg == (acl_space ? 4'd7 : 4'd1));

  // An empty ACL overflow entry is written without looking at beats B to G
  wire rule_checked = acl_op || evalid_reg;

  // Address beats map onto a left-aligned 128-bit field
  wire [ADDR_BITS-1:0] beat_high;
  wire [ADDR_BITS-1:0] beat_low;
  generate
    if (ADDR_BITS > BEAT_BITS) begin : g_addr_two
      assign beat_high = {s_cmd_tdata, {(ADDR_BITS - BEAT_BITS) {1'b0}}};
      assign beat_low  = {{BEAT_BITS{1'b0}}, s_cmd_tdata[BEAT_BITS-1-:ADDR_BITS-BEAT_BITS]};
    end else begin : g_addr_one
      assign beat_high = s_cmd_tdata[BEAT_BITS-1-:ADDR_BITS];
      assign beat_low  = {ADDR_BITS{1'b0}};
    end
  endgenerate
  wire [ADDR_BITS-1:0] len_mask = ~({ADDR_BITS{1'b1}} >> len_reg);
  wire [ADDR_BITS-1:0] src_len_mask = ~({ADDR_BITS{1'b1}} >> src_len_reg);

  // Engine choice
  wire ins_op = op_reg == OP_INSERT || op_reg == OP_ACL_INS;

  // FLUSH_ACL has no engine in this release, so a well-formed one is refused
  // here with BAD_COMMAND. Dropping the opcode term lets it start wtn_del.
  wire refused = bad_reg || op_reg == OP_ACL_FLUSH;

  // Completion builder
  wire cpl_busy = cpl_left_reg != 4'd0;
  wire done_seen = ins_op ? ins_done_valid : del_done_valid;
  wire [3:0] done_status = ins_op ? ins_done_status : del_done_status;
  wire read_ok = op_reg == OP_READ_SLOT && done_status == ST_OK;
  wire read_bank = read_ok && space_reg == LOC_SPACE_BANK;
  wire self_done = refused || !enabled;
  wire cpl_load_self = state_reg == STATE_DECIDE && !cpl_busy && self_done;
  wire cpl_load_done = state_reg == STATE_WAIT && done_seen;
  wire [3:0] self_status = refused ? ST_BAD_COMMAND : ST_DISABLED;

  // Parser state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_HEADER;
      beat_reg  <= 4'd0;
      bad_reg   <= 1'b0;
    end else begin
      case (state_reg)
        STATE_HEADER: begin
          if (beat) begin
            beat_reg <= 4'd0;
            if (s_cmd_tlast) begin
              bad_reg   <= hdr_bad || !hdr_alone;
              state_reg <= STATE_DECIDE;
            end else if (hdr_alone || !hdr_known) begin
              bad_reg   <= 1'b1;
              state_reg <= STATE_DRAIN;
            end else begin
              bad_reg   <= hdr_bad;
              state_reg <= STATE_BODY;
            end
          end
        end

        STATE_BODY: begin
          if (beat) begin
            if (is_loc && loc_bad) bad_reg <= 1'b1;
            if (is_entry && entry_table_bad) bad_reg <= 1'b1;
            if (is_rule && rule_checked && rule_bad) bad_reg <= 1'b1;
            if (s_cmd_tlast) begin
              if (!body_last) bad_reg <= 1'b1;
              state_reg <= STATE_DECIDE;
            end else if (body_last) begin
              bad_reg   <= 1'b1;
              state_reg <= STATE_DRAIN;
            end else begin
              beat_reg <= beat_reg + 4'd1;
            end
          end
        end

        STATE_DRAIN: begin
          if (beat && s_cmd_tlast) state_reg <= STATE_DECIDE;
        end

        STATE_DECIDE: begin
          if (!cpl_busy) state_reg <= self_done ? STATE_HEADER : STATE_START;
        end

        STATE_START: begin
          if (ins_start_valid && ins_start_ready) state_reg <= STATE_WAIT;
          if (del_start_valid && del_start_ready) state_reg <= STATE_WAIT;
        end

        STATE_WAIT: begin
          if (done_seen) state_reg <= STATE_HEADER;
        end

        default: state_reg <= STATE_HEADER;
      endcase
    end
  end

  // Command fields
  always @(posedge clk) begin
    if (state_reg == STATE_HEADER && beat) begin
      op_reg     <= hdr_op;
      family_reg <= hdr_family;
      len_reg    <= hdr_len;
      vrf_reg    <= hdr_vrf[VRF_BITS-1:0];
      table_reg  <= hdr_table[ACL_ID_BITS-1:0];
      tag_reg    <= hdr_tag;
      addr_reg   <= {ADDR_BITS{1'b0}};
      src_reg    <= {ADDR_BITS{1'b0}};
      space_reg  <= LOC_SPACE_BANK;
      evalid_reg <= 1'b0;
    end

    if (state_reg == STATE_BODY && beat) begin
      if (is_addr_high) addr_reg <= beat_high;
      if (is_addr_low) addr_reg <= addr_reg | beat_low;
      if (is_src_high) src_reg <= beat_high;
      if (is_src_low) src_reg <= src_reg | beat_low;
      if (is_data) wdata_reg <= s_cmd_tdata;
      if (is_loc) begin
        space_reg <= loc_space;
        bank_reg  <= loc_bank[BANK_BITS-1:0];
        index_reg <= loc_index[LOC_INDEX_BITS-1:0];
        way_reg   <= loc_way[WAY_BITS-1:0];
      end
      if (is_entry) begin
        evalid_reg <= s_cmd_tdata[AOE_VALID_BIT];
        family_reg <= s_cmd_tdata[AOE_FAMILY_BIT];
        table_reg  <= entry_table[ACL_ID_BITS-1:0];
      end
      if (is_rule) begin
        len_reg        <= rule_dst_len;
        src_len_reg    <= rule_src_len;
        proto_reg      <= s_cmd_tdata[ARULE_PROTO_LSB+:ACL_PROTO_BITS];
        proto_kind_reg <= rule_proto_kind;
        dport_kind_reg <= rule_dport_kind;
        sport_kind_reg <= rule_sport_kind;
        dport_reg      <= rule_dport;
        sport_reg      <= rule_sport;
      end
    end

    // Normalize before any engine starts; route overflow prefixes are
    // written as given
    if (state_reg == STATE_DECIDE) begin
      if (op_reg != OP_WRITE_SLOT || acl_space) addr_reg <= addr_reg & len_mask;
      src_reg <= src_reg & src_len_mask;
      if (proto_kind_reg == SPEC_ANY) proto_reg <= {ACL_PROTO_BITS{1'b0}};
      if (dport_kind_reg == SPEC_ANY) dport_reg <= {ACL_PORT_BITS{1'b0}};
      if (sport_kind_reg == SPEC_ANY) sport_reg <= {ACL_PORT_BITS{1'b0}};
    end
  end

  assign cmd_op = op_reg;
  assign cmd_family = family_reg;
  assign cmd_vrf = vrf_reg;
  assign cmd_len = len_reg;
  assign cmd_addr = addr_reg;
  assign cmd_nh = wdata_reg[ADATA_RESULT_LSB+:NH_BITS];
  assign cmd_prio = wdata_reg[ADATA_PRIO_LSB+:PRIORITY_BITS];
  assign cmd_evalid = evalid_reg;
  assign cmd_loc_space = space_reg;
  assign cmd_loc_bank = bank_reg;
  assign cmd_loc_index = index_reg;
  assign cmd_loc_way = way_reg;
  assign cmd_wdata = wdata_reg;

  always @(*) begin
    cmd_acl_key = {ACL_KEY_BITS{1'b0}};
    cmd_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS] = table_reg;
    cmd_acl_key[ACLK_SRC_LSB+:ADDR_BITS] = src_reg;
    cmd_acl_key[ACLK_SLEN_LSB+:LEN_BITS] = src_len_reg;
    cmd_acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = proto_reg;
    cmd_acl_key[ACLK_PKIND_LSB+:ACL_KIND_BITS] = proto_kind_reg;
    cmd_acl_key[ACLK_DKIND_LSB+:ACL_KIND_BITS] = dport_kind_reg;
    cmd_acl_key[ACLK_SKIND_LSB+:ACL_KIND_BITS] = sport_kind_reg;
    cmd_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS] = dport_reg;
    cmd_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS] = sport_reg;
  end

  assign ins_start_valid = state_reg == STATE_START && ins_op;
  assign del_start_valid = state_reg == STATE_START && !ins_op;

  // ACL overflow entry read by wtn_del
  wire aoe_valid = del_rd_aoe[AOR_VALID_BIT];
  wire aoe_family = del_rd_aoe[AOR_FAMILY_BIT];
  wire [LEN_BITS-1:0] aoe_len = del_rd_aoe[AOR_LEN_LSB+:LEN_BITS];
  wire [ADDR_BITS-1:0] aoe_addr = del_rd_aoe[AOR_ADDR_LSB+:ADDR_BITS];
  // The key's l4_valid bit is 0 for every stored rule and has no beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACL_KEY_BITS-1:0] aoe_key = del_rd_aoe[AOR_KEY_LSB+:ACL_KEY_BITS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRIORITY_BITS-1:0] aoe_prio = del_rd_aoe[AOR_PRIO_LSB+:PRIORITY_BITS];
  wire [NH_BITS-1:0] aoe_result = del_rd_aoe[AOR_RES_LSB+:NH_BITS];

  reg [BEAT_BITS-1:0] aoe_beat_a;
  reg [BEAT_BITS-1:0] aoe_beat_rule;
  reg [BEAT_BITS-1:0] aoe_beat_data;
  always @(*) begin
    aoe_beat_a = {BEAT_BITS{1'b0}};
    aoe_beat_a[AOE_VALID_BIT] = aoe_valid;
    aoe_beat_a[AOE_FAMILY_BIT] = aoe_family;
    aoe_beat_a[AOE_TABLE_LSB+:ACL_ID_BITS] = aoe_key[ACLK_TABLE_LSB+:ACL_ID_BITS];

    aoe_beat_rule = {BEAT_BITS{1'b0}};
    aoe_beat_rule[ARULE_DLEN_LSB+:LEN_BITS] = aoe_len;
    aoe_beat_rule[ARULE_SLEN_LSB+:LEN_BITS] = aoe_key[ACLK_SLEN_LSB+:LEN_BITS];
    aoe_beat_rule[ARULE_PROTO_LSB+:ACL_PROTO_BITS] = aoe_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS];
    aoe_beat_rule[ARULE_PKIND_LSB+:ACL_KIND_BITS] = aoe_key[ACLK_PKIND_LSB+:ACL_KIND_BITS];
    aoe_beat_rule[ARULE_DKIND_LSB+:ACL_KIND_BITS] = aoe_key[ACLK_DKIND_LSB+:ACL_KIND_BITS];
    aoe_beat_rule[ARULE_SKIND_LSB+:ACL_KIND_BITS] = aoe_key[ACLK_SKIND_LSB+:ACL_KIND_BITS];
    aoe_beat_rule[ARULE_DPORT_LSB+:ACL_PORT_BITS] = aoe_key[ACLK_DPORT_LSB+:ACL_PORT_BITS];
    aoe_beat_rule[ARULE_SPORT_LSB+:ACL_PORT_BITS] = aoe_key[ACLK_SPORT_LSB+:ACL_PORT_BITS];

    aoe_beat_data = {BEAT_BITS{1'b0}};
    aoe_beat_data[ADATA_PRIO_LSB+:PRIORITY_BITS] = aoe_prio;
    aoe_beat_data[ADATA_RESULT_LSB+:NH_BITS] = aoe_result;
  end

  // Completion contents
  always @(posedge clk) begin
    if (cpl_load_self) begin
      cpl_op_reg     <= op_reg;
      cpl_status_reg <= self_status;
      cpl_tag_reg    <= tag_reg;
      cpl_err_reg    <= ERR_NONE;
      cpl_check_reg  <= {SLOT_CHECK_BITS{1'b0}};
    end

    if (cpl_load_done) begin
      cpl_op_reg     <= op_reg;
      cpl_status_reg <= done_status;
      cpl_tag_reg    <= tag_reg;
      cpl_err_reg    <= read_bank ? del_rd_err : ERR_NONE;
      cpl_check_reg  <= read_bank ? del_rd_check : {SLOT_CHECK_BITS{1'b0}};
      cpl_data_reg   <= acl_space ? aoe_beat_a : del_rd_data;
      cpl_prefix_reg <= acl_space ? aoe_addr : del_rd_prefix;
      cpl_src_reg    <= aoe_key[ACLK_SRC_LSB+:ADDR_BITS];
      cpl_rule_reg   <= aoe_beat_rule;
      cpl_result_reg <= aoe_beat_data;
    end
  end

  // Completion beat sequencing
  wire fifo_ready;
  wire push = cpl_busy && fifo_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_left_reg     <= 4'd0;
      cpl_index_reg    <= 3'd0;
      count_valid_reg  <= 1'b0;
      count_status_reg <= ST_OK;
    end else begin
      count_valid_reg <= cpl_load_self || cpl_load_done;
      if (cpl_load_self) count_status_reg <= self_status;
      if (cpl_load_done) count_status_reg <= done_status;

      if (cpl_load_self) begin
        cpl_left_reg  <= 4'd1;
        cpl_index_reg <= 3'd0;
      end else if (cpl_load_done) begin
        if (!read_ok) cpl_left_reg <= 4'd1;
        else if (acl_space) cpl_left_reg <= ACL_READ_CPL_BEATS;
        else if (space_reg == LOC_SPACE_OVF) cpl_left_reg <= 4'd4;
        else cpl_left_reg <= 4'd2;
        cpl_index_reg <= 3'd0;
      end else if (push) begin
        cpl_left_reg  <= cpl_left_reg - 4'd1;
        cpl_index_reg <= cpl_index_reg + 3'd1;
      end
    end
  end

  assign cpl_count_valid  = count_valid_reg;
  assign cpl_count_status = count_status_reg;

  wire [BEAT_BITS-1:0] cpl_header = {
    cpl_op_reg, cpl_status_reg, 14'd0, cpl_err_reg, cpl_check_reg, 16'd0, cpl_tag_reg
  };

  wire [WIDE_BITS-1:0] prefix_wide;
  wire [WIDE_BITS-1:0] src_wide;
  generate
    if (ADDR_BITS < WIDE_BITS) begin : g_prefix_pad
      assign prefix_wide = {cpl_prefix_reg, {(WIDE_BITS - ADDR_BITS) {1'b0}}};
      assign src_wide = {cpl_src_reg, {(WIDE_BITS - ADDR_BITS) {1'b0}}};
    end else begin : g_prefix_full
      assign prefix_wide = cpl_prefix_reg;
      assign src_wide = cpl_src_reg;
    end
  endgenerate

  // Bank slot: header, data. Overflow entry: header, A, B, C. ACL overflow
  // entry: header, A to G, with A in the data register and the destination
  // in the prefix register.
  reg [BEAT_BITS-1:0] push_data;
  always @(*) begin
    case (cpl_index_reg)
      3'd0: push_data = cpl_header;
      3'd1: push_data = cpl_data_reg;
      3'd2: push_data = prefix_wide[WIDE_BITS-1-:BEAT_BITS];
      3'd3: push_data = prefix_wide[BEAT_BITS-1:0];
      3'd4: push_data = src_wide[WIDE_BITS-1-:BEAT_BITS];
      3'd5: push_data = src_wide[BEAT_BITS-1:0];
      3'd6: push_data = cpl_rule_reg;
      default: push_data = cpl_result_reg;
    endcase
  end

  wire push_last = cpl_left_reg == 4'd1;

  // Completion queue
  wire fifo_valid;
  wire [BEAT_BITS:0] fifo_data;
  wire [CPL_COUNT_BITS-1:0] fifo_count;

  wtn_fifo #(
      .NUM_BANKS(NUM_BANKS),
      .SET_BITS(SET_BITS),
      .WAYS(WAYS),
      .V4_BITS(V4_BITS),
      .V6_BITS(V6_BITS),
      .VRF_BITS(VRF_BITS),
      .NH_BITS(NH_BITS),
      .OVF_DEPTH(OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
      .WIDTH(BEAT_BITS + 1),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data({push_last, push_data}),
      .m_valid(fifo_valid),
      .m_ready(m_cpl_tready && rst_n),
      .m_data(fifo_data),
      .count(fifo_count)
  );

  assign m_cpl_tvalid = fifo_valid && rst_n;
  assign m_cpl_tdata = fifo_data[BEAT_BITS-1:0];
  assign m_cpl_tlast = fifo_data[BEAT_BITS];

  assign cmd_busy = state_reg != STATE_HEADER || cpl_busy || fifo_count != {CPL_COUNT_BITS{1'b0}};

endmodule
