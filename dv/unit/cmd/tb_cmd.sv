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
  logic cmd_loc_space;
  logic [BANK_BITS-1:0] cmd_loc_bank;
  logic [LOC_INDEX_BITS-1:0] cmd_loc_index;
  logic [WAY_BITS-1:0] cmd_loc_way;
  logic [63:0] cmd_wdata;
  logic ins_done_valid;
  logic [3:0] ins_done_status;
  logic del_done_valid;
  logic [3:0] del_done_status;
  logic [63:0] del_rd_data;
  logic [7:0] del_rd_check;
  logic [1:0] del_rd_err;
  logic [ADDR_BITS-1:0] del_rd_prefix;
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
      .ins_done_valid(ins_done_valid),
      .ins_done_status(ins_done_status),
      .del_done_valid(del_done_valid),
      .del_done_status(del_done_status),
      .del_rd_data(del_rd_data),
      .del_rd_check(del_rd_check),
      .del_rd_err(del_rd_err),
      .del_rd_prefix(del_rd_prefix),
      .cmd_busy(cmd_busy),
      .cpl_count_valid(cpl_count_valid),
      .cpl_count_status(cpl_count_status)
  );

  // Expected engine start, from the testbench parser
  typedef struct {
    logic [3:0] op;
    logic family;
    logic [VRF_BITS-1:0] vrf;
    logic [7:0] len;
    logic [ADDR_BITS-1:0] addr;
    logic [NH_BITS-1:0] nh;
    logic space;
    int unsigned bank;
    int unsigned index;
    int unsigned way;
    logic [63:0] wdata;
  } start_t;

  // What the engine model answered
  typedef struct {
    logic [3:0] status;
    logic [63:0] data;
    logic [7:0] check;
    logic [1:0] err;
    logic [ADDR_BITS-1:0] prefix;
  } answer_t;

  // Expected completion: either a status we know now or the engine's answer
  typedef struct {
    logic [3:0] op;
    logic [15:0] tag;
    bit from_engine;
    logic [3:0] status;
    logic space;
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

  function automatic bit parse(input logic [63:0] beats[$], output start_t start);
    logic [63:0] header;
    int unsigned need;
    bit bad;
    int unsigned op;
    int unsigned addr_beats;
    header = beats[0];
    op = header[63:60];
    start.op = header[63:60];
    start.family = header[59];
    start.len = header[55:48];
    start.vrf = header[32+:VRF_BITS];
    start.addr = '0;
    start.nh = '0;
    start.space = 1'b0;
    start.bank = 0;
    start.index = 0;
    start.way = 0;
    start.wdata = '0;
    addr_beats = header[59] ? 2 : 1;
    bad = 1'b0;
    if (op < 1 || op > 6) bad = 1'b1;
    if (header[59] ? (header[55:48] > V6_BITS) : (header[55:48] > V4_BITS)) bad = 1'b1;
    if (header[47:32] >= (1 << VRF_BITS)) bad = 1'b1;
    case (op)
      1, 3: need = 2 + addr_beats;
      2: need = 1 + addr_beats;
      4: need = 2;
      5: need = (beats.size() >= 2 && beats[1][63]) ? 5 : 3;
      6: need = 1;
      default: need = 1;
    endcase
    if (beats.size() != need) bad = 1'b1;
    if ((op == 4 || op == 5) && beats.size() >= 2) begin
      start.space = beats[1][63];
      start.bank  = beats[1][55:48];
      start.index = beats[1][47:16];
      start.way   = beats[1][7:0];
      if (start.space) begin
        if (start.index >= OVF_DEPTH) bad = 1'b1;
      end else begin
        if (start.bank >= NUM_BANKS || start.index >= (1 << SET_BITS) || start.way >= WAYS)
          bad = 1'b1;
      end
    end
    if (!bad) begin
      if (op >= 1 && op <= 3)
        start.addr = route_address(beats[1], header[59] ? beats[2] : 64'd0, start.len, 1'b1);
      if (op == 1 || op == 3) begin
        start.wdata = beats[1+addr_beats];
        start.nh = start.wdata[NH_BITS-1:0];
      end
      if (op == 5) begin
        start.wdata = beats[2];
        start.nh = start.wdata[NH_BITS-1:0];
        if (start.space) start.addr = route_address(beats[3], beats[4], 0, 1'b0);
      end
    end
    return bad;
  endfunction

  // Queue a packet and its expectations
  task automatic send(input logic [63:0] beats[$]);
    start_t start;
    expect_t expected;
    bit bad;
    bad = parse(beats, start);
    expected.op = beats[0][63:60];
    expected.tag = beats[0][15:0];
    expected.space = start.space;
    expected.from_engine = !bad && enabled;
    expected.status = bad ? ST_BAD_COMMAND : ST_DISABLED;
    if (expected.from_engine) start_queue.push_back(start);
    expect_queue.push_back(expected);
    for (int index = 0; index < beats.size(); index++)
      tx_queue.push_back({index == beats.size() - 1, beats[index]});
    sent++;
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

  function automatic logic [63:0] make_location(input bit space, input int unsigned bank,
                                                input int unsigned index, input int unsigned way);
    logic [63:0] location;
    location = random64();
    location[63] = space;
    location[55:48] = bank[7:0];
    location[47:16] = index;
    location[7:0] = way[7:0];
    return location;
  endfunction

  // A well-formed packet of the given opcode with random fields
  task automatic build_good(input int unsigned op, output logic [63:0] beats[$]);
    bit family;
    int unsigned len;
    bit space;
    family = $urandom_range(1);
    len = $urandom_range(family ? V6_BITS : V4_BITS);
    if ($urandom_range(9) == 0) len = family ? V6_BITS : V4_BITS;
    space = $urandom_range(1);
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
        if (space)
          beats.push_back(
              make_location(
              1'b1, $urandom_range(255), $urandom_range(OVF_DEPTH - 1), $urandom_range(255)));
        else
          beats.push_back(make_location(
                          1'b0,
                          $urandom_range(
                              NUM_BANKS - 1
                          ),
                          $urandom_range(
                              SETS - 1
                          ),
                          $urandom_range(
                              WAYS - 1)
                          ));
        if (op == OP_WRITE_SLOT) begin
          beats.push_back(random64());
          if (space) begin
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
      0: beats[0][63:60] = ($urandom_range(1) == 0) ? 4'd0 : 4'($urandom_range(7, 15));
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
        build_good(($urandom_range(1) == 0) ? OP_READ_SLOT : OP_WRITE_SLOT, beats);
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
            beats[1][63] = 1'b1;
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
    engine_runs++;
    if (start_queue.size() == 0) begin
      fail("engine started with no command expected");
      return;
    end
    expected = start_queue.pop_front();
    if (insert != (expected.op == OP_INSERT)) fail("command went to the wrong engine");
    if (cmd_op != expected.op) fail($sformatf("cmd_op %0d expected %0d", cmd_op, expected.op));
    if (cmd_family != expected.family) fail("cmd_family differs");
    if (cmd_vrf != expected.vrf) fail("cmd_vrf differs");
    if (cmd_len != expected.len) fail("cmd_len differs");
    if (expected.op inside {OP_INSERT, OP_DELETE, OP_MODIFY} || (expected.op == OP_WRITE_SLOT && expected.space))
      if (cmd_addr != expected.addr)
        fail($sformatf("cmd_addr %h expected %h (len %0d)", cmd_addr, expected.addr, expected.len));
    if (expected.op inside {OP_INSERT, OP_MODIFY} && cmd_nh != expected.nh) fail("cmd_nh differs");
    if (expected.op inside {OP_READ_SLOT, OP_WRITE_SLOT}) begin
      if (cmd_loc_space != expected.space) fail("cmd_loc_space differs");
      if (cmd_loc_index != expected.index) fail("cmd_loc_index differs");
      if (!expected.space && (cmd_loc_bank != expected.bank || cmd_loc_way != expected.way))
        fail("cmd_loc_bank or cmd_loc_way differs");
    end
    if (expected.op == OP_WRITE_SLOT && cmd_wdata != expected.wdata) fail("cmd_wdata differs");
  endtask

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
        answer.status = 4'($urandom_range(ST_FULL));
        answer.data = random64();
        answer.check = 8'($urandom());
        answer.err = 2'($urandom_range(2));
        answer.prefix = ADDR_BITS'({random64(), random64()});
        answer_queue.push_back(answer);
        ins_done_valid  <= 1'b1;
        ins_done_status <= answer.status;
        ins_countdown = -1;
      end

      if (del_countdown > 0 && !hold_engine) del_countdown--;
      if (del_countdown == 0) begin
        answer_t answer;
        answer.status = ($urandom_range(3) == 0) ? ST_NOT_FOUND : ST_OK;
        answer.data = random64();
        answer.check = 8'($urandom());
        answer.err = 2'($urandom_range(2));
        answer.prefix = ADDR_BITS'({random64(), random64()});
        answer_queue.push_back(answer);
        del_done_valid <= 1'b1;
        del_done_status <= answer.status;
        del_rd_data <= answer.data;
        del_rd_check <= answer.check;
        del_rd_err <= answer.err;
        del_rd_prefix <= answer.prefix;
        del_countdown = -1;
      end

      ins_start_ready <= ins_countdown < 0 && $urandom_range(3) != 0;
      del_start_ready <= del_countdown < 0 && $urandom_range(3) != 0;
    end
  end

  // Completion monitor
  logic [63:0] cpl_beats[$];

  task automatic check_completion();
    expect_t expected;
    answer_t answer;
    logic [63:0] want[$];
    logic [63:0] header;
    logic [127:0] prefix_wide;
    logic [3:0] status;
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
    if (expected.from_engine && expected.op == OP_READ_SLOT && status == ST_OK) begin
      if (!expected.space) begin
        want[0][41:40] = answer.err;
        want[0][39:32] = answer.check;
      end
      want.push_back(answer.data);
      if (expected.space) begin
        prefix_wide = '0;
        for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++)
        prefix_wide[127-bit_index] = answer.prefix[ADDR_BITS-1-bit_index];
        want.push_back(prefix_wide[127:64]);
        want.push_back(prefix_wide[63:0]);
      end
    end
    if (want.size() != cpl_beats.size()) begin
      fail($sformatf(
           "completion of tag %h has %0d beats, expected %0d",
           expected.tag,
           cpl_beats.size(),
           want.size()
           ));
    end else begin
      for (int index = 0; index < want.size(); index++)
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

  task automatic send_good(input int unsigned op);
    logic [63:0] beats[$];
    build_good(op, beats);
    send(beats);
  endtask

  task automatic send_bad(input int unsigned kind);
    logic [63:0] beats[$];
    build_bad(kind, beats);
    send(beats);
  endtask

  initial begin
    logic [63:0] beats[$];
    int unsigned handshakes;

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
    for (int op = OP_INSERT; op <= OP_FLUSH_VRF; op++) repeat (20) send_good(op);
    wait_drained();

    // Malformed packets of every kind
    for (int kind = 0; kind <= 6; kind++) repeat (30) send_bad(kind);
    wait_drained();

    // DISABLED for well-formed commands, BAD_COMMAND still wins
    @(negedge clk);
    enabled = 1'b0;
    for (int op = OP_INSERT; op <= OP_FLUSH_VRF; op++) repeat (5) send_good(op);
    for (int kind = 0; kind <= 6; kind++) repeat (5) send_bad(kind);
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
      if ($urandom_range(4) == 0) send_bad($urandom_range(6));
      else send_good($urandom_range(OP_INSERT, OP_FLUSH_VRF));
      if (tx_queue.size() > 40) @(posedge clk iff tx_queue.size() < 10);
    end
    wait_drained();

    // Back to back with m_cpl always ready and fast engines
    stall_percent = 0;
    gap_percent = 0;
    engine_max_latency = 2;
    for (int count = 0; count < 300; count++) send_good($urandom_range(OP_INSERT, OP_FLUSH_VRF));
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

    // Summary
    for (int status = 0; status < NUM_STATUS; status++) begin
      $display("status %0d: %0d completions, %0d counted", status, status_seen[status],
               status_counted[status]);
      if (status_seen[status] != status_counted[status]) fail("completion count strobes differ");
    end
    $display("%0d packets sent, %0d completed, %0d engine runs", sent, completed, engine_runs);
    $display("%0d command beats taken while a completion waited", overlap_seen);
    if (status_seen[ST_BAD_COMMAND] == 0 || status_seen[ST_DISABLED] == 0 ||
        status_seen[ST_OK] == 0 || status_seen[ST_NOT_FOUND] == 0)
      fail("some status never seen");
    if (overlap_seen == 0) fail("never took a header while a completion waited");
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
