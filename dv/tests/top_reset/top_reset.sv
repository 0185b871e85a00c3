// Reset in mid-traffic and transfers in the first cycles after it
module top_reset;
  import wtn_tb_pkg::*;

  int first_search_ready;
  int first_cmd_ready;
  int reset_release;

  // Route lengths drawn by the loads
`ifdef WTN_REDUCED
  localparam int V4_MIN = 2;
  localparam int V6_MIN = 2;
  localparam int V6_MAX = 8;
  localparam int V6_LONG = 4;
`else
  localparam int V4_MIN = 16;
  localparam int V6_MIN = 24;
  localparam int V6_MAX = 64;
  localparam int V6_LONG = 48;
`endif

  task automatic layout();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 2, 8, 5, 1);
    tb_top_tests.h.model.set_class(4, 2, 4, 4, 1);
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 4);
`else
    tb_top_tests.h.model.set_class(0, 16, 24, 24, 2);
    tb_top_tests.h.model.set_class(1, 25, 32, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
`endif
  endtask

  task automatic load(int count);
    tb_top_tests.h.insert(0, 0, 0, '0, 10);
    tb_top_tests.h.insert(1, 0, 0, '0, 11);
    for (int i = 0; i < count; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), $urandom_range(V4_MIN, V4_BITS), random_addr(0),
                            $urandom);
      if (i % 4 == 0)
        tb_top_tests.h.insert(1, $urandom_range(3), $urandom_range(V6_MIN, V6_MAX), random_addr(1),
                              $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
  endtask

  // Keep a command and a search offered from the first cycle after reset
  // and note when each is first accepted
  task automatic reset_with_traffic(int length);
    logic [31:0] id;
    logic [1:0] resp;
    tb_top_tests.h.reset_dut(length);
    reset_release = tb_top_tests.h.cycle;
    tb_top_tests.h.insert(0, 1, V4_BITS * 3 / 4, random_addr(0), 5);
    tb_top_tests.h.search_rate = 100;
    first_search_ready = -1;
    first_cmd_ready = -1;
    fork
      begin
        tb_top_tests.h.read32(REG_ID, id, resp);
        if (resp != 0 || id != ID_VALUE)
          tb_top_tests.h.fail($sformatf("ID read right after reset gave %08h resp %0d", id, resp));
        if (tb_top_tests.h.cycle - reset_release > 8)
          tb_top_tests.h.fail($sformatf("s_axil read after reset took %0d cycles", tb_top_tests.h.cycle - reset_release));
      end
      begin
        while (first_search_ready < 0 || first_cmd_ready < 0) begin
          @(posedge tb_top_tests.h.clk);
          if (first_search_ready < 0 && tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready)
            first_search_ready = tb_top_tests.h.cycle;
          if (first_cmd_ready < 0 && tb_top_tests.h.s_cmd_tvalid && tb_top_tests.h.s_cmd_tready) first_cmd_ready = tb_top_tests.h.cycle;
        end
      end
    join
    $display("[%0d] after reset: first search accepted %0d cycles and first command beat %0d cycles after release",
             tb_top_tests.h.cycle, first_search_ready - reset_release, first_cmd_ready - reset_release);
    if (first_search_ready - reset_release < SETS || first_cmd_ready - reset_release < SETS)
      tb_top_tests.h.fail("s_search or s_cmd accepted before the init sweep could end");
    if (first_search_ready - reset_release > SETS + 64 || first_cmd_ready - reset_release > SETS + 64)
      tb_top_tests.h.fail("s_search or s_cmd not accepted in the first cycles after the init sweep");
    tb_top_tests.h.wait_cmds();
  endtask

  initial if ($test$plusargs("top_reset") && !$test$plusargs("top_reset_edge")) begin
    tb_top_tests.h.max_cycles = 1_500_000;
    tb_top_tests.h.search_vrf_max = 3;
    tb_top_tests.h.search_v6_pct = 25;
    tb_top_tests.h.start();
    layout();
    tb_top_tests.h.configure();
    tb_top_tests.h.search_rate = 50;
    load(300);

    // Reset with searches and commands in flight and the outputs stalled
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.result_ready_pct = 50;
    tb_top_tests.h.cpl_ready_pct = 30;
    tb_top_tests.h.cmd_gap_pct = 30;
    for (int i = 0; i < 40; i++) tb_top_tests.h.insert(0, 2, V4_BITS * 3 / 4, random_addr(0), i);
    repeat (300) @(posedge tb_top_tests.h.clk);
    reset_with_traffic(5);

    // After reset the engine is disabled and the table is empty
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
    tb_top_tests.h.cmd_gap_pct = 0;
    repeat (500) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    layout();
    tb_top_tests.h.configure();
    tb_top_tests.h.search_rate = 60;
    repeat (200) @(posedge tb_top_tests.h.clk);
    load(200);
    tb_top_tests.h.wait_cmds();

    // Reset in the middle of a command packet and of a result burst
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.cmd_gap_pct = 70;
    tb_top_tests.h.result_ready_pct = 20;
    for (int i = 0; i < 10; i++) tb_top_tests.h.insert(1, 3, V6_LONG, random_addr(1), i);
    repeat (37) @(posedge tb_top_tests.h.clk);
    reset_with_traffic(1);
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cmd_gap_pct = 0;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    layout();
    tb_top_tests.h.configure();
    load(100);
    tb_top_tests.h.search_rate = 100;
    repeat (2000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.finish();
  end

  // One-edge resets

  // The init sweep covers every set and every default-table row. Counting
  // the first cycle with rst_n high as cycle 0, s_search_ready and
  // s_cmd_tready rise in cycle INIT_CYCLES + 5.
  localparam int INIT_CYCLES = SETS > VRFS ? SETS : VRFS;
  localparam int FIRST_READY = INIT_CYCLES + 5;

  // A scrub pass ends with the read of the last set, so none can end sooner
  localparam int FIRST_PASS = (SETS - 1) * SCRUB_RATE_RESET;

  // Routes at or above P of their class, so that no route expands and most
  // rows keep an empty slot for a double-bit error
`ifdef WTN_REDUCED
  localparam int EDGE_ROUNDS = 8;
  localparam int EDGE_LOAD = 6;
  localparam int EDGE_V4_MIN = 5;
  localparam int EDGE_V6_MIN = 4;
`else
  localparam int EDGE_ROUNDS = 4;
  localparam int EDGE_LOAD = 150;
  localparam int EDGE_V4_MIN = 24;
  localparam int EDGE_V6_MIN = 32;
`endif

  int edge_release;
  int low_edges = 0;
  int edge_resets = 0;
  int registers_checked = 0;

  always @(posedge tb_top_tests.h.clk) if (!tb_top_tests.h.rst_n) low_edges++;

  function automatic string counter_name(int n);
    case (n)
      CNT_SEARCHES: return "SEARCHES";
      CNT_HITS: return "HITS";
      CNT_ERR_RESULTS: return "ERR_RESULTS";
      CNT_MAINT_CMD: return "MAINT_CMD";
      CNT_CORRECTED: return "CORRECTED";
      CNT_UNCORR: return "UNCORRECTABLE";
      CNT_DROPPED: return "DROPPED";
      CNT_SCRUB_PASS: return "SCRUB_PASSES";
      CNT_REPAIRS: return "REPAIRS";
      CNT_STUCK: return "STUCK";
      CNT_ACL_HITS: return "ACL_HITS";
      CNT_ACL_ERR_RESULTS: return "ACL_ERR_RESULTS";
      default: return $sformatf("CMD_%0d", n - CNT_CMD_STATUS);
    endcase
  endfunction

  task automatic read_expect(string phase, string name, logic [11:0] addr, logic [31:0] value);
    logic [31:0] data;
    tb_top_tests.h.read_ok(addr, data);
    if (data != value)
      tb_top_tests.h.fail($sformatf("%s: %s (%03h) reads %0d (%08h), expected %0d (%08h)", phase,
                                    name, addr, data, data, value, value));
  endtask

  task automatic expect_register(string phase, string name, logic [11:0] addr,
                                 logic [31:0] value);
    read_expect(phase, name, addr, value);
    registers_checked++;
  endtask

  task automatic expect_counter(string phase, int n, int value);
    if (n == CNT_SCRUB_PASS && tb_top_tests.h.cycle - edge_release >= FIRST_PASS - 16)
      tb_top_tests.h.fail($sformatf("%s: SCRUB_PASSES read %0d cycles after reset, too late to expect 0",
                                    phase, tb_top_tests.h.cycle - edge_release));
    expect_register(phase, $sformatf("COUNTER %0d %s", n, counter_name(n)), REG_CNT_BASE + 12'(4 * n),
                    value);
  endtask

  // Every register against its reset value; counts holds the counters that
  // the accesses since the reset should have made
  task automatic check_reset_state(string phase, int counts[NUM_COUNTERS_ACL]);
    logic [31:0] corrected, uncorrectable;
    tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_CORRECTED), corrected);
    tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_UNCORR), uncorrectable);
    $display("[%0d] %s: CORRECTED %0d, UNCORRECTABLE %0d, %0d cycles after the reset edge",
             tb_top_tests.h.cycle, phase, corrected, uncorrectable,
             tb_top_tests.h.cycle - edge_release);
    expect_counter(phase, CNT_SCRUB_PASS, counts[CNT_SCRUB_PASS]);
    for (int n = 0; n < NUM_COUNTERS_ACL; n++)
      if (n != CNT_SCRUB_PASS) expect_counter(phase, n, counts[n]);
    expect_register(phase, "IRQ_STATUS", REG_IRQ_STATUS, 0);
    expect_register(phase, "FAULT_STAT", REG_FAULT_STAT, 0);
    expect_register(phase, "FAULT_HEAD", REG_FAULT_HEAD, 0);
    expect_register(phase, "CTRL", REG_CTRL, 0);
    expect_register(phase, "STATUS", REG_STATUS, 32'h3);
    expect_register(phase, "IRQ_ENABLE", REG_IRQ_ENABLE, 0);
    expect_register(phase, "SCRUB_RATE", REG_SCRUB_RATE, SCRUB_RATE_RESET);
    expect_register(phase, "DEF_ADDR", REG_DEF_ADDR, 0);
    expect_register(phase, "DEF_DATA", REG_DEF_DATA, 0);
    expect_register(phase, "DEF_STATUS", REG_DEF_STATUS, 0);
    expect_register(phase, "OVF_COUNT", REG_OVF_COUNT, 0);
    expect_register(phase, "ACL_OVF_COUNT", REG_ACL_OVF_COUNT, 0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_register(phase, $sformatf("CLASS_CFG %0d", c),
                      REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c), 0);
      expect_register(phase, $sformatf("CLASS_OCC %0d", c),
                      REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), 0);
    end
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      expect_register(phase, $sformatf("ACL_CFG %0d", c),
                      REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_CFG_OFF), 0);
      expect_register(phase, $sformatf("ACL_OCC %0d", c),
                      REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_OCC_OFF), 0);
      expect_register(phase, $sformatf("ACL_LEN %0d", c),
                      REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + REG_ACL_LEN_OFF), 0);
    end
    for (int b = 0; b < NUM_BANKS; b++)
      expect_register(phase, $sformatf("BANK_OWNER %0d", b), REG_OWNER_BASE + 12'(4 * b), 0);
    for (int n = 0; n < RANGE_CHECKERS; n++) begin
      expect_register(phase, $sformatf("SRC_RANGE %0d", n), REG_SRC_RANGE_BASE + 12'(4 * n),
                      32'h0000_ffff);
      expect_register(phase, $sformatf("DST_RANGE %0d", n), REG_DST_RANGE_BASE + 12'(4 * n),
                      32'h0000_ffff);
    end
    if (tb_top_tests.h.irq) tb_top_tests.h.fail($sformatf("%s: irq high after reset", phase));
  endtask

  // Single-bit errors in a slot of every row of the route banks and in the
  // default entries that hold a route, double-bit errors in empty slots of
  // IPv4 banks and in empty default entries, so that every search in flight
  // reads errors of both kinds
  // The single-bit flip of each route-bank row, by model row number
  int flip_way[int];
  int flip_bit[int];
  bit [SLOT_BITS-1:0] flip_clean[int];

  task automatic inject_errors();
    int single, double;
    single = 0;
    double = 0;
    flip_way.delete();
    flip_bit.delete();
    flip_clean.delete();
    @(negedge tb_top_tests.h.clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (tb_top_tests.h.bank_owner[b] < 0) continue;
      for (int set = 0; set < SETS; set++) begin
        bit [ROW_BITS-1:0] row;
        int way, first;
        tb_top_tests.h.bd_read_row(b, set, row);
        way = $urandom_range(WAYS - 1);
        for (int w = 0; w < WAYS; w++) begin
          int other;
          other = (way + 1 + w) % WAYS;
          if (tb_top_tests.h.bank_owner[b] < FAMILY_CLASSES && other != way &&
              !row[other*SLOT_BITS+SLOT_VALID_BIT]) begin
            first = $urandom_range(SLOT_BITS - 1);
            row[other*SLOT_BITS+first] ^= 1'b1;
            row[other*SLOT_BITS+(first+1+$urandom_range(SLOT_BITS-2))%SLOT_BITS] ^= 1'b1;
            double++;
            break;
          end
        end
        flip_way[b*SETS+set] = way;
        flip_bit[b*SETS+set] = $urandom_range(SLOT_BITS - 1);
        flip_clean[b*SETS+set] = row[way*SLOT_BITS+:SLOT_BITS];
        row[way*SLOT_BITS+flip_bit[b*SETS+set]] ^= 1'b1;
        single++;
        tb_top_tests.h.bd_write_row(b, set, row);

        // Each backdoor access takes one #0, and Verilator stops a time step
        // after 10,000 of them, so a full-size bank is spread over cycles
        if (set % 1024 == 1023) @(negedge tb_top_tests.h.clk);
      end
    end
    for (int vrf = 0; vrf <= tb_top_tests.h.search_vrf_max; vrf++)
      for (int family = 0; family < 2; family++) begin
        bit [DEF_BITS-1:0] entry;
        int first;
        tb_top_tests.h.bd_read_def(family, vrf, entry);
        first = $urandom_range(DEF_BITS - 1);
        entry[first] ^= 1'b1;
        if (tb_top_tests.h.model.present(make_key(family, vrf, 0, '0))) single++;
        else begin
          entry[(first+1+$urandom_range(DEF_BITS-2))%DEF_BITS] ^= 1'b1;
          double++;
        end
        tb_top_tests.h.bd_write_def(family, vrf, entry);
      end
    $display("[%0d] injected %0d single-bit and %0d double-bit errors", tb_top_tests.h.cycle, single,
             double);
    if (single == 0 || double == 0)
      tb_top_tests.h.fail($sformatf("errors of both kinds wanted, injected %0d single-bit and %0d double-bit",
                                    single, double));
  endtask

  // Values other than the reset values, written before each mid-traffic
  // reset and read back, so that the check after the reset means something
  localparam logic [31:0] IRQ_ENABLE_ALL = 32'h0000_0007;
  localparam logic [31:0] SCRUB_RATE_SET = 32'd384;
  localparam logic [31:0] DEF_DATA_SET = 32'h8000_0005;
  localparam logic [31:0] DEF_ADDR_SET = 32'h0001_0002;
  localparam int DEF_READ_VRF = 1;
  localparam int DEF_WAIT = 25_000;
  localparam int FAULT_WAIT = 20_000;

  int registers_set = 0;

  task automatic set_register(string phase, string name, logic [11:0] addr, logic [31:0] value);
    tb_top_tests.h.write_ok(addr, value);
    read_expect(phase, name, addr, value);
    registers_set++;
  endtask

  function automatic logic [11:0] acl_register(int c, int offset);
    return REG_ACL_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + offset);
  endfunction

  // ACL class registers, written while the engine is disabled and idle. The
  // classes stay disabled, so the enable check ignores their fields.
  task automatic set_acl_layout(string phase);
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      set_register(phase, $sformatf("ACL_CFG %0d", c), acl_register(c, REG_ACL_CFG_OFF),
                   32'h0000_000e | 32'(c % 2));
      set_register(phase, $sformatf("ACL_LEN %0d", c), acl_register(c, REG_ACL_LEN_OFF),
                   {8'(V4_BITS), 8'd1, 8'(V4_BITS), 8'(c + 1)});
    end
  endtask

  // The class plan and bank owners as configure wrote them
  task automatic check_layout(string phase);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [31:0] value;
      value = '0;
      if (tb_top_tests.h.model.classes[c].enabled)
        value = {1'b1, 7'b0, 8'(tb_top_tests.h.model.classes[c].p),
                 8'(tb_top_tests.h.model.classes[c].max_len),
                 8'(tb_top_tests.h.model.classes[c].min_len)};
      read_expect(phase, $sformatf("CLASS_CFG %0d", c), REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c),
                  value);
    end
    for (int b = 0; b < NUM_BANKS; b++)
      if (tb_top_tests.h.bank_owner[b] >= 0)
        read_expect(phase, $sformatf("BANK_OWNER %0d", b), REG_OWNER_BASE + 12'(4 * b),
                    {1'b1, 28'b0, 3'(tb_top_tests.h.bank_owner[b])});
  endtask

  // Registers that may be written with the engine enabled and busy
  task automatic set_registers(string phase);
    logic [31:0] status;
    int start;
    set_register(phase, "IRQ_ENABLE", REG_IRQ_ENABLE, IRQ_ENABLE_ALL);
    set_register(phase, "SCRUB_RATE", REG_SCRUB_RATE, SCRUB_RATE_SET);

    // The IPv4 default entry of VRF 1 is empty and holds a double-bit error,
    // so reading it leaves error class 2 (uncorrectable) in DEF_STATUS
    set_register(phase, "DEF_ADDR", REG_DEF_ADDR, DEF_READ_VRF);
    tb_top_tests.h.write_ok(REG_DEF_CMD, 1);
    start = tb_top_tests.h.cycle;
    do tb_top_tests.h.read_ok(REG_DEF_STATUS, status);
    while (status[0] && tb_top_tests.h.cycle - start < DEF_WAIT);
    if (status != 32'h0000_0004)
      tb_top_tests.h.fail($sformatf("%s: DEF_STATUS %08h after reading a default entry with a double-bit error, expected 00000004",
                                    phase, status));
    set_register(phase, "DEF_DATA", REG_DEF_DATA, DEF_DATA_SET);
    set_register(phase, "DEF_ADDR", REG_DEF_ADDR, DEF_ADDR_SET);

    for (int n = 0; n < RANGE_CHECKERS; n++) begin
      tb_top_tests.h.write_checker(wtn_acl_pkg::POOL_SPORT, n, n + 1, 'h1000 + n);
      read_expect(phase, $sformatf("SRC_RANGE %0d", n), REG_SRC_RANGE_BASE + 12'(4 * n),
                  {16'('h1000 + n), 16'(n + 1)});
      tb_top_tests.h.write_checker(wtn_acl_pkg::POOL_DPORT, n, n + 2, 'h2000 + n);
      read_expect(phase, $sformatf("DST_RANGE %0d", n), REG_DST_RANGE_BASE + 12'(4 * n),
                  {16'('h2000 + n), 16'(n + 2)});
      registers_set += 2;
    end
  endtask

  // The fault queue takes an uncorrectable slot once repair has read it
  task automatic wait_fault();
    logic [31:0] stat;
    int start;
    start = tb_top_tests.h.cycle;
    do begin
      repeat (64) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
    end while (stat == 0 && tb_top_tests.h.cycle - start < FAULT_WAIT);
  endtask

  // The state that the reset must clear, present just before it
  task automatic require_error_state(string phase);
    logic [31:0] corrected, uncorrectable, fault_stat, irq_status;
    tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_CORRECTED), corrected);
    tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_UNCORR), uncorrectable);
    tb_top_tests.h.read_ok(REG_FAULT_STAT, fault_stat);
    tb_top_tests.h.read_ok(REG_IRQ_STATUS, irq_status);
    $display("[%0d] %s, before the reset: CORRECTED %0d, UNCORRECTABLE %0d, FAULT_STAT %08h, IRQ_STATUS %08h",
             tb_top_tests.h.cycle, phase, corrected, uncorrectable, fault_stat, irq_status);
    if (corrected == 0 || uncorrectable == 0 || fault_stat == 0 || irq_status == 0)
      tb_top_tests.h.fail($sformatf("%s: CORRECTED, UNCORRECTABLE, FAULT_STAT and IRQ_STATUS must all be nonzero before the reset",
                                    phase));
  endtask

  // irq in the last cycle before each reset edge
  logic irq_before_reset = 0;
  bit in_reset = 0;

  always @(posedge tb_top_tests.h.clk) begin
    if (!tb_top_tests.h.rst_n && !in_reset) irq_before_reset = tb_top_tests.h.irq;
    in_reset = !tb_top_tests.h.rst_n;
  end

  // Hold rst_n low for one rising edge, then offer a search, a command and a
  // STATUS read in the first cycle after it, or leave every input idle
  task automatic edge_reset(bit access);
    int edges_before;
    edges_before = low_edges;
    tb_top_tests.h.reset_dut(1);

    // reset_dut releases rst_n at a falling edge, where the drivers still
    // see it low, so the first-cycle transfers are set up just after that
    #1;
    edge_release = tb_top_tests.h.cycle;
    edge_resets++;
    if (low_edges - edges_before != 1)
      tb_top_tests.h.fail($sformatf("reset held for %0d rising edges, not one", low_edges - edges_before));
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.ecc_mode = 0;
    tb_top_tests.h.model.rows_known = 1;
    tb_top_tests.h.search_taken = 0;
    tb_top_tests.h.s_search_valid = 0;
    tb_top_tests.h.s_cmd_tvalid = 0;
    if (access) begin
      cmd_t cmd;
      tb_top_tests.h.s_search_valid = 1;
      tb_top_tests.h.s_search_family = 0;
      tb_top_tests.h.s_search_vrf = 0;
      tb_top_tests.h.s_search_addr = random_addr(0);
      tb_top_tests.h.s_search_tag = 16'(tb_top_tests.h.search_tag++);
      tb_top_tests.h.s_search_src_addr = 0;
      tb_top_tests.h.s_search_proto = 0;
      tb_top_tests.h.s_search_sport = 0;
      tb_top_tests.h.s_search_dport = 0;
      tb_top_tests.h.s_search_l4_valid = 0;
      tb_top_tests.h.s_search_acl_id = 0;
      cmd = route_cmd(OP_INSERT, 0, 1, V4_BITS / 2, random_addr(0), 3, tb_top_tests.h.next_tag());
      tb_top_tests.h.cmd_current = cmd;
      tb_top_tests.h.cmd_beat = 0;
      tb_top_tests.h.cmd_busy = 1;
      tb_top_tests.h.cmd_taken = 0;
      tb_top_tests.h.s_cmd_tvalid = 1;
      tb_top_tests.h.s_cmd_tdata = cmd.beats[0];
      tb_top_tests.h.s_cmd_tlast = cmd.lasts[0];
      tb_top_tests.h.axil_lock = 1;
      tb_top_tests.h.s_axil_arvalid = 1;
      tb_top_tests.h.s_axil_araddr = REG_STATUS;
      tb_top_tests.h.s_axil_rready = 1;
    end
  endtask

  // The transfers offered in the first cycle after the reset. s_axil is
  // served from that cycle, so the STATUS read is accepted in cycle 0 and
  // returns STATUS as it stands in cycle 1. The init sweep is still running,
  // so sweeping is set, and the engine is disabled with nothing in flight, so
  // idle is set too.
  // s_search and s_cmd take their transfers once the init sweep has ended.
  // No latency is given for rvalid, so it gets a bound.
  localparam int READ_DATA_LIMIT = 8;
  localparam logic [31:0] FIRST_STATUS = 32'h0000_000A;

  task automatic first_cycle_transfers();
    int search_at, cmd_at, read_at, data_at;
    logic [31:0] status;
    logic [1:0] resp;
    search_at = -1;
    cmd_at = -1;
    read_at = -1;
    data_at = -1;
    fork
      begin
        do begin
          @(posedge tb_top_tests.h.clk);
          if (tb_top_tests.h.s_axil_arvalid && tb_top_tests.h.s_axil_arready) read_at = tb_top_tests.h.cycle;
        end while (read_at < 0 && tb_top_tests.h.cycle - edge_release < 2000);
        tb_top_tests.h.s_axil_arvalid <= 0;
        if (read_at >= 0) begin
          while (!tb_top_tests.h.s_axil_rvalid && tb_top_tests.h.cycle - read_at < 2000)
            @(posedge tb_top_tests.h.clk);
          if (tb_top_tests.h.s_axil_rvalid) begin
            data_at = tb_top_tests.h.cycle;
            status = tb_top_tests.h.s_axil_rdata;
            resp = tb_top_tests.h.s_axil_rresp;
          end
        end
        @(negedge tb_top_tests.h.clk);
        tb_top_tests.h.s_axil_rready <= 0;
        tb_top_tests.h.axil_lock = 0;
      end
      begin
        while ((search_at < 0 || cmd_at < 0) && tb_top_tests.h.cycle - edge_release < FIRST_READY + 2000)
        begin
          @(posedge tb_top_tests.h.clk);
          if (search_at < 0 && tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready)
            search_at = tb_top_tests.h.cycle;
          if (cmd_at < 0 && tb_top_tests.h.s_cmd_tvalid && tb_top_tests.h.s_cmd_tready)
            cmd_at = tb_top_tests.h.cycle;
        end
      end
    join
    $display("[%0d] first-cycle transfers: STATUS read accepted in cycle %0d, data in cycle %0d, search %0d and command %0d cycles after release",
             tb_top_tests.h.cycle, read_at - edge_release, data_at - edge_release,
             search_at - edge_release, cmd_at - edge_release);
    if (read_at < 0)
      tb_top_tests.h.fail("STATUS read offered in the first cycle after reset never accepted");
    else if (read_at != edge_release)
      tb_top_tests.h.fail($sformatf("STATUS read offered in the first cycle after reset accepted in cycle %0d, not 0",
                                    read_at - edge_release));
    if (read_at >= 0 && data_at < 0)
      tb_top_tests.h.fail("STATUS read in the first cycle after reset: rvalid never came");
    else if (data_at >= 0) begin
      if (data_at - read_at > READ_DATA_LIMIT)
        tb_top_tests.h.fail($sformatf("STATUS read in the first cycle after reset: rvalid %0d cycles after the address, limit %0d",
                                      data_at - read_at, READ_DATA_LIMIT));
      if (resp != 2'b00 || status != FIRST_STATUS)
        tb_top_tests.h.fail($sformatf("STATUS read in the first cycle after reset returned %08h resp %0d, expected %08h OKAY",
                                      status, resp, FIRST_STATUS));
    end
    if (search_at - edge_release != FIRST_READY || cmd_at - edge_release != FIRST_READY)
      tb_top_tests.h.fail($sformatf("search accepted in cycle %0d and command in cycle %0d after reset, expected both in cycle %0d",
                                    search_at - edge_release, cmd_at - edge_release, FIRST_READY));
  endtask

  // Slots that the reset must forget, noted just before it: the head of the
  // fault queue, which is also in the known-poison list, and a single-bit
  // slot that repair has already corrected
  fault_entry_t noted_fault;
  int noted_row;
  int noted_way;
  int noted_bit;

  task automatic note_slots(string phase);
    logic [31:0] head;
    int repaired[$];
    int reads;
    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    noted_fault = fault_of(head);
    if (!head[31] || noted_fault.kind != FAULT_UNCORR)
      tb_top_tests.h.fail($sformatf("%s: FAULT_HEAD %08h before the reset, an UNCORR entry wanted",
                                    phase, head));
    reads = 0;
    @(negedge tb_top_tests.h.clk);
    foreach (flip_way[r]) begin
      bit [ROW_BITS-1:0] row;
      tb_top_tests.h.bd_read_row(r / SETS, r % SETS, row);
      if (row[flip_way[r]*SLOT_BITS+:SLOT_BITS] == flip_clean[r]) repaired.push_back(r);
      if (++reads % 1024 == 0) @(negedge tb_top_tests.h.clk);
    end
    noted_row = -1;
    if (repaired.size() == 0)
      tb_top_tests.h.fail($sformatf("%s: no single-bit flip repaired before the reset", phase));
    else begin
      noted_row = repaired[$urandom_range(repaired.size() - 1)];
      noted_way = flip_way[noted_row];
      noted_bit = flip_bit[noted_row];
    end
  endtask

  // A search address that reads the given row of a bank or default entry
  task automatic search_for(int bank, int set, output bit family, output int vrf,
                            output addr_t addr);
    int rows[$];
    if (bank >= NUM_BANKS) begin
      family = bank - NUM_BANKS;
      vrf = set;
      addr = random_addr(family);
      return;
    end
    family = tb_top_tests.h.bank_owner[bank] >= FAMILY_CLASSES;
    for (int tries = 0; tries < 1_000_000; tries++) begin
      vrf = $urandom_range(3);
      addr = random_addr(family);
      tb_top_tests.h.model.search_rows(family, vrf, addr, rows);
      foreach (rows[i]) if (rows[i] == bank * SETS + set) return;
    end
    tb_top_tests.h.fail($sformatf("no search address reads bank %0d set %0d", bank, set));
  endtask

  // After the reset the same two faults are made again. The sweeps wrote
  // both slots since they were listed or remembered, so the double-bit slot
  // must enter the fault queue again and the single-bit slot must be
  // repaired as a fresh flip, not listed as stuck.
  localparam int REPAIR_LIMIT = 4096;

  task automatic faults_after_reset(string phase);
    bit [ROW_BITS-1:0] row;
    bit [DEF_BITS-1:0] entry, def_clean;
    bit [SLOT_BITS-1:0] slot_clean;
    bit fault_family, flip_family;
    int fault_vrf, flip_vrf, first, start;
    addr_t fault_addr, flip_addr;
    logic [31:0] stat, head, value;
    bit single, repaired;
    layout();
    tb_top_tests.h.configure();
    tb_top_tests.h.ecc_mode = 1;
    single = noted_row >= 0 && !(noted_row == noted_fault.bank * SETS + noted_fault.set &&
                                 noted_way == noted_fault.way);

    @(negedge tb_top_tests.h.clk);
    first = $urandom_range(SLOT_BITS - 1);
    if (noted_fault.bank < NUM_BANKS) begin
      tb_top_tests.h.bd_read_row(noted_fault.bank, noted_fault.set, row);
      row[noted_fault.way*SLOT_BITS+first] ^= 1'b1;
      row[noted_fault.way*SLOT_BITS+(first+1+$urandom_range(SLOT_BITS-2))%SLOT_BITS] ^= 1'b1;
      tb_top_tests.h.bd_write_row(noted_fault.bank, noted_fault.set, row);
    end else begin
      tb_top_tests.h.bd_read_def(noted_fault.bank - NUM_BANKS, noted_fault.set, def_clean);
      entry = def_clean;
      first = $urandom_range(DEF_BITS - 1);
      entry[first] ^= 1'b1;
      entry[(first+1+$urandom_range(DEF_BITS-2))%DEF_BITS] ^= 1'b1;
      tb_top_tests.h.bd_write_def(noted_fault.bank - NUM_BANKS, noted_fault.set, entry);
    end
    if (single) begin
      tb_top_tests.h.bd_read_row(noted_row / SETS, noted_row % SETS, row);
      slot_clean = row[noted_way*SLOT_BITS+:SLOT_BITS];
      row[noted_way*SLOT_BITS+noted_bit] ^= 1'b1;
      tb_top_tests.h.bd_write_row(noted_row / SETS, noted_row % SETS, row);
    end

    $display("[%0d] %s: double-bit error again in bank %0d set %0d way %0d, single-bit in row %0d way %0d bit %0d",
             tb_top_tests.h.cycle, phase, noted_fault.bank, noted_fault.set, noted_fault.way,
             single ? noted_row : -1, noted_way, noted_bit);
    search_for(noted_fault.bank, noted_fault.set, fault_family, fault_vrf, fault_addr);
    if (single) search_for(noted_row / SETS, noted_row % SETS, flip_family, flip_vrf, flip_addr);
    for (int i = 0; i < 4; i++) begin
      tb_top_tests.h.search_now(fault_family, fault_vrf, fault_addr);
      if (single) tb_top_tests.h.search_now(flip_family, flip_vrf, flip_addr);
    end

    start = tb_top_tests.h.cycle;
    do begin
      repeat (32) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
      repaired = 1;
      if (single) begin
        @(negedge tb_top_tests.h.clk);
        tb_top_tests.h.bd_read_row(noted_row / SETS, noted_row % SETS, row);
        repaired = row[noted_way*SLOT_BITS+:SLOT_BITS] == slot_clean;
      end
    end while ((stat[4:0] == 0 || !repaired) && tb_top_tests.h.cycle - start < REPAIR_LIMIT + 256);
    tb_top_tests.h.quiesce();

    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    if (stat != 1 || head != {1'b1, 2'(FAULT_UNCORR), 5'(noted_fault.bank), 8'(noted_fault.way),
                              16'(noted_fault.set)})
      tb_top_tests.h.fail($sformatf("%s, after the reset: FAULT_STAT %08h FAULT_HEAD %08h, expected one UNCORR entry of bank %0d set %0d way %0d as before it",
                                    phase, stat, head, noted_fault.bank, noted_fault.set,
                                    noted_fault.way));
    if (!repaired)
      tb_top_tests.h.fail($sformatf("%s, after the reset: bank %0d set %0d way %0d bit %0d not repaired within %0d cycles",
                                    phase, noted_row / SETS, noted_row % SETS, noted_way, noted_bit,
                                    REPAIR_LIMIT));
    read_expect(phase, "COUNTER STUCK", REG_CNT_BASE + 12'(4 * CNT_STUCK), 0);
    read_expect(phase, "COUNTER DROPPED", REG_CNT_BASE + 12'(4 * CNT_DROPPED), 0);
    read_expect(phase, "IRQ_STATUS", REG_IRQ_STATUS, 1);
    tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_ERR_RESULTS), value);
    if (value == 0) tb_top_tests.h.fail($sformatf("%s: ERR_RESULTS 0 after searches of a double-bit slot", phase));

    // A default entry is not a slot, so only a bank slot is counted here
    tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_UNCORR), value);
    if (noted_fault.bank < NUM_BANKS && value == 0)
      tb_top_tests.h.fail($sformatf("%s: UNCORRECTABLE 0 after a double-bit read", phase));
    if (single) begin
      tb_top_tests.h.read_ok(REG_CNT_BASE + 12'(4 * CNT_REPAIRS), value);
      if (value == 0) tb_top_tests.h.fail($sformatf("%s: REPAIRS 0 after a repaired flip", phase));
    end

    // Leave the next round an empty fault queue, clean default entries and
    // a disabled engine
    tb_top_tests.h.write_ok(REG_FAULT_POP, 1);
    if (noted_fault.bank >= NUM_BANKS) begin
      @(negedge tb_top_tests.h.clk);
      tb_top_tests.h.bd_write_def(noted_fault.bank - NUM_BANKS, noted_fault.set, def_clean);
    end
    tb_top_tests.h.disable_engine();
    tb_top_tests.h.ecc_mode = 0;
  endtask

  // DELETE or MODIFY of a committed route. Inserts are left out while slots
  // hold double-bit errors, because the model cannot tell which rows have room.
  task automatic edge_update();
    key_t key;
    if (tb_top_tests.h.model.route_list.size() == 0) return;
    key = tb_top_tests.h.model.random_route();
    if (key_len(key) != 0 && $urandom_range(1))
      tb_top_tests.h.delete_route(key_family(key), key_vrf(key), key_len(key), key_addr(key));
    else tb_top_tests.h.modify(key_family(key), key_vrf(key), key_len(key), key_addr(key), $urandom);
  endtask

  // Routes of the rounds, with defaults in VRF 0 only
  task automatic edge_load(int count);
    tb_top_tests.h.insert(0, 0, 0, '0, 10);
    tb_top_tests.h.insert(1, 0, 0, '0, 11);
    for (int i = 0; i < count; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), $urandom_range(EDGE_V4_MIN, V4_BITS),
                            random_addr(0), $urandom);
      if (i % 4 == 0)
        tb_top_tests.h.insert(1, $urandom_range(3), $urandom_range(EDGE_V6_MIN, V6_MAX),
                              random_addr(1), $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
  endtask

  initial if ($test$plusargs("top_reset_edge")) begin
    int zero[NUM_COUNTERS_ACL];
    string which;
    which = "all";
    void'($value$plusargs("CASE=%s", which));
    foreach (zero[n]) zero[n] = 0;
    tb_top_tests.h.max_cycles = 2_000_000;
    tb_top_tests.h.search_vrf_max = 3;
    tb_top_tests.h.search_v6_pct = 25;

    // Power-up: rst_n starts low and is released after the first rising edge
    @(posedge tb_top_tests.h.clk);
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.rst_n <= 1;
    #1;
    edge_release = tb_top_tests.h.cycle;
    edge_resets++;
    if (low_edges != 1)
      tb_top_tests.h.fail($sformatf("power-up reset held for %0d rising edges, not one", low_edges));
    tb_top_tests.h.wait_init();
    repeat (20) @(posedge tb_top_tests.h.clk);
    check_reset_state("power-up", zero);

    // A scrub state left from before the reset would end a pass early. The
    // wait is cheap only at the reduced size.
`ifdef WTN_REDUCED
    while (tb_top_tests.h.cycle - edge_release < FIRST_PASS - 48) @(posedge tb_top_tests.h.clk);
    expect_counter("power-up, late", CNT_SCRUB_PASS, 0);
`endif

    // Resets in mid-traffic with errors in flight, alternately with every
    // input idle after them and with transfers in the first cycle after them
    if (which != "power")
      for (int round = 0; round < EDGE_ROUNDS; round++) begin
        int counts[NUM_COUNTERS_ACL];
        int searches, hits, errors;
        int statuses[NUM_STATUS];
        bit access;
        string phase;
        access = round % 2;
        phase = $sformatf("round %0d, idle inputs", round);
        if (access) phase = $sformatf("round %0d, first-cycle transfers", round);
        layout();
        set_acl_layout(phase);
        tb_top_tests.h.configure();
        check_layout(phase);
        tb_top_tests.h.search_rate = 60;
        edge_load(EDGE_LOAD);
        tb_top_tests.h.ecc_mode = 1;
        tb_top_tests.h.model.rows_known = 0;
        tb_top_tests.h.search_rate = 100;
        tb_top_tests.h.search_hit_pct = 80;
        tb_top_tests.h.result_ready_pct = round % 3 == 2 ? 60 : 100;
        repeat (RESULT_LATENCY + 4) @(posedge tb_top_tests.h.clk);
        inject_errors();
        set_registers(phase);
        wait_fault();
        for (int i = 0; i < 8; i++) edge_update();
        repeat (RESULT_LATENCY * 2) @(posedge tb_top_tests.h.clk);
        require_error_state(phase);
        note_slots(phase);
        repeat ($urandom_range(20)) @(posedge tb_top_tests.h.clk);
        edge_reset(access);
        if (irq_before_reset !== 1'b1)
          tb_top_tests.h.fail($sformatf("%s: irq %b before the reset edge, with IRQ_STATUS set and every bit enabled",
                                        phase, irq_before_reset));
        tb_top_tests.h.result_ready_pct = 100;
        searches = tb_top_tests.h.searches_accepted;
        hits = tb_top_tests.h.hits_seen;
        errors = tb_top_tests.h.errors_seen;
        statuses = tb_top_tests.h.status_count;
        if (access) first_cycle_transfers();
        tb_top_tests.h.wait_init();
        tb_top_tests.h.quiesce();
        repeat (20) @(posedge tb_top_tests.h.clk);

        // Counts after the reset, from what the test drove. The engine is
        // disabled, so the one search of a first-cycle round misses without
        // reading a bank and the one command completes DISABLED, taking no
        // maintenance cycle.
        counts = zero;
        if (access) begin
          counts[CNT_SEARCHES] = 1;
          counts[CNT_CMD_STATUS+ST_DISABLED] = 1;
        end

        // The harness tallies of the same traffic, as a cross-check
        if (tb_top_tests.h.searches_accepted - searches != counts[CNT_SEARCHES] ||
            tb_top_tests.h.hits_seen != hits || tb_top_tests.h.errors_seen != errors)
          tb_top_tests.h.fail($sformatf("%s: harness saw %0d searches, %0d hits, %0d errors after the reset, expected %0d, 0, 0",
                                        phase, tb_top_tests.h.searches_accepted - searches,
                                        tb_top_tests.h.hits_seen - hits,
                                        tb_top_tests.h.errors_seen - errors, counts[CNT_SEARCHES]));
        for (int s = 0; s < NUM_STATUS; s++)
          if (tb_top_tests.h.status_count[s] - statuses[s] != counts[CNT_CMD_STATUS+s])
            tb_top_tests.h.fail($sformatf("%s: harness saw %0d completions of status %0d after the reset, expected %0d",
                                          phase, tb_top_tests.h.status_count[s] - statuses[s], s,
                                          counts[CNT_CMD_STATUS+s]));
        check_reset_state(phase, counts);
        faults_after_reset(phase);
      end
    $display("one-edge resets %0d, registers set before them %0d, registers checked against their reset values %0d",
             edge_resets, registers_set, registers_checked);
    tb_top_tests.h.finish();
  end
endmodule
