// Registers, counters, occupancy, enable rules and the default window
module top_mgmt;
  import wtn_tb_pkg::*;

  // Layout figures for the enable check and the working layout
`ifdef WTN_REDUCED
  localparam int LOW_MIN = 2;
  localparam int LOW_MAX = 6;
  localparam int LOW_P = 5;
  localparam int HIGH_MAX = 8;
  localparam int LONG_LEN = 2;
  localparam int LEAF_LEN = 6;
  localparam int DEF_VRF = 1;
  localparam int MIN_MAINT = 240;
  localparam bit REDUCED = 1;
`else
  localparam int LOW_MIN = 16;
  localparam int LOW_MAX = 24;
  localparam int LOW_P = 16;
  localparam int HIGH_MAX = 32;
  localparam int LONG_LEN = 8;
  localparam int LEAF_LEN = 24;
  localparam int DEF_VRF = 5;
  localparam int MIN_MAINT = 400;
  localparam bit REDUCED = 0;
`endif

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    tb_top_tests.h.read_ok(addr, data);
    if ((data & mask) != (value & mask))
      tb_top_tests.h.fail($sformatf("register %03h reads %08h, expected %08h (mask %08h)", addr, data, value,
                       mask));
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, logic [1:0] resp,
                              logic [3:0] strb = 4'hf);
    logic [1:0] seen;
    tb_top_tests.h.write32(addr, data, seen, strb);
    if (seen != resp) tb_top_tests.h.fail($sformatf("write %03h answered %0d, expected %0d", addr, seen, resp));
  endtask

  task automatic expect_read_resp(logic [11:0] addr, logic [1:0] resp);
    logic [31:0] data;
    logic [1:0] seen;
    tb_top_tests.h.read32(addr, data, seen);
    if (seen != resp) tb_top_tests.h.fail($sformatf("read %03h answered %0d, expected %0d", addr, seen, resp));
  endtask

  function automatic logic [31:0] class_word(int c);
    return {1'b1, 7'b0, 8'(tb_top_tests.h.model.classes[c].p), 8'(tb_top_tests.h.model.classes[c].max_len),
            8'(tb_top_tests.h.model.classes[c].min_len)};
  endfunction

  // Every class occupancy register against a backdoor count
  task automatic check_occupancy();
    logic [31:0] occupancy;
    int counted;
    tb_top_tests.h.quiesce();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tb_top_tests.h.count_class_slots(c, counted);
      tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), occupancy);
      if (occupancy != counted)
        tb_top_tests.h.fail($sformatf("CLASS_OCC %0d = %0d, backdoor counts %0d", c, occupancy, counted));
      if (tb_top_tests.h.model.classes[c].enabled)
        $display("[%0d] class %0d: CLASS_OCC %0d, backdoor %0d, model at most %0d", tb_top_tests.h.cycle, c,
                 occupancy, counted, tb_top_tests.h.model.class_slots[c]);
    end
  endtask

  task automatic reset_values();
    expect_read(REG_ID, ID_VALUE);
    expect_read(REG_CTRL, 0);
    expect_read(REG_STATUS, 32'h3, 32'hff1f);
    expect_read(REG_PARAM0, {8'(VRF_BITS), 8'(WAYS), 8'(SET_BITS), 8'(NUM_BANKS)});
    expect_read(REG_PARAM1, {8'(RESULT_LATENCY), 8'(NH_BITS), 16'(OVF_DEPTH)});
    expect_read(REG_IRQ_STATUS, 0);
    expect_read(REG_IRQ_ENABLE, 0);
    expect_read(REG_SCRUB_RATE, SCRUB_RATE_RESET);
    expect_read(REG_FAULT_STAT, 0);
    expect_read(REG_FAULT_HEAD, 0);
    expect_read(REG_DEF_ADDR, 0);
    expect_read(REG_DEF_DATA, 0);
    expect_read(REG_DEF_STATUS, 0);
    expect_read(REG_OVF_COUNT, 0);
    expect_read(REG_VERSION, 32'h0001_0000);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_read(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c), 0);
      expect_read(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * c + 4), 0);
    end
    for (int b = 0; b < NUM_BANKS; b++) expect_read(REG_OWNER_BASE + 12'(4 * b), 0);
    for (int n = 0; n < NUM_COUNTERS; n++) expect_read(REG_CNT_BASE + 12'(4 * n), 0);
    if (tb_top_tests.h.irq) tb_top_tests.h.fail("irq high after reset");
  endtask

  task automatic access_rules();
    logic [11:0] unmapped[14] = '{12'h02C, 12'h054, 12'h0FC, 12'h108, 12'h10C, 12'h18C, 12'h1C0,
                                  12'h2FC, 12'h348, 12'h3FC, 12'h440, 12'h4C0, 12'h500, 12'hFFC};
    foreach (unmapped[i]) begin
      expect_read_resp(unmapped[i], DECERR);
      expect_write(unmapped[i], 32'h1, DECERR);
    end
    expect_write(REG_ID, 32'h0, SLVERR);
    expect_write(REG_STATUS, 32'h0, SLVERR);
    expect_write(REG_CNT_BASE, 32'h0, SLVERR);
    expect_write(REG_SCRUB_RATE, 32'd512, SLVERR, 4'b0111);
    expect_read(REG_SCRUB_RATE, SCRUB_RATE_RESET);
    expect_write(REG_SCRUB_RATE, 32'd128, OKAY);
    expect_read(REG_SCRUB_RATE, 128);
    expect_write(REG_SCRUB_RATE, SCRUB_RATE_RESET, OKAY);
    expect_write(REG_IRQ_ENABLE, 32'h7, OKAY);
    expect_read(REG_IRQ_ENABLE, 32'h7);
    if (tb_top_tests.h.irq) tb_top_tests.h.fail("irq high with nothing pending");
  endtask

  task automatic enable_check();
    logic [31:0] status;

    // Overlapping IPv4 classes
    expect_write(REG_CLASS_BASE, {1'b1, 7'b0, 8'(LOW_P), 8'(LOW_MAX), 8'(LOW_MIN)}, OKAY);
    expect_write(REG_CLASS_BASE + 16, {1'b1, 7'b0, 8'(LOW_MAX), 8'(HIGH_MAX), 8'(LOW_MAX)}, OKAY);
    expect_write(REG_OWNER_BASE, {1'b1, 28'b0, 3'd0}, OKAY);
    expect_write(REG_OWNER_BASE + 4, {1'b1, 28'b0, 3'd1}, OKAY);
    expect_write(REG_CTRL, 1, OKAY);
    repeat (SETS + 200) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (!status[2] || status[4]) tb_top_tests.h.fail($sformatf("overlap accepted, STATUS %08h", status));

    // A bank owned by a disabled class
    expect_write(REG_CTRL, 0, OKAY);
    expect_write(REG_CLASS_BASE + 16, 0, OKAY);
    expect_write(REG_CTRL, 1, OKAY);
    repeat (SETS + 200) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (!status[2] || status[4]) tb_top_tests.h.fail($sformatf("bank of a disabled class accepted, STATUS %08h", status));
    expect_write(REG_CTRL, 0, OKAY);
    expect_write(REG_OWNER_BASE + 4, 0, OKAY);

    // One IPv4 bank is below the density minimum: accepted with a warning
    expect_write(REG_CTRL, 1, OKAY);
    tb_top_tests.h.model.en_state = 2;
    tb_top_tests.h.wait_enabled(1);
    tb_top_tests.h.model.en_state = 1;
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (status[2] || !status[4] || status[8] != 1'b1)
      tb_top_tests.h.fail($sformatf("single-bank class: STATUS %08h, expected enabled with density_warn[0]",
                       status));
    expect_write(REG_CLASS_BASE, 0, SLVERR);
    expect_write(REG_OWNER_BASE + 4, {1'b1, 28'b0, 3'd0}, SLVERR);
    expect_read(REG_CLASS_BASE, {1'b1, 7'b0, 8'(LOW_P), 8'(LOW_MAX), 8'(LOW_MIN)});
    expect_read(REG_OWNER_BASE + 4, 0);
    tb_top_tests.h.disable_engine();
  endtask

  task automatic counters();
    int value;
    int searches, hits, results;
    int status_base[NUM_STATUS];
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.write_ok(REG_CNT_CLEAR, 1);
    searches = tb_top_tests.h.searches_accepted;
    hits = tb_top_tests.h.hits_seen;
    results = tb_top_tests.h.results_checked;
    foreach (status_base[s]) status_base[s] = tb_top_tests.h.status_count[s];
    tb_top_tests.h.search_rate = 70;
    for (int i = 0; i < 200; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), LEAF_LEN, random_addr(0), $urandom);
      if (i % 5 == 0) tb_top_tests.h.delete_route(0, 0, LEAF_LEN + 1, random_addr(0));
      if (tb_top_tests.h.cmd_queue.size() > 4) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.read_counter(CNT_SEARCHES, value);
    if (value != tb_top_tests.h.searches_accepted - searches)
      tb_top_tests.h.fail($sformatf("SEARCHES %0d, testbench counted %0d", value, tb_top_tests.h.searches_accepted - searches));
    tb_top_tests.h.read_counter(CNT_HITS, value);
    if (value != tb_top_tests.h.hits_seen - hits)
      tb_top_tests.h.fail($sformatf("HITS %0d, testbench counted %0d", value, tb_top_tests.h.hits_seen - hits));
    tb_top_tests.h.read_counter(CNT_ERR_RESULTS, value);
    if (value != 0) tb_top_tests.h.fail($sformatf("ERR_RESULTS %0d", value));
    for (int s = 0; s < NUM_STATUS; s++) begin
      tb_top_tests.h.read_counter(CNT_CMD_STATUS + s, value);
      if (value != tb_top_tests.h.status_count[s] - status_base[s])
        tb_top_tests.h.fail($sformatf("CMD status %0d counter %0d, testbench counted %0d", s, value,
                         tb_top_tests.h.status_count[s] - status_base[s]));
    end
    tb_top_tests.h.read_counter(CNT_MAINT_CMD, value);
    if (value < MIN_MAINT) tb_top_tests.h.fail($sformatf("MAINT_CMD %0d after 240 commands", value));
  endtask

  // Clearing enable during a long insert lets it finish
  task automatic disable_mid_command();
    logic [31:0] status;
    beat_t header;
    cpl_t cpl;
    addr_t long_addr;
    do long_addr = random_addr(0);
    while (tb_top_tests.h.model.present(make_key(0, 2, LONG_LEN, long_addr)));
    tb_top_tests.h.insert(0, 2, LONG_LEN, long_addr, 4321);
    tb_top_tests.h.insert(0, 2, LEAF_LEN, random_addr(0), 4322);
    wait (tb_top_tests.h.model.pending.size() > 0);
    repeat (20) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.model.en_state = 2;
    tb_top_tests.h.write_ok(REG_CTRL, 0);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.wait_enabled(0);
    tb_top_tests.h.model.en_state = 0;
    // The reduced class may have no room left, so FULL is a normal end there
    header = tb_top_tests.h.cpl_log[tb_top_tests.h.cpl_log.size()-2].beats[0];
    if (header[59:56] != ST_OK && !(REDUCED && header[59:56] == ST_FULL))
      tb_top_tests.h.fail($sformatf("insert running at the disable completed %0d", header[59:56]));
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (!status[1]) tb_top_tests.h.fail($sformatf("STATUS.idle low after disable, %08h", status));
    tb_top_tests.h.insert(0, 2, LEAF_LEN, random_addr(0), 1);
    tb_top_tests.h.last_cpl(cpl);
    if (cpl.beats[0][59:56] != ST_DISABLED) tb_top_tests.h.fail("command while disabled not DISABLED");

    // Searches while disabled miss
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 100;
    repeat (500) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.quiesce();

    // Re-enable with the same layout keeps the table
    tb_top_tests.h.enable(0);
    tb_top_tests.h.search_rate = 100;
    repeat (500) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.quiesce();
  endtask

  task automatic default_window();
    logic [31:0] value;
    tb_top_tests.h.quiesce();
    tb_top_tests.h.write_ok(REG_DEF_ADDR, {15'b0, 1'b1, 16'(DEF_VRF)});
    tb_top_tests.h.write_ok(REG_DEF_DATA, {1'b1, 11'b0, 20'(555)});
    tb_top_tests.h.write_ok(REG_DEF_CMD, 2);
    do tb_top_tests.h.read_ok(REG_DEF_STATUS, value); while (value[0]);
    tb_top_tests.h.model.add(make_key(1, DEF_VRF, 0, '0), 555 & ((1 << NH_BITS) - 1));
    tb_top_tests.h.write_ok(REG_DEF_DATA, 0);
    tb_top_tests.h.write_ok(REG_DEF_CMD, 1);
    do tb_top_tests.h.read_ok(REG_DEF_STATUS, value); while (value[0]);
    expect_read(REG_DEF_DATA, {1'b1, 11'b0, 20'(555)}, {1'b1, 11'b0, 20'((1 << NH_BITS) - 1)});
    expect_read(REG_DEF_STATUS, 0, 32'h7);
    for (int i = 0; i < 20; i++) tb_top_tests.h.search_now(1, DEF_VRF, random_addr(1));
    tb_top_tests.h.wait_results();
    expect_write(REG_DEF_CMD, 3, SLVERR);
    tb_top_tests.h.write_ok(REG_DEF_ADDR, {15'b0, 1'b0, 16'(VRFS)});
    expect_write(REG_DEF_CMD, 1, SLVERR);
    tb_top_tests.h.write_ok(REG_DEF_ADDR, {15'b0, 1'b0, 16'(DEF_VRF)});
    tb_top_tests.h.write_ok(REG_DEF_CMD, 1);
    do tb_top_tests.h.read_ok(REG_DEF_STATUS, value); while (value[0]);
    expect_read(REG_DEF_DATA, 0, 32'h8000_0000);
  endtask

  // Search handshakes by cycle, for counts over a stretch of cycles
  bit log_searches = 0;
  bit search_log[int];

  always @(posedge tb_top_tests.h.clk)
    if (log_searches) search_log[tb_top_tests.h.cycle] = tb_top_tests.h.s_search_valid &&
                                                         tb_top_tests.h.s_search_ready;

  function automatic int searches_between(int first, int last);
    int count = 0;
    for (int stamp = first; stamp <= last; stamp++)
      if (search_log.exists(stamp) && search_log[stamp]) count++;
    return count;
  endfunction

  // A write with address and data offered together and a read offered a
  // given number of cycles later, driven straight onto s_axil
  task automatic side_by_side(logic [11:0] write_addr, logic [31:0] write_data,
                              logic [11:0] read_addr, int offset, output logic [31:0] read_data,
                              output int response_cycle, output int read_cycle);
    bit aw_done, w_done, ar_done, b_done, r_done;
    int start;
    int guard;
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    b_done = 0;
    r_done = 0;
    guard = 0;
    wait (!tb_top_tests.h.axil_lock);
    tb_top_tests.h.axil_lock = 1;
    @(negedge tb_top_tests.h.clk);
    start = tb_top_tests.h.cycle;
    tb_top_tests.h.s_axil_bready <= 1;
    tb_top_tests.h.s_axil_rready <= 1;
    tb_top_tests.h.s_axil_awaddr <= write_addr;
    tb_top_tests.h.s_axil_wdata <= write_data;
    tb_top_tests.h.s_axil_wstrb <= 4'hf;
    tb_top_tests.h.s_axil_araddr <= read_addr;
    while (!(b_done && r_done)) begin
      tb_top_tests.h.s_axil_awvalid <= !aw_done;
      tb_top_tests.h.s_axil_wvalid <= !w_done;
      tb_top_tests.h.s_axil_arvalid <= !ar_done && tb_top_tests.h.cycle >= start + offset;
      @(posedge tb_top_tests.h.clk);
      if (tb_top_tests.h.s_axil_awvalid && tb_top_tests.h.s_axil_awready) aw_done = 1;
      if (tb_top_tests.h.s_axil_wvalid && tb_top_tests.h.s_axil_wready) w_done = 1;
      if (tb_top_tests.h.s_axil_arvalid && tb_top_tests.h.s_axil_arready) begin
        ar_done = 1;
        read_cycle = tb_top_tests.h.cycle;
      end
      if (tb_top_tests.h.s_axil_bvalid && !b_done) begin
        b_done = 1;
        response_cycle = tb_top_tests.h.cycle;
        if (tb_top_tests.h.s_axil_bresp != OKAY)
          tb_top_tests.h.fail($sformatf("write %03h answered %0d", write_addr, tb_top_tests.h.s_axil_bresp));
      end
      if (tb_top_tests.h.s_axil_rvalid && !r_done) begin
        r_done = 1;
        read_data = tb_top_tests.h.s_axil_rdata;
      end
      @(negedge tb_top_tests.h.clk);
      if (++guard > 300) $fatal(1, "TEST FAILED: s_axil write and read side by side stuck");
    end
    if (read_cycle != start + offset)
      tb_top_tests.h.fail($sformatf("side-by-side read taken in cycle %0d, not %0d", read_cycle,
                                    start + offset));
    tb_top_tests.h.s_axil_awvalid <= 0;
    tb_top_tests.h.s_axil_wvalid <= 0;
    tb_top_tests.h.s_axil_arvalid <= 0;
    tb_top_tests.h.s_axil_bready <= 0;
    tb_top_tests.h.s_axil_rready <= 0;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.axil_lock = 0;
  endtask

  // Reads beside writes of the same register, and SEARCHES beside CNT_CLEAR
  // under full search load, against the access timing rule
  task automatic access_timing();
    logic [31:0] old_value, new_value, seen;
    int response, read_at, previous;
    for (int offset = 0; offset < 3; offset++) begin
      tb_top_tests.h.read_ok(REG_SCRUB_RATE, old_value);
      new_value = (offset % 2) ? SCRUB_RATE_RESET : 32'd300;
      side_by_side(REG_SCRUB_RATE, new_value, REG_SCRUB_RATE, offset, seen, response, read_at);
      if (response != read_at - offset + 2)
        tb_top_tests.h.fail($sformatf("SCRUB_RATE response %0d cycles after the write", response - read_at + offset));
      if (seen != (read_at + 1 >= response ? new_value : old_value))
        tb_top_tests.h.fail($sformatf("SCRUB_RATE read %0d cycles into its write: %0d", offset, seen));
    end
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, SCRUB_RATE_RESET);

    tb_top_tests.h.search_rate = 100;
    search_log.delete();
    log_searches = 1;
    repeat (40) @(posedge tb_top_tests.h.clk);
    side_by_side(REG_CNT_CLEAR, 1, REG_CNT_BASE + 4 * CNT_SEARCHES, 3, seen, previous, read_at);
    if (seen != searches_between(previous, read_at))
      tb_top_tests.h.fail($sformatf("SEARCHES %0d after a clear, %0d accepted since", seen,
                                    searches_between(previous, read_at)));
    for (int offset = 0; offset < 4; offset++) begin
      repeat ($urandom_range(5, 30)) @(posedge tb_top_tests.h.clk);
      side_by_side(REG_CNT_CLEAR, 1, REG_CNT_BASE + 4 * CNT_SEARCHES, offset, seen, response,
                   read_at);
      if (seen != searches_between(read_at + 1 >= response ? response : previous, read_at))
        tb_top_tests.h.fail($sformatf("SEARCHES %0d read %0d cycles into a clear, expected %0d", seen,
                                      offset, searches_between(read_at + 1 >= response ? response :
                                                               previous, read_at)));
      previous = response;
    end
    if (searches_between(previous - 40, previous) < 20)
      tb_top_tests.h.fail("too few searches beside the clears");
    log_searches = 0;
    search_log.delete();
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.quiesce();
  endtask

  // Enable again while an insert from before the disable still runs
  task automatic reenable_mid_command();
    logic [31:0] status;
    addr_t long_addr;
    int first_tag;
    beat_t header;
    do long_addr = random_addr(0);
    while (tb_top_tests.h.model.present(make_key(0, 2, LONG_LEN, long_addr)));
    tb_top_tests.h.insert(0, 2, LONG_LEN, long_addr, 4331);
    tb_top_tests.h.insert(0, 2, LEAF_LEN, random_addr(0), 4332);
    wait (tb_top_tests.h.model.pending.size() > 0);
    first_tag = tb_top_tests.h.model.pending[0].tag;
    repeat (20) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.model.en_state = 2;
    tb_top_tests.h.write_ok(REG_CTRL, 0);
    tb_top_tests.h.write_ok(REG_CTRL, 1);
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (tb_top_tests.h.model.pending.size() == 0 || tb_top_tests.h.model.pending[0].tag != first_tag)
      tb_top_tests.h.fail("the insert ended before the enable; the case was not reached");
    if (!status[4] || status[3] || status[1])
      tb_top_tests.h.fail($sformatf("STATUS %08h right after enabling beside a running insert", status));
    tb_top_tests.h.model.en_state = 1;
    tb_top_tests.h.wait_cmds();
    header = tb_top_tests.h.cpl_log[tb_top_tests.h.cpl_log.size()-2].beats[0];
    if (header[59:56] != ST_OK && !(REDUCED && header[59:56] == ST_FULL))
      tb_top_tests.h.fail($sformatf("insert running at the re-enable completed %0d", header[59:56]));
    header = tb_top_tests.h.cpl_log[tb_top_tests.h.cpl_log.size()-1].beats[0];
    if (header[59:56] == ST_DISABLED)
      tb_top_tests.h.fail("command behind the running insert completed DISABLED after the re-enable");
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 100;
    repeat (500) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.quiesce();
  endtask

  initial if ($test$plusargs("top_mgmt")) begin
    logic [31:0] status;
    tb_top_tests.h.max_cycles = 1_500_000;
    tb_top_tests.h.start();
    reset_values();
    access_rules();
    enable_check();

    // Working layout, changed from the one above, so the enable clears
    for (int c = 0; c < NUM_CLASSES; c++) tb_top_tests.h.model.classes[c].enabled = 0;
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 2, 8, 5, 1);
    tb_top_tests.h.model.set_class(4, 2, 4, 4, 1);
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 4);
    tb_top_tests.h.configure();
`else
    tb_top_tests.h.model.set_class(0, 8, 15, 15, 3);
    tb_top_tests.h.model.set_class(1, 16, 24, 16, 3);
    tb_top_tests.h.model.set_class(2, 25, 32, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 4);
    tb_top_tests.h.own(0, 3, 0);
    tb_top_tests.h.own(3, 3, 1);
    tb_top_tests.h.own(6, 2, 2);
    tb_top_tests.h.own(8, 3, 4);
    tb_top_tests.h.own(11, 4, 5);
    tb_top_tests.h.configure();
    tb_top_tests.h.read_ok(REG_STATUS, status);
    if (status[15:8] != 0) tb_top_tests.h.fail($sformatf("density_warn %02h on a layout meeting the minimums", status[15:8]));
`endif

    tb_top_tests.h.search_rate = 40;
    tb_top_tests.h.search_vrf_max = 3;
    for (int i = 0; i < 300; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(3), $urandom_range(V4_BITS / 4, V4_BITS), random_addr(0),
                            $urandom);
      if (i % 3 == 0)
        tb_top_tests.h.insert(1, $urandom_range(3), $urandom_range(V6_BITS * 3 / 16, V6_BITS),
                              random_addr(1), $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    check_occupancy();
    counters();
    check_occupancy();
    default_window();
    access_timing();
    disable_mid_command();
    reenable_mid_command();
    check_occupancy();

    // A layout change clears the table and the occupancy
    tb_top_tests.h.disable_engine();
`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 2, 8, 6, 1);
`else
    tb_top_tests.h.model.set_class(2, 25, 32, 25, 3);
    tb_top_tests.h.own(15, 1, 2);
`endif
    tb_top_tests.h.configure();
    check_occupancy();
    expect_read(REG_OVF_COUNT, 0);
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 50;
    repeat (1000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.finish();
  end
endmodule
