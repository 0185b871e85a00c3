// Witney-LPM top-level harness: drivers, monitors, scoreboard and backdoor

// Backdoor paths into the bank and default-table RAM models
`define WTN_BANK_MEM(b) dut.g_bank[b].u_bank.u_ram.mem
`define WTN_DEF_V4_MEM dut.u_arb.u_def_v4.mem
`define WTN_DEF_V6_MEM dut.u_arb.u_def_v6.mem

module wtn_tb_top #(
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
) ();
  import wtn_tb_pkg::wtn_model;
  import wtn_tb_pkg::cmd_t;
  import wtn_tb_pkg::cpl_t;
  import wtn_tb_pkg::expect_t;
  import wtn_tb_pkg::answer_t;
  import wtn_tb_pkg::key_t;
  import wtn_tb_pkg::addr_t;
  import wtn_tb_pkg::beat_t;
  import wtn_tb_pkg::make_key;
  import wtn_tb_pkg::key_len;
  import wtn_tb_pkg::key_vrf;
  import wtn_tb_pkg::key_family;
  import wtn_tb_pkg::key_addr;
  import wtn_tb_pkg::key_str;
  import wtn_tb_pkg::addr_str;
  import wtn_tb_pkg::addr_in;
  import wtn_tb_pkg::random_addr;
  import wtn_tb_pkg::prefix_mask;
  import wtn_tb_pkg::place_t;
  import wtn_acl_pkg::wtn_acl_model;
  import wtn_acl_pkg::acl_key_t;
  import wtn_acl_pkg::acl_rule_t;
  import wtn_acl_pkg::acl_search_t;
  import wtn_acl_pkg::acl_answer_t;
  import wtn_acl_pkg::acl_cmd_t;
  import wtn_acl_pkg::acl_packet;
  import wtn_acl_pkg::acl_answer_str;
  import wtn_acl_pkg::acl_key_str;
  import wtn_acl_pkg::POOL_SPORT;
  import wtn_acl_pkg::POOL_DPORT;
  import wtn_acl_pkg::ACL_ERROR_NEVER;
  import wtn_acl_pkg::ACL_ERROR_MUST;
  import wtn_acl_pkg::ACL_ERROR_EITHER;

`include "wtn_defs.vh"

  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_IDLE = 1;
  localparam int STATUS_CONFIG_ERROR = 2;
  localparam int STATUS_SWEEPING = 3;
  localparam int STATUS_ENABLED = 4;
  localparam int S3_DELAY = 3;

  // Clock, reset, cycle count

  logic clk = 0;
  logic rst_n = 0;
  int cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports

  logic                    s_search_valid = 0;
  logic                    s_search_ready;
  logic [    VRF_BITS-1:0] s_search_vrf = 0;
  logic                    s_search_family = 0;
  logic [     V6_BITS-1:0] s_search_addr = 0;
  logic [            15:0] s_search_tag = 0;
  logic [     V6_BITS-1:0] s_search_src_addr = 0;
  logic [             7:0] s_search_proto = 0;
  logic [            15:0] s_search_sport = 0;
  logic [            15:0] s_search_dport = 0;
  logic                    s_search_l4_valid = 0;
  logic [ ACL_ID_BITS-1:0] s_search_acl_id = 0;
  logic                    m_result_valid;
  logic                    m_result_ready = 0;
  logic [            15:0] m_result_tag;
  logic                    m_result_hit;
  logic [             7:0] m_result_len;
  logic [     NH_BITS-1:0] m_result_nh;
  logic                    m_result_error;
  logic                    m_result_acl_hit;
  logic [     NH_BITS-1:0] m_result_acl_result;
  logic [            15:0] m_result_acl_priority;
  logic                    m_result_acl_error;
  logic                    s_cmd_tvalid = 0;
  logic                    s_cmd_tready;
  logic [            63:0] s_cmd_tdata = 0;
  logic                    s_cmd_tlast = 0;
  logic                    m_cpl_tvalid;
  logic                    m_cpl_tready = 0;
  logic [            63:0] m_cpl_tdata;
  logic                    m_cpl_tlast;
  logic                    s_axil_awvalid = 0;
  logic                    s_axil_awready;
  logic [            11:0] s_axil_awaddr = 0;
  logic [             2:0] s_axil_awprot = 0;
  logic                    s_axil_wvalid = 0;
  logic                    s_axil_wready;
  logic [            31:0] s_axil_wdata = 0;
  logic [             3:0] s_axil_wstrb = 0;
  logic                    s_axil_bvalid;
  logic                    s_axil_bready = 0;
  logic [             1:0] s_axil_bresp;
  logic                    s_axil_arvalid = 0;
  logic                    s_axil_arready;
  logic [            11:0] s_axil_araddr = 0;
  logic [             2:0] s_axil_arprot = 0;
  logic                    s_axil_rvalid;
  logic                    s_axil_rready = 0;
  logic [            31:0] s_axil_rdata;
  logic [             1:0] s_axil_rresp;
  logic                    irq;

  wtn_top #(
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
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_search_valid (s_search_valid),
      .s_search_ready (s_search_ready),
      .s_search_vrf   (s_search_vrf),
      .s_search_family(s_search_family),
      .s_search_addr  (s_search_addr),
      .s_search_tag   (s_search_tag),
      .s_search_src_addr(s_search_src_addr),
      .s_search_proto(s_search_proto),
      .s_search_sport(s_search_sport),
      .s_search_dport(s_search_dport),
      .s_search_l4_valid(s_search_l4_valid),
      .s_search_acl_id(s_search_acl_id),
      .m_result_valid (m_result_valid),
      .m_result_ready (m_result_ready),
      .m_result_tag   (m_result_tag),
      .m_result_hit   (m_result_hit),
      .m_result_len   (m_result_len),
      .m_result_nh    (m_result_nh),
      .m_result_error (m_result_error),
      .m_result_acl_hit(m_result_acl_hit),
      .m_result_acl_result(m_result_acl_result),
      .m_result_acl_priority(m_result_acl_priority),
      .m_result_acl_error(m_result_acl_error),
      .s_cmd_tvalid   (s_cmd_tvalid),
      .s_cmd_tready   (s_cmd_tready),
      .s_cmd_tdata    (s_cmd_tdata),
      .s_cmd_tlast    (s_cmd_tlast),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (m_cpl_tready),
      .m_cpl_tdata    (m_cpl_tdata),
      .m_cpl_tlast    (m_cpl_tlast),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq)
  );

  // Scoreboard state

  wtn_model model = new();
  wtn_acl_model acl = new();
  int failures = 0;
  int max_cycles = 2_000_000;

  // Longest wait for the oldest open command; a test whose commands have
  // longer stated bounds (a flush under load) raises it
  int command_limit = 400_000;

  int first_failure = -1;

  // +TRACE_CMDS prints every completion with the cycle of its command's first beat
  bit trace_cmds = $test$plusargs("TRACE_CMDS");

  // Keep running a little after the first error so that its dumps print
  function automatic void fail(string text);
    failures++;
    if (first_failure < 0) first_failure = cycle;
    if (failures <= 200) $display("[%0d] ERROR: %s", cycle, text);
  endfunction

  // +KEEP_GOING runs to the end, so that a measurement run still prints its figures
  bit keep_going = $test$plusargs("KEEP_GOING");

  always @(posedge clk) begin
    if (!keep_going && first_failure >= 0 && (cycle - first_failure > 2000 || failures >= 20)) begin
      $display("TEST FAILED: %0d errors, the first at cycle %0d", failures, first_failure);
      $fatal(1);
    end
  end

  function automatic void check_config();
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || SET_BITS != wtn_tb_pkg::SET_BITS ||
        WAYS != wtn_tb_pkg::WAYS || V4_BITS != wtn_tb_pkg::V4_BITS ||
        V6_BITS != wtn_tb_pkg::V6_BITS || VRF_BITS != wtn_tb_pkg::VRF_BITS ||
        NH_BITS != wtn_tb_pkg::NH_BITS || OVF_DEPTH != wtn_tb_pkg::OVF_DEPTH)
      $fatal(1, "harness parameters differ from the testbench package (build with WTN_REDUCED?)");
  endfunction

  initial check_config();

  // Traffic knobs, percentages

  int search_rate = 0;
  int search_hit_pct = 70;
  int search_v6_pct = 20;
  int search_vrf_max = 0;
  int result_ready_pct = 100;
  int cpl_ready_pct = 100;
  int cmd_gap_pct = 0;

  // ACL traffic: the share of searches aimed at a rule of acl_targets, the
  // share with l4_valid 0, and the table ids of the other searches
  bit acl_configured = 0;
  bit acl_traffic = 0;
  int acl_search_pct = 0;
  int acl_l4_off_pct = 5;
  int acl_tables = 1;
  acl_key_t acl_targets[$];

  // FLUSH_ACL is not built in this release and completes BAD_COMMAND
  bit acl_flush_built = 0;

  typedef struct {
    acl_search_t search;
    acl_answer_t answers[$];
    acl_answer_t new_answers[$];
    int write_id;
    int error_expect;
  } acl_expect_t;

  acl_expect_t acl_expected[$];

  // Range checker write in flight, and the first response cycle of each
  int checker_write_id = -1;
  int checker_writes = 0;
  int checker_pool;
  int checker_index;
  bit [31:0] checker_value;
  int checker_b[int];

  // Cycle in which a test saw an ACL fault repaired, for the flag rule
  int acl_fixed = -1;

  int acl_results_checked = 0;
  int acl_hits_seen = 0;
  int acl_errors_seen = 0;
  int acl_ties_seen = 0;
  int acl_window_searches = 0;
  int acl_status_count[NUM_STATUS];

  // Memory-error expectation: 0 no flag allowed, 1 flag allowed with exact
  // results, 2 flag allowed and a flagged result may have lost routes
  int ecc_mode = 0;
  key_t flag_blocks[$];
  int flag_fixed[$];

  // Stuck-at bits (see the backdoor)

  // A stuck bit keeps its value whatever is written: every falling edge puts
  // the stuck values back into the RAM model after the rising-edge write.
  // Rows are named as in the model, bank * SETS + set, and default entries
  // by model.default_row; a default entry is way 0 of its row. For each way
  // we keep the word last written, so that the bits now differing from it
  // give the error the engine sees: a write of the word as read (the raw
  // write-back of an uncorrectable slot) leaves it as it was.
  localparam int DEF_ROW = NUM_BANKS * SETS;

  bit [ROW_BITS-1:0] stuck_mask[int];
  bit [ROW_BITS-1:0] stuck_value[int];
  bit [ROW_BITS-1:0] stuck_written[int];
  bit [ROW_BITS-1:0] stuck_stored[int];
  bit [2*WAYS-1:0] stuck_err[int];
  int stuck_since[int];

  // Writes seen in each stuck row. A write of a way in error always
  // changes the word held, so none is missed there.
  int stuck_writes[int];

  // Error classes each way of a stuck row has shown: bit 2w for a
  // correctable word, bit 2w+1 for an uncorrectable one
  bit [2*WAYS-1:0] stuck_seen[int];
  int stuck_ids[NUM_BANKS+2][$];

  // Statistics
  int searches_accepted = 0;
  int unchecked_results = 0;
  int results_checked = 0;
  int hits_seen = 0;
  int errors_seen = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int latency_samples = 0;
  int completions = 0;
  int status_count[NUM_STATUS];
  bit measure_accept = 0;
  int accept_window_min = 16;
  int accept_windows = 0;
  int offered_run = 0;
  bit [15:0] accept_history = 0;
  int last_result_stall = -1000;

  // Cover counts
  int cover_result[2][3];
  int cover_inflight = 0;
  int cover_result_stalled = 0;
  int cover_cpl_stalled = 0;
  int last_cpl_stall = -1000;

  // Search driver

  typedef wtn_tb_pkg::tb_search_t search_t;

  search_t search_queue[$];
  bit search_taken = 0;
  int search_tag = 0;

  function automatic search_t next_search();
    search_t search;
    if (search_queue.size() > 0) return search_queue.pop_front();
    if (acl_traffic && acl_targets.size() > 0 && $urandom_range(99) < acl_search_pct) begin
      search = aimed_search(acl_targets[$urandom_range(acl_targets.size()-1)]);
      search.vrf = $urandom_range(search_vrf_max);
      return search;
    end
    if (model.route_list.size() > 0 && $urandom_range(99) < search_hit_pct) begin
      key_t key;
      key = model.random_route();
      search.family = key_family(key);
      search.vrf = key_vrf(key);
      search.addr = addr_in(key_addr(key), key_len(key), search.family);
    end else begin
      search.family = $urandom_range(99) < search_v6_pct;
      search.vrf = $urandom_range(search_vrf_max);
      search.addr = random_addr(search.family);
    end
    if (acl_traffic) random_acl_fields(search);
    return search;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (s_search_valid && !search_taken) continue;
      search_taken = 0;
      if (rst_n && (search_queue.size() > 0 || search_rate > 0) &&
          $urandom_range(99) < (search_queue.size() > 0 ? 100 : search_rate)) begin
        search_t search;
        search = next_search();
        s_search_valid <= 1;
        s_search_family <= search.family;
        s_search_vrf <= VRF_BITS'(search.vrf);
        s_search_addr <= search.family ? search.addr :
            search.addr | (random_addr(1) & ~prefix_mask(V4_BITS));
        s_search_tag <= 16'(search_tag++);
        s_search_src_addr <= (search.family || !acl_traffic) ? search.src :
            search.src | (random_addr(1) & ~prefix_mask(V4_BITS));
        s_search_proto <= 8'(search.proto);
        s_search_sport <= 16'(search.sport);
        s_search_dport <= 16'(search.dport);
        s_search_l4_valid <= search.l4_valid;
        s_search_acl_id <= ACL_ID_BITS'(search.acl_id);
      end else begin
        s_search_valid <= 0;
      end
    end
  end

  // Command driver

  cmd_t cmd_queue[$];
  cmd_t cmd_current;
  acl_cmd_t acl_send_queue[$];
  acl_cmd_t acl_current;
  int cmd_beat = 0;
  bit cmd_busy = 0;
  bit cmd_taken = 0;
  int cmd_tag = 1;

  task automatic send(cmd_t cmd);
    cmd_queue.push_back(cmd);
  endtask

  function automatic int next_tag();
    cmd_tag = (cmd_tag + 1) & 16'hffff;
    return cmd_tag;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        s_cmd_tvalid <= 0;
        cmd_busy = 0;
        cmd_taken = 0;
        continue;
      end
      if (s_cmd_tvalid && !cmd_taken) continue;
      cmd_taken = 0;
      if (!cmd_busy && cmd_queue.size() > 0) begin
        cmd_current = cmd_queue.pop_front();
        if (cmd_current.acl) acl_current = acl_send_queue.pop_front();
        cmd_beat = 0;
        cmd_busy = 1;
      end
      if (cmd_busy && $urandom_range(99) >= cmd_gap_pct) begin
        s_cmd_tvalid <= 1;
        s_cmd_tdata <= cmd_current.beats[cmd_beat];
        s_cmd_tlast <= cmd_current.lasts[cmd_beat];
      end else begin
        s_cmd_tvalid <= 0;
      end
    end
  end

  // Ready patterns

  initial begin
    forever begin
      @(negedge clk);
      m_result_ready <= $urandom_range(99) < result_ready_pct;
      m_cpl_tready <= $urandom_range(99) < cpl_ready_pct;
    end
  end

  // ACL searches

  function automatic int random_proto();
    case ($urandom_range(3))
      0: return 1;
      1: return 6;
      2: return 17;
      default: return $urandom_range(255);
    endcase
  endfunction

  // A port for a spec: mostly one that matches, sometimes one just outside
  function automatic int port_for(int kind, int value, int pool);
    bit [31:0] bounds;
    int lo, hi, draw;
    draw = $urandom_range(9);
    if (kind == SPEC_EXACT) return draw < 8 ? value : $urandom_range(65535);
    if (kind != SPEC_RANGE || value >= RANGE_CHECKERS) return $urandom_range(65535);
    bounds = acl.checkers[pool][value];
    lo = int'(bounds[15:0]);
    hi = int'(bounds[31:16]);
    if (draw < 7 && lo <= hi) return $urandom_range(hi, lo);
    if (draw == 7) return (lo + 65535) % 65536;
    if (draw == 8) return (hi + 1) % 65536;
    return $urandom_range(65535);
  endfunction

  function automatic search_t aimed_search(acl_key_t key);
    search_t search;
    search.family = key.family;
    search.vrf = 0;
    search.addr = addr_in(key.dst, int'(key.dst_len), key.family);
    search.src = addr_in(key.src, int'(key.src_len), key.family);
    search.proto = key.proto_exact ? int'(key.proto) : random_proto();
    search.sport = port_for(int'(key.sport_kind), int'(key.sport), POOL_SPORT);
    search.dport = port_for(int'(key.dport_kind), int'(key.dport), POOL_DPORT);
    search.l4_valid = $urandom_range(99) >= acl_l4_off_pct;
    search.acl_id = int'(key.table_id);
    return search;
  endfunction

  function automatic void random_acl_fields(ref search_t search);
    search.src = random_addr(search.family);
    search.proto = random_proto();
    search.sport = $urandom_range(65535);
    search.dport = $urandom_range(65535);
    search.l4_valid = $urandom_range(99) >= acl_l4_off_pct;
    search.acl_id = $urandom_range(acl_tables - 1);
  endfunction

  task automatic acl_search_now(search_t search);
    search_queue.push_back(search);
  endtask

  function automatic void record_acl_search();
    acl_expect_t exp;
    exp.search.family = s_search_family;
    exp.search.table_id = s_search_acl_id;
    exp.search.dst = s_search_addr;
    exp.search.src = s_search_src_addr;
    if (!s_search_family) begin
      exp.search.dst &= prefix_mask(V4_BITS);
      exp.search.src &= prefix_mask(V4_BITS);
    end
    exp.search.proto = s_search_proto;
    exp.search.sport = s_search_sport;
    exp.search.dport = s_search_dport;
    exp.search.l4_valid = s_search_l4_valid;
    acl.en_state = model.en_state;
    exp.write_id = checker_write_id;
    if (checker_write_id >= 0) begin
      acl.checker_write_answers(exp.search, checker_pool, checker_index, checker_value,
                                exp.answers, exp.new_answers);
      acl_window_searches++;
    end else acl.answers(exp.search, exp.answers);
    exp.error_expect = acl.error_expect(exp.search);
    acl_expected.push_back(exp);
  endfunction

  function automatic string acl_search_str(acl_search_t search);
    return $sformatf("table %0d dst %s src %s proto %0d sport %0d dport %0d l4 %0d",
                     search.table_id, addr_str(search.family, search.dst),
                     addr_str(search.family, search.src), search.proto, search.sport,
                     search.dport, search.l4_valid);
  endfunction

  // A search accepted while a checker write is in flight sees the old range
  // up to B - 4, the new one from B on, and either in between
  task automatic check_acl_result(int accept_cycle);
    acl_expect_t exp;
    acl_answer_t seen;
    acl_answer_t allowed[$];
    string options;
    int level;
    if (acl_expected.size() == 0) begin
      fail("ACL result with no ACL expectation");
      return;
    end
    exp = acl_expected.pop_front();
    seen = '{m_result_acl_hit, m_result_acl_result, m_result_acl_priority};
    if (!seen.acl_hit && (m_result_acl_result != 0 || m_result_acl_priority != 0))
      fail($sformatf("ACL miss with result %0d priority %0d", m_result_acl_result,
                     m_result_acl_priority));
    allowed = exp.answers;
    if (exp.write_id >= 0) begin
      int b;
      b = checker_b.exists(exp.write_id) ? checker_b[exp.write_id] : -1;
      if (b >= 0 && accept_cycle >= b) allowed = exp.new_answers;
      else if (b < 0 || accept_cycle > b - 4)
        foreach (exp.new_answers[i]) allowed.push_back(exp.new_answers[i]);
    end
    level = exp.error_expect;
    if (level == ACL_ERROR_MUST && acl_fixed >= 0 && accept_cycle + S3_DELAY >= acl_fixed - 2)
      level = ACL_ERROR_EITHER;
    if (!acl.acceptable(seen, allowed) &&
        !(m_result_acl_error && level != ACL_ERROR_NEVER && acl.degraded_ok(exp.search, seen))) begin
      options = "";
      foreach (allowed[i]) options = {options, " ", acl_answer_str(allowed[i])};
      fail($sformatf("ACL search %s %s accepted at %0d: seen %s%s, expected one of:%s",
                     exp.search.family ? "v6" : "v4", acl_search_str(exp.search), accept_cycle,
                     acl_answer_str(seen), m_result_acl_error ? " (acl_error)" : "", options));
    end
    if (!acl.error_ok(level, m_result_acl_error))
      fail($sformatf("ACL search %s accepted at %0d: acl_error %0d, expected %s",
                     acl_search_str(exp.search), accept_cycle, m_result_acl_error,
                     level == ACL_ERROR_MUST ? "1" : "0"));
    if (m_result_acl_hit) begin
      int best;
      best = 0;
      foreach (allowed[i]) best += allowed[i].acl_hit && allowed[i].acl_priority == seen.acl_priority;
      if (best > 1) acl_ties_seen++;
    end
    acl_results_checked++;
    acl_hits_seen += m_result_acl_hit;
    acl_errors_seen += m_result_acl_error;
  endtask

  // ACL commands

  task automatic acl_send(acl_cmd_t command);
    cmd_t cmd;
    cmd = acl_packet(command, next_tag());
    cmd_queue.push_back(cmd);
    acl_send_queue.push_back(command);
  endtask

  // A packet changed by the test after acl_packet, sent with its model command
  task automatic acl_send_packet(cmd_t cmd, acl_cmd_t command);
    cmd.acl = 1;
    cmd.malformed = command.malformed;
    cmd_queue.push_back(cmd);
    acl_send_queue.push_back(command);
  endtask

  function automatic acl_cmd_t acl_command(int op, acl_key_t key, int acl_priority,
                                           int acl_result);
    acl_cmd_t command;
    command.op = op;
    command.rule = wtn_acl_pkg::acl_rule(key, acl_priority, acl_result);
    command.family = key.family;
    command.table_id = int'(key.table_id);
    command.malformed = 0;
    return command;
  endfunction

  task automatic acl_insert(acl_key_t key, int acl_priority, int acl_result);
    acl_send(acl_command(OP_ACL_INS, key, acl_priority, acl_result));
  endtask

  task automatic acl_delete(acl_key_t key);
    acl_send(acl_command(OP_ACL_DEL, key, 0, 0));
  endtask

  task automatic acl_modify(acl_key_t key, int acl_priority, int acl_result);
    acl_send(acl_command(OP_ACL_MOD, key, acl_priority, acl_result));
  endtask

  task automatic acl_flush(bit family, int table_id);
    acl_cmd_t command;
    command = '{op: OP_ACL_FLUSH, rule: '0, family: family, table_id: table_id,
                malformed: !acl_flush_built};
    acl_send(command);
  endtask

  // ACL registers

  // Held by the AXI4-Lite master below while it runs one access
  bit axil_lock = 0;

  // First cycle in which the last write's response was offered
  int last_write_b = -1;

  function automatic logic [11:0] checker_addr(int pool, int n);
    return (pool == POOL_SPORT ? REG_SRC_RANGE_BASE : REG_DST_RANGE_BASE) + 12'(4 * n);
  endfunction

  task automatic write_checker(int pool, int n, int lo, int hi);
    logic [1:0] resp;
    bit [31:0] value;
    value = {16'(hi), 16'(lo)};
    wait (!axil_lock && checker_write_id < 0);
    checker_pool = pool;
    checker_index = n;
    checker_value = value;
    checker_write_id = checker_writes++;
    write32(checker_addr(pool, n), value, resp);
    checker_b[checker_write_id] = last_write_b;
    acl.write_checker(pool, n, value);
    checker_write_id = -1;
    if (resp != 2'b00)
      fail($sformatf("checker write %03h = %08h answered %0d", checker_addr(pool, n), value, resp));
  endtask

  task automatic acl_class_reg(int c, int offset, output logic [31:0] data);
    read_ok(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + offset), data);
  endtask

  // ACL_OCC and ACL_OVF_COUNT against the bounds of the model, quiet engine only
  task automatic check_acl_occupancy();
    logic [31:0] data;
    int low, high;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      if (!acl.classes[c].enabled) continue;
      acl_class_reg(c, REG_ACL_OCC_OFF, data);
      acl.occupancy_bounds(c, low, high);
      if (int'(data) < low || int'(data) > high)
        fail($sformatf("ACL_OCC %0d reads %0d, expected %0d to %0d", c, data, low, high));
    end
    read_ok(REG_ACL_OVF_COUNT, data);
    acl.ovf_count_bounds(low, high);
    if (int'(data) < low || int'(data) > high)
      fail($sformatf("ACL_OVF_COUNT reads %0d, expected %0d to %0d", data, low, high));
  endtask

  // Monitors

  expect_t expected[$];
  cpl_t cpl_log[$];
  cpl_t cpl_partial;
  cmd_t cpl_cmd;
  int cpl_beats_expected = 0;

  // Latency is only defined for a search with no stalled result ahead of it
  bit drained = 1;

  function automatic bit covers(key_t block, bit family, int vrf, addr_t addr);
    return key_family(block) == family && key_vrf(block) == vrf &&
        ((addr ^ key_addr(block)) & prefix_mask(key_len(block))) == 0;
  endfunction

  function automatic void record_search();
    expect_t exp;
    int stuck;
    exp.tag = s_search_tag;
    exp.family = s_search_family;
    exp.vrf = s_search_vrf;
    exp.addr = s_search_addr;
    if (!exp.family) exp.addr &= prefix_mask(V4_BITS);
    exp.accept_cycle = cycle;
    exp.drained = drained;
    model.answers(exp.family, exp.vrf, exp.addr, exp.answers);
    stuck = model.en_state != 0 ? model.stuck_read(exp.family, exp.vrf, exp.addr) : 0;
    exp.error_allowed = ecc_mode > 0 || stuck > 0;
    exp.degrade_allowed = ecc_mode > 1 || stuck > 1;
    exp.must_error = 0;
    exp.unchecked = stuck > 2;
    exp.stuck_bad.delete();
    if (stuck > 0 && model.en_state == 1) begin
      int rows[$];
      model.search_rows(exp.family, exp.vrf, exp.addr, rows);
      foreach (rows[i])
        if (stuck_err.exists(rows[i]) && stuck_err[rows[i]] != 0) exp.stuck_bad.push_back(rows[i]);
    end
    exp.flag_hits.delete();
    foreach (flag_blocks[i])
      if (covers(flag_blocks[i], exp.family, exp.vrf, exp.addr) && model.en_state == 1)
        exp.flag_hits.push_back(i);
    expected.push_back(exp);
    record_acl_search();
    searches_accepted++;
  endfunction

  function automatic string answer_str(answer_t answer);
    if (!answer.hit) return "miss";
    return $sformatf("hit /%0d nh %0d", answer.len, answer.nh);
  endfunction

  task automatic check_result();
    expect_t exp;
    answer_t seen;
    bit match;
    string options;
    if (expected.size() == 0) begin
      fail($sformatf("result tag %0h with no search outstanding", m_result_tag));
      return;
    end
    exp = expected.pop_front();

    // A repair seen by the backdoor before this search read the row clears the need for the flag
    foreach (exp.flag_hits[i])
      if (exp.flag_hits[i] < flag_fixed.size() && (flag_fixed[exp.flag_hits[i]] < 0 ||
          exp.accept_cycle + S3_DELAY < flag_fixed[exp.flag_hits[i]] - 2))
        exp.must_error = 1;

    // A stuck row whose error was there well before the read and is still there
    foreach (exp.stuck_bad[i])
      if (stuck_err[exp.stuck_bad[i]] != 0 && stuck_since[exp.stuck_bad[i]] < exp.accept_cycle - 2)
        exp.must_error = 1;
    seen = '{m_result_hit, int'(m_result_len), int'(m_result_nh)};
    if (exp.unchecked) begin
      unchecked_results++;
      exp.answers.delete();
      exp.answers.push_back(seen);
      exp.error_allowed = 1;
      exp.must_error = 0;
    end
    if (!seen.hit && (m_result_len != 0 || m_result_nh != 0))
      fail($sformatf("miss with len %0d nh %0d", m_result_len, m_result_nh));
    match = 0;
    options = "";
    foreach (exp.answers[i]) begin
      answer_t answer;
      answer = exp.answers[i];
      answer.nh &= (1 << NH_BITS) - 1;
      if (answer == seen) match = 1;
      options = {options, " ", answer_str(answer)};
    end
    if (!match && m_result_error && exp.degrade_allowed &&
        model.degraded_ok(exp.family, exp.vrf, exp.addr, seen))
      match = 1;
    if (m_result_tag != 16'(exp.tag))
      fail($sformatf("result tag %0h, expected %0h", m_result_tag, 16'(exp.tag)));
    if (!match) begin
      fail($sformatf("search vrf %0d %s accepted at %0d: seen %s%s, expected one of:%s", exp.vrf,
                     addr_str(exp.family, exp.addr), exp.accept_cycle, answer_str(seen),
                     m_result_error ? " (error)" : "", options));
      foreach (exp.answers[i]) if (exp.answers[i].hit) show_places(exp.family, exp.vrf, exp.addr, exp.answers[i].len);
      if (seen.hit) show_places(exp.family, exp.vrf, exp.addr, seen.len);
    end
    if (m_result_error && !exp.error_allowed)
      fail($sformatf("search vrf %0d %s accepted at %0d: error flag with no injected fault",
                     exp.vrf, addr_str(exp.family, exp.addr), exp.accept_cycle));
    if (!m_result_error && exp.must_error)
      fail($sformatf("search vrf %0d %s accepted at %0d read a faulty slot without the flag",
                     exp.vrf, addr_str(exp.family, exp.addr), exp.accept_cycle));
    if (last_result_stall < exp.accept_cycle && exp.drained) begin
      int latency;
      latency = cycle - exp.accept_cycle;
      latency_samples++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency != RESULT_LATENCY)
        fail($sformatf("latency %0d, specified %0d", latency, RESULT_LATENCY));
    end
    check_acl_result(exp.accept_cycle);
    cover_result[exp.family][!seen.hit ? 2 : (seen.len == 0)]++;
    if (exp.answers.size() > 1) cover_inflight++;
    if (last_result_stall > exp.accept_cycle) cover_result_stalled++;
    results_checked++;
    hits_seen += m_result_hit;
    errors_seen += m_result_error;
  endtask

  function automatic int cpl_length(cmd_t cmd, int status);
    if (cmd.op != OP_READ_SLOT || status != ST_OK) return 1;
    return cmd.space ? 4 : 2;
  endfunction

  acl_cmd_t acl_cpl_cmd;

  task automatic check_cpl_header(beat_t beat);
    bit [NUM_STATUS-1:0] allowed;
    int status;
    if (model.pending.size() == 0) begin
      fail($sformatf("completion %016h with no command outstanding", beat));
      cpl_cmd.op = -1;
      return;
    end
    cpl_cmd = model.pending.pop_front();
    status = int'(beat[59:56]);
    if (cpl_cmd.acl) begin
      if (acl.pending.size() == 0) begin
        fail($sformatf("ACL completion %016h with no ACL command outstanding", beat));
        cpl_cmd.op = -1;
        return;
      end
      acl_cpl_cmd = acl.pending.pop_front();
      acl.en_state = model.en_state;
      allowed = acl.allowed_status(acl_cpl_cmd);
    end else allowed = model.allowed_status(cpl_cmd);
    if (beat[63:60] != cpl_cmd.beats[0][63:60])
      fail($sformatf("completion opcode %0d, sent %0d", beat[63:60], cpl_cmd.beats[0][63:60]));
    if (beat[15:0] != 16'(cpl_cmd.tag))
      fail($sformatf("completion tag %0h, expected %0h", beat[15:0], 16'(cpl_cmd.tag)));
    if (cpl_cmd.acl && (status >= NUM_STATUS || !allowed[status])) begin
      fail($sformatf("ACL command op %0d tag %0h %s: status %0d, allowed mask %b", cpl_cmd.op,
                     cpl_cmd.tag, acl_key_str(acl_cpl_cmd.rule.key), status, allowed));
    end else if (status >= NUM_STATUS || !allowed[status]) begin
      fail($sformatf("command op %0d tag %0h %s: status %0d, allowed mask %b", cpl_cmd.op,
                     cpl_cmd.tag, (cpl_cmd.op >= 1 && cpl_cmd.op <= 3) ?
                     key_str(make_key(cpl_cmd.family, cpl_cmd.vrf, cpl_cmd.len, cpl_cmd.addr)) :
                     "", status, allowed));
    end
    if (beat[55:42] != 0 || beat[31:16] != 0 ||
        ((cpl_cmd.op != OP_READ_SLOT || cpl_cmd.space) && beat[41:32] != 0))
      fail($sformatf("completion reserved bits set: %016h", beat));
    if (status < NUM_STATUS) status_count[status]++;
    if (trace_cmds)
      $display("[%0d] completion op %0d status %0d tag %0h, first beat at %0d%s", cycle, cpl_cmd.op,
               status, cpl_cmd.tag, cpl_cmd.sent_cycle, model.command_is_route(cpl_cmd.op) ?
               {": ", key_str(make_key(cpl_cmd.family, cpl_cmd.vrf, cpl_cmd.len, cpl_cmd.addr))} :
               "");
    if (status == ST_FULL && cpl_cmd.op == OP_INSERT)
      $display("[%0d] insert FULL: %s", cycle,
               key_str(make_key(cpl_cmd.family, cpl_cmd.vrf, cpl_cmd.len, cpl_cmd.addr)));
    if (cpl_cmd.acl) begin
      if (status < NUM_STATUS) acl_status_count[status]++;
      if (status == ST_FULL && acl_cpl_cmd.op == OP_ACL_INS)
        $display("[%0d] ACL insert FULL: %s", cycle, acl_key_str(acl_cpl_cmd.rule.key));
      acl.apply(acl_cpl_cmd, status);
    end else model.apply(cpl_cmd, status);
    cpl_beats_expected = cpl_length(cpl_cmd, status);
  endtask

  int reset_cycles = 0;

  // Cycles since the last reset edge, counted from cycle 0 after it, until
  // the cycle in which s_search_ready and s_cmd_tready may first rise
  localparam int FIRST_READY = (SETS > VRFS ? SETS : VRFS) + 5;
  int since_reset = -1;

  // Every reset, of one edge or more, leaves no valid output high in the
  // cycle after its last edge and holds s_search and s_cmd until FIRST_READY.
  // s_axil may be served from that first cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset >= 0) begin
      if (since_reset == 0 && (m_result_valid || m_cpl_tvalid || s_axil_bvalid || s_axil_rvalid))
        fail($sformatf("valid output high in the first cycle after reset: m_result %0d m_cpl %0d bvalid %0d rvalid %0d",
                       m_result_valid, m_cpl_tvalid, s_axil_bvalid, s_axil_rvalid));
      if (s_search_ready || s_cmd_tready)
        fail($sformatf("s_search_ready %0d s_cmd_tready %0d in cycle %0d after reset, before cycle %0d",
                       s_search_ready, s_cmd_tready, since_reset, FIRST_READY));
      since_reset <= since_reset + 1 < FIRST_READY ? since_reset + 1 : -1;
    end
  end

  // Outputs are registered, so the check starts one edge into reset
  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n) begin
      if (reset_cycles > 0 && (s_search_ready || s_cmd_tready || m_result_valid || m_cpl_tvalid ||
          s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid))
        fail("a ready or valid output is high during reset");
    end else begin
      // Searches accepted before completions of this cycle are applied
      if (s_search_valid && s_search_ready) begin
        search_taken = 1;
        record_search();
      end

      if (!m_result_ready) begin
        last_result_stall = cycle;
        drained = 0;
      end else if (expected.size() == 0) begin
        drained = 1;
      end
      if (m_result_valid && m_result_ready) check_result();

      if (s_cmd_tvalid && s_cmd_tready) begin
        cmd_taken = 1;
        if (cmd_beat == 0) begin
          cmd_current.sent_cycle = cycle;
          model.pending.push_back(cmd_current);
          if (cmd_current.acl) acl.pending.push_back(acl_current);
        end
        cmd_beat++;
        if (cmd_beat == cmd_current.beats.size()) cmd_busy = 0;
      end

      if (!m_cpl_tready) last_cpl_stall = cycle;
      if (m_cpl_tvalid && m_cpl_tready) begin
        if (cycle - last_cpl_stall < 4) cover_cpl_stalled++;
        if (cpl_partial.beats.size() == 0) begin
          cpl_partial.cycle = cycle;
          check_cpl_header(m_cpl_tdata);
        end
        cpl_partial.beats.push_back(m_cpl_tdata);
        if (m_cpl_tlast != (cpl_partial.beats.size() == cpl_beats_expected))
          fail($sformatf("completion tlast on beat %0d, expected on beat %0d",
                         cpl_partial.beats.size(), cpl_beats_expected));
        if (m_cpl_tlast) begin
          cpl_log.push_back(cpl_partial);
          cpl_partial.beats.delete();
          completions++;
        end
      end

      // Acceptance in every 16-cycle window of saturating offered load
      if (measure_accept && s_search_valid && cycle - last_result_stall > 2 * RESULT_FIFO_DEPTH)
      begin
        accept_history = {accept_history[14:0], s_search_ready};
        offered_run++;
        if (offered_run >= MAINT_PERIOD) begin
          accept_windows++;
          if ($countones(accept_history) < accept_window_min)
            accept_window_min = $countones(accept_history);
        end
      end else begin
        offered_run = 0;
      end
    end
  end

  // Watchdogs

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (rst_n && expected.size() > 0 && cycle - expected[0].accept_cycle > 20_000) begin
      $display("TEST FAILED: search accepted at %0d never answered", expected[0].accept_cycle);
      $fatal(1);
    end
    if (rst_n && model.pending.size() > 0 &&
        cycle - model.pending[0].sent_cycle > command_limit) begin
      $display("TEST FAILED: command tag %0h sent at %0d never completed", model.pending[0].tag,
               model.pending[0].sent_cycle);
      $fatal(1);
    end
  end

  // AXI4-Lite master

  task automatic write32(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hf);
    int waited;
    bit address_done;
    bit data_done;
    wait (!axil_lock);
    axil_lock = 1;
    @(negedge clk);
    s_axil_awvalid <= 1;
    s_axil_awaddr <= addr;
    s_axil_wvalid <= 1;
    s_axil_wdata <= data;
    s_axil_wstrb <= strb;
    s_axil_bready <= 1;
    waited = 0;
    address_done = 0;
    data_done = 0;
    do begin
      @(posedge clk);
      if (!address_done && s_axil_awready) begin
        s_axil_awvalid <= 0;
        address_done = 1;
      end
      if (!data_done && s_axil_wready) begin
        s_axil_wvalid <= 0;
        data_done = 1;
      end
      if (++waited > 2000) $fatal(1, "TEST FAILED: s_axil write address/data stuck");
    end while (!address_done || !data_done);
    while (!s_axil_bvalid) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "TEST FAILED: s_axil write response stuck");
    end
    last_write_b = cycle;
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready <= 0;
    axil_lock = 0;
  endtask

  task automatic read32(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited;
    wait (!axil_lock);
    axil_lock = 1;
    @(negedge clk);
    s_axil_arvalid <= 1;
    s_axil_araddr <= addr;
    s_axil_rready <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "TEST FAILED: s_axil read address stuck");
    end while (!s_axil_arready);
    s_axil_arvalid <= 0;
    while (!s_axil_rvalid) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "TEST FAILED: s_axil read data stuck");
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready <= 0;
    axil_lock = 0;
  endtask

  task automatic write_ok(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write32(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("write %03h = %08h answered %0d", addr, data, resp));
  endtask

  task automatic read_ok(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read32(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read %03h answered %0d", addr, resp));
  endtask

  task automatic read_counter(int n, output int value);
    logic [31:0] data;
    read_ok(REG_CNT_BASE + 12'(4 * n), data);
    value = int'(data);
  endtask

  // Every fault queue entry, read and popped as a driver does it
  task automatic drain_fault_queue(ref wtn_tb_pkg::fault_entry_t entries[$]);
    logic [31:0] stat, head;
    read_ok(REG_FAULT_STAT, stat);
    for (int i = 0; i < FAULT_DEPTH && stat[4:0] != 0; i++) begin
      read_ok(REG_FAULT_HEAD, head);
      if (!head[31]) fail($sformatf("FAULT_HEAD %08h invalid with FAULT_STAT %08h", head, stat));
      else if (head[30:29] == 2'd3) fail($sformatf("FAULT_HEAD %08h with the unused kind 3", head));
      entries.push_back(wtn_tb_pkg::fault_of(head));
      write_ok(REG_FAULT_POP, 1);
      read_ok(REG_FAULT_STAT, stat);
    end
  endtask

  // Software sequences

  task automatic start();
    rst_n <= 0;
    repeat (10) @(negedge clk);
    rst_n <= 1;
    wait_init();
  endtask

  int bank_owner[NUM_BANKS];

  initial foreach (bank_owner[b]) bank_owner[b] = -1;

  task automatic wait_init();
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      repeat (64) @(posedge clk);
      read_ok(REG_STATUS, status);
      if (++tries > 4000) $fatal(1, "TEST FAILED: init sweep never ended");
    end while (!status[STATUS_INIT_DONE]);
  endtask

  task automatic wait_enabled(bit value);
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      repeat (16) @(posedge clk);
      read_ok(REG_STATUS, status);
      if (++tries > 20000) $fatal(1, "TEST FAILED: STATUS.enabled never reached %0d", value);
      if (value && status[STATUS_CONFIG_ERROR]) begin
        fail($sformatf("enable check failed, STATUS %08h", status));
        return;
      end
    end while (status[STATUS_ENABLED] != value || (value && status[STATUS_SWEEPING]));
  endtask

  // Write the model's class plan and bank owners, then enable
  task automatic configure();
    logic [31:0] value;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      value = '0;
      if (model.classes[c].enabled)
        value = {1'b1, 7'b0, 8'(model.classes[c].p), 8'(model.classes[c].max_len),
                 8'(model.classes[c].min_len)};
      write_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c), value);
    end
    if (acl_configured)
      for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
        write_ok(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_CFG_OFF),
                 acl.classes[c].enabled ? acl.acl_cfg_word(c) : 32'b0);
        write_ok(REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_LEN_OFF),
                 acl.classes[c].enabled ? acl.acl_len_word(c) : 32'b0);
      end
    for (int b = 0; b < NUM_BANKS; b++) begin
      value = (bank_owner[b] >= 0) ? {1'b1, 28'b0, 3'(bank_owner[b])} : acl.bank_owner_word(b);
      write_ok(REG_OWNER_BASE + 12'(4 * b), value);
    end
    foreach (model.class_banks[c]) model.class_banks[c].delete();
    for (int b = 0; b < NUM_BANKS; b++)
      if (bank_owner[b] >= 0) model.class_banks[bank_owner[b]].push_back(b);
    enable(1);
  endtask

  // Enable after a layout write clears the banks and the overflow store
  task automatic enable(bit layout_changed);
    model.en_state = 2;
    model.clearing = layout_changed;
    write_ok(REG_CTRL, 1);
    wait_enabled(1);
    if (layout_changed) begin
      model.clear_banks();
      acl.clear_rules();
    end
    model.clearing = 0;
    model.en_state = 1;
  endtask

  task automatic disable_engine();
    model.en_state = 2;
    write_ok(REG_CTRL, 0);
    wait_enabled(0);
    model.en_state = 0;
  endtask

  task automatic own(int first, int count, int c);
    for (int b = first; b < first + count; b++) bank_owner[b] = c;
  endtask

  task automatic wait_cmds();
    int start;
    start = cycle;
    while (cmd_queue.size() > 0 || cmd_busy || model.pending.size() > 0 ||
           cpl_partial.beats.size() > 0) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_results();
    while (s_search_valid || expected.size() > 0 || search_queue.size() > 0) @(posedge clk);
  endtask

  task automatic quiesce();
    int rate;
    rate = search_rate;
    search_rate = 0;
    wait_cmds();
    wait_results();
    search_rate = rate;
  endtask

  task automatic insert(bit family, int vrf, int len, addr_t addr, int nh);
    send(wtn_tb_pkg::route_cmd(OP_INSERT, family, vrf, len, addr, nh, next_tag()));
  endtask

  task automatic delete_route(bit family, int vrf, int len, addr_t addr);
    send(wtn_tb_pkg::route_cmd(OP_DELETE, family, vrf, len, addr, 0, next_tag()));
  endtask

  task automatic modify(bit family, int vrf, int len, addr_t addr, int nh);
    send(wtn_tb_pkg::route_cmd(OP_MODIFY, family, vrf, len, addr, nh, next_tag()));
  endtask

  task automatic search_now(bit family, int vrf, addr_t addr);
    search_t search;
    search.family = family;
    search.vrf = vrf;
    search.addr = addr;
    search_queue.push_back(search);
  endtask

  // Last completion in the log, waited for
  task automatic last_cpl(output cpl_t cpl);
    wait_cmds();
    cpl = cpl_log[$];
  endtask

  // Random route of a length drawn from a mix
  function automatic cmd_t random_insert(bit family, wtn_tb_pkg::length_mix mix, int vrf_max);
    int len;
    len = mix.pick();
    return wtn_tb_pkg::route_cmd(OP_INSERT, family, $urandom_range(vrf_max), len,
                                 random_addr(family), $urandom, next_tag());
  endfunction

  // One churn operation on the committed table: insert, delete or modify
  task automatic churn_op(wtn_tb_pkg::length_mix mix4, wtn_tb_pkg::length_mix mix6, int vrf_max,
                          int insert_pct, int delete_pct);
    int draw;
    key_t key;
    draw = $urandom_range(99);
    if (draw < insert_pct || model.route_list.size() == 0) begin
      bit family;
      family = $urandom_range(99) < search_v6_pct;
      send(random_insert(family, family ? mix6 : mix4, vrf_max));
      return;
    end
    key = model.random_route();
    if (draw < insert_pct + delete_pct && key_len(key) != 0)
      delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
    else modify(key_family(key), key_vrf(key), key_len(key), key_addr(key), $urandom);
  endtask

  // Reset in mid-traffic; the model forgets everything but the class plan
  task automatic reset_dut(int length);
    @(negedge clk);
    rst_n <= 0;
    repeat (length) @(negedge clk);
    cmd_queue.delete();
    acl_send_queue.delete();
    search_queue.delete();
    expected.delete();
    acl_expected.delete();
    cpl_partial.beats.delete();
    model.reset();
    acl.reset();
    rst_n <= 1;
  endtask

  // Backdoor

  event bd_go;
  int bd_bank;
  int bd_set;
  bit bd_write;
  bit [ROW_BITS-1:0] bd_row;
  bit [DEF_BITS-1:0] bd_def;
  bit bd_bulk = 0;
  bit [ROW_BITS-1:0] bd_copy[SETS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_backdoor
    always @(bd_go) begin
      if (bd_bank == b && bd_bulk) begin
        for (int set = 0; set < SETS; set++) bd_copy[set] = `WTN_BANK_MEM(b)[set];
      end else if (bd_bank == b) begin
        if (bd_write) `WTN_BANK_MEM(b)[bd_set] = bd_row;
        bd_row = `WTN_BANK_MEM(b)[bd_set];
      end
    end
  end

  always @(bd_go) begin
    if (bd_bank == NUM_BANKS) begin
      if (bd_write) `WTN_DEF_V4_MEM[bd_set] = bd_def;
      bd_def = `WTN_DEF_V4_MEM[bd_set];
    end
    if (bd_bank == NUM_BANKS + 1) begin
      if (bd_write) `WTN_DEF_V6_MEM[bd_set] = bd_def;
      bd_def = `WTN_DEF_V6_MEM[bd_set];
    end
  end

  task automatic bd_read_row(int bank, int set, output bit [ROW_BITS-1:0] row);
    bd_bank = bank;
    bd_set = set;
    bd_write = 0;
    ->bd_go;
    #0;
    row = bd_row;
  endtask

  // Whole bank into bd_copy; one wakeup per bank keeps the #0 count low
  task automatic bd_read_bank(int bank);
    bd_bank = bank;
    bd_bulk = 1;
    bd_write = 0;
    ->bd_go;
    #0;
    bd_bulk = 0;
  endtask

  task automatic bd_write_row(int bank, int set, bit [ROW_BITS-1:0] row);
    bd_bank = bank;
    bd_set = set;
    bd_write = 1;
    bd_row = row;
    ->bd_go;
    #0;
    bd_write = 0;
  endtask

  task automatic bd_read_def(bit family, int vrf, output bit [DEF_BITS-1:0] entry);
    bd_bank = NUM_BANKS + family;
    bd_set = vrf;
    bd_write = 0;
    ->bd_go;
    #0;
    entry = bd_def;
  endtask

  task automatic bd_write_def(bit family, int vrf, bit [DEF_BITS-1:0] entry);
    bd_bank = NUM_BANKS + family;
    bd_set = vrf;
    bd_write = 1;
    bd_def = entry;
    ->bd_go;
    #0;
    bd_write = 0;
  endtask

  // Stuck-at bits, declared with the scoreboard state

  function automatic bit [ROW_BITS-1:0] stuck_apply(int id, bit [ROW_BITS-1:0] now);
    bit [ROW_BITS-1:0] kept;
    bit [2*WAYS-1:0] err;
    bit wrote;
    err = '0;
    wrote = 0;
    for (int w = 0; w < WAYS; w++) begin
      bit [SLOT_BITS-1:0] word;
      int count;
      word = now[w*SLOT_BITS+:SLOT_BITS];
      if (word != stuck_stored[id][w*SLOT_BITS+:SLOT_BITS]) begin
        stuck_written[id][w*SLOT_BITS+:SLOT_BITS] = word;
        wrote = 1;
      end
      count = $countones((stuck_written[id][w*SLOT_BITS+:SLOT_BITS] ^
                          stuck_value[id][w*SLOT_BITS+:SLOT_BITS]) &
                         stuck_mask[id][w*SLOT_BITS+:SLOT_BITS]);
      err[2*w+:2] = 2'(count > 2 ? 2 : count);
    end
    if (err != stuck_err[id]) begin
      stuck_err[id] = err;
      stuck_since[id] = cycle;
    end
    for (int w = 0; w < WAYS; w++)
      if (err[2*w+:2] != 0) stuck_seen[id][2*w+int'(err[2*w+:2])-1] = 1'b1;
    if (wrote) stuck_writes[id]++;
    kept = (now & ~stuck_mask[id]) | (stuck_value[id] & stuck_mask[id]);
    stuck_stored[id] = kept;
    return kept;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stuck
    always @(negedge clk) begin
      foreach (stuck_ids[b][i]) begin
        int set;
        set = stuck_ids[b][i] - b * SETS;
        `WTN_BANK_MEM(b)[set] = stuck_apply(stuck_ids[b][i], `WTN_BANK_MEM(b)[set]);
      end
    end
  end

  always @(negedge clk) begin
    foreach (stuck_ids[NUM_BANKS][i]) begin
      int vrf;
      vrf = stuck_ids[NUM_BANKS][i] - DEF_ROW;
      `WTN_DEF_V4_MEM[vrf] = DEF_BITS'(stuck_apply(stuck_ids[NUM_BANKS][i],
                                                   ROW_BITS'(`WTN_DEF_V4_MEM[vrf])));
    end
    foreach (stuck_ids[NUM_BANKS+1][i]) begin
      int vrf;
      vrf = stuck_ids[NUM_BANKS+1][i] - DEF_ROW - VRFS;
      `WTN_DEF_V6_MEM[vrf] = DEF_BITS'(stuck_apply(stuck_ids[NUM_BANKS+1][i],
                                                   ROW_BITS'(`WTN_DEF_V6_MEM[vrf])));
    end
  end

  // Stick one bit of a row or default entry at a value. Call it at a
  // falling edge; the word in the RAM counts as the word last written.
  task automatic stick(int id, int way, int position, bit value);
    bit [ROW_BITS-1:0] row;
    int bank;
    bank = id < DEF_ROW ? id / SETS : NUM_BANKS + (id - DEF_ROW) / VRFS;
    if (id < DEF_ROW) bd_read_row(bank, id - bank * SETS, row);
    else begin
      bit [DEF_BITS-1:0] entry;
      bd_read_def(bank - NUM_BANKS, (id - DEF_ROW) % VRFS, entry);
      row = ROW_BITS'(entry);
    end
    if (!stuck_mask.exists(id)) begin
      stuck_mask[id] = '0;
      stuck_value[id] = '0;
      stuck_written[id] = row;
      stuck_stored[id] = row;
      stuck_err[id] = '0;
      stuck_since[id] = cycle;
      stuck_writes[id] = 0;
      stuck_seen[id] = '0;
      stuck_ids[bank].push_back(id);
    end
    stuck_mask[id][way*SLOT_BITS+position] = 1'b1;
    stuck_value[id][way*SLOT_BITS+position] = value;
    void'(stuck_apply(id, row));
    if (id < DEF_ROW) bd_write_row(bank, id - bank * SETS, stuck_stored[id]);
    else bd_write_def(bank - NUM_BANKS, (id - DEF_ROW) % VRFS, DEF_BITS'(stuck_stored[id]));
    model.stuck_level[id] = 1;
    for (int w = 0; w < WAYS; w++) begin
      int count;
      count = $countones(stuck_mask[id][w*SLOT_BITS+:SLOT_BITS]);
      if (count > 1 && model.stuck_level[id] < 3) model.stuck_level[id] = count > 2 ? 3 : 2;
    end
  endtask

  // Release one row's stuck bits and put back the words last written, as
  // if the RAM had been replaced
  task automatic release_stuck(int id);
    int bank;
    int keep[$];
    if (!stuck_mask.exists(id)) return;
    bank = id < DEF_ROW ? id / SETS : NUM_BANKS + (id - DEF_ROW) / VRFS;
    if (id < DEF_ROW) bd_write_row(bank, id - bank * SETS, stuck_written[id]);
    else bd_write_def(bank - NUM_BANKS, (id - DEF_ROW) % VRFS, DEF_BITS'(stuck_written[id]));
    foreach (stuck_ids[bank][i]) if (stuck_ids[bank][i] != id) keep.push_back(stuck_ids[bank][i]);
    stuck_ids[bank] = keep;
    stuck_mask.delete(id);
    stuck_value.delete(id);
    stuck_written.delete(id);
    stuck_stored.delete(id);
    stuck_err.delete(id);
    stuck_since.delete(id);
    stuck_writes.delete(id);
    stuck_seen.delete(id);
    model.stuck_level.delete(id);
  endtask

  // Release every stuck bit; the RAM keeps what it holds
  task automatic unstick_all();
    stuck_mask.delete();
    stuck_value.delete();
    stuck_written.delete();
    stuck_stored.delete();
    stuck_err.delete();
    stuck_since.delete();
    stuck_writes.delete();
    stuck_seen.delete();
    foreach (stuck_ids[b]) stuck_ids[b].delete();
    model.stuck_level.delete();
  endtask

  function automatic int class_b(int c);
    return (model.classes[c].min_len > model.classes[c].p) ? model.classes[c].min_len :
        model.classes[c].p;
  endfunction

  function automatic int class_kind(int c);
    if (c < FAMILY_CLASSES) return KIND_V4;
    return (model.classes[c].max_len <= V6_HALF) ? KIND_V6S : KIND_V6L;
  endfunction

  // Valid slots in the banks a class owns
  task automatic count_class_slots(int c, output int count);
    bit [ROW_BITS-1:0] row;
    count = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_owner[b] != c) continue;
      bd_read_bank(b);
      for (int set = 0; set < SETS; set++) begin
        row = bd_copy[set];
        for (int w = 0; w < WAYS; w++) count += row[w*SLOT_BITS+SLOT_VALID_BIT];
      end
    end
  endtask

  // Every copy of a route found by a scan of its class's banks
  task automatic find_route(key_t key, output place_t places[$]);
    bit [ROW_BITS-1:0] row;
    int c, kind, ways;
    places.delete();
    c = model.class_of(key_family(key), key_len(key));
    if (c < 0) return;
    kind = class_kind(c);
    ways = wtn_tb_pkg::kind_ways(kind);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_owner[b] != c) continue;
      bd_read_bank(b);
      for (int set = 0; set < SETS; set++) begin
        row = bd_copy[set];
        for (int w = 0; w + ways <= WAYS; w += ways) begin
          bit [4*SLOT_PAYLOAD_BITS-1:0] payload;
          wtn_tb_pkg::entry_t entry;
          addr_t prefix;
          int stored;
          if (!row[w*SLOT_BITS+SLOT_VALID_BIT]) continue;
          if (row[w*SLOT_BITS+SLOT_TYPE_LSB+:3] != ((kind == KIND_V4) ? TYPE_V4 :
              (kind == KIND_V6S) ? TYPE_V6S_0 : TYPE_V6L_0))
            continue;
          payload = '0;
          for (int i = 0; i < ways; i++)
            payload[(ways-1-i)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS] =
                row[(w+i)*SLOT_BITS+:SLOT_PAYLOAD_BITS];
          entry = wtn_tb_pkg::parse_entry(kind, payload);
          if (entry.vrf != key_vrf(key) || entry.len != key_len(key)) continue;
          prefix = wtn_tb_pkg::entry_prefix(entry, model.classes[c].p, class_b(c), b, set);
          stored = (entry.len > model.classes[c].p) ? entry.len : model.classes[c].p;
          if ((prefix & prefix_mask(key_len(key))) != key_addr(key)) continue;
          places.push_back('{b, set, w, make_key(key_family(key), entry.vrf, stored, prefix)});
        end
      end
    end
  endtask

  // Where the copies of a route sit, printed after a mismatch
  task automatic show_places(bit family, int vrf, addr_t addr, int len);
    fork
      begin
        place_t places[$];
        key_t key;
        key = make_key(family, vrf, len, addr);
        find_route(key, places);
        $display("  %s: class %0d, %0d copies found by the backdoor", key_str(key),
                 model.class_of(family, len), places.size());
        foreach (places[i])
          $display("    bank %0d set %0d way %0d block %s", places[i].bank, places[i].set,
                   places[i].way, key_str(places[i].block));
      end
    join_none
  endtask

  // Final summary

  task automatic finish();
    search_rate = 0;
    quiesce();
    repeat (50) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d results never arrived", expected.size()));
    if (cpl_partial.beats.size() != 0) fail("completion packet left open");
    $display("searches %0d, results checked %0d (hits %0d, flagged %0d), completions %0d",
             searches_accepted, results_checked, hits_seen, errors_seen, completions);
    $display("completion status OK %0d EXISTS %0d NOT_FOUND %0d FULL %0d BAD_COMMAND %0d DISABLED %0d",
             status_count[0], status_count[1], status_count[2], status_count[3], status_count[4],
             status_count[5]);
    $display("cover: v4 route %0d default %0d miss %0d, v6 route %0d default %0d miss %0d",
             cover_result[0][0], cover_result[0][1], cover_result[0][2], cover_result[1][0],
             cover_result[1][1], cover_result[1][2]);
    $display("cover: searches with a command in flight %0d, stalled results %0d, stalled completions %0d",
             cover_inflight, cover_result_stalled, cover_cpl_stalled);
    $display("cover: FULL refused by the overflow bound %0d, the row bounds %0d, the density figure %0d",
             model.full_refused[0], model.full_refused[1], model.full_refused[2]);
    if (acl_configured) begin
      $display("ACL results checked %0d (hits %0d, flagged %0d, ties %0d, in checker writes %0d)",
               acl_results_checked, acl_hits_seen, acl_errors_seen, acl_ties_seen,
               acl_window_searches);
      $display("ACL completion status OK %0d EXISTS %0d NOT_FOUND %0d FULL %0d BAD_COMMAND %0d DISABLED %0d",
               acl_status_count[0], acl_status_count[1], acl_status_count[2],
               acl_status_count[3], acl_status_count[4], acl_status_count[5]);
    end
    if (unchecked_results > 0)
      $display("results not compared, read through a slot stuck in three bits or more: %0d",
               unchecked_results);
    if (latency_samples > 0)
      $display("latency %0d to %0d cycles over %0d results", latency_min, latency_max,
               latency_samples);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  endtask

endmodule
