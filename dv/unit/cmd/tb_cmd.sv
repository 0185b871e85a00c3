// Unit testbench for wtn_cmd with behavioural insert and delete engines

module tb_cmd;

  `include "wtn_tb_sizes.svh"
  `include "wtn_defs.vh"

  localparam WATCHDOG_CYCLES = 2_000_000;
  localparam RANDOM_COMMANDS = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic sweeping = 1'b0;
  logic enabled = 1'b0;

  logic s_cmd_tvalid;
  logic s_cmd_tready;
  logic [63:0] s_cmd_tdata;
  logic s_cmd_tlast;
  logic m_cpl_tvalid;
  logic m_cpl_tready;
  logic [63:0] m_cpl_tdata;
  logic m_cpl_tlast;

  logic ins_start_valid;
  logic ins_start_ready;
  logic del_start_valid;
  logic del_start_ready;
  logic [3:0] cmd_op;
  logic cmd_family;
  logic [VRF_BITS-1:0] cmd_vrf;
  logic [7:0] cmd_len;
  logic [ADDR_BITS-1:0] cmd_addr;
  logic [NH_BITS-1:0] cmd_nh;
  logic [1:0] cmd_loc_space;
  logic [BANK_BITS-1:0] cmd_loc_bank;
  logic [LOC_INDEX_BITS-1:0] cmd_loc_index;
  logic [WAY_BITS-1:0] cmd_loc_way;
  logic [63:0] cmd_wdata;
  logic [ACL_KEY_BITS-1:0] cmd_acl_key;
  logic [15:0] cmd_prio;
  logic cmd_evalid;
  logic ins_done_valid;
  logic [3:0] ins_done_status;
  logic del_done_valid;
  logic [3:0] del_done_status;
  logic [63:0] del_rd_data;
  logic [7:0] del_rd_check;
  logic [1:0] del_rd_err;
  logic [ADDR_BITS-1:0] del_rd_prefix;
  logic [AOR_BITS-1:0] del_rd_aoe;
  logic cmd_busy;
  logic cpl_count_valid;
  logic [3:0] cpl_count_status;

  always #5 clk = !clk;

  wtn_cmd #(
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
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .sweeping(sweeping),
      .enabled(enabled),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .s_cmd_tlast(s_cmd_tlast),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .m_cpl_tlast(m_cpl_tlast),
      .ins_start_valid(ins_start_valid),
      .ins_start_ready(ins_start_ready),
      .del_start_valid(del_start_valid),
      .del_start_ready(del_start_ready),
      .cmd_op(cmd_op),
      .cmd_family(cmd_family),
      .cmd_vrf(cmd_vrf),
      .cmd_len(cmd_len),
      .cmd_addr(cmd_addr),
      .cmd_nh(cmd_nh),
      .cmd_loc_space(cmd_loc_space),
      .cmd_loc_bank(cmd_loc_bank),
      .cmd_loc_index(cmd_loc_index),
      .cmd_loc_way(cmd_loc_way),
      .cmd_wdata(cmd_wdata),
      .cmd_acl_key(cmd_acl_key),
      .cmd_prio(cmd_prio),
      .cmd_evalid(cmd_evalid),
      .ins_done_valid(ins_done_valid),
      .ins_done_status(ins_done_status),
      .del_done_valid(del_done_valid),
      .del_done_status(del_done_status),
      .del_rd_data(del_rd_data),
      .del_rd_check(del_rd_check),
      .del_rd_err(del_rd_err),
      .del_rd_prefix(del_rd_prefix),
      .del_rd_aoe(del_rd_aoe),
      .cmd_busy(cmd_busy),
      .cpl_count_valid(cpl_count_valid),
      .cpl_count_status(cpl_count_status)
  );

  // Location spaces as cmd_loc_space gives them, {ACL, overflow}
  localparam logic [1:0] BANK_SPACE = 2'b00;
  localparam logic [1:0] OVF_SPACE = 2'b01;
  localparam logic [1:0] ACL_SPACE = 2'b11;

  localparam int TABLES = 1 << ACL_ID_BITS;
  localparam int ACL_BAD_KINDS = 15;
  localparam int RULE_FAULTS = 7;

  // Normalized rule fields, in the order of the ACL key
  typedef struct packed {
    logic [ACL_ID_BITS-1:0] table_id;
    logic [ADDR_BITS-1:0] src;
    logic [7:0] src_len;
    logic [7:0] proto;
    logic [1:0] proto_kind;
    logic [1:0] dport_kind;
    logic [1:0] sport_kind;
    logic [15:0] dport;
    logic [15:0] sport;
    logic l4_valid;
  } acl_key_t;

  // ACL overflow entry as wtn_del reads it
  typedef struct packed {
    logic [NH_BITS-1:0] result;
    logic [15:0] prio;
    acl_key_t key;
    logic [ADDR_BITS-1:0] addr;
    logic [7:0] len;
    logic family;
    logic valid;
  } aoe_t;

  // Expected engine start, from the testbench parser
  typedef struct {
    logic [3:0] op;
    logic family;
    logic [VRF_BITS-1:0] vrf;
    logic [7:0] len;
    logic [ADDR_BITS-1:0] addr;
    logic [NH_BITS-1:0] nh;
    logic [1:0] space;
    int unsigned bank;
    int unsigned index;
    int unsigned way;
    logic [63:0] wdata;
    acl_key_t key;
    logic [15:0] prio;
    logic evalid;
  } start_t;

  // What the engine model answered
  typedef struct {
    logic [3:0] status;
    logic [63:0] data;
    logic [7:0] check;
    logic [1:0] err;
    logic [ADDR_BITS-1:0] prefix;
    aoe_t aoe;
  } answer_t;

  // Expected completion: either a status we know now or the engine's answer
  typedef struct {
    logic [3:0] op;
    logic [15:0] tag;
    bit from_engine;
    logic [3:0] status;
    logic [1:0] space;
  } expect_t;

  logic [64:0] tx_queue[$];
  start_t start_queue[$];
  answer_t answer_queue[$];
  expect_t expect_queue[$];

  int unsigned errors = 0;
  int unsigned sent = 0;
  int unsigned completed = 0;
  int unsigned engine_runs = 0;
  int unsigned status_seen[NUM_STATUS];
  int unsigned status_counted[NUM_STATUS];
  int unsigned overlap_seen = 0;
  int unsigned cycle = 0;
  int unsigned starts_seen[16];
  int unsigned acl_space_starts[16];
  int unsigned acl_reads_returned = 0;
  int unsigned flush_acl_refused = 0;
  int unsigned acl_bad_sent[ACL_BAD_KINDS];
  int unsigned empty_entry_writes = 0;

  int unsigned gap_percent = 20;
  int unsigned stall_percent = 30;
  int unsigned engine_max_latency = 20;
  bit hold_engine = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  // Reference parser
  function automatic logic [ADDR_BITS-1:0] route_address(
      input logic [63:0] high, input logic [63:0] low, input int unsigned len, input bit mask);
    logic [127:0] wide;
    logic [ADDR_BITS-1:0] addr;
    wide = {high, low};
    for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++) begin
      addr[ADDR_BITS-1-bit_index] = (mask && bit_index >= len) ? 1'b0 : wide[127-bit_index];
    end
    return addr;
  endfunction

  function automatic int unsigned family_width(input bit family);
    return family ? V6_BITS : V4_BITS;
  endfunction

  function automatic logic [1:0] location_space(input logic [63:0] location);
    if (!location[63]) return BANK_SPACE;
    return location[62] ? ACL_SPACE : OVF_SPACE;
  endfunction

  function automatic bit rule_bad(input logic [63:0] rule, input bit family);
    int unsigned width;
    width = family_width(family);
    if (rule[63:56] > width || rule[55:48] > width) return 1'b1;
    if (rule[37:36] > 1 || rule[35:34] == 3 || rule[33:32] == 3) return 1'b1;
    if (rule[35:34] == 2 && rule[31:16] >= RANGE_CHECKERS) return 1'b1;
    if (rule[33:32] == 2 && rule[15:0] >= RANGE_CHECKERS) return 1'b1;
    return 1'b0;
  endfunction

  // Rule fields with the values of kind-any specs zeroed; the prefixes are
  // filled in by the caller
  function automatic acl_key_t rule_key(input logic [63:0] rule, input int unsigned table_id);
    acl_key_t key;
    key = '0;
    key.table_id = table_id[ACL_ID_BITS-1:0];
    key.src_len = rule[55:48];
    key.proto_kind = rule[37:36];
    key.dport_kind = rule[35:34];
    key.sport_kind = rule[33:32];
    key.proto = (rule[37:36] == 0) ? 8'd0 : rule[47:40];
    key.dport = (rule[35:34] == 0) ? 16'd0 : rule[31:16];
    key.sport = (rule[33:32] == 0) ? 16'd0 : rule[15:0];
    return key;
  endfunction

  function automatic bit parse(input logic [63:0] beats[$], output start_t start);
    logic [63:0] header;
    logic [63:0] rule;
    logic [63:0] entry;
    int unsigned need;
    bit bad;
    bit acl;
    int unsigned op;
    int unsigned addr_beats;
    header = beats[0];
    op = header[63:60];
    acl = op >= OP_ACL_INS && op <= OP_ACL_FLUSH;
    start.op = header[63:60];
    start.family = header[59];
    start.len = header[55:48];
    start.vrf = header[32+:VRF_BITS];
    start.addr = '0;
    start.nh = '0;
    start.space = BANK_SPACE;
    start.bank = 0;
    start.index = 0;
    start.way = 0;
    start.wdata = '0;
    start.key = '0;
    start.prio = '0;
    start.evalid = 1'b0;
    addr_beats = header[59] ? 2 : 1;
    bad = 1'b0;
    if (op < OP_INSERT || op > OP_ACL_FLUSH) bad = 1'b1;
    if (acl) begin
      if (header[47:32] >= TABLES) bad = 1'b1;
    end else begin
      if (header[55:48] > family_width(header[59])) bad = 1'b1;
      if (header[47:32] >= (1 << VRF_BITS)) bad = 1'b1;
    end
    if ((op == OP_READ_SLOT || op == OP_WRITE_SLOT) && beats.size() >= 2) begin
      start.space = location_space(beats[1]);
      start.bank  = beats[1][55:48];
      start.index = beats[1][47:16];
      start.way   = beats[1][7:0];
      case (start.space)
        ACL_SPACE: if (start.index >= ACL_OVF_DEPTH) bad = 1'b1;
        OVF_SPACE: if (start.index >= OVF_DEPTH) bad = 1'b1;
        default:
        if (start.bank >= NUM_BANKS || start.index >= (1 << SET_BITS) || start.way >= WAYS)
          bad = 1'b1;
      endcase
    end
    case (op)
      OP_INSERT, OP_MODIFY: need = 2 + addr_beats;
      OP_DELETE: need = 1 + addr_beats;
      OP_READ_SLOT: need = 2;
      OP_WRITE_SLOT: need = (start.space == ACL_SPACE) ? 9 : (start.space == OVF_SPACE) ? 5 : 3;
      OP_ACL_INS, OP_ACL_MOD: need = 3 + 2 * addr_beats;
      OP_ACL_DEL: need = 2 + 2 * addr_beats;
      default: need = 1;
    endcase
    if (beats.size() != need) return 1'b1;

    // Beats that carry a rule are checked only in a packet of the right length
    if (op >= OP_ACL_INS && op <= OP_ACL_MOD) begin
      rule = beats[1+2*addr_beats];
      if (rule_bad(rule, header[59])) bad = 1'b1;
      start.len = rule[63:56];
      start.addr = route_address(beats[1], header[59] ? beats[2] : 64'd0, start.len, 1'b1);
      start.key = rule_key(rule, header[47:32]);
      start.key.src = route_address(beats[1+addr_beats], header[59] ? beats[2+addr_beats] : 64'd0,
                                    rule[55:48], 1'b1);
      if (op != OP_ACL_DEL) begin
        start.prio = beats[2+2*addr_beats][63:48];
        start.nh   = beats[2+2*addr_beats][NH_BITS-1:0];
      end
    end
    if (op == OP_WRITE_SLOT && start.space == ACL_SPACE) begin
      entry = beats[2];
      rule  = beats[7];
      if (entry[47:32] >= TABLES) bad = 1'b1;
      start.evalid = entry[63];
      start.family = entry[62];
      if (start.evalid && rule_bad(rule, start.family)) bad = 1'b1;
      start.len = rule[63:56];
      start.addr = route_address(beats[3], beats[4], start.len, 1'b1);
      start.key = rule_key(rule, entry[47:32]);
      start.key.src = route_address(beats[5], beats[6], rule[55:48], 1'b1);
      start.prio = beats[8][63:48];
      start.nh = beats[8][NH_BITS-1:0];
    end
    if (!bad) begin
      if (op >= OP_INSERT && op <= OP_MODIFY)
        start.addr = route_address(beats[1], header[59] ? beats[2] : 64'd0, start.len, 1'b1);
      if (op == OP_INSERT || op == OP_MODIFY) begin
        start.wdata = beats[1+addr_beats];
        start.nh = start.wdata[NH_BITS-1:0];
      end
      if (op == OP_WRITE_SLOT && start.space != ACL_SPACE) begin
        start.wdata = beats[2];
        start.nh = start.wdata[NH_BITS-1:0];
        if (start.space == OVF_SPACE) start.addr = route_address(beats[3], beats[4], 0, 1'b0);
      end
    end
    return bad;
  endfunction

  // Queue a packet and its expectations
  task automatic send_expecting(input logic [63:0] beats[$], input bit bad, input start_t start);
    expect_t expected;
    expected.op = beats[0][63:60];
    expected.tag = beats[0][15:0];
    expected.space = start.space;
    expected.from_engine = !bad && enabled && expected.op != OP_ACL_FLUSH;
    expected.status = (bad || expected.op == OP_ACL_FLUSH) ? ST_BAD_COMMAND : ST_DISABLED;
    if (expected.from_engine) start_queue.push_back(start);
    expect_queue.push_back(expected);
    for (int index = 0; index < beats.size(); index++)
      tx_queue.push_back({index == beats.size() - 1, beats[index]});
    sent++;
  endtask

  task automatic send(input logic [63:0] beats[$]);
    start_t start;
    bit bad;
    bad = parse(beats, start);
    send_expecting(beats, bad, start);
  endtask

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] make_header(input int unsigned op, input bit family,
                                              input int unsigned len, input int unsigned vrf,
                                              input int unsigned tag);
    logic [63:0] header;
    header = random64();
    header[63:60] = op[3:0];
    header[59] = family;
    header[55:48] = len[7:0];
    header[47:32] = vrf[15:0];
    header[15:0] = tag[15:0];
    return header;
  endfunction

  // Bit 62 is ignored unless bit 63 is set, so a bank location gets a random one
  function automatic logic [63:0] make_location(input logic [1:0] space, input int unsigned bank,
                                                input int unsigned index, input int unsigned way);
    logic [63:0] location;
    location = random64();
    location[63] = space[0];
    if (space[0]) location[62] = space[1];
    location[55:48] = bank[7:0];
    location[47:16] = index;
    location[7:0]   = way[7:0];
    return location;
  endfunction

  function automatic logic [1:0] random_space();
    case ($urandom_range(
        2
    ))
      0: return BANK_SPACE;
      1: return OVF_SPACE;
      default: return ACL_SPACE;
    endcase
  endfunction

  function automatic logic [63:0] random_location(input logic [1:0] space);
    case (space)
      ACL_SPACE:
      return make_location(
          space, $urandom_range(255), $urandom_range(ACL_OVF_DEPTH - 1), $urandom_range(255)
      );
      OVF_SPACE:
      return make_location(
          space, $urandom_range(255), $urandom_range(OVF_DEPTH - 1), $urandom_range(255)
      );
      default:
      return make_location(
          space, $urandom_range(NUM_BANKS - 1), $urandom_range(SETS - 1), $urandom_range(WAYS - 1)
      );
    endcase
  endfunction

  function automatic int unsigned random_length(input int unsigned width);
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return width;
      default: return $urandom_range(width);
    endcase
  endfunction

  // A well-formed rule beat with random values in the ignored bits
  function automatic logic [63:0] random_rule(input bit family);
    logic [63:0] rule;
    rule = random64();
    rule[63:56] = 8'(random_length(family_width(family)));
    rule[55:48] = 8'(random_length(family_width(family)));
    rule[37:36] = 2'($urandom_range(1));
    rule[35:34] = 2'($urandom_range(2));
    rule[33:32] = 2'($urandom_range(2));
    if (rule[35:34] == SPEC_RANGE)
      rule[31:16] = ($urandom_range(
          3
      ) == 0) ? 16'(RANGE_CHECKERS - 1) : 16'($urandom_range(
          RANGE_CHECKERS - 1
      ));
    if (rule[33:32] == SPEC_RANGE)
      rule[15:0] = ($urandom_range(
          3
      ) == 0) ? 16'(RANGE_CHECKERS - 1) : 16'($urandom_range(
          RANGE_CHECKERS - 1
      ));
    return rule;
  endfunction

  // One fault of the rule beat
  function automatic logic [63:0] break_rule(input logic [63:0] rule, input bit family,
                                             input int unsigned fault);
    int unsigned width;
    width = family_width(family);
    case (fault)
      0:
      rule[63:56] = ($urandom_range(1) == 0) ? 8'(width + 1) : 8'($urandom_range(width + 1, 255));
      1:
      rule[55:48] = ($urandom_range(1) == 0) ? 8'(width + 1) : 8'($urandom_range(width + 1, 255));
      2: rule[37:36] = 2'($urandom_range(2, 3));
      3: rule[35:34] = 2'd3;
      4: rule[33:32] = 2'd3;
      5: begin
        rule[35:34] = SPEC_RANGE;
        rule[31:16] = ($urandom_range(1) == 0) ? 16'(RANGE_CHECKERS) :
            16'($urandom_range(RANGE_CHECKERS, 16'hffff));
      end
      default: begin
        rule[33:32] = SPEC_RANGE;
        rule[15:0] = ($urandom_range(1) == 0) ? 16'(RANGE_CHECKERS) :
            16'($urandom_range(RANGE_CHECKERS, 16'hffff));
      end
    endcase
    return rule;
  endfunction

  // ACL overflow entry beat A
  function automatic logic [63:0] make_entry(input bit valid, input bit family,
                                             input int unsigned table_id);
    logic [63:0] entry;
    entry = random64();
    entry[63] = valid;
    entry[62] = family;
    entry[47:32] = table_id[15:0];
    return entry;
  endfunction

  // A well-formed ACL command; the header's length field is ignored
  task automatic build_acl(input int unsigned op, output logic [63:0] beats[$]);
    bit family;
    family = $urandom_range(1);
    beats.delete();
    beats.push_back(
        make_header(
        op, family, $urandom_range(255), $urandom_range(TABLES - 1), $urandom_range(16'hffff)));
    if (op == OP_ACL_FLUSH) return;
    repeat (family ? 4 : 2) beats.push_back(random64());
    beats.push_back(random_rule(family));
    if (op != OP_ACL_DEL) beats.push_back(random64());
  endtask

  // ACL overflow WRITE_SLOT; beats B to G of an empty entry are not checked,
  // so half of those get a broken rule beat
  task automatic build_entry_write(input bit valid, output logic [63:0] beats[$]);
    bit family;
    logic [63:0] rule;
    family = $urandom_range(1);
    rule   = random_rule(family);
    if (!valid && $urandom_range(1) == 0)
      rule = break_rule(rule, family, $urandom_range(RULE_FAULTS - 1));
    beats.delete();
    beats.push_back(
        make_header(
        OP_WRITE_SLOT, $urandom_range(1), 0, $urandom_range(VRFS - 1), $urandom_range(16'hffff)));
    beats.push_back(random_location(ACL_SPACE));
    beats.push_back(make_entry(valid, family, $urandom_range(TABLES - 1)));
    repeat (4) beats.push_back(random64());
    beats.push_back(rule);
    beats.push_back(random64());
  endtask

  // A well-formed packet of the given opcode with random fields
  task automatic build_good(input int unsigned op, output logic [63:0] beats[$]);
    bit family;
    int unsigned len;
    logic [1:0] space;
    if (op >= OP_ACL_INS) begin
      build_acl(op, beats);
      return;
    end
    family = $urandom_range(1);
    len = $urandom_range(family ? V6_BITS : V4_BITS);
    if ($urandom_range(9) == 0) len = family ? V6_BITS : V4_BITS;
    space = random_space();
    if (op == OP_WRITE_SLOT && space == ACL_SPACE) begin
      build_entry_write($urandom_range(4) != 0, beats);
      return;
    end
    beats.delete();
    beats.push_back(make_header(op, family, len, $urandom_range(VRFS - 1), $urandom_range(16'hffff)
                    ));
    case (op)
      OP_INSERT, OP_MODIFY, OP_DELETE: begin
        beats.push_back(random64());
        if (family) beats.push_back(random64());
        if (op != OP_DELETE) beats.push_back(random64());
      end
      OP_READ_SLOT, OP_WRITE_SLOT: begin
        beats.push_back(random_location(space));
        if (op == OP_WRITE_SLOT) begin
          beats.push_back(random64());
          if (space == OVF_SPACE) begin
            beats.push_back(random64());
            beats.push_back(random64());
          end
        end
      end
      default: ;
    endcase
  endtask

  // Malformed packet of one kind
  task automatic build_bad(input int unsigned kind, output logic [63:0] beats[$]);
    int unsigned op;
    op = $urandom_range(1, 6);
    build_good(op, beats);
    case (kind)
      0: beats[0][63:60] = ($urandom_range(1) == 0) ? 4'd0 : 4'($urandom_range(11, 15));
      1: if (beats.size() > 1) void'(beats.pop_back());
 else beats[0][63:60] = 4'd0;
      2: repeat ($urandom_range(1, 3)) beats.push_back(random64());
      3: begin
        beats[0][55:48] = beats[0][59] ? 8'(V6_BITS + 1) : 8'(V4_BITS + 1);
        if ($urandom_range(1) == 0)
          beats[0][55:48] = 8'($urandom_range(beats[0][59] ? V6_BITS + 1 : V4_BITS + 1, 255));
      end
      4: beats[0][47:32] = 16'($urandom_range(VRFS, 16'hffff));
      5: begin
        // Route spaces only; the ACL overflow space has its own cases
        do
        build_good(($urandom_range(1) == 0) ? OP_READ_SLOT : OP_WRITE_SLOT, beats);
        while (location_space(
            beats[1]
        ) == ACL_SPACE);
        case ($urandom_range(
            3
        ))
          0: begin
            beats[1][63] = 1'b0;
            beats[1][55:48] = 8'($urandom_range(NUM_BANKS, 255));
          end
          1: begin
            beats[1][63] = 1'b0;
            beats[1][47:16] = ($urandom_range(1) == 0) ? SETS : $urandom();
          end
          2: begin
            beats[1][63]  = 1'b0;
            beats[1][7:0] = 8'($urandom_range(WAYS, 255));
          end
          default: begin
            beats[1][63:62] = 2'b10;
            beats[1][47:16] = ($urandom_range(1) == 0) ? OVF_DEPTH :
                $urandom_range(OVF_DEPTH, 32'hffff_ffff);
          end
        endcase
        // Keep the beat count right for the space we chose
        if (beats[0][63:60] == OP_WRITE_SLOT) begin
          while (beats.size() > (beats[1][63] ? 5 : 3)) void'(beats.pop_back());
          while (beats.size() < (beats[1][63] ? 5 : 3)) beats.push_back(random64());
        end
      end
      default: begin
        // Header alone with tlast for an opcode that needs more beats
        build_good($urandom_range(1, 5), beats);
        while (beats.size() > 1) void'(beats.pop_back());
      end
    endcase
  endtask

  // Malformed ACL packet of one kind
  task automatic build_bad_acl(input int unsigned kind, output logic [63:0] beats[$]);
    int unsigned op;
    int unsigned addr_beats;
    op = $urandom_range(OP_ACL_INS, OP_ACL_MOD);
    build_acl(op, beats);
    addr_beats = beats[0][59] ? 2 : 1;
    case (kind)
      0: void'(beats.pop_back());
      1: repeat ($urandom_range(1, 3)) beats.push_back(random64());
      2: begin
        build_acl($urandom_range(OP_ACL_INS, OP_ACL_FLUSH), beats);
        beats[0][47:32] = ($urandom_range(1) == 0) ? 16'(TABLES) :
            16'($urandom_range(TABLES, 16'hffff));
      end
      3, 4, 5, 6, 7, 8, 9:
      beats[1+2*addr_beats] = break_rule(beats[1+2*addr_beats], beats[0][59], kind - 3);
      10: begin
        build_good(OP_READ_SLOT, beats);
        if ($urandom_range(1) == 0) build_entry_write($urandom_range(1), beats);
        beats[1][63:62] = 2'b11;
        beats[1][47:16] = ($urandom_range(1) == 0) ? ACL_OVF_DEPTH :
            $urandom_range(ACL_OVF_DEPTH, 32'hffff_ffff);
      end
      11: begin
        build_entry_write($urandom_range(1), beats);
        beats[2][47:32] = ($urandom_range(1) == 0) ? 16'(TABLES) :
            16'($urandom_range(TABLES, 16'hffff));
      end
      12: begin
        build_entry_write(1'b1, beats);
        beats[7] = break_rule(beats[7], beats[2][62], $urandom_range(RULE_FAULTS - 1));
      end
      13: begin
        build_acl(OP_ACL_FLUSH, beats);
        repeat ($urandom_range(1, 3)) beats.push_back(random64());
      end
      default: begin
        while (beats.size() > 1) void'(beats.pop_back());
      end
    endcase
  endtask

  // Command driver
  always @(posedge clk) begin
    if (!rst_n) begin
      s_cmd_tvalid <= 1'b0;
      s_cmd_tlast  <= 1'b0;
      s_cmd_tdata  <= '0;
    end else if (!s_cmd_tvalid || s_cmd_tready) begin
      if (tx_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
        {s_cmd_tlast, s_cmd_tdata} <= tx_queue.pop_front();
        s_cmd_tvalid <= 1'b1;
      end else begin
        s_cmd_tvalid <= 1'b0;
      end
    end
  end

  // Engine models
  int ins_countdown = -1;
  int del_countdown = -1;

  task automatic check_start(input bit insert);
    start_t expected;
    bit acl_rule;
    bit entry_write;
    engine_runs++;
    if (cmd_op == OP_ACL_FLUSH) fail("FLUSH_ACL started an engine");
    if (start_queue.size() == 0) begin
      fail("engine started with no command expected");
      return;
    end
    expected = start_queue.pop_front();
    if (insert != (expected.op == OP_INSERT || expected.op == OP_ACL_INS))
      fail($sformatf("opcode %0d went to the wrong engine", expected.op));
    if (cmd_op != expected.op) fail($sformatf("cmd_op %0d expected %0d", cmd_op, expected.op));
    starts_seen[expected.op]++;
    if (expected.space == ACL_SPACE) acl_space_starts[expected.op]++;
    acl_rule = expected.op inside {OP_ACL_INS, OP_ACL_DEL, OP_ACL_MOD};
    entry_write = expected.op == OP_WRITE_SLOT && expected.space == ACL_SPACE;

    if (expected.op <= OP_FLUSH_VRF && !entry_write) begin
      if (cmd_family != expected.family) fail("cmd_family differs");
      if (cmd_vrf != expected.vrf) fail("cmd_vrf differs");
      if (cmd_len != expected.len) fail("cmd_len differs");
    end
    if (expected.op inside {OP_INSERT, OP_DELETE, OP_MODIFY} ||
        (expected.op == OP_WRITE_SLOT && expected.space == OVF_SPACE))
      if (cmd_addr != expected.addr)
        fail($sformatf("cmd_addr %h expected %h (len %0d)", cmd_addr, expected.addr, expected.len));
    if (expected.op inside {OP_INSERT, OP_MODIFY} && cmd_nh != expected.nh) fail("cmd_nh differs");
    if (expected.op inside {OP_READ_SLOT, OP_WRITE_SLOT}) begin
      if (cmd_loc_space != expected.space)
        fail($sformatf("cmd_loc_space %b expected %b", cmd_loc_space, expected.space));
      if (cmd_loc_index != expected.index) fail("cmd_loc_index differs");
      if (expected.space == BANK_SPACE &&
          (cmd_loc_bank != expected.bank || cmd_loc_way != expected.way))
        fail("cmd_loc_bank or cmd_loc_way differs");
    end
    if (expected.op == OP_WRITE_SLOT && !entry_write && cmd_wdata != expected.wdata)
      fail("cmd_wdata differs");

    // Rules, normalized
    if (entry_write) begin
      if (cmd_evalid != expected.evalid) fail("cmd_evalid differs");
      if (!expected.evalid) empty_entry_writes++;
    end
    if (acl_rule || (entry_write && expected.evalid)) begin
      if (cmd_family != expected.family) fail("cmd_family differs for a rule");
      if (cmd_len != expected.len)
        fail($sformatf("cmd_len %0d expected %0d for a rule", cmd_len, expected.len));
      if (cmd_addr != expected.addr)
        fail($sformatf(
             "rule destination %h expected %h (len %0d)", cmd_addr, expected.addr, expected.len));
      if (cmd_acl_key != expected.key)
        fail($sformatf("cmd_acl_key %h expected %h", cmd_acl_key, expected.key));
      if (expected.op != OP_ACL_DEL) begin
        if (cmd_prio != expected.prio) fail("cmd_prio differs");
        if (cmd_nh != expected.nh) fail("cmd_nh differs for a rule");
      end
    end
  endtask

  function automatic answer_t random_answer(input logic [3:0] status);
    answer_t answer;
    answer.status = status;
    answer.data = random64();
    answer.check = 8'($urandom());
    answer.err = 2'($urandom_range(2));
    answer.prefix = ADDR_BITS'({random64(), random64()});
    for (int bit_index = 0; bit_index < $bits(aoe_t); bit_index++)
    answer.aoe[bit_index] = 1'($urandom());
    if ($urandom_range(7) != 0) answer.aoe.valid = 1'b1;
    return answer;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ins_start_ready <= 1'b0;
      del_start_ready <= 1'b0;
      ins_done_valid  <= 1'b0;
      del_done_valid  <= 1'b0;
      ins_countdown = -1;
      del_countdown = -1;
    end else begin
      ins_done_valid <= 1'b0;
      del_done_valid <= 1'b0;

      if (ins_start_valid && ins_start_ready) begin
        check_start(1'b1);
        ins_countdown = $urandom_range(1, engine_max_latency);
      end
      if (del_start_valid && del_start_ready) begin
        check_start(1'b0);
        del_countdown = $urandom_range(1, engine_max_latency);
      end

      if (ins_countdown > 0 && !hold_engine) ins_countdown--;
      if (ins_countdown == 0) begin
        answer_t answer;
        answer = random_answer(4'($urandom_range(ST_FULL)));
        answer_queue.push_back(answer);
        ins_done_valid  <= 1'b1;
        ins_done_status <= answer.status;
        ins_countdown = -1;
      end

      if (del_countdown > 0 && !hold_engine) del_countdown--;
      if (del_countdown == 0) begin
        answer_t answer;
        answer = random_answer(($urandom_range(3) == 0) ? ST_NOT_FOUND : ST_OK);
        answer_queue.push_back(answer);
        del_done_valid <= 1'b1;
        del_done_status <= answer.status;
        del_rd_data <= answer.data;
        del_rd_check <= answer.check;
        del_rd_err <= answer.err;
        del_rd_prefix <= answer.prefix;
        del_rd_aoe <= answer.aoe;
        del_countdown = -1;
      end

      ins_start_ready <= ins_countdown < 0 && $urandom_range(3) != 0;
      del_start_ready <= del_countdown < 0 && $urandom_range(3) != 0;
    end
  end

  // Completion monitor
  logic [63:0] cpl_beats[$];

  function automatic logic [127:0] left_wide(input logic [ADDR_BITS-1:0] addr);
    logic [127:0] wide;
    wide = '0;
    for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++)
    wide[127-bit_index] = addr[ADDR_BITS-1-bit_index];
    return wide;
  endfunction

  task automatic check_completion();
    expect_t expected;
    answer_t answer;
    logic [63:0] want[$];
    logic [63:0] header;
    logic [63:0] beat;
    logic [127:0] prefix_wide;
    logic [3:0] status;
    int unsigned compared;
    if (expect_queue.size() == 0) begin
      fail("completion with nothing expected");
      return;
    end
    expected = expect_queue.pop_front();
    status = expected.status;
    header = '0;
    header[63:60] = expected.op;
    header[15:0] = expected.tag;
    if (expected.from_engine) begin
      if (answer_queue.size() == 0) begin
        fail("completion before the engine answered");
        return;
      end
      answer = answer_queue.pop_front();
      status = answer.status;
    end
    header[59:56] = status;
    want.push_back(header);
    compared = 1;
    if (expected.from_engine && expected.op == OP_READ_SLOT && status == ST_OK) begin
      case (expected.space)
        BANK_SPACE: begin
          want[0][41:40] = answer.err;
          want[0][39:32] = answer.check;
          want.push_back(answer.data);
          compared = 2;
        end
        OVF_SPACE: begin
          want.push_back(answer.data);
          prefix_wide = left_wide(answer.prefix);
          want.push_back(prefix_wide[127:64]);
          want.push_back(prefix_wide[63:0]);
          compared = 4;
        end
        default: begin
          // Beats A to G; after A an empty entry reads back undefined
          beat = '0;
          beat[63] = answer.aoe.valid;
          beat[62] = answer.aoe.family;
          beat[47:32] = 16'(answer.aoe.key.table_id);
          want.push_back(beat);
          prefix_wide = left_wide(answer.aoe.addr);
          want.push_back(prefix_wide[127:64]);
          want.push_back(prefix_wide[63:0]);
          prefix_wide = left_wide(answer.aoe.key.src);
          want.push_back(prefix_wide[127:64]);
          want.push_back(prefix_wide[63:0]);
          beat = '0;
          beat[63:56] = answer.aoe.len;
          beat[55:48] = answer.aoe.key.src_len;
          beat[47:40] = answer.aoe.key.proto;
          beat[37:36] = answer.aoe.key.proto_kind;
          beat[35:34] = answer.aoe.key.dport_kind;
          beat[33:32] = answer.aoe.key.sport_kind;
          beat[31:16] = answer.aoe.key.dport;
          beat[15:0] = answer.aoe.key.sport;
          want.push_back(beat);
          beat = '0;
          beat[63:48] = answer.aoe.prio;
          beat[NH_BITS-1:0] = answer.aoe.result;
          want.push_back(beat);
          compared = answer.aoe.valid ? 8 : 2;
          acl_reads_returned++;
        end
      endcase
    end
    if (expected.op == OP_ACL_FLUSH && status == ST_BAD_COMMAND) flush_acl_refused++;
    if (want.size() != cpl_beats.size()) begin
      fail($sformatf(
           "completion of tag %h has %0d beats, expected %0d",
           expected.tag,
           cpl_beats.size(),
           want.size()
           ));
    end else begin
      for (int index = 0; index < compared; index++)
      if (want[index] != cpl_beats[index])
        fail($sformatf(
             "completion of tag %h beat %0d is %h, expected %h",
             expected.tag,
             index,
             cpl_beats[index],
             want[index]
             ));
    end
    status_seen[status]++;
    completed++;
  endtask

  int unsigned stall_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_cpl_tready <= 1'b0;
      cpl_beats.delete();
      stall_left = 0;
    end else begin
      if (m_cpl_tvalid && m_cpl_tready) begin
        cpl_beats.push_back(m_cpl_tdata);
        if (m_cpl_tlast) begin
          check_completion();
          cpl_beats.delete();
        end
      end
      if (stall_left > 0) begin
        stall_left--;
        m_cpl_tready <= 1'b0;
      end else if ($urandom_range(99) < stall_percent) begin
        // Now and then a long stall
        stall_left = ($urandom_range(19) == 0) ? $urandom_range(50, 300) : $urandom_range(4);
        m_cpl_tready <= 1'b0;
      end else begin
        m_cpl_tready <= 1'b1;
      end
      if (cpl_count_valid) status_counted[cpl_count_status]++;
      // A header taken while an earlier completion still waits
      if (s_cmd_tvalid && s_cmd_tready && m_cpl_tvalid && !m_cpl_tready) overlap_seen++;
      if (ins_done_valid && del_done_valid) fail("both engines done at once");
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_drained();
    int unsigned guard = 0;
    while (tx_queue.size() != 0 || expect_queue.size() != 0 || cmd_busy) begin
      @(posedge clk);
      guard++;
      if (guard > 200_000) begin
        fail($sformatf(
             "stuck with %0d beats to send, %0d completions owed",
             tx_queue.size(),
             expect_queue.size()
             ));
        return;
      end
    end
    @(posedge clk);
    if (cmd_busy) fail("cmd_busy high with nothing outstanding");
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tx_queue.delete();
    start_queue.delete();
    answer_queue.delete();
    expect_queue.delete();
    repeat (4) begin
      @(posedge clk);
      if (s_cmd_tready || m_cpl_tvalid) fail("ready or valid during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The bench's own builders must agree with its parser
  task automatic send_good(input int unsigned op);
    logic [63:0] beats[$];
    start_t start;
    build_good(op, beats);
    if (parse(beats, start)) fail($sformatf("testbench built a bad packet for opcode %0d", op));
    send(beats);
  endtask

  task automatic send_bad(input int unsigned kind);
    logic [63:0] beats[$];
    start_t start;
    build_bad(kind, beats);
    if (!parse(beats, start)) fail($sformatf("testbench built a good packet for fault %0d", kind));
    send(beats);
  endtask

  task automatic send_bad_acl(input int unsigned kind);
    logic [63:0] beats[$];
    start_t start;
    build_bad_acl(kind, beats);
    if (!parse(beats, start))
      fail($sformatf("testbench built a good packet for ACL fault %0d", kind));
    acl_bad_sent[kind]++;
    send(beats);
  endtask

  task automatic send_any();
    case ($urandom_range(
        9
    ))
      0: send_bad($urandom_range(6));
      1: send_bad_acl($urandom_range(ACL_BAD_KINDS - 1));
      default: send_good($urandom_range(OP_INSERT, OP_ACL_FLUSH));
    endcase
  endtask

  // Worked rules with their expected fields written out by hand
  task automatic send_directed(input logic [63:0] beats[$], input start_t start);
    start_t parsed;
    if (parse(beats, parsed)) fail("directed rule parsed as malformed");
    if (parsed.key != start.key || parsed.addr != start.addr || parsed.len != start.len)
      fail("testbench parser disagrees with a directed rule");
    send_expecting(beats, 1'b0, start);
  endtask

  function automatic start_t directed_start(input int unsigned op, input bit family,
                                            input int unsigned len);
    start_t start;
    start = '{default: '0};
    start.op = op[3:0];
    start.family = family;
    start.len = len[7:0];
    start.space = BANK_SPACE;
    return start;
  endfunction

  task automatic send_worked_rules();
`ifndef WTN_REDUCED
    logic [63:0] beats[$];
    start_t start;

    // ACL_INSERT table 3, 198.51.100.77/24 from any, tcp dport 22, prio 100 result 7.
    // The ignored address bits, source bits, rule bits 39:38 and sport of kind
    // any all carry junk.
    beats = '{
        64'h70AA_0003_0000_1234,
        64'hC633_644D_DEAD_BEEF,
        64'h0102_0304_0506_0708,
        64'h1800_06D4_0016_BEEF,
        64'h0064_ABCD_E000_0007
    };
    start = directed_start(OP_ACL_INS, 1'b0, 24);
    start.addr = {32'hC633_6400, 96'd0};
    start.key.table_id = 8'd3;
    start.key.proto = 8'd6;
    start.key.proto_kind = SPEC_EXACT;
    start.key.dport_kind = SPEC_EXACT;
    start.key.dport = 16'd22;
    start.prio = 16'd100;
    start.nh = 20'd7;
    send_directed(beats, start);

    // ACL_DELETE table 255, 2001:db8::1/128 from ::/0, protocol any (junk
    // value), dport range checker 15, sport exact 443
    beats = '{
        64'h8800_00FF_0000_0042,
        64'h2001_0DB8_0000_0000,
        64'h0000_0000_0000_0001,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h8000_1109_000F_01BB
    };
    start = directed_start(OP_ACL_DEL, 1'b1, 128);
    start.addr = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
    start.key.table_id = 8'hFF;
    start.key.dport_kind = SPEC_RANGE;
    start.key.sport_kind = SPEC_EXACT;
    start.key.dport = 16'd15;
    start.key.sport = 16'd443;
    send_directed(beats, start);

    // ACL_MODIFY table 0, ::/0 from an all-ones source cut to /20, ports any
    // with junk values, udp
    beats = '{
        64'h9800_0000_0000_0043,
        64'h1234_5678_9ABC_DEF0,
        64'h1234_5678_9ABC_DEF0,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h0014_1110_5555_AAAA,
        64'hFFFF_0000_000F_FFFF
    };
    start = directed_start(OP_ACL_MOD, 1'b1, 0);
    start.key.src = 128'hFFFF_F000_0000_0000_0000_0000_0000_0000;
    start.key.src_len = 8'd20;
    start.key.proto = 8'h11;
    start.key.proto_kind = SPEC_EXACT;
    start.prio = 16'hFFFF;
    start.nh = 20'hFFFFF;
    send_directed(beats, start);

    // ACL overflow WRITE_SLOT of entry 31: IPv4 10.0.0.0/8 to any in
    // table 1, destination port range 2, prio 5, result 0x12345
    beats = '{
        64'h5000_0000_0000_0077,
        64'hC000_0000_001F_0000,
        64'h8000_0001_0000_0000,
        64'h0AFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h0800_0008_0002_1234,
        64'h0005_0000_0001_2345
    };
    start = directed_start(OP_WRITE_SLOT, 1'b0, 8);
    start.space = ACL_SPACE;
    start.index = 31;
    start.evalid = 1'b1;
    start.addr = {8'h0A, 120'd0};
    start.key.table_id = 8'd1;
    start.key.dport_kind = SPEC_RANGE;
    start.key.dport = 16'd2;
    start.prio = 16'd5;
    start.nh = 20'h12345;
    send_directed(beats, start);
`endif
  endtask

  initial begin
    logic [63:0] beats[$];
    int unsigned handshakes;

    if ($bits(acl_key_t) != ACL_KEY_BITS) fail("testbench ACL key width differs");
    if ($bits(aoe_t) != AOR_BITS) fail("testbench ACL overflow entry width differs");

    // Reset with the init sweep still running, and a command in the first cycle after
    @(negedge clk);
    do_reset();
    @(negedge clk);
    enabled = 1'b1;
    send_good(OP_INSERT);
    handshakes = 0;
    repeat (40) begin
      @(posedge clk);
      if (s_cmd_tvalid && s_cmd_tready) handshakes++;
    end
    if (handshakes != 0) fail("command taken before init_done");
    @(negedge clk);
    init_done = 1'b1;
    wait_drained();

    // Every opcode, well formed
    for (int op = OP_INSERT; op <= OP_ACL_FLUSH; op++) repeat (20) send_good(op);
    wait_drained();

    // ACL rules worked by hand
    send_worked_rules();
    wait_drained();

    // ACL overflow slots, with empty entries among them
    repeat (40) send_good(OP_READ_SLOT);
    repeat (20) begin
      build_entry_write($urandom_range(1), beats);
      send(beats);
      beats.delete();
      build_good(OP_READ_SLOT, beats);
      beats[1] = random_location(ACL_SPACE);
      send(beats);
    end
    wait_drained();

    // Malformed packets of every kind
    for (int kind = 0; kind <= 6; kind++) repeat (30) send_bad(kind);
    for (int kind = 0; kind < ACL_BAD_KINDS; kind++) repeat (30) send_bad_acl(kind);
    wait_drained();

    // DISABLED for well-formed commands, BAD_COMMAND still wins
    @(negedge clk);
    enabled = 1'b0;
    for (int op = OP_INSERT; op <= OP_ACL_FLUSH; op++) repeat (5) send_good(op);
    for (int kind = 0; kind <= 6; kind++) repeat (5) send_bad(kind);
    for (int kind = 0; kind < ACL_BAD_KINDS; kind++) repeat (3) send_bad_acl(kind);
    wait_drained();
    @(negedge clk);
    enabled = 1'b1;

    // No header is taken while the clearing sweep runs
    @(negedge clk);
    sweeping = 1'b1;
    send_good(OP_DELETE);
    handshakes = 0;
    repeat (30) begin
      @(posedge clk);
      if (s_cmd_tvalid && s_cmd_tready) handshakes++;
    end
    if (handshakes != 0) fail("command taken while sweeping");
    @(negedge clk);
    sweeping = 1'b0;
    wait_drained();

    // Random mix under heavy completion backpressure
    stall_percent = 60;
    gap_percent   = 10;
    for (int count = 0; count < RANDOM_COMMANDS; count++) begin
      send_any();
      if (tx_queue.size() > 40) @(posedge clk iff tx_queue.size() < 10);
    end
    wait_drained();

    // Back to back with m_cpl always ready and fast engines
    stall_percent = 0;
    gap_percent = 0;
    engine_max_latency = 2;
    for (int count = 0; count < 300; count++) send_good($urandom_range(OP_INSERT, OP_ACL_FLUSH));
    wait_drained();
    engine_max_latency = 20;
    stall_percent = 30;
    gap_percent = 20;

    // Reset while a command runs in an engine
    hold_engine = 1'b1;
    for (int count = 0; count < 4; count++) send_good(OP_INSERT);
    @(posedge clk iff (ins_start_valid && ins_start_ready));
    repeat (3) @(posedge clk);
    @(negedge clk);
    do_reset();
    hold_engine = 1'b0;
    @(negedge clk);
    init_done = 1'b0;
    send_good(OP_MODIFY);
    repeat (20) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;
    for (int count = 0; count < 50; count++) send_good($urandom_range(OP_INSERT, OP_FLUSH_VRF));
    wait_drained();

    // Reset in the middle of an ACL packet, then an ACL command at once
    for (int count = 0; count < 3; count++) send_good(OP_ACL_INS);
    @(posedge clk iff (s_cmd_tvalid && s_cmd_tready && s_cmd_tdata[63:60] == OP_ACL_INS));
    @(posedge clk iff (s_cmd_tvalid && s_cmd_tready));
    @(negedge clk);
    do_reset();
    send_good(OP_ACL_MOD);
    for (int count = 0; count < 50; count++) send_any();
    wait_drained();

    // Summary
    for (int status = 0; status < NUM_STATUS; status++) begin
      $display("status %0d: %0d completions, %0d counted", status, status_seen[status],
               status_counted[status]);
      if (status_seen[status] != status_counted[status]) fail("completion count strobes differ");
    end
    $display("%0d packets sent, %0d completed, %0d engine runs", sent, completed, engine_runs);
    $display("%0d command beats taken while a completion waited", overlap_seen);
    for (int op = OP_INSERT; op <= OP_ACL_FLUSH; op++)
    $display(
        "opcode %0d: %0d engine starts, %0d in the ACL overflow space",
        op,
        starts_seen[op],
        acl_space_starts[op]
    );
    $display("%0d ACL overflow reads returned, %0d empty entry writes, %0d FLUSH_ACL refused",
             acl_reads_returned, empty_entry_writes, flush_acl_refused);
    if (status_seen[ST_BAD_COMMAND] == 0 || status_seen[ST_DISABLED] == 0 ||
        status_seen[ST_OK] == 0 || status_seen[ST_NOT_FOUND] == 0)
      fail("some status never seen");
    if (overlap_seen == 0) fail("never took a header while a completion waited");
    for (int op = OP_INSERT; op <= OP_ACL_MOD; op++)
    if (op != OP_FLUSH_VRF && starts_seen[op] == 0) fail($sformatf("opcode %0d never started", op));
    if (starts_seen[OP_ACL_FLUSH] != 0) fail("FLUSH_ACL reached an engine");
    if (acl_space_starts[OP_READ_SLOT] == 0 || acl_space_starts[OP_WRITE_SLOT] == 0)
      fail("no ACL overflow slot access reached wtn_del");
    if (acl_reads_returned == 0 || empty_entry_writes == 0 || flush_acl_refused == 0)
      fail("an ACL overflow case was never seen");
    for (int kind = 0; kind < ACL_BAD_KINDS; kind++)
    if (acl_bad_sent[kind] == 0) fail($sformatf("ACL fault %0d never sent", kind));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

bind wtn_cmd wtn_cmd_chk #(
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
    .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
) u_cmd_chk (.*);
