// Top-level bring-up: backdoor-placed IPv4 routes, searches and result flow
module tb_top_smoke #(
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
);

  `include "wtn_defs.vh"

  // Figures from the interface specification
  localparam SPEC_LATENCY = 12;
  localparam SPEC_WINDOW = 16;

  localparam CLASS_P = V4_BITS / 2;
  localparam CLASS_MIN = CLASS_P;
  localparam CLASS_MAX = V4_BITS;
  localparam CLASS_BANKS = (NUM_BANKS > 2) ? 3 : 2;
  localparam K_BITS = VRF_BITS + V4_TAG_BITS;
  localparam NUM_ROUTES = (SET_BITS > 6) ? 48 : 10;
  localparam LATENCY_SEARCHES = 600;
  localparam BACKPRESSURE_SEARCHES = 600;
  localparam LOADED_SEARCHES = 1600;
  localparam RESET_SEARCHES = 300;
  localparam WATCHDOG_CYCLES = 4 * SETS + 40000;

  // Clock, reset, watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  logic s_search_valid = 1'b0;
  logic s_search_ready;
  logic [VRF_BITS-1:0] s_search_vrf = '0;
  logic s_search_family = 1'b0;
  logic [V6_BITS-1:0] s_search_addr = '0;
  logic [15:0] s_search_tag = '0;
  logic m_result_valid;
  logic m_result_ready = 1'b1;
  logic [15:0] m_result_tag;
  logic m_result_hit;
  logic [7:0] m_result_len;
  logic [NH_BITS-1:0] m_result_nh;
  logic m_result_error;
  logic m_result_acl_hit;
  logic [NH_BITS-1:0] m_result_acl_result;
  logic [15:0] m_result_acl_priority;
  logic m_result_acl_error;
  logic s_cmd_tready;
  logic m_cpl_tvalid;
  logic [63:0] m_cpl_tdata;
  logic m_cpl_tlast;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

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
      .s_search_src_addr('0),
      .s_search_proto('0),
      .s_search_sport('0),
      .s_search_dport('0),
      .s_search_l4_valid('0),
      .s_search_acl_id('0),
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
      .s_cmd_tvalid   (1'b0),
      .s_cmd_tready   (s_cmd_tready),
      .s_cmd_tdata    (64'd0),
      .s_cmd_tlast    (1'b0),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (1'b1),
      .m_cpl_tdata    (m_cpl_tdata),
      .m_cpl_tlast    (m_cpl_tlast),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (3'd0),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (4'hf),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (3'd0),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq)
  );

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // AXI4-Lite master
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data);
    bit address_done = 0;
    bit data_done = 0;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_bready  = 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) address_done = 1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
    end
    do @(posedge clk); while (!s_axil_bvalid);
    if (s_axil_bresp != 2'b00)
      fail($sformatf("write of %h to 0x%03h answered %0d", data, addr, s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data, input bit now = 0);
    if (!now) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail($sformatf("read of 0x%03h answered %0d", addr, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Extended Hamming (72,64): Hamming bits over positions 1..71 with data in
  // the non-power-of-two positions from 3 up, then overall parity
  function automatic logic [7:0] secded_check(input logic [63:0] data);
    logic [7:0] check = '0;
    int position = 3;
    logic parity = 1'b0;
    for (int index = 0; index < 64; index++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int bit_index = 0; bit_index < 7; bit_index++) begin
        if ((position >> bit_index) & 1) check[bit_index] ^= data[index];
      end
      position++;
    end
    parity   = ^data ^ ^check[6:0];
    check[7] = parity;
    return check;
  endfunction

  // Key rules for the IPv4 class
  function automatic logic prefix_bit(input logic [V4_BITS-1:0] addr, input int position);
    return addr[V4_BITS-1-position];
  endfunction

  function automatic logic [SET_BITS-1:0] v4_index(input logic [V4_BITS-1:0] addr);
    logic [SET_BITS-1:0] index = '0;
    for (int i = CLASS_P - SET_BITS; i < CLASS_P; i++)
    index = {index[SET_BITS-2:0], prefix_bit(addr, i)};
    return index;
  endfunction

  function automatic logic [V4_TAG_BITS-1:0] v4_tag(input logic [V4_BITS-1:0] addr, input int len);
    logic [V4_TAG_BITS-1:0] tag = '0;
    int position = 0;
    int keep = (len > CLASS_P) ? len : CLASS_P;
    for (int i = 0; i < V4_BITS; i++) begin
      if (i < CLASS_P - SET_BITS || i >= CLASS_P) begin
        tag[V4_TAG_BITS-1-position] = (i < keep) ? prefix_bit(addr, i) : 1'b0;
        position++;
      end
    end
    return tag;
  endfunction

  // Row j of bank b's skew matrix: bit k is bit 0 of mix32(65536 b + 256 j + k)
  function automatic logic [SET_BITS-1:0] matrix_row(input int bank, input int row);
    logic [SET_BITS-1:0] result = '0;
    for (int k = 0; k < SET_BITS; k++) begin
      logic [31:0] x = 32'(bank * 65536 + row * 256 + k);
      x = x ^ (x >> 16);
      x = x * 32'h85EB_CA6B;
      x = x ^ (x >> 13);
      x = x * 32'hC2B2_AE35;
      x = x ^ (x >> 16);
      result[k] = x[0];
    end
    return result;
  endfunction

  function automatic logic [SET_BITS-1:0] skew(input int bank, input logic [VRF_BITS-1:0] vrf,
                                               input logic [V4_TAG_BITS-1:0] tag);
    logic [K_BITS-1:0] key;
    logic [SET_BITS-1:0] fold = '0;
    logic [SET_BITS-1:0] chunk;
    logic [SET_BITS-1:0] hash;
    int fixed_bits = ((CLASS_MIN > CLASS_P) ? CLASS_MIN : CLASS_P) - SET_BITS;
    for (int i = 0; i < V4_TAG_BITS; i++) begin
      if (i >= fixed_bits) tag[V4_TAG_BITS-1-i] = 1'b0;
    end
    key = {vrf, tag};
    for (int low = 0; low < K_BITS; low += SET_BITS) begin
      chunk = '0;
      for (int i = 0; i < SET_BITS; i++) begin
        if (low + i < K_BITS) chunk[i] = key[low+i];
      end
      fold ^= chunk;
    end
    for (int j = 0; j < SET_BITS; j++) hash[j] = ^(fold & matrix_row(bank, j));
    return hash;
  endfunction

  function automatic logic [SLOT_DATA_BITS-1:0] v4_slot(
      input logic [VRF_BITS-1:0] vrf, input logic [V4_BITS-1:0] addr, input int len,
      input logic [NH_BITS-1:0] nh);
    logic [SLOT_DATA_BITS-1:0] data = '0;
    logic [V4_USED_BITS-1:0] fields;
    logic [V4_LEN_BITS-1:0] stored_len = len[V4_LEN_BITS-1:0];
    fields = {vrf, stored_len, v4_tag(addr, len), nh};
    data[SLOT_VALID_BIT] = 1'b1;
    data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] = TYPE_V4;
    data[SLOT_PAYLOAD_BITS-1-:V4_USED_BITS] = fields;
    return data;
  endfunction

  function automatic logic [V4_BITS-1:0] prefix_mask(input int len);
    logic [V4_BITS-1:0] mask = '0;
    for (int i = 0; i < len; i++) mask[V4_BITS-1-i] = 1'b1;
    return mask;
  endfunction

  // Class banks: the first two and, where there are more, the last one
  int class_bank[CLASS_BANKS];

  initial begin
    class_bank[0] = 0;
    class_bank[1] = 1;
    if (CLASS_BANKS > 2) class_bank[2] = NUM_BANKS - 1;
  end

  // Backdoor row writes
  int bd_bank;
  int bd_set;
  logic [ROW_BITS-1:0] bd_row;
  event bd_write;
  logic [ROW_BITS-1:0] shadow[int];

  // The gate-level build writes the macro models instead (dv/gate)
`ifndef WTN_GATE
  genvar gb;
  generate
    for (gb = 0; gb < NUM_BANKS; gb = gb + 1) begin : g_backdoor
      always @(bd_write) begin
        if (bd_bank == gb) dut.g_bank[gb].u_bank.u_ram.mem[bd_set] = bd_row;
      end
    end
  endgenerate
`endif

  task automatic backdoor_write(input int bank, input int set, input logic [ROW_BITS-1:0] row);
    @(negedge clk);
    bd_bank = bank;
    bd_set  = set;
    bd_row  = row;
    ->bd_write;
    @(negedge clk);
  endtask

  // Reference routes
  typedef struct {
    logic [VRF_BITS-1:0] vrf;
    logic [V4_BITS-1:0] prefix;
    int len;
    logic [NH_BITS-1:0] nh;
  } route_t;

  route_t routes[$];

  function automatic void lookup(input logic [VRF_BITS-1:0] vrf, input logic [V4_BITS-1:0] addr,
                                 output logic hit, output int len, output logic [NH_BITS-1:0] nh);
    hit = 1'b0;
    len = 0;
    nh  = '0;
    foreach (routes[r]) begin
      if (routes[r].vrf == vrf && ((addr ^ routes[r].prefix) & prefix_mask(
              routes[r].len
          )) == '0 && (!hit || routes[r].len > len)) begin
        hit = 1'b1;
        len = routes[r].len;
        nh  = routes[r].nh;
      end
    end
  endfunction

  task automatic place_routes();
    route_t route;
    int placed = 0;
    int tries = 0;
    string banks;
    while (placed < NUM_ROUTES && tries < 10 * NUM_ROUTES) begin
      bit duplicate = 0;
      bit done = 0;
      int first;
      tries++;
      route.vrf = VRF_BITS'($urandom_range(0, (VRFS > 4) ? 3 : VRFS - 1));
      route.len = $urandom_range(CLASS_MIN, CLASS_MAX);
      route.prefix = V4_BITS'($urandom) & prefix_mask(route.len);
      route.nh = NH_BITS'($urandom_range(1, (1 << NH_BITS) - 1));
      // Nest some routes inside earlier ones
      if (routes.size() > 0 && $urandom_range(0, 2) == 0) begin
        route_t outer = routes[$urandom_range(0, routes.size()-1)];
        if (outer.len < CLASS_MAX) begin
          route.vrf = outer.vrf;
          route.len = $urandom_range(outer.len + 1, CLASS_MAX);
          route.prefix = (outer.prefix | (V4_BITS'($urandom) & ~prefix_mask(outer.len))) &
              prefix_mask(route.len);
        end
      end
      foreach (routes[r]) begin
        if (routes[r].vrf == route.vrf && routes[r].len == route.len && routes[r].prefix == route.prefix)
          duplicate = 1;
      end
      if (duplicate) continue;
      first = $urandom_range(0, CLASS_BANKS - 1);
      for (int c = 0; c < CLASS_BANKS && !done; c++) begin
        int bank = class_bank[(first+c)%CLASS_BANKS];
        int set = int'(v4_index(
            route.prefix
        ) ^ skew(
            bank, route.vrf, v4_tag(route.prefix, route.len)
        ));
        int key = bank * SETS + set;
        logic [ROW_BITS-1:0] row = shadow.exists(key) ? shadow[key] : '0;
        for (int w = 0; w < WAYS && !done; w++) begin
          if (!row[w*SLOT_BITS+SLOT_VALID_BIT]) begin
            logic [SLOT_DATA_BITS-1:0] data = v4_slot(route.vrf, route.prefix, route.len, route.nh);
            row[w*SLOT_BITS+:SLOT_BITS] = {secded_check(data), data};
            shadow[key] = row;
            backdoor_write(bank, set, row);
            done = 1;
          end
        end
      end
      if (done) begin
        routes.push_back(route);
        placed++;
      end
    end
    banks = "";
    for (int c = 0; c < CLASS_BANKS; c++) banks = {banks, $sformatf(" %0d", class_bank[c])};
    $display("placed %0d routes in banks%s", placed, banks);
    if (placed < NUM_ROUTES / 2) fail("too few routes placed");
  endtask

  // Search source and result sink
  typedef struct {
    logic [VRF_BITS-1:0] vrf;
    logic [V4_BITS-1:0] addr;
    logic [15:0] tag;
    logic hit;
    int len;
    logic [NH_BITS-1:0] nh;
    longint accepted;
  } search_t;

  search_t offer_queue[$];
  search_t expect_queue[$];
  bit backpressure = 0;
  bit check_latency = 1;
  int accepted = 0;
  int results = 0;
  int hits = 0;
  int misses = 0;
  int stall_cycles = 0;
  int offered_cycles = 0;
  int window_accepts = 0;
  int window_cycles = 0;
  int worst_window = SPEC_WINDOW;
  int latency_min = 1000;
  int latency_max = 0;

  always @(negedge clk) begin
    if (offer_queue.size() > 0) begin
      s_search_valid  = 1'b1;
      s_search_vrf    = offer_queue[0].vrf;
      s_search_family = FAMILY_V4;
      s_search_addr   = '0;
      s_search_addr[V6_BITS-1-:V4_BITS] = offer_queue[0].addr;
      s_search_tag    = offer_queue[0].tag;
    end else begin
      s_search_valid = 1'b0;
    end
    m_result_ready = backpressure ? ($urandom_range(0, 2) != 0) : 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && s_search_valid) begin
      search_t entry;
      offered_cycles++;
      window_cycles++;
      if (s_search_ready) begin
        entry = offer_queue.pop_front();
        entry.accepted = cycle;
        expect_queue.push_back(entry);
        accepted++;
        window_accepts++;
      end else begin
        stall_cycles++;
      end
      // Acceptance in each 16-cycle window of continuous offer with free credit
      if (window_cycles == SPEC_WINDOW) begin
        if (!backpressure && window_accepts < worst_window) worst_window = window_accepts;
        window_cycles  = 0;
        window_accepts = 0;
      end
    end else begin
      window_cycles  = 0;
      window_accepts = 0;
    end

    if (!rst_n) expect_queue.delete();

    if (rst_n && m_result_valid && m_result_ready) begin
      search_t entry;
      longint  latency;
      results++;
      if (expect_queue.size() == 0) begin
        fail("result with no search outstanding");
      end else begin
        entry   = expect_queue.pop_front();
        latency = cycle - entry.accepted;
        if (check_latency) begin
          if (latency < latency_min) latency_min = int'(latency);
          if (latency > latency_max) latency_max = int'(latency);
          if (latency != SPEC_LATENCY) fail($sformatf("tag %h: latency %0d", entry.tag, latency));
        end
        if (m_result_tag != entry.tag)
          fail($sformatf("result tag %h, expected %h", m_result_tag, entry.tag));
        if (m_result_hit !== entry.hit || m_result_error !== 1'b0 ||
            (entry.hit && (m_result_len != 8'(entry.len) || m_result_nh != entry.nh)) ||
            (!entry.hit && (m_result_len != 8'd0 || m_result_nh != '0))) begin
          fail($sformatf(
               "tag %h vrf %0d addr %h: got hit %0d len %0d nh %h err %0d, expected hit %0d len %0d nh %h",
               entry.tag,
               entry.vrf,
               entry.addr,
               m_result_hit,
               m_result_len,
               m_result_nh,
               m_result_error,
               entry.hit,
               entry.len,
               entry.nh
               ));
        end
        if (entry.hit) hits++;
        else misses++;
      end
    end
  end

  int next_tag = 0;

  task automatic queue_searches(input int count);
    for (int i = 0; i < count; i++) begin
      search_t entry;
      if (routes.size() > 0 && $urandom_range(0, 3) != 0) begin
        route_t route = routes[$urandom_range(0, routes.size()-1)];
        entry.vrf  = route.vrf;
        entry.addr = route.prefix | (V4_BITS'($urandom) & ~prefix_mask(route.len));
      end else begin
        entry.vrf  = VRF_BITS'($urandom_range(0, (VRFS > 4) ? 4 : VRFS - 1));
        entry.addr = V4_BITS'($urandom);
      end
      entry.tag = 16'(next_tag);
      next_tag++;
      lookup(entry.vrf, entry.addr, entry.hit, entry.len, entry.nh);
      offer_queue.push_back(entry);
    end
  endtask

  task automatic drain();
    int guard = 0;
    while ((offer_queue.size() > 0 || expect_queue.size() > 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("searches did not drain");
  endtask

  // Test sequence
  logic [31:0] value;
  int def_reads = 0;
  int dropped_at_reset;
  int accepted_before;
  int offered_before;
  int stalls_before;

  // Init, one IPv4 class over its banks, routes placed
  task automatic bring_up();
    int poll;
    logic [31:0] value;

    // Init sweep
    poll = 0;
    do begin
      axil_read(REG_STATUS, value);
      poll++;
    end while (!value[0] && poll < 4 * SETS);
    if (!value[0]) fail("STATUS.init_done never set");
    axil_read(REG_ID, value);
    if (value != ID_VALUE) fail($sformatf("ID reads %h", value));

    // One IPv4 class over its banks
    axil_write(REG_CLASS_BASE, {1'b1, 7'd0, 8'(CLASS_P), 8'(CLASS_MAX), 8'(CLASS_MIN)});
    for (int c = 0; c < CLASS_BANKS; c++) begin
      axil_write(REG_OWNER_BASE + 12'(4 * class_bank[c]), {1'b1, 28'd0, 3'd0});
    end
    axil_write(REG_CTRL, 32'd1);
    poll = 0;
    do begin
      axil_read(REG_STATUS, value);
      poll++;
    end while (!value[4] && poll < 4 * SETS);
    if (!value[4]) fail($sformatf("STATUS.enabled never set, STATUS %h", value));
    if (value[2]) fail("STATUS.config_error set");

    shadow.delete();
    routes.delete();
    place_routes();
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    bring_up();
    repeat (4) @(negedge clk);

    // Back to back with the result port always ready
    queue_searches(LATENCY_SEARCHES);
    drain();
    $display(
        "latency %0d..%0d cycles, %0d searches accepted in %0d offered cycles (%0d stalls), worst 16-cycle window %0d",
        latency_min, latency_max, accepted, offered_cycles, stall_cycles, worst_window);
    if (worst_window < SPEC_WINDOW - 1)
      fail($sformatf("only %0d searches accepted in a 16-cycle window", worst_window));

    // Saturating searches against default-table reads, each of which takes
    // one maintenance cycle
    accepted_before = accepted;
    offered_before  = offered_cycles;
    stalls_before   = stall_cycles;
    worst_window    = SPEC_WINDOW;
    axil_write(REG_DEF_ADDR, 32'd0);
    queue_searches(LOADED_SEARCHES);
    while (offer_queue.size() > 0) begin
      axil_write(REG_DEF_CMD, 32'd1);
      do axil_read(REG_DEF_STATUS, value); while (value[0]);
      def_reads++;
    end
    drain();
    $display(
        "with %0d default reads: %0d searches accepted in %0d offered cycles (%0d stalls), worst 16-cycle window %0d",
        def_reads, accepted - accepted_before, offered_cycles - offered_before,
        stall_cycles - stalls_before, worst_window);
    if (worst_window < SPEC_WINDOW - 1)
      fail($sformatf("only %0d searches accepted in a 16-cycle window", worst_window));
    if (stall_cycles - stalls_before < def_reads) fail("default reads did not take search cycles");

    // Random backpressure on m_result
    backpressure  = 1;
    check_latency = 0;
    queue_searches(BACKPRESSURE_SEARCHES);
    drain();
    backpressure = 0;
    repeat (20) @(negedge clk);

    // Counters against the testbench's own counts
    axil_read(REG_CNT_BASE + 12'(4 * CNT_SEARCHES), value);
    if (value != 32'(accepted))
      fail($sformatf("SEARCHES counter %0d, accepted %0d", value, accepted));
    axil_read(REG_CNT_BASE + 12'(4 * CNT_HITS), value);
    if (value != 32'(hits)) fail($sformatf("HITS counter %0d, expected %0d", value, hits));

    // Reset in mid-traffic with results queued, then an access in the first
    // cycle after it and a fresh bring-up
    backpressure = 1;
    queue_searches(RESET_SEARCHES);
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    offer_queue.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    axil_read(REG_ID, value, 1);
    if (value != ID_VALUE) fail($sformatf("ID reads %h right after reset", value));
    axil_read(REG_STATUS, value);
    if (value[4]) fail("still enabled after reset");
    backpressure = 0;
    dropped_at_reset = accepted - results;
    bring_up();
    queue_searches(RESET_SEARCHES);
    drain();
    $display("reset with %0d searches outstanding, then %0d more searches", dropped_at_reset,
             RESET_SEARCHES);

    if (results + dropped_at_reset != accepted)
      fail($sformatf("%0d results for %0d searches", results, accepted - dropped_at_reset));
    if (hits == 0 || misses == 0)
      fail($sformatf("%0d hits and %0d misses, want both", hits, misses));
    $display("%0d searches, %0d hits, %0d misses, %0d errors", accepted, hits, misses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
