// The C register header against the register table of the specification and wtn_top
module tb_regs #(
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

  import "DPI-C" function int wtn_header_has(input string name);
  import "DPI-C" function longint unsigned wtn_header_value(input string name);
  import "DPI-C" function int unsigned wtn_header_array(
    input string name,
    input int argument
  );

  // Figures from the interface specification
  localparam SPEC_CLASSES = 8;
  localparam SPEC_BANKS = 16;
  localparam SPEC_ROUTE_COUNTERS = 16;
  localparam SPEC_COUNTERS = 18;
  localparam SPEC_LATENCY = 12;
  localparam SPEC_ACL_CLASSES = 4;
  localparam SPEC_ACL_OWNER_BASE = 8;
  localparam SPEC_RANGE_CHECKERS = 16;
  localparam [31:0] SPEC_ID = 32'h5754_4E01;
  // VERSION moves to 1.1 when ACL classification is complete
  localparam [31:0] SPEC_VERSION = 32'h0001_0000;
  localparam [31:0] SPEC_SCRUB_RATE = 256;
  localparam [31:0] SPEC_RANGE_RESET = 32'h0000_FFFF;
  localparam SPEC_FAULT_UNCORR = 0;
  localparam SPEC_FAULT_STUCK = 1;
  localparam SPEC_FAULT_FLUSH = 2;
  localparam INIT_CYCLES = (1 << ((SET_BITS > VRF_BITS) ? SET_BITS : VRF_BITS));

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam [1:0] DECERR = 2'b11;
  localparam WATCHDOG_CYCLES = 200_000;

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
  logic s_search_ready;
  logic m_result_valid;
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
      .s_search_valid (1'b0),
      .s_search_ready (s_search_ready),
      .s_search_vrf   ('0),
      .s_search_family(1'b0),
      .s_search_addr  ('0),
      .s_search_tag   (16'd0),
      .s_search_src_addr('0),
      .s_search_proto('0),
      .s_search_sport('0),
      .s_search_dport('0),
      .s_search_l4_valid('0),
      .s_search_acl_id('0),
      .m_result_valid (m_result_valid),
      .m_result_ready (1'b1),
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
  int checks = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic void expect_equal(input string what, input longint unsigned seen,
                                       input longint unsigned expected);
    checks++;
    if (seen != expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  // AXI4-Lite master
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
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
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, input bit now = 0);
    if (!now) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_expect(input string name, input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    expect_equal($sformatf("response to writing 0x%08h to %s at 0x%03h", data, name, addr), resp,
                 expected);
  endtask

  task automatic read_expect(input string name, input logic [11:0] addr,
                             input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    expect_equal($sformatf("response to reading %s at 0x%03h", name, addr), resp, OKAY);
    expect_equal($sformatf("%s at 0x%03h", name, addr), data, expected);
  endtask

  // Header look-ups; a name the header lacks is an error
  function automatic longint unsigned header(input string name);
    if (wtn_header_has(name) == 0) begin
      fail($sformatf("the header has no %s", name));
      return '1;
    end
    return wtn_header_value(name);
  endfunction

  function automatic int unsigned header_at(input string name, input int argument);
    if (wtn_header_has(name) == 0) begin
      fail($sformatf("the header has no %s", name));
      return 32'hffff_ffff;
    end
    return wtn_header_array(name, argument);
  endfunction

  // Register table of the specification. Fields marks the bits that hold a
  // field, which a read-write register keeps and every other bit reads 0.
  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_MIXED
  } access_t;

  typedef struct {
    string name;
    string macro;
    int argument;
    logic [11:0] spec_offset;
    access_t access;
    logic [31:0] reset_value;
    logic [31:0] fields;
    logic [11:0] offset;
    logic [31:0] current;
  } register_t;

  register_t registers[$];

  function automatic void add(input string name, input string macro, input int argument,
                              input logic [11:0] spec_offset, input access_t access,
                              input logic [31:0] reset_value, input logic [31:0] fields);
    register_t entry;
    entry.name = name;
    entry.macro = macro;
    entry.argument = argument;
    entry.spec_offset = spec_offset;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.fields = fields;
    entry.offset = '0;
    entry.current = reset_value;
    registers.push_back(entry);
  endfunction

  // STATUS after the init sweep reads init_done and idle. WO registers have
  // no readable field, so they read 0.
  function automatic void build_registers(input int banks, input int checkers);
    logic [31:0] nh_field;
    nh_field = (32'd1 << NH_BITS) - 1;
    add("ID", "WTN_REG_ID", -1, 12'h000, ACCESS_RO, SPEC_ID, 32'hffff_ffff);
    add("CTRL", "WTN_REG_CTRL", -1, 12'h004, ACCESS_RW, 0, 32'h0000_0001);
    add("STATUS", "WTN_REG_STATUS", -1, 12'h008, ACCESS_RO, 32'h0000_0003, 32'h000f_ff1f);
    add("PARAM0", "WTN_REG_PARAM0", -1, 12'h00C, ACCESS_RO, {
        8'(VRF_BITS), 8'(WAYS), 8'(SET_BITS), 8'(NUM_BANKS)}, 32'hffff_ffff);
    add("PARAM1", "WTN_REG_PARAM1", -1, 12'h010, ACCESS_RO, {
        8'(SPEC_LATENCY), 8'(NH_BITS), 16'(OVF_DEPTH)}, 32'hffff_ffff);
    add("IRQ_STATUS", "WTN_REG_IRQ_STATUS", -1, 12'h014, ACCESS_MIXED, 0, 32'h0000_0007);
    add("IRQ_ENABLE", "WTN_REG_IRQ_ENABLE", -1, 12'h018, ACCESS_RW, 0, 32'h0000_0007);
    add("SCRUB_RATE", "WTN_REG_SCRUB_RATE", -1, 12'h01C, ACCESS_RW, SPEC_SCRUB_RATE, 32'hffff_ffff);
    add("FAULT_STAT", "WTN_REG_FAULT_STAT", -1, 12'h020, ACCESS_RO, 0, 32'hffff_001f);
    add("FAULT_HEAD", "WTN_REG_FAULT_HEAD", -1, 12'h024, ACCESS_RO, 0, 32'hffff_ffff);
    add("FAULT_POP", "WTN_REG_FAULT_POP", -1, 12'h028, ACCESS_WO, 0, 0);
    add("DEF_ADDR", "WTN_REG_DEF_ADDR", -1, 12'h030, ACCESS_RW, 0, 32'h0001_ffff);
    add("DEF_DATA", "WTN_REG_DEF_DATA", -1, 12'h034, ACCESS_RW, 0, 32'h8000_0000 | nh_field);
    add("DEF_CMD", "WTN_REG_DEF_CMD", -1, 12'h038, ACCESS_WO, 0, 0);
    add("DEF_STATUS", "WTN_REG_DEF_STATUS", -1, 12'h03C, ACCESS_RO, 0, 32'h0000_0007);
    add("CNT_CLEAR", "WTN_REG_CNT_CLEAR", -1, 12'h040, ACCESS_WO, 0, 0);
    add("OVF_COUNT", "WTN_REG_OVF_COUNT", -1, 12'h044, ACCESS_RO, 0, 32'hffff_ffff);
    add("VERSION", "WTN_REG_VERSION", -1, 12'h048, ACCESS_RO, SPEC_VERSION, 32'hffff_ffff);
    add("ACL_OVF_COUNT", "WTN_REG_ACL_OVF_COUNT", -1, 12'h04C, ACCESS_RO, 0, 32'hffff_ffff);
    add("PARAM2", "WTN_REG_PARAM2", -1, 12'h050, ACCESS_RO, {
        16'(ACL_OVF_DEPTH), 8'(RANGE_CHECKERS), 8'(ACL_ID_BITS)}, 32'hffff_ffff);
    for (int c = 0; c < SPEC_CLASSES; c++) begin
      add($sformatf("CLASS_CFG %0d", c), "WTN_REG_CLASS_CFG", c, 12'(12'h100 + 16 * c), ACCESS_RW,
          0, 32'h80ff_ffff);
      add($sformatf("CLASS_OCC %0d", c), "WTN_REG_CLASS_OCC", c, 12'(12'h104 + 16 * c), ACCESS_RO,
          0, 32'hffff_ffff);
    end
    for (int a = 0; a < SPEC_ACL_CLASSES; a++) begin
      add($sformatf("ACL_CFG %0d", a), "WTN_REG_ACL_CFG", a, 12'(12'h180 + 16 * a), ACCESS_RW, 0,
          32'h8000_000f);
      add($sformatf("ACL_OCC %0d", a), "WTN_REG_ACL_OCC", a, 12'(12'h184 + 16 * a), ACCESS_RO, 0,
          32'hffff_ffff);
      add($sformatf("ACL_LEN %0d", a), "WTN_REG_ACL_LEN", a, 12'(12'h188 + 16 * a), ACCESS_RW, 0,
          32'hffff_ffff);
    end
    for (int b = 0; b < banks; b++) begin
      add($sformatf("BANK_OWNER %0d", b), "WTN_REG_BANK_OWNER", b, 12'(12'h200 + 4 * b), ACCESS_RW,
          0, 32'h8000_000f);
    end
    for (int n = 0; n < SPEC_COUNTERS; n++) begin
      add($sformatf("COUNTER %0d", n), "WTN_REG_COUNTER", n, 12'(12'h300 + 4 * n), ACCESS_RO, 0,
          32'hffff_ffff);
    end
    for (int n = 0; n < checkers; n++) begin
      add($sformatf("SRC_RANGE %0d", n), "WTN_REG_SRC_RANGE", n, 12'(12'h400 + 4 * n), ACCESS_RW,
          SPEC_RANGE_RESET, 32'hffff_ffff);
      add($sformatf("DST_RANGE %0d", n), "WTN_REG_DST_RANGE", n, 12'(12'h480 + 4 * n), ACCESS_RW,
          SPEC_RANGE_RESET, 32'hffff_ffff);
    end
  endfunction

  function automatic bit starts_with(input string name, input string prefix);
    return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic bit is_class_register(input string name);
    return starts_with(name, "CLASS_CFG") || starts_with(name, "ACL_CFG") ||
        starts_with(name, "ACL_LEN") || starts_with(name, "BANK_OWNER");
  endfunction

  function automatic bit is_range_register(input string name);
    return starts_with(name, "SRC_RANGE") || starts_with(name, "DST_RANGE");
  endfunction

  // Fields of the specification's register and counter tables, with the
  // header macros that name them. A single-bit field has no shift macro.
  typedef struct {
    string mask_macro;
    string shift_macro;
    int lsb;
    int width;
  } field_t;

  field_t fields[$];

  function automatic void add_field(input string mask_macro, input string shift_macro,
                                    input int lsb, input int width);
    field_t entry;
    entry.mask_macro = mask_macro;
    entry.shift_macro = shift_macro;
    entry.lsb = lsb;
    entry.width = width;
    fields.push_back(entry);
  endfunction

  function automatic void build_fields();
    add_field("WTN_CTRL_ENABLE", "", 0, 1);
    add_field("WTN_STATUS_INIT_DONE", "", 0, 1);
    add_field("WTN_STATUS_IDLE", "", 1, 1);
    add_field("WTN_STATUS_CONFIG_ERROR", "", 2, 1);
    add_field("WTN_STATUS_SWEEPING", "", 3, 1);
    add_field("WTN_STATUS_ENABLED", "", 4, 1);
    add_field("WTN_STATUS_DENSITY_MASK", "WTN_STATUS_DENSITY_SHIFT", 8, 8);
    add_field("WTN_STATUS_ACL_DENSITY_MASK", "WTN_STATUS_ACL_DENSITY_SHIFT", 16, 4);
    add_field("WTN_PARAM0_NUM_BANKS_MASK", "WTN_PARAM0_NUM_BANKS_SHIFT", 0, 8);
    add_field("WTN_PARAM0_SET_BITS_MASK", "WTN_PARAM0_SET_BITS_SHIFT", 8, 8);
    add_field("WTN_PARAM0_WAYS_MASK", "WTN_PARAM0_WAYS_SHIFT", 16, 8);
    add_field("WTN_PARAM0_VRF_BITS_MASK", "WTN_PARAM0_VRF_BITS_SHIFT", 24, 8);
    add_field("WTN_PARAM1_OVF_DEPTH_MASK", "WTN_PARAM1_OVF_DEPTH_SHIFT", 0, 16);
    add_field("WTN_PARAM1_NH_BITS_MASK", "WTN_PARAM1_NH_BITS_SHIFT", 16, 8);
    add_field("WTN_PARAM1_LATENCY_MASK", "WTN_PARAM1_LATENCY_SHIFT", 24, 8);
    add_field("WTN_PARAM2_ACL_ID_BITS_MASK", "WTN_PARAM2_ACL_ID_BITS_SHIFT", 0, 8);
    add_field("WTN_PARAM2_RANGE_CHECKERS_MASK", "WTN_PARAM2_RANGE_CHECKERS_SHIFT", 8, 8);
    add_field("WTN_PARAM2_ACL_OVF_DEPTH_MASK", "WTN_PARAM2_ACL_OVF_DEPTH_SHIFT", 16, 16);
    add_field("WTN_IRQ_FAULT_PENDING", "", 0, 1);
    add_field("WTN_IRQ_FAULT_OVERFLOW", "", 1, 1);
    add_field("WTN_IRQ_REPORT_DROPPED", "", 2, 1);
    add_field("WTN_IRQ_ALL", "", 0, 3);
    add_field("WTN_FAULT_STAT_ENTRIES_MASK", "WTN_FAULT_STAT_ENTRIES_SHIFT", 0, 5);
    add_field("WTN_FAULT_STAT_LOST_MASK", "WTN_FAULT_STAT_LOST_SHIFT", 16, 16);
    add_field("WTN_FAULT_HEAD_VALID", "", 31, 1);
    add_field("WTN_FAULT_HEAD_KIND_MASK", "WTN_FAULT_HEAD_KIND_SHIFT", 29, 2);
    add_field("WTN_FAULT_HEAD_BANK_MASK", "WTN_FAULT_HEAD_BANK_SHIFT", 24, 5);
    add_field("WTN_FAULT_HEAD_WAY_MASK", "WTN_FAULT_HEAD_WAY_SHIFT", 16, 8);
    add_field("WTN_FAULT_HEAD_SET_MASK", "WTN_FAULT_HEAD_SET_SHIFT", 0, 16);
    add_field("WTN_DEF_ADDR_VRF_MASK", "WTN_DEF_ADDR_VRF_SHIFT", 0, 16);
    add_field("WTN_DEF_ADDR_FAMILY", "", 16, 1);
    add_field("WTN_DEF_DATA_VALID", "", 31, 1);
    add_field("WTN_DEF_STATUS_BUSY", "", 0, 1);
    add_field("WTN_DEF_STATUS_ERR_MASK", "WTN_DEF_STATUS_ERR_SHIFT", 1, 2);
    add_field("WTN_CLASS_MIN_LEN_MASK", "WTN_CLASS_MIN_LEN_SHIFT", 0, 8);
    add_field("WTN_CLASS_MAX_LEN_MASK", "WTN_CLASS_MAX_LEN_SHIFT", 8, 8);
    add_field("WTN_CLASS_INDEX_END_MASK", "WTN_CLASS_INDEX_END_SHIFT", 16, 8);
    add_field("WTN_CLASS_ENABLED", "", 31, 1);
    add_field("WTN_OWNER_CLASS_MASK", "WTN_OWNER_CLASS_SHIFT", 0, 4);
    add_field("WTN_OWNER_OWNED", "", 31, 1);
    add_field("WTN_ACL_CFG_FAMILY", "", 0, 1);
    add_field("WTN_ACL_CFG_EXACT_PROTO", "", 1, 1);
    add_field("WTN_ACL_CFG_EXACT_DPORT", "", 2, 1);
    add_field("WTN_ACL_CFG_EXACT_SPORT", "", 3, 1);
    add_field("WTN_ACL_CFG_ENABLED", "", 31, 1);
    add_field("WTN_ACL_LEN_DST_MIN_MASK", "WTN_ACL_LEN_DST_MIN_SHIFT", 0, 8);
    add_field("WTN_ACL_LEN_DST_MAX_MASK", "WTN_ACL_LEN_DST_MAX_SHIFT", 8, 8);
    add_field("WTN_ACL_LEN_SRC_MIN_MASK", "WTN_ACL_LEN_SRC_MIN_SHIFT", 16, 8);
    add_field("WTN_ACL_LEN_SRC_MAX_MASK", "WTN_ACL_LEN_SRC_MAX_SHIFT", 24, 8);
    add_field("WTN_RANGE_LO_MASK", "WTN_RANGE_LO_SHIFT", 0, 16);
    add_field("WTN_RANGE_HI_MASK", "WTN_RANGE_HI_SHIFT", 16, 16);
    add_field("WTN_VERSION_MAJOR_MASK", "WTN_VERSION_MAJOR_SHIFT", 16, 16);
    add_field("WTN_VERSION_MINOR_MASK", "WTN_VERSION_MINOR_SHIFT", 0, 16);

    // ACL command and slot formats
    add_field("WTN_HDR_TABLE_MASK", "WTN_HDR_TABLE_SHIFT", 32, 16);
    add_field("WTN_ARULE_DST_LEN_MASK", "WTN_ARULE_DST_LEN_SHIFT", 56, 8);
    add_field("WTN_ARULE_SRC_LEN_MASK", "WTN_ARULE_SRC_LEN_SHIFT", 48, 8);
    add_field("WTN_ARULE_PROTO_MASK", "WTN_ARULE_PROTO_SHIFT", 40, 8);
    add_field("WTN_ARULE_PROTO_KIND_MASK", "WTN_ARULE_PROTO_KIND_SHIFT", 36, 2);
    add_field("WTN_ARULE_DPORT_KIND_MASK", "WTN_ARULE_DPORT_KIND_SHIFT", 34, 2);
    add_field("WTN_ARULE_SPORT_KIND_MASK", "WTN_ARULE_SPORT_KIND_SHIFT", 32, 2);
    add_field("WTN_ARULE_DPORT_MASK", "WTN_ARULE_DPORT_SHIFT", 16, 16);
    add_field("WTN_ARULE_SPORT_MASK", "WTN_ARULE_SPORT_SHIFT", 0, 16);
    add_field("WTN_ADATA_PRIO_MASK", "WTN_ADATA_PRIO_SHIFT", 48, 16);
    add_field("WTN_LOC_OVERFLOW", "", 63, 1);
    add_field("WTN_LOC_ACL", "", 62, 1);
    add_field("WTN_AOE_VALID", "", 63, 1);
    add_field("WTN_AOE_FAMILY", "", 62, 1);
    add_field("WTN_AOE_TABLE_MASK", "WTN_AOE_TABLE_SHIFT", 32, 16);
  endfunction

  // Header against the specification, without the DUT
  task automatic check_header();
    string counter_names[SPEC_COUNTERS] = '{
        "WTN_CNT_SEARCHES",
        "WTN_CNT_HITS",
        "WTN_CNT_ERR_RESULTS",
        "WTN_CNT_CMD_OK",
        "WTN_CNT_CMD_EXISTS",
        "WTN_CNT_CMD_NOT_FOUND",
        "WTN_CNT_CMD_FULL",
        "WTN_CNT_CMD_BAD_COMMAND",
        "WTN_CNT_CMD_DISABLED",
        "WTN_CNT_MAINT_CMD",
        "WTN_CNT_CORRECTED",
        "WTN_CNT_UNCORRECTABLE",
        "WTN_CNT_DROPPED",
        "WTN_CNT_SCRUB_PASSES",
        "WTN_CNT_REPAIRS",
        "WTN_CNT_STUCK",
        "WTN_CNT_ACL_HITS",
        "WTN_CNT_ACL_ERR_RESULTS"
    };
    register_t configured[$];

    // Every register and array element at the full size
    configured = registers;
    registers.delete();
    build_registers(SPEC_BANKS, SPEC_RANGE_CHECKERS);
    foreach (registers[index]) begin
      int unsigned offset;
      if (registers[index].argument < 0) offset = 32'(header(registers[index].macro));
      else offset = header_at(registers[index].macro, registers[index].argument);
      expect_equal($sformatf("header offset of %s", registers[index].name), offset,
                   registers[index].spec_offset);
    end
    registers = configured;

    foreach (counter_names[n]) expect_equal(counter_names[n], header(counter_names[n]), n);
    expect_equal("WTN_NUM_COUNTERS", header("WTN_NUM_COUNTERS"), SPEC_ROUTE_COUNTERS);
    expect_equal("WTN_NUM_COUNTERS_ACL", header("WTN_NUM_COUNTERS_ACL"), SPEC_COUNTERS);

    foreach (fields[index]) begin
      logic [63:0] mask;
      mask = 64'(((65'd1 << fields[index].width) - 1) << fields[index].lsb);
      expect_equal(fields[index].mask_macro, header(fields[index].mask_macro), mask);
      if (fields[index].shift_macro != "")
        expect_equal(fields[index].shift_macro, header(fields[index].shift_macro),
                     fields[index].lsb);
    end
    for (int nh_bits = 1; nh_bits < 32; nh_bits++) begin
      expect_equal($sformatf("WTN_DEF_DATA_NH_MASK(%0d)", nh_bits), header_at(
                   "WTN_DEF_DATA_NH_MASK", nh_bits), (33'd1 << nh_bits) - 1);
    end
    expect_equal("WTN_DEF_DATA_NH_SHIFT", header("WTN_DEF_DATA_NH_SHIFT"), 0);

    expect_equal("WTN_ID_VALUE", header("WTN_ID_VALUE"), SPEC_ID);
    expect_equal("WTN_VERSION_VALUE", header("WTN_VERSION_VALUE"), SPEC_VERSION);
    expect_equal("WTN_SCRUB_RATE_RESET", header("WTN_SCRUB_RATE_RESET"), SPEC_SCRUB_RATE);
    expect_equal("WTN_RESULT_LATENCY", header("WTN_RESULT_LATENCY"), SPEC_LATENCY);
    expect_equal("WTN_NUM_CLASSES", header("WTN_NUM_CLASSES"), SPEC_CLASSES);
    expect_equal("WTN_FAMILY_CLASSES", header("WTN_FAMILY_CLASSES"), 4);
    expect_equal("WTN_FIRST_V6_CLASS", header("WTN_FIRST_V6_CLASS"), 4);
    expect_equal("WTN_FAULT_DEPTH", header("WTN_FAULT_DEPTH"), 16);
    expect_equal("WTN_DEF_CMD_READ", header("WTN_DEF_CMD_READ"), 1);
    expect_equal("WTN_DEF_CMD_WRITE", header("WTN_DEF_CMD_WRITE"), 2);
    expect_equal("WTN_CNT_CLEAR_ALL", header("WTN_CNT_CLEAR_ALL"), 1);
    expect_equal("WTN_FAULT_KIND_UNCORR", header("WTN_FAULT_KIND_UNCORR"), SPEC_FAULT_UNCORR);
    expect_equal("WTN_FAULT_KIND_STUCK", header("WTN_FAULT_KIND_STUCK"), SPEC_FAULT_STUCK);
    expect_equal("WTN_FAULT_KIND_FLUSH", header("WTN_FAULT_KIND_FLUSH"), SPEC_FAULT_FLUSH);

    // ACL constants
    expect_equal("WTN_NUM_ACL_CLASSES", header("WTN_NUM_ACL_CLASSES"), SPEC_ACL_CLASSES);
    expect_equal("WTN_ACL_OWNER_BASE", header("WTN_ACL_OWNER_BASE"), SPEC_ACL_OWNER_BASE);
    for (int a = 0; a < SPEC_ACL_CLASSES; a++)
      expect_equal($sformatf("WTN_OWNER_ACL_CLASS(%0d)", a), header_at("WTN_OWNER_ACL_CLASS", a),
                   SPEC_ACL_OWNER_BASE + a);
    expect_equal("WTN_ACL_MIN_BANKS", header("WTN_ACL_MIN_BANKS"), 4);
    expect_equal("WTN_ACL_MAX_BANKS", header("WTN_ACL_MAX_BANKS"), 4);
    expect_equal("WTN_RANGE_RESET", header("WTN_RANGE_RESET"), SPEC_RANGE_RESET);
    expect_equal("WTN_OP_ACL_INSERT", header("WTN_OP_ACL_INSERT"), 7);
    expect_equal("WTN_OP_ACL_DELETE", header("WTN_OP_ACL_DELETE"), 8);
    expect_equal("WTN_OP_ACL_MODIFY", header("WTN_OP_ACL_MODIFY"), 9);
    expect_equal("WTN_OP_FLUSH_ACL", header("WTN_OP_FLUSH_ACL"), 10);
    expect_equal("WTN_SPEC_ANY", header("WTN_SPEC_ANY"), 0);
    expect_equal("WTN_SPEC_EXACT", header("WTN_SPEC_EXACT"), 1);
    expect_equal("WTN_SPEC_RANGE", header("WTN_SPEC_RANGE"), 2);
    expect_equal("WTN_ADATA_RESULT_SHIFT", header("WTN_ADATA_RESULT_SHIFT"), 0);
    expect_equal("WTN_AOE_BEATS", header("WTN_AOE_BEATS"), 7);
    expect_equal("WTN_SLOT_TYPE_ACL_V4", header("WTN_SLOT_TYPE_ACL_V4"), 1);
    expect_equal("WTN_SLOT_TYPE_ACL_V6_SHORT", header("WTN_SLOT_TYPE_ACL_V6_SHORT"), 2);
    expect_equal("WTN_SLOT_TYPE_ACL_V6_DST", header("WTN_SLOT_TYPE_ACL_V6_DST"), 3);
    expect_equal("WTN_SLOT_TYPE_ACL_V6_SRC", header("WTN_SLOT_TYPE_ACL_V6_SRC"), 4);
  endtask

  function automatic logic [11:0] offset_of(input string macro);
    return 12'(header(macro));
  endfunction

  function automatic int find(input string name);
    foreach (registers[index]) if (registers[index].name == name) return index;
    fail($sformatf("no register %s in the table", name));
    return 0;
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    foreach (registers[index]) if (registers[index].offset == addr) return 1'b1;
    return 1'b0;
  endfunction

  task automatic read_every_register(input string when);
    foreach (registers[index])
      read_expect($sformatf("%s %s", registers[index].name, when), registers[index].offset,
                  registers[index].current);
  endtask

  // Header fields applied to the values read from the DUT
  function automatic int unsigned field_of(input logic [31:0] data, input string field);
    return 32'((64'(data) & header({field, "_MASK"})) >> header({field, "_SHIFT"}));
  endfunction

  task automatic check_decoded_fields();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned init_done;
    axil_read(offset_of("WTN_REG_PARAM0"), data, resp);
    expect_equal("PARAM0 NUM_BANKS", field_of(data, "WTN_PARAM0_NUM_BANKS"), NUM_BANKS);
    expect_equal("PARAM0 SET_BITS", field_of(data, "WTN_PARAM0_SET_BITS"), SET_BITS);
    expect_equal("PARAM0 WAYS", field_of(data, "WTN_PARAM0_WAYS"), WAYS);
    expect_equal("PARAM0 VRF_BITS", field_of(data, "WTN_PARAM0_VRF_BITS"), VRF_BITS);
    axil_read(offset_of("WTN_REG_PARAM1"), data, resp);
    expect_equal("PARAM1 OVF_DEPTH", field_of(data, "WTN_PARAM1_OVF_DEPTH"), OVF_DEPTH);
    expect_equal("PARAM1 NH_BITS", field_of(data, "WTN_PARAM1_NH_BITS"), NH_BITS);
    expect_equal("PARAM1 latency", field_of(data, "WTN_PARAM1_LATENCY"), SPEC_LATENCY);
    axil_read(offset_of("WTN_REG_VERSION"), data, resp);
    expect_equal("VERSION against WTN_VERSION_VALUE", data, header("WTN_VERSION_VALUE"));
    expect_equal("VERSION major", field_of(data, "WTN_VERSION_MAJOR"), 1);
    expect_equal("VERSION minor", field_of(data, "WTN_VERSION_MINOR"), 0);
    axil_read(offset_of("WTN_REG_PARAM2"), data, resp);
    expect_equal("PARAM2 ACL_ID_BITS", field_of(data, "WTN_PARAM2_ACL_ID_BITS"), ACL_ID_BITS);
    expect_equal("PARAM2 RANGE_CHECKERS", field_of(data, "WTN_PARAM2_RANGE_CHECKERS"),
                 RANGE_CHECKERS);
    expect_equal("PARAM2 ACL_OVF_DEPTH", field_of(data, "WTN_PARAM2_ACL_OVF_DEPTH"), ACL_OVF_DEPTH);
    axil_read(offset_of("WTN_REG_ID"), data, resp);
    expect_equal("ID against WTN_ID_VALUE", data, header("WTN_ID_VALUE"));
    axil_read(offset_of("WTN_REG_SCRUB_RATE"), data, resp);
    expect_equal("SCRUB_RATE against WTN_SCRUB_RATE_RESET", data, header("WTN_SCRUB_RATE_RESET"));
    axil_read(offset_of("WTN_REG_STATUS"), data, resp);
    init_done = header("WTN_STATUS_INIT_DONE");
    expect_equal("STATUS.init_done", data & init_done, init_done);
    expect_equal("STATUS.acl_density_warn", field_of(data, "WTN_STATUS_ACL_DENSITY"), 0);
  endtask

  // Access types, at the header's offsets
  task automatic check_access();
    int scrub;
    int clear;

    // Stop the scrubber and zero the counters first, so that no scrub pass
    // is counted while the counters are compared. The wait lets a scrub read
    // already issued leave the pipeline before the clear.
    scrub = find("SCRUB_RATE");
    clear = find("CNT_CLEAR");
    write_expect("SCRUB_RATE", registers[scrub].offset, 0, OKAY);
    registers[scrub].current = 0;
    repeat (4 * SPEC_LATENCY) @(posedge clk);
    write_expect("CNT_CLEAR", registers[clear].offset, header("WTN_CNT_CLEAR_ALL"), OKAY);

    foreach (registers[index]) begin
      string name;
      logic [11:0] offset;
      name   = registers[index].name;
      offset = registers[index].offset;
      case (registers[index].access)
        ACCESS_RO: begin
          write_expect(name, offset, 32'hffff_ffff, SLVERR);
          read_expect({name, " after a refused write"}, offset, registers[index].current);
        end
        ACCESS_RW: begin
          // Setting CTRL.enable would start the enable check, so CTRL only
          // shows that its reserved bits are dropped
          logic [31:0] pattern;
          pattern = (name == "CTRL") ? 32'hffff_fffe : 32'hffff_ffff;
          write_expect(name, offset, pattern, OKAY);
          read_expect({name, " after writing ones"}, offset, pattern & registers[index].fields);
          write_expect(name, offset, registers[index].current, OKAY);
          read_expect({name, " restored"}, offset, registers[index].current);
        end
        ACCESS_MIXED: begin
          write_expect(name, offset, 32'hffff_ffff, OKAY);
          read_expect({name, " after writing ones"}, offset, registers[index].current);
        end
        ACCESS_WO: begin
          if (name == "DEF_CMD") begin
            logic [31:0] def_status;
            logic [1:0] resp;
            int unsigned busy;
            int waited = 0;
            busy = header("WTN_DEF_STATUS_BUSY");
            write_expect(name, offset, header("WTN_DEF_CMD_READ"), OKAY);
            do begin
              axil_read(registers[find("DEF_STATUS")].offset, def_status, resp);
              waited++;
            end while ((def_status & busy) != 0 && waited < 1000);
            if ((def_status & busy) != 0) fail("DEF_STATUS.busy stays set after a DEF_CMD read");
          end else begin
            write_expect(name, offset, (name == "CNT_CLEAR") ? header("WTN_CNT_CLEAR_ALL") : 32'd1,
                         OKAY);
          end
          read_expect(name, offset, 0);
        end
        default: ;
      endcase
    end
  endtask

  // Layout and range registers hold their own values
  task automatic check_distinct_values();
    logic [31:0] written[$];
    foreach (registers[index]) begin
      logic [31:0] value;
      value = {8'(index), 8'(~index), 8'(3 * index), 8'(index ^ 8'h5a)} & registers[index].fields;
      written.push_back(value);
      if (is_class_register(registers[index].name) || is_range_register(registers[index].name))
        write_expect(registers[index].name, registers[index].offset, value, OKAY);
    end
    foreach (registers[index]) begin
      if (is_class_register(registers[index].name) || is_range_register(registers[index].name))
        read_expect({registers[index].name, " among distinct values"}, registers[index].offset,
                    written[index]);
    end
    foreach (registers[index]) begin
      if (is_class_register(registers[index].name) || is_range_register(registers[index].name))
        write_expect(registers[index].name, registers[index].offset, registers[index].current,
                     OKAY);
    end
  endtask

  // An enabled IPv4 ACL class on fewer than four banks raises its warning
  task automatic check_acl_density_warn();
    logic [31:0] idle_status;
    logic [31:0] lengths;
    logic [11:0] owner;
    idle_status = registers[find("STATUS")].current;
    lengths = {8'(V4_BITS), 8'd0, 8'(V4_BITS), 8'd0};
    owner = registers[find("BANK_OWNER 0")].offset;

    for (int a = 0; a < SPEC_ACL_CLASSES; a++) begin
      logic [11:0] config_offset;
      logic [11:0] length_offset;
      config_offset = registers[find($sformatf("ACL_CFG %0d", a))].offset;
      length_offset = registers[find($sformatf("ACL_LEN %0d", a))].offset;
      write_expect($sformatf("ACL_LEN %0d", a), length_offset, lengths, OKAY);
      write_expect($sformatf("ACL_CFG %0d", a), config_offset, 32'h8000_0000, OKAY);
      write_expect("BANK_OWNER 0", owner, 32'h8000_0000 | (SPEC_ACL_OWNER_BASE + a), OKAY);
      read_expect($sformatf("STATUS with ACL class %0d on one bank", a),
                  registers[find("STATUS")].offset, idle_status | (32'd1 << (16 + a)));
      write_expect("BANK_OWNER 0", owner, 0, OKAY);
      write_expect($sformatf("ACL_CFG %0d", a), config_offset, 0, OKAY);
      write_expect($sformatf("ACL_LEN %0d", a), length_offset, 0, OKAY);
      read_expect($sformatf("STATUS after ACL class %0d is cleared", a),
                  registers[find("STATUS")].offset, idle_status);
    end

    // Two classes at once, one bank each
    if (NUM_BANKS >= 2) begin
      write_expect("ACL_LEN 0", registers[find("ACL_LEN 0")].offset, lengths, OKAY);
      write_expect("ACL_LEN 2", registers[find("ACL_LEN 2")].offset, lengths, OKAY);
      write_expect("ACL_CFG 0", registers[find("ACL_CFG 0")].offset, 32'h8000_0000, OKAY);
      write_expect("ACL_CFG 2", registers[find("ACL_CFG 2")].offset, 32'h8000_0000, OKAY);
      write_expect("BANK_OWNER 0", owner, 32'h8000_0000 | SPEC_ACL_OWNER_BASE, OKAY);
      write_expect("BANK_OWNER 1", registers[find("BANK_OWNER 1")].offset,
                   32'h8000_0000 | (SPEC_ACL_OWNER_BASE + 2), OKAY);
      read_expect("STATUS with ACL classes 0 and 2", registers[find("STATUS")].offset,
                  idle_status | 32'h0005_0000);
      write_expect("BANK_OWNER 0", owner, 0, OKAY);
      write_expect("BANK_OWNER 1", registers[find("BANK_OWNER 1")].offset, 0, OKAY);
      write_expect("ACL_CFG 0", registers[find("ACL_CFG 0")].offset, 0, OKAY);
      write_expect("ACL_CFG 2", registers[find("ACL_CFG 2")].offset, 0, OKAY);
      write_expect("ACL_LEN 0", registers[find("ACL_LEN 0")].offset, 0, OKAY);
      write_expect("ACL_LEN 2", registers[find("ACL_LEN 2")].offset, 0, OKAY);
      read_expect("STATUS after both are cleared", registers[find("STATUS")].offset, idle_status);
    end
  endtask

  // Class registers are refused while CTRL.enable is set, range checkers are not
  task automatic check_layout_lock();
    logic [31:0] status;
    logic [ 1:0] resp;
    int waited;
    int status_index;
    status_index = find("STATUS");

    // With no class enabled the enable check passes and the engine comes up
    write_expect("CTRL", registers[find("CTRL")].offset, 32'd1, OKAY);
    waited = 0;
    do begin
      axil_read(registers[status_index].offset, status, resp);
      waited++;
    end while (status[4] == 1'b0 && waited < 1000);
    // Idle is only defined for a disabled engine, so it is left out here
    expect_equal("STATUS once enabled", status & ~32'h2,
                 (registers[status_index].current | 32'h10) & ~32'h2);

    foreach (registers[index]) begin
      string name;
      logic [11:0] offset;
      name   = registers[index].name;
      offset = registers[index].offset;
      if (is_class_register(name)) begin
        write_expect({name, " while enabled"}, offset, 32'hffff_ffff, SLVERR);
        read_expect({name, " after a write refused while enabled"}, offset,
                    registers[index].current);
      end else if (is_range_register(name)) begin
        logic [31:0] range;
        range = {16'(16'h8000 + index), 16'(index)};
        write_expect({name, " while enabled"}, offset, range, OKAY);
        read_expect({name, " written while enabled"}, offset, range);
        write_expect({name, " while enabled"}, offset, registers[index].current, OKAY);
        read_expect({name, " restored while enabled"}, offset, registers[index].current);
      end
    end

    write_expect("CTRL", registers[find("CTRL")].offset, 32'd0, OKAY);
    waited = 0;
    do begin
      axil_read(registers[status_index].offset, status, resp);
      waited++;
    end while (status[1] == 1'b0 && waited < 1000);
    expect_equal("STATUS once disabled", status, registers[status_index].current);

    // Accepted again once disabled and idle
    write_expect("ACL_LEN 1 once disabled", registers[find("ACL_LEN 1")].offset, 32'h0808_0000,
                 OKAY);
    read_expect("ACL_LEN 1 written once disabled", registers[find("ACL_LEN 1")].offset,
                32'h0808_0000);
    write_expect("ACL_LEN 1", registers[find("ACL_LEN 1")].offset, 0, OKAY);
  endtask

  // Unmapped words of the 4 KB window
  task automatic check_unmapped();
    int unmapped = 0;
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      logic [31:0] data;
      logic [ 1:0] resp;
      addr = 12'(word * 4);
      if (is_mapped(addr)) continue;
      unmapped++;
      axil_read(addr, data, resp);
      expect_equal($sformatf("response to reading unmapped 0x%03h", addr), resp, DECERR);
      write_expect("an unmapped word", addr, 32'hffff_ffff, DECERR);
    end
    $display("[%0d] %0d unmapped words answered", cycle, unmapped);
  endtask

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    int status;

    build_registers(NUM_BANKS, RANGE_CHECKERS);
    build_fields();
    check_header();
    foreach (registers[index]) begin
      if (registers[index].argument < 0)
        registers[index].offset = offset_of(registers[index].macro);
      else
        registers[index].offset = 12'(header_at(registers[index].macro, registers[index].argument));
    end
    $display("[%0d] header checked against %0d registers and %0d fields", cycle, registers.size(),
             fields.size());

    // Reset, then a read in the first cycle after it
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    axil_read(offset_of("WTN_REG_ID"), data, resp, 1);
    expect_equal("response to reading ID in the first cycle after reset", resp, OKAY);
    expect_equal("ID in the first cycle after reset", data, SPEC_ID);

    // Wait for the init sweep
    repeat (INIT_CYCLES + 64) @(posedge clk);
    status = find("STATUS");
    read_expect("STATUS after the init sweep", registers[status].offset,
                registers[status].reset_value);

    // The scrubber at its reset rate ends its first pass 2^SET_BITS ticks
    // after reset, long after these reads, so every counter still reads 0
    read_every_register("at reset");
    check_decoded_fields();
    check_access();
    check_distinct_values();
    check_acl_density_warn();
    check_layout_lock();
    check_unmapped();
    read_every_register("at the end");

    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
