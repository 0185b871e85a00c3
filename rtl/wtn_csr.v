// AXI4-Lite register block
//
// We serve one read and one write at a time. A write is performed once both
// its address and data are held, and a write that sets CTRL.enable holds its
// response until the enable check has run. The default-table window issues
// its one-operation transactions as maintenance agent 1.
/* verilator lint_off UNUSEDPARAM */
module wtn_csr #(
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
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    class_cfg,
    bank_owner,
    acl_class_cfg,
    range_cfg,
    enabled,
    clear_req,
    scrub_rate,
    fault_pop,
    init_done,
    sweeping,
    cmd_busy,
    pipe_empty,
    class_occ,
    ovf_count,
    acl_class_occ,
    acl_ovf_count,
    fault_valid,
    fault_bank,
    fault_way,
    fault_set,
    fault_kind,
    fault_count,
    fault_lost,
    fault_overflow,
    report_dropped,
    cnt_search,
    cnt_res_push,
    cnt_res_hit,
    cnt_res_err,
    cnt_res_acl_hit,
    cnt_res_acl_err,
    cpl_count_valid,
    cpl_count_status,
    cnt_maint_cmd,
    cnt_corr,
    cnt_unc,
    cnt_dropped,
    cnt_scrub_pass,
    cnt_repair,
    cnt_stuck,
    csr_mq_valid,
    csr_mq_ready,
    csr_mq_last,
    csr_mq_data,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    mrsp_data
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  localparam [2:0] EN_OFF = 3'd0;
  localparam [2:0] EN_CHECK = 3'd1;
  localparam [2:0] EN_ARM = 3'd2;
  localparam [2:0] EN_ON = 3'd3;

  localparam [1:0] DEF_IDLE = 2'd0;
  localparam [1:0] DEF_ISSUE = 2'd1;
  localparam [1:0] DEF_WAIT = 2'd2;

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_DECODE = 2'd1;
  localparam [1:0] RD_RESP = 2'd2;

  localparam [31:0] DEF_CMD_READ = 32'd1;
  localparam [31:0] DEF_CMD_WRITE = 32'd2;
  // DEF_WRITE has passed cycle 3 this many cycles after issue
  localparam [2:0] DEF_WRITE_CYCLES = 3'd4;

  localparam [31:0] PARAM0_VALUE = NUM_BANKS + (SET_BITS << 8) + (WAYS << 16) + (VRF_BITS << 24);
  localparam [31:0] PARAM1_VALUE = OVF_DEPTH + (NH_BITS << 16) + (RESULT_LATENCY << 24);
  localparam [31:0] PARAM2_VALUE = (ACL_ID_BITS << PARAM2_ID_BITS_LSB) +
      (RANGE_CHECKERS << PARAM2_CHECKERS_LSB) + (ACL_OVF_DEPTH << PARAM2_OVF_LSB);
  localparam RANGE_COUNT = 2 * RANGE_CHECKERS;
  localparam POOL_BITS = RANGE_CHECKERS * RANGE_REG_BITS;
  localparam ACL_CLASS_BITS = $clog2(NUM_ACL_CLASSES);
  localparam IRQ_BITS = 3;
  localparam FAULT_CNT_BITS = 5;

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  // Protection bits and the byte offset within a word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  // Protection bits and the byte offset within a word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire irq;

  output wire [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  output wire [NUM_BANKS*BO_BITS-1:0] bank_owner;
  output wire [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  output wire [RANGE_COUNT*RANGE_REG_BITS-1:0] range_cfg;
  output wire enabled;
  output wire clear_req;
  output wire [31:0] scrub_rate;
  output wire fault_pop;

  input wire init_done;
  input wire sweeping;
  input wire cmd_busy;
  input wire pipe_empty;
  input wire [NUM_CLASSES*OCC_BITS-1:0] class_occ;
  input wire [OVF_CNT_BITS-1:0] ovf_count;
  input wire [NUM_ACL_CLASSES*OCC_BITS-1:0] acl_class_occ;
  input wire [ACL_OVF_CNT_BITS-1:0] acl_ovf_count;

  input wire fault_valid;
  input wire [4:0] fault_bank;
  input wire [7:0] fault_way;
  input wire [15:0] fault_set;
  input wire [FAULT_KIND_BITS-1:0] fault_kind;
  input wire [FAULT_CNT_BITS-1:0] fault_count;
  input wire [15:0] fault_lost;
  input wire fault_overflow;
  input wire report_dropped;

  input wire cnt_search;
  input wire cnt_res_push;
  input wire cnt_res_hit;
  input wire cnt_res_err;
  input wire cnt_res_acl_hit;
  input wire cnt_res_acl_err;
  input wire cpl_count_valid;
  input wire [3:0] cpl_count_status;
  input wire cnt_maint_cmd;
  input wire [7:0] cnt_corr;
  input wire [7:0] cnt_unc;
  input wire cnt_dropped;
  input wire cnt_scrub_pass;
  input wire cnt_repair;
  input wire cnt_stuck;

  output wire csr_mq_valid;
  input wire csr_mq_ready;
  output wire csr_mq_last;
  output wire [MQ_BITS-1:0] csr_mq_data;
  input wire mrsp_valid;
  input wire [AGENT_BITS-1:0] mrsp_agent;
  input wire [MOP_BITS-1:0] mrsp_op;
  // Only the default-table fields of the response are ours
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MR_BITS-1:0] mrsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write channel holding registers
  reg aw_held_reg;
  reg [11:2] aw_addr_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // Read channel
  reg [1:0] rd_state_reg;
  reg [11:2] ar_addr_reg;
  reg [31:0] rdata_reg;
  reg [1:0] rresp_reg;

  // Control and status
  reg [2:0] en_state_reg;
  reg ctrl_enable_reg;
  reg enabled_reg;
  reg config_error_reg;
  reg dirty_reg;
  reg clear_req_reg;
  reg clear_pending_reg;
  reg clear_seen_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg overflow_seen_reg;
  reg dropped_seen_reg;
  reg irq_reg;
  reg [31:0] scrub_rate_reg;
  reg fault_pop_reg;
  reg [NUM_CLASSES*CC_BITS-1:0] class_cfg_reg;
  reg [NUM_BANKS*BO_BITS-1:0] bank_owner_reg;
  reg [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg_reg;
  reg [RANGE_COUNT*RANGE_REG_BITS-1:0] range_reg;

  // Default-table window
  reg [1:0] def_state_reg;
  reg [2:0] def_timer_reg;
  reg [15:0] def_vrf_reg;
  reg def_family_reg;
  reg [NH_BITS-1:0] def_nh_reg;
  reg def_valid_reg;
  reg [1:0] def_err_reg;
  reg def_write_reg;

  reg [NUM_COUNTERS_ACL*COUNTER_BITS-1:0] counters_reg;

  // Address decode
  wire [7:2] aw_low = aw_addr_reg[7:2];
  wire [7:2] ar_low = ar_addr_reg[7:2];
  wire [5:0] aw_word = aw_low[7:2];
  wire [5:0] ar_word = ar_low[7:2];
  wire [2:0] aw_class = aw_low[6:4];
  wire [2:0] ar_class = ar_low[6:4];
  wire [ACL_CLASS_BITS-1:0] aw_acl_class = aw_low[5:4];
  wire [ACL_CLASS_BITS-1:0] ar_acl_class = ar_low[5:4];
  wire [4:0] aw_range_word = aw_addr_reg[6:2];
  wire [4:0] ar_range_word = ar_addr_reg[6:2];
  wire aw_range_dst = aw_addr_reg[7];
  wire ar_range_dst = ar_addr_reg[7];
  wire [CHECKER_BITS-1:0] ar_checker = ar_range_word[CHECKER_BITS-1:0];

  wire aw_class_cfg = aw_addr_reg[11:8] == 4'h1 && !aw_low[7] && aw_low[3:2] == 2'd0;
  wire aw_class_occ = aw_addr_reg[11:8] == 4'h1 && !aw_low[7] && aw_low[3:2] == 2'd1;
  wire aw_owner = aw_addr_reg[11:8] == 4'h2 && {26'd0, aw_word} < NUM_BANKS;
  wire aw_counter = aw_addr_reg[11:8] == 4'h3 && {26'd0, aw_word} < NUM_COUNTERS_ACL;
  wire aw_acl_row = aw_addr_reg[11:8] == 4'h1 && aw_low[7:6] == 2'b10;
  wire aw_acl_cfg = aw_acl_row && {28'd0, aw_low[3:2], 2'b00} == REG_ACL_CFG_OFF;
  wire aw_acl_occ = aw_acl_row && {28'd0, aw_low[3:2], 2'b00} == REG_ACL_OCC_OFF;
  wire aw_acl_len = aw_acl_row && {28'd0, aw_low[3:2], 2'b00} == REG_ACL_LEN_OFF;
  wire aw_range = aw_addr_reg[11:8] == REG_SRC_RANGE_BASE[11:8] &&
      {27'd0, aw_range_word} < RANGE_CHECKERS;
  wire aw_ctrl = aw_addr_reg[11:2] == REG_CTRL[11:2];
  wire aw_irq_status = aw_addr_reg[11:2] == REG_IRQ_STATUS[11:2];
  wire aw_irq_enable = aw_addr_reg[11:2] == REG_IRQ_ENABLE[11:2];
  wire aw_scrub = aw_addr_reg[11:2] == REG_SCRUB_RATE[11:2];
  wire aw_fault_pop = aw_addr_reg[11:2] == REG_FAULT_POP[11:2];
  wire aw_def_addr = aw_addr_reg[11:2] == REG_DEF_ADDR[11:2];
  wire aw_def_data = aw_addr_reg[11:2] == REG_DEF_DATA[11:2];
  wire aw_def_cmd = aw_addr_reg[11:2] == REG_DEF_CMD[11:2];
  wire aw_cnt_clear = aw_addr_reg[11:2] == REG_CNT_CLEAR[11:2];

  wire aw_read_only = aw_class_occ || aw_counter || aw_addr_reg[11:2] == REG_ID[11:2] ||
      aw_addr_reg[11:2] == REG_STATUS[11:2] || aw_addr_reg[11:2] == REG_PARAM0[11:2] ||
      aw_addr_reg[11:2] == REG_PARAM1[11:2] || aw_addr_reg[11:2] == REG_FAULT_STAT[11:2] ||
      aw_addr_reg[11:2] == REG_FAULT_HEAD[11:2] || aw_addr_reg[11:2] == REG_DEF_STATUS[11:2] ||
      aw_addr_reg[11:2] == REG_OVF_COUNT[11:2] || aw_addr_reg[11:2] == REG_VERSION[11:2] ||
      aw_addr_reg[11:2] == REG_ACL_OVF_COUNT[11:2] || aw_addr_reg[11:2] == REG_PARAM2[11:2] ||
      aw_acl_occ;
  wire aw_layout = aw_class_cfg || aw_owner || aw_acl_cfg || aw_acl_len;
  wire aw_writable = aw_ctrl || aw_irq_status || aw_irq_enable || aw_scrub || aw_fault_pop ||
      aw_def_addr || aw_def_data || aw_def_cmd || aw_cnt_clear || aw_layout || aw_range;
  wire aw_mapped = aw_read_only || aw_writable;

  // Write rules
  wire idle = !ctrl_enable_reg && !cmd_busy && pipe_empty;
  wire layout_open = !ctrl_enable_reg && idle && en_state_reg == EN_OFF;
  wire def_busy = def_state_reg != DEF_IDLE;
  wire def_cmd_ok = !def_busy && (w_data_reg == DEF_CMD_READ || w_data_reg == DEF_CMD_WRITE) &&
      {16'd0, def_vrf_reg} < VRFS;

  wire refused = (aw_layout && !layout_open) || (aw_def_cmd && !def_cmd_ok) ||
      ((aw_def_addr || aw_def_data) && def_busy);
  wire [1:0] write_resp = !aw_mapped ? RESP_DECERR :
      (w_strb_reg != 4'hF || aw_read_only || refused) ? RESP_SLVERR : RESP_OKAY;

  wire write_go = aw_held_reg && w_held_reg;
  wire write_ok = write_go && write_resp == RESP_OKAY;
  wire enable_start = write_ok && aw_ctrl && w_data_reg[0] && en_state_reg == EN_OFF;

  // Write channel
  assign s_axil_awready = !aw_held_reg && !bvalid_reg && en_state_reg != EN_CHECK && rst_n;
  assign s_axil_wready  = !w_held_reg && !bvalid_reg && en_state_reg != EN_CHECK && rst_n;
  assign s_axil_bvalid  = bvalid_reg && rst_n;
  assign s_axil_bresp   = bresp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held_reg <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held_reg <= 1'b1;

      if (write_go) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bresp_reg   <= write_resp;
        if (!enable_start) bvalid_reg <= 1'b1;
      end

      // The response to an enable waits for the check
      if (en_state_reg == EN_CHECK) bvalid_reg <= 1'b1;

      if (s_axil_bvalid && s_axil_bready) bvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr_reg <= s_axil_awaddr[11:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Enable check
  wire check_pass;
  wire [NUM_CLASSES-1:0] density_warn;
  wire [NUM_ACL_CLASSES-1:0] acl_density_warn;

  wtn_csr_check #(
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
  ) u_check (
      .clk(clk),
      .class_cfg(class_cfg_reg),
      .bank_owner(bank_owner_reg),
      .acl_class_cfg(acl_class_cfg_reg),
      .check_pass(check_pass),
      .density_warn(density_warn),
      .acl_density_warn(acl_density_warn)
  );

  // Enable sequence
  wire ctrl_write = write_ok && aw_ctrl;

  always @(posedge clk) begin
    if (!rst_n) begin
      en_state_reg      <= EN_OFF;
      ctrl_enable_reg   <= 1'b0;
      enabled_reg       <= 1'b0;
      config_error_reg  <= 1'b0;
      dirty_reg         <= 1'b0;
      clear_req_reg     <= 1'b0;
      clear_pending_reg <= 1'b0;
      clear_seen_reg    <= 1'b0;
    end else begin
      clear_req_reg <= 1'b0;
      if (write_ok && aw_layout) dirty_reg <= 1'b1;

      // A clear stays pending until its sweep has risen and fallen, even if
      // software disables again meanwhile, so a quick re-enable cannot
      // raise enabled ahead of the sweep.
      if (clear_req_reg) clear_pending_reg <= 1'b1;
      if (clear_pending_reg && sweeping) clear_seen_reg <= 1'b1;
      if (clear_seen_reg && !sweeping) begin
        clear_pending_reg <= 1'b0;
        clear_seen_reg    <= 1'b0;
      end

      case (en_state_reg)
        EN_CHECK: begin
          config_error_reg <= !check_pass;
          ctrl_enable_reg  <= check_pass;
          en_state_reg     <= check_pass ? EN_ARM : EN_OFF;
        end

        EN_ARM: begin
          if (init_done && !sweeping && !clear_req_reg && !clear_pending_reg) begin
            if (dirty_reg) begin
              clear_req_reg <= 1'b1;
              dirty_reg     <= 1'b0;
            end else begin
              enabled_reg  <= 1'b1;
              en_state_reg <= EN_ON;
            end
          end
        end

        default: begin
          if (enable_start) en_state_reg <= EN_CHECK;
        end
      endcase

      if (ctrl_write && !w_data_reg[0]) begin
        en_state_reg    <= EN_OFF;
        ctrl_enable_reg <= 1'b0;
        enabled_reg     <= 1'b0;
      end
    end
  end

  assign enabled   = enabled_reg;
  assign clear_req = clear_req_reg;

  // Class and ownership registers
  genvar item;
  generate
    for (item = 0; item < NUM_CLASSES; item = item + 1) begin : g_class
      always @(posedge clk) begin
        if (!rst_n) begin
          class_cfg_reg[item*CC_BITS+:CC_BITS] <= {CC_BITS{1'b0}};
        end else if (write_ok && aw_class_cfg && aw_class == item) begin
          class_cfg_reg[item*CC_BITS+:CC_BITS] <= {
            w_data_reg[31], w_data_reg[23:16], w_data_reg[15:8], w_data_reg[7:0]
          };
        end
      end
    end

    for (item = 0; item < NUM_BANKS; item = item + 1) begin : g_owner
      always @(posedge clk) begin
        if (!rst_n) begin
          bank_owner_reg[item*BO_BITS+:BO_BITS] <= {BO_BITS{1'b0}};
        end else if (write_ok && aw_owner && aw_word == item) begin
          bank_owner_reg[item*BO_BITS+:BO_BITS] <= {
            w_data_reg[31], w_data_reg[OWNER_CLASS_BITS-1:0]
          };
        end
      end
    end

    for (item = 0; item < NUM_ACL_CLASSES; item = item + 1) begin : g_acl_class
      always @(posedge clk) begin
        if (!rst_n) begin
          acl_class_cfg_reg[item*ACC_BITS+:ACC_BITS] <= {ACC_BITS{1'b0}};
        end else if (write_ok && aw_acl_cfg && aw_acl_class == item) begin
          acl_class_cfg_reg[item*ACC_BITS+ACC_ENABLED_BIT] <= w_data_reg[ACFG_ENABLED_BIT];
          acl_class_cfg_reg[item*ACC_BITS+ACC_FAMILY_BIT]  <= w_data_reg[ACFG_FAMILY_BIT];
          acl_class_cfg_reg[item*ACC_BITS+ACC_PROTO_BIT]   <= w_data_reg[ACFG_PROTO_BIT];
          acl_class_cfg_reg[item*ACC_BITS+ACC_DPORT_BIT]   <= w_data_reg[ACFG_DPORT_BIT];
          acl_class_cfg_reg[item*ACC_BITS+ACC_SPORT_BIT]   <= w_data_reg[ACFG_SPORT_BIT];
        end else if (write_ok && aw_acl_len && aw_acl_class == item) begin
          acl_class_cfg_reg[item*ACC_BITS+ACC_DMIN_LSB+:LEN_BITS] <= w_data_reg[ALEN_DMIN_LSB+:8];
          acl_class_cfg_reg[item*ACC_BITS+ACC_DMAX_LSB+:LEN_BITS] <= w_data_reg[ALEN_DMAX_LSB+:8];
          acl_class_cfg_reg[item*ACC_BITS+ACC_SMIN_LSB+:LEN_BITS] <= w_data_reg[ALEN_SMIN_LSB+:8];
          acl_class_cfg_reg[item*ACC_BITS+ACC_SMAX_LSB+:LEN_BITS] <= w_data_reg[ALEN_SMAX_LSB+:8];
        end
      end
    end

    // Range checkers are not class registers, so a write is taken whatever the enable
    for (item = 0; item < RANGE_COUNT; item = item + 1) begin : g_range
      localparam IS_DST = item >= RANGE_CHECKERS;
      localparam CHECKER = IS_DST ? item - RANGE_CHECKERS : item;

      always @(posedge clk) begin
        if (!rst_n) begin
          range_reg[item*RANGE_REG_BITS+:RANGE_REG_BITS] <= RANGE_RESET;
        end else if (write_ok && aw_range && aw_range_dst == IS_DST &&
            {27'd0, aw_range_word} == CHECKER) begin
          range_reg[item*RANGE_REG_BITS+:RANGE_REG_BITS] <= w_data_reg;
        end
      end
    end
  endgenerate

  assign class_cfg = class_cfg_reg;
  assign bank_owner = bank_owner_reg;
  assign acl_class_cfg = acl_class_cfg_reg;
  assign range_cfg = range_reg;

  // Interrupts, scrub rate and fault pop
  wire [IRQ_BITS-1:0] irq_status = {dropped_seen_reg, overflow_seen_reg, fault_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg    <= {IRQ_BITS{1'b0}};
      overflow_seen_reg <= 1'b0;
      dropped_seen_reg  <= 1'b0;
      irq_reg           <= 1'b0;
      scrub_rate_reg    <= SCRUB_RATE_RESET;
      fault_pop_reg     <= 1'b0;
    end else begin
      if (write_ok && aw_irq_enable) irq_enable_reg <= w_data_reg[IRQ_BITS-1:0];
      if (write_ok && aw_scrub) scrub_rate_reg <= w_data_reg;
      fault_pop_reg <= write_ok && aw_fault_pop;

      // A new event wins over a clear in the same cycle
      if (write_ok && aw_irq_status && w_data_reg[1]) overflow_seen_reg <= 1'b0;
      if (write_ok && aw_irq_status && w_data_reg[2]) dropped_seen_reg <= 1'b0;
      if (fault_overflow) overflow_seen_reg <= 1'b1;
      if (report_dropped) dropped_seen_reg <= 1'b1;

      irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  assign irq = irq_reg;
  assign scrub_rate = scrub_rate_reg;
  assign fault_pop = fault_pop_reg;

  // Default-table window
  wire def_start = write_ok && aw_def_cmd;
  wire def_issue = csr_mq_valid && csr_mq_ready;
  wire def_read_back = def_state_reg == DEF_WAIT && !def_write_reg && mrsp_valid &&
      mrsp_agent == AGENT_CSR && mrsp_op == MOP_DEF_READ;
  wire def_write_done = def_state_reg == DEF_WAIT && def_write_reg &&
      def_timer_reg == DEF_WRITE_CYCLES;

  always @(posedge clk) begin
    if (!rst_n) begin
      def_state_reg <= DEF_IDLE;
      def_timer_reg <= 3'd0;
      def_err_reg   <= ERR_NONE;
    end else begin
      case (def_state_reg)
        DEF_IDLE: if (def_start) def_state_reg <= DEF_ISSUE;
        DEF_ISSUE: begin
          def_timer_reg <= 3'd0;
          if (def_issue) def_state_reg <= DEF_WAIT;
        end
        default: begin
          if (def_timer_reg != DEF_WRITE_CYCLES) def_timer_reg <= def_timer_reg + 3'd1;
          if (def_read_back || def_write_done) def_state_reg <= DEF_IDLE;
        end
      endcase
      if (def_read_back) def_err_reg <= mrsp_data[MR_DEF_ERR_LSB+:2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      def_vrf_reg    <= 16'd0;
      def_family_reg <= 1'b0;
      def_nh_reg     <= {NH_BITS{1'b0}};
      def_valid_reg  <= 1'b0;
      def_write_reg  <= 1'b0;
    end else begin
      if (write_ok && aw_def_addr) begin
        def_vrf_reg    <= w_data_reg[15:0];
        def_family_reg <= w_data_reg[16];
      end
      if (write_ok && aw_def_data) begin
        def_nh_reg    <= w_data_reg[NH_BITS-1:0];
        def_valid_reg <= w_data_reg[31];
      end
      if (def_start) def_write_reg <= w_data_reg == DEF_CMD_WRITE;
      if (def_read_back) begin
        def_nh_reg    <= mrsp_data[MR_DEF_NH_LSB+:NH_BITS];
        def_valid_reg <= mrsp_data[MR_DEF_VALID];
      end
    end
  end

  reg [MQ_BITS-1:0] mq_data;
  always @(*) begin
    mq_data = {MQ_BITS{1'b0}};
    mq_data[MQ_OP_LSB+:MOP_BITS] = def_write_reg ? MOP_DEF_WRITE : MOP_DEF_READ;
    mq_data[MQ_FAMILY_LSB] = def_family_reg;
    mq_data[MQ_VRF_LSB+:VRF_BITS] = def_vrf_reg[VRF_BITS-1:0];
    mq_data[MQ_NH_LSB+:NH_BITS] = def_nh_reg;
    mq_data[MQ_EVALID_LSB] = def_valid_reg;
  end

  // Default accesses wait for the init sweep
  assign csr_mq_valid = def_state_reg == DEF_ISSUE && init_done && rst_n;
  assign csr_mq_last  = 1'b1;
  assign csr_mq_data  = mq_data;

  // Event counters
  reg [NUM_COUNTERS_ACL*8-1:0] amounts;
  integer status;
  always @(*) begin
    amounts = {NUM_COUNTERS_ACL * 8{1'b0}};
    amounts[CNT_SEARCHES*8] = cnt_search;
    amounts[CNT_HITS*8] = cnt_res_push && cnt_res_hit;
    amounts[CNT_ERR_RESULTS*8] = cnt_res_push && cnt_res_err;
    for (status = 0; status < NUM_STATUS; status = status + 1) begin
      amounts[(CNT_CMD_STATUS+status)*8] = cpl_count_valid && cpl_count_status == status[3:0];
    end
    amounts[CNT_MAINT_CMD*8] = cnt_maint_cmd;
    amounts[CNT_CORRECTED*8+:8] = cnt_corr;
    amounts[CNT_UNCORR*8+:8] = cnt_unc;
    amounts[CNT_DROPPED*8] = cnt_dropped;
    amounts[CNT_SCRUB_PASS*8] = cnt_scrub_pass;
    amounts[CNT_REPAIRS*8] = cnt_repair;
    amounts[CNT_STUCK*8] = cnt_stuck;
    amounts[CNT_ACL_HITS*8] = cnt_res_push && cnt_res_acl_hit;
    amounts[CNT_ACL_ERR_RESULTS*8] = cnt_res_push && cnt_res_acl_err;
  end

  wire counter_clear = write_ok && aw_cnt_clear && w_data_reg[0];

  genvar counter;
  generate
    for (counter = 0; counter < NUM_COUNTERS_ACL; counter = counter + 1) begin : g_counter
      wire [COUNTER_BITS:0] sum = {1'b0, counters_reg[counter*COUNTER_BITS+:COUNTER_BITS]} +
          {{(COUNTER_BITS - 7) {1'b0}}, amounts[counter*8+:8]};
      always @(posedge clk) begin
        if (!rst_n || counter_clear) begin
          counters_reg[counter*COUNTER_BITS+:COUNTER_BITS] <= {COUNTER_BITS{1'b0}};
        end else if (sum[COUNTER_BITS]) begin
          counters_reg[counter*COUNTER_BITS+:COUNTER_BITS] <= {COUNTER_BITS{1'b1}};
        end else begin
          counters_reg[counter*COUNTER_BITS+:COUNTER_BITS] <= sum[COUNTER_BITS-1:0];
        end
      end
    end
  endgenerate

  // Read decode
  wire ar_class_cfg = ar_addr_reg[11:8] == 4'h1 && !ar_low[7] && ar_low[3:2] == 2'd0;
  wire ar_class_occ = ar_addr_reg[11:8] == 4'h1 && !ar_low[7] && ar_low[3:2] == 2'd1;
  wire ar_owner = ar_addr_reg[11:8] == 4'h2 && {26'd0, ar_word} < NUM_BANKS;
  wire ar_counter = ar_addr_reg[11:8] == 4'h3 && {26'd0, ar_word} < NUM_COUNTERS_ACL;
  wire ar_acl_row = ar_addr_reg[11:8] == 4'h1 && ar_low[7:6] == 2'b10;
  wire ar_acl_cfg = ar_acl_row && {28'd0, ar_low[3:2], 2'b00} == REG_ACL_CFG_OFF;
  wire ar_acl_occ = ar_acl_row && {28'd0, ar_low[3:2], 2'b00} == REG_ACL_OCC_OFF;
  wire ar_acl_len = ar_acl_row && {28'd0, ar_low[3:2], 2'b00} == REG_ACL_LEN_OFF;
  wire ar_range = ar_addr_reg[11:8] == REG_SRC_RANGE_BASE[11:8] &&
      {27'd0, ar_range_word} < RANGE_CHECKERS;

  wire [CC_BITS-1:0] read_cfg = class_cfg_reg[ar_class*CC_BITS+:CC_BITS];
  wire [BO_BITS-1:0] read_owner = bank_owner_reg[ar_word[BANK_BITS-1:0]*BO_BITS+:BO_BITS];
  wire [ACC_BITS-1:0] read_acl = acl_class_cfg_reg[ar_acl_class*ACC_BITS+:ACC_BITS];
  wire [POOL_BITS-1:0] read_pool = ar_range_dst ? range_reg[POOL_BITS+:POOL_BITS] :
      range_reg[0+:POOL_BITS];
  wire [7:0] density_byte = density_warn;
  wire [15:0] status_low = {
    density_byte, 3'd0, enabled_reg, sweeping, config_error_reg, idle, init_done
  };
  wire [15:0] status_high = {{(16 - NUM_ACL_CLASSES) {1'b0}}, acl_density_warn};

  reg [31:0] read_data;
  reg read_mapped;
  always @(*) begin
    read_data   = 32'd0;
    read_mapped = 1'b1;
    if (ar_class_cfg) begin
      read_data = {
        read_cfg[CC_VALID_BIT],
        7'd0,
        read_cfg[CC_P_LSB+:8],
        read_cfg[CC_MAX_LSB+:8],
        read_cfg[CC_MIN_LSB+:8]
      };
    end else if (ar_class_occ) begin
      read_data = class_occ[ar_class*OCC_BITS+:OCC_BITS];
    end else if (ar_owner) begin
      read_data = {
        read_owner[BO_BITS-1], {(32 - BO_BITS) {1'b0}}, read_owner[OWNER_CLASS_BITS-1:0]
      };
    end else if (ar_counter) begin
      read_data = counters_reg[ar_word*COUNTER_BITS+:COUNTER_BITS];
    end else if (ar_acl_cfg) begin
      read_data[ACFG_ENABLED_BIT] = read_acl[ACC_ENABLED_BIT];
      read_data[ACFG_FAMILY_BIT]  = read_acl[ACC_FAMILY_BIT];
      read_data[ACFG_PROTO_BIT]   = read_acl[ACC_PROTO_BIT];
      read_data[ACFG_DPORT_BIT]   = read_acl[ACC_DPORT_BIT];
      read_data[ACFG_SPORT_BIT]   = read_acl[ACC_SPORT_BIT];
    end else if (ar_acl_len) begin
      read_data[ALEN_DMIN_LSB+:8] = read_acl[ACC_DMIN_LSB+:LEN_BITS];
      read_data[ALEN_DMAX_LSB+:8] = read_acl[ACC_DMAX_LSB+:LEN_BITS];
      read_data[ALEN_SMIN_LSB+:8] = read_acl[ACC_SMIN_LSB+:LEN_BITS];
      read_data[ALEN_SMAX_LSB+:8] = read_acl[ACC_SMAX_LSB+:LEN_BITS];
    end else if (ar_acl_occ) begin
      read_data = acl_class_occ[ar_acl_class*OCC_BITS+:OCC_BITS];
    end else if (ar_range) begin
      read_data = read_pool[ar_checker*RANGE_REG_BITS+:RANGE_REG_BITS];
    end else begin
      case ({
        ar_addr_reg[11:2], 2'b00
      })
        REG_ID: read_data = ID_VALUE;
        REG_CTRL: read_data = {31'd0, ctrl_enable_reg};
        REG_STATUS: read_data = {status_high, status_low};
        REG_PARAM0: read_data = PARAM0_VALUE;
        REG_PARAM1: read_data = PARAM1_VALUE;
        REG_IRQ_STATUS: read_data = {{(32 - IRQ_BITS) {1'b0}}, irq_status};
        REG_IRQ_ENABLE: read_data = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_reg};
        REG_SCRUB_RATE: read_data = scrub_rate_reg;
        REG_FAULT_STAT: read_data = {fault_lost, 11'd0, fault_count};
        REG_FAULT_HEAD:
        read_data = fault_valid ? {1'b1, fault_kind, fault_bank, fault_way, fault_set} : 32'd0;
        REG_FAULT_POP: read_data = 32'd0;
        REG_DEF_ADDR: read_data = {15'd0, def_family_reg, def_vrf_reg};
        REG_DEF_DATA: read_data = {def_valid_reg, {(31 - NH_BITS) {1'b0}}, def_nh_reg};
        REG_DEF_CMD: read_data = 32'd0;
        REG_DEF_STATUS: read_data = {29'd0, def_err_reg, def_busy};
        REG_CNT_CLEAR: read_data = 32'd0;
        REG_OVF_COUNT: read_data = {{(32 - OVF_CNT_BITS) {1'b0}}, ovf_count};
        REG_VERSION: read_data = {VERSION_MAJOR, VERSION_MINOR};
        REG_ACL_OVF_COUNT: read_data = {{(32 - ACL_OVF_CNT_BITS) {1'b0}}, acl_ovf_count};
        REG_PARAM2: read_data = PARAM2_VALUE;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // Read channel
  assign s_axil_arready = rd_state_reg == RD_IDLE && rst_n;
  assign s_axil_rvalid  = rd_state_reg == RD_RESP && rst_n;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state_reg <= RD_IDLE;
    end else begin
      case (rd_state_reg)
        RD_IDLE:   if (s_axil_arvalid) rd_state_reg <= RD_DECODE;
        RD_DECODE: rd_state_reg <= RD_RESP;
        default:   if (s_axil_rready) rd_state_reg <= RD_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) ar_addr_reg <= s_axil_araddr[11:2];
    if (rd_state_reg == RD_DECODE) rdata_reg <= read_mapped ? read_data : 32'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rresp_reg <= RESP_OKAY;
    end else if (rd_state_reg == RD_DECODE) begin
      rresp_reg <= read_mapped ? RESP_OKAY : RESP_DECERR;
    end
  end

endmodule
