// Test plan cover points, one module per unit that holds them
//
// Every point is written out as its own cover property rather than in a
// generate loop, because the simulator merges the copies of a generated
// cover into one count.

// Ports, result sources, errors seen by searches, registers and the enable check
module wtn_cover_top_chk #(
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
) (
    clk,
    rst_n,
    m_result_valid,
    m_result_ready,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_bvalid,
    s_axil_bready,
    class_cfg,
    bank_owner,
    en_state,
    check_pass,
    s7_valid,
    s7_search,
    s7_force_miss,
    s7_family,
    s7_bank_hit,
    s7_bank_len,
    s7_ovf_hit,
    s7_ovf_len,
    s7_def_hit,
    s7_rpt_valid,
    s7_rpt_corr,
    s7_rpt_unc,
    def_rpt_valid,
    def_rpt_err,
    ovf_count
);

  `include "wtn_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic m_result_valid;
  input logic m_result_ready;
  input logic m_cpl_tvalid;
  input logic m_cpl_tready;
  input logic [63:0] m_cpl_tdata;
  input logic m_cpl_tlast;

  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [11:0] s_axil_awaddr;
  input logic s_axil_bvalid;
  input logic s_axil_bready;

  input logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input logic [2:0] en_state;
  input logic check_pass;

  input logic s7_valid;
  input logic s7_search;
  input logic s7_force_miss;
  input logic s7_family;
  input logic [NUM_BANKS-1:0] s7_bank_hit;
  input logic [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  input logic s7_ovf_hit;
  input logic [LEN_BITS-1:0] s7_ovf_len;
  input logic [1:0] s7_def_hit;
  input logic [NUM_BANKS-1:0] s7_rpt_valid;
  input logic [NUM_BANKS*WAYS-1:0] s7_rpt_corr;
  input logic [NUM_BANKS*WAYS-1:0] s7_rpt_unc;
  input logic [1:0] def_rpt_valid;
  input logic [3:0] def_rpt_err;
  input logic [OVF_CNT_BITS-1:0] ovf_count;

  localparam [2:0] EN_CHECK = 3'd1;

  // Completion header beats
  logic cpl_first = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) cpl_first <= 1'b1;
    else if (m_cpl_tvalid && m_cpl_tready) cpl_first <= m_cpl_tlast;
  end

  wire cpl_header = m_cpl_tvalid && m_cpl_tready && cpl_first;
  wire [3:0] cpl_op = m_cpl_tdata[CPL_OPCODE_LSB+:4];
  wire [3:0] cpl_status = m_cpl_tdata[CPL_STATUS_LSB+:4];

  `define WTN_CPL(name, op, status) \
    name : cover property (@(posedge clk) disable iff (!rst_n) \
        cpl_header && cpl_op == op && cpl_status == status);

  `WTN_CPL(c_insert_ok, OP_INSERT, ST_OK)
  `WTN_CPL(c_insert_exists, OP_INSERT, ST_EXISTS)
  `WTN_CPL(c_insert_full, OP_INSERT, ST_FULL)
  `WTN_CPL(c_insert_bad, OP_INSERT, ST_BAD_COMMAND)
  `WTN_CPL(c_insert_disabled, OP_INSERT, ST_DISABLED)
  `WTN_CPL(c_delete_ok, OP_DELETE, ST_OK)
  `WTN_CPL(c_delete_not_found, OP_DELETE, ST_NOT_FOUND)
  `WTN_CPL(c_delete_bad, OP_DELETE, ST_BAD_COMMAND)
  `WTN_CPL(c_delete_disabled, OP_DELETE, ST_DISABLED)
  `WTN_CPL(c_modify_ok, OP_MODIFY, ST_OK)
  `WTN_CPL(c_modify_not_found, OP_MODIFY, ST_NOT_FOUND)
  `WTN_CPL(c_modify_bad, OP_MODIFY, ST_BAD_COMMAND)
  `WTN_CPL(c_modify_disabled, OP_MODIFY, ST_DISABLED)
  `WTN_CPL(c_read_slot_ok, OP_READ_SLOT, ST_OK)
  `WTN_CPL(c_read_slot_bad, OP_READ_SLOT, ST_BAD_COMMAND)
  `WTN_CPL(c_read_slot_disabled, OP_READ_SLOT, ST_DISABLED)
  `WTN_CPL(c_write_slot_ok, OP_WRITE_SLOT, ST_OK)
  `WTN_CPL(c_write_slot_bad, OP_WRITE_SLOT, ST_BAD_COMMAND)
  `WTN_CPL(c_write_slot_disabled, OP_WRITE_SLOT, ST_DISABLED)
  `WTN_CPL(c_flush_ok, OP_FLUSH_VRF, ST_OK)
  `WTN_CPL(c_flush_bad, OP_FLUSH_VRF, ST_BAD_COMMAND)
  `WTN_CPL(c_flush_disabled, OP_FLUSH_VRF, ST_DISABLED)
  `undef WTN_CPL

  c_unknown_op_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_header && (cpl_op == 4'd0 || cpl_op > OP_FLUSH_VRF) && cpl_status == ST_BAD_COMMAND);

  // Output backpressure
  c_result_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_ready ##1 m_result_valid && m_result_ready);

  c_cpl_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready ##1 m_cpl_tvalid && m_cpl_tready);

  // Source of each search result. Banks win a tie with the overflow store,
  // and a bank entry is an expanded copy when its stored length is below
  // the index end of its class.
  logic [LEN_BITS-1:0] bank_best_len;
  logic bank_best_expanded;
  logic bank_any;

  always_comb begin
    bank_best_len = '0;
    bank_best_expanded = 1'b0;
    bank_any = 1'b0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      logic [LEN_BITS-1:0] len;
      logic [CLASS_BITS-1:0] owner;
      len = s7_bank_len[bank*LEN_BITS+:LEN_BITS];
      owner = bank_owner[bank*BO_BITS+:CLASS_BITS];
      if (s7_bank_hit[bank] && (!bank_any || len >= bank_best_len)) begin
        bank_best_len = len;
        bank_best_expanded = len < class_cfg[owner*CC_BITS+CC_P_LSB+:LEN_BITS];
        bank_any = 1'b1;
      end
    end
  end

  wire result_search = s7_valid && s7_search;
  wire from_ovf = !s7_force_miss && s7_ovf_hit && (!bank_any || s7_ovf_len > bank_best_len);
  wire from_bank = !s7_force_miss && bank_any && !from_ovf;
  wire from_default = !s7_force_miss && !bank_any && !s7_ovf_hit && s7_def_hit[s7_family];
  wire from_none = s7_force_miss || (!bank_any && !s7_ovf_hit && !s7_def_hit[s7_family]);

  `define WTN_SOURCE(name, family, source) \
    name : cover property (@(posedge clk) disable iff (!rst_n) \
        result_search && s7_family == family && (source));

  `WTN_SOURCE(c_v4_from_bank, FAMILY_V4, from_bank && !bank_best_expanded)
  `WTN_SOURCE(c_v4_from_expanded, FAMILY_V4, from_bank && bank_best_expanded)
  `WTN_SOURCE(c_v4_from_ovf, FAMILY_V4, from_ovf)
  `WTN_SOURCE(c_v4_from_default, FAMILY_V4, from_default)
  `WTN_SOURCE(c_v4_miss, FAMILY_V4, from_none)
  `WTN_SOURCE(c_v6_from_bank, FAMILY_V6, from_bank && !bank_best_expanded)
  `WTN_SOURCE(c_v6_from_expanded, FAMILY_V6, from_bank && bank_best_expanded)
  `WTN_SOURCE(c_v6_from_ovf, FAMILY_V6, from_ovf)
  `WTN_SOURCE(c_v6_from_default, FAMILY_V6, from_default)
  `WTN_SOURCE(c_v6_miss, FAMILY_V6, from_none)
  `undef WTN_SOURCE

  // Errors found by searches in bank slots and default entries
  c_search_bank_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_search && (|s7_rpt_valid) && (|s7_rpt_corr));

  c_search_bank_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_search && (|s7_rpt_valid) && (|s7_rpt_unc));

  c_default_v4_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      def_rpt_valid[FAMILY_V4] && def_rpt_err[FAMILY_V4*2+:2] == ERR_CORR);

  c_default_v4_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      def_rpt_valid[FAMILY_V4] && def_rpt_err[FAMILY_V4*2+:2] == ERR_UNC);

  c_default_v6_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      def_rpt_valid[FAMILY_V6] && def_rpt_err[FAMILY_V6*2+:2] == ERR_CORR);

  c_default_v6_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      def_rpt_valid[FAMILY_V6] && def_rpt_err[FAMILY_V6*2+:2] == ERR_UNC);

  // Overflow store full
  c_ovf_full :
  cover property (@(posedge clk) disable iff (!rst_n) ovf_count == OVF_CNT_BITS'(OVF_DEPTH));

  // Writes to every register, whatever the response
  logic [11:0] write_addr = '0;
  logic write_open = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_addr <= s_axil_awaddr;
        write_open <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) write_open <= 1'b0;
    end
  end

  wire write_done = s_axil_bvalid && s_axil_bready && write_open;

  `define WTN_WRITE(name, offset, present) \
    name : cover property (@(posedge clk) disable iff (!rst_n) \
        write_done && int'(write_addr) == int'(offset) && (present));

  `WTN_WRITE(c_write_id, REG_ID, 1'b1)
  `WTN_WRITE(c_write_ctrl, REG_CTRL, 1'b1)
  `WTN_WRITE(c_write_status, REG_STATUS, 1'b1)
  `WTN_WRITE(c_write_param0, REG_PARAM0, 1'b1)
  `WTN_WRITE(c_write_param1, REG_PARAM1, 1'b1)
  `WTN_WRITE(c_write_irq_status, REG_IRQ_STATUS, 1'b1)
  `WTN_WRITE(c_write_irq_enable, REG_IRQ_ENABLE, 1'b1)
  `WTN_WRITE(c_write_scrub_rate, REG_SCRUB_RATE, 1'b1)
  `WTN_WRITE(c_write_fault_stat, REG_FAULT_STAT, 1'b1)
  `WTN_WRITE(c_write_fault_head, REG_FAULT_HEAD, 1'b1)
  `WTN_WRITE(c_write_fault_pop, REG_FAULT_POP, 1'b1)
  `WTN_WRITE(c_write_def_addr, REG_DEF_ADDR, 1'b1)
  `WTN_WRITE(c_write_def_data, REG_DEF_DATA, 1'b1)
  `WTN_WRITE(c_write_def_cmd, REG_DEF_CMD, 1'b1)
  `WTN_WRITE(c_write_def_status, REG_DEF_STATUS, 1'b1)
  `WTN_WRITE(c_write_cnt_clear, REG_CNT_CLEAR, 1'b1)
  `WTN_WRITE(c_write_ovf_count, REG_OVF_COUNT, 1'b1)

  `WTN_WRITE(c_write_class_cfg_0, int'(REG_CLASS_BASE) + 0 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_1, int'(REG_CLASS_BASE) + 1 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_2, int'(REG_CLASS_BASE) + 2 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_3, int'(REG_CLASS_BASE) + 3 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_4, int'(REG_CLASS_BASE) + 4 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_5, int'(REG_CLASS_BASE) + 5 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_6, int'(REG_CLASS_BASE) + 6 * REG_CLASS_STRIDE, 1'b1)
  `WTN_WRITE(c_write_class_cfg_7, int'(REG_CLASS_BASE) + 7 * REG_CLASS_STRIDE, 1'b1)

  `WTN_WRITE(c_write_class_occ_0, int'(REG_CLASS_BASE) + 0 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_1, int'(REG_CLASS_BASE) + 1 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_2, int'(REG_CLASS_BASE) + 2 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_3, int'(REG_CLASS_BASE) + 3 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_4, int'(REG_CLASS_BASE) + 4 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_5, int'(REG_CLASS_BASE) + 5 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_6, int'(REG_CLASS_BASE) + 6 * REG_CLASS_STRIDE + 4, 1'b1)
  `WTN_WRITE(c_write_class_occ_7, int'(REG_CLASS_BASE) + 7 * REG_CLASS_STRIDE + 4, 1'b1)

  // Owners past NUM_BANKS do not exist at the reduced size
  `WTN_WRITE(c_write_owner_0, int'(REG_OWNER_BASE) + 4 * 0, 0 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_1, int'(REG_OWNER_BASE) + 4 * 1, 1 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_2, int'(REG_OWNER_BASE) + 4 * 2, 2 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_3, int'(REG_OWNER_BASE) + 4 * 3, 3 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_4, int'(REG_OWNER_BASE) + 4 * 4, 4 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_5, int'(REG_OWNER_BASE) + 4 * 5, 5 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_6, int'(REG_OWNER_BASE) + 4 * 6, 6 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_7, int'(REG_OWNER_BASE) + 4 * 7, 7 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_8, int'(REG_OWNER_BASE) + 4 * 8, 8 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_9, int'(REG_OWNER_BASE) + 4 * 9, 9 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_10, int'(REG_OWNER_BASE) + 4 * 10, 10 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_11, int'(REG_OWNER_BASE) + 4 * 11, 11 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_12, int'(REG_OWNER_BASE) + 4 * 12, 12 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_13, int'(REG_OWNER_BASE) + 4 * 13, 13 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_14, int'(REG_OWNER_BASE) + 4 * 14, 14 < NUM_BANKS)
  `WTN_WRITE(c_write_owner_15, int'(REG_OWNER_BASE) + 4 * 15, 15 < NUM_BANKS)

  `WTN_WRITE(c_write_counter_0, int'(REG_CNT_BASE) + 4 * 0, 1'b1)
  `WTN_WRITE(c_write_counter_1, int'(REG_CNT_BASE) + 4 * 1, 1'b1)
  `WTN_WRITE(c_write_counter_2, int'(REG_CNT_BASE) + 4 * 2, 1'b1)
  `WTN_WRITE(c_write_counter_3, int'(REG_CNT_BASE) + 4 * 3, 1'b1)
  `WTN_WRITE(c_write_counter_4, int'(REG_CNT_BASE) + 4 * 4, 1'b1)
  `WTN_WRITE(c_write_counter_5, int'(REG_CNT_BASE) + 4 * 5, 1'b1)
  `WTN_WRITE(c_write_counter_6, int'(REG_CNT_BASE) + 4 * 6, 1'b1)
  `WTN_WRITE(c_write_counter_7, int'(REG_CNT_BASE) + 4 * 7, 1'b1)
  `WTN_WRITE(c_write_counter_8, int'(REG_CNT_BASE) + 4 * 8, 1'b1)
  `WTN_WRITE(c_write_counter_9, int'(REG_CNT_BASE) + 4 * 9, 1'b1)
  `WTN_WRITE(c_write_counter_10, int'(REG_CNT_BASE) + 4 * 10, 1'b1)
  `WTN_WRITE(c_write_counter_11, int'(REG_CNT_BASE) + 4 * 11, 1'b1)
  `WTN_WRITE(c_write_counter_12, int'(REG_CNT_BASE) + 4 * 12, 1'b1)
  `WTN_WRITE(c_write_counter_13, int'(REG_CNT_BASE) + 4 * 13, 1'b1)
  `WTN_WRITE(c_write_counter_14, int'(REG_CNT_BASE) + 4 * 14, 1'b1)
  `undef WTN_WRITE

  // Enable check conditions, worked out here from the class and owner
  // registers as the interface specification states them
  typedef enum int {
    RULE_MIN_ZERO,
    RULE_MIN_ABOVE_MAX,
    RULE_MAX_WIDE,
    RULE_P_LOW,
    RULE_P_HIGH,
    RULE_P_ABOVE_MIN,
    RULE_CROSSES,
    RULE_FOUR_WAY,
    RULE_OVERLAP,
    RULE_NO_BANK,
    RULE_ORPHAN_BANK,
    RULE_COUNT
  } rule_e;

  logic [RULE_COUNT-1:0] rule_broken;

  function automatic int cfg_field(int class_id, int lsb);
    return int'(class_cfg[class_id*CC_BITS+lsb+:LEN_BITS]);
  endfunction

  function automatic bit class_on(int class_id);
    return class_cfg[class_id*CC_BITS+CC_VALID_BIT];
  endfunction

  always_comb begin
    rule_broken = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int min_len, max_len, index_end, width, entry_bits, first, banks;
      bit v6, shortest;
      if (!class_on(c)) continue;
      v6 = c >= FAMILY_CLASSES;
      first = v6 ? FAMILY_CLASSES : 0;
      min_len = cfg_field(c, CC_MIN_LSB);
      max_len = cfg_field(c, CC_MAX_LSB);
      index_end = cfg_field(c, CC_P_LSB);
      width = v6 ? V6_BITS : V4_BITS;
      entry_bits = !v6 ? V4_BITS : (max_len <= V6_HALF) ? V6_HALF : V6_BITS;
      shortest = 1'b1;
      for (int other = first; other < first + FAMILY_CLASSES; other++) begin
        if (other == c || !class_on(other)) continue;
        if (cfg_field(other, CC_MIN_LSB) < min_len) shortest = 1'b0;
        if (!(cfg_field(other, CC_MAX_LSB) < min_len || max_len < cfg_field(other, CC_MIN_LSB)))
          rule_broken[RULE_OVERLAP] = 1'b1;
      end
      banks = 0;
      for (int b = 0; b < NUM_BANKS; b++)
        if (bank_owner[b*BO_BITS+BO_BITS-1] && !bank_owner[b*BO_BITS+BO_ACL_BIT] &&
            int'(bank_owner[b*BO_BITS+:CLASS_BITS]) == c)
          banks++;
      if (min_len == 0) rule_broken[RULE_MIN_ZERO] = 1'b1;
      if (min_len > max_len) rule_broken[RULE_MIN_ABOVE_MAX] = 1'b1;
      if (max_len > width) rule_broken[RULE_MAX_WIDE] = 1'b1;
      if (index_end < SET_BITS) rule_broken[RULE_P_LOW] = 1'b1;
      if (index_end > entry_bits) rule_broken[RULE_P_HIGH] = 1'b1;
      if (!shortest && index_end > min_len) rule_broken[RULE_P_ABOVE_MIN] = 1'b1;
      if (v6 && min_len <= V6_HALF && max_len > V6_HALF) rule_broken[RULE_CROSSES] = 1'b1;
      if (v6 && max_len > V6_HALF && WAYS < 4) rule_broken[RULE_FOUR_WAY] = 1'b1;
      if (banks == 0) rule_broken[RULE_NO_BANK] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++)
      if (bank_owner[b*BO_BITS+BO_BITS-1] &&
          (bank_owner[b*BO_BITS+BO_ACL_BIT] || !class_on(int'(bank_owner[b*BO_BITS+:CLASS_BITS]))))
        rule_broken[RULE_ORPHAN_BANK] = 1'b1;
  end

  // Each rule alone fails the check. A class that crosses /64 is also
  // four-way, which the reduced size refuses as well.
  wire check_failed = en_state == EN_CHECK && !check_pass;
  wire [RULE_COUNT-1:0] rule_crossing = (1 << RULE_CROSSES) | (1 << RULE_FOUR_WAY);

  `define WTN_RULE(name, rule) \
    name : cover property (@(posedge clk) disable iff (!rst_n) \
        check_failed && rule_broken == RULE_COUNT'(1 << rule));

  `WTN_RULE(c_check_min_zero, RULE_MIN_ZERO)
  `WTN_RULE(c_check_min_above_max, RULE_MIN_ABOVE_MAX)
  `WTN_RULE(c_check_max_wide, RULE_MAX_WIDE)
  `WTN_RULE(c_check_p_low, RULE_P_LOW)
  `WTN_RULE(c_check_p_high, RULE_P_HIGH)
  `WTN_RULE(c_check_p_above_min, RULE_P_ABOVE_MIN)
  `WTN_RULE(c_check_four_way, RULE_FOUR_WAY)
  `WTN_RULE(c_check_overlap, RULE_OVERLAP)
  `WTN_RULE(c_check_no_bank, RULE_NO_BANK)
  `WTN_RULE(c_check_orphan_bank, RULE_ORPHAN_BANK)
  `undef WTN_RULE

  c_check_crosses :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_failed && rule_broken[RULE_CROSSES] && (rule_broken & ~rule_crossing) == '0);

endmodule

// Insert engine: walk depths, failed walks, spills, errors in moved rows and
// the step held when reset arrives
module wtn_cover_ins_chk #(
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
) (
    clk,
    rst_n,
    step_reg,
    plan_step,
    step,
    issue,
    start,
    copy_failed,
    mq_op_reg,
    mq_evalid_reg,
    kind_reg,
    seq_state,
    walk_busy,
    walk_depth,
    walk_push,
    walk_room,
    walk_way,
    walk_err
);

  `include "wtn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [3:0] step_reg;
  input logic [3:0] plan_step;
  input logic step;
  input logic issue;
  input logic start;
  input logic copy_failed;
  input logic [MOP_BITS-1:0] mq_op_reg;
  input logic mq_evalid_reg;
  input logic [1:0] kind_reg;
  input logic [2:0] seq_state;
  input logic walk_busy;
  input logic [3:0] walk_depth;
  input logic walk_push;
  input logic walk_room;
  input logic [WAYS-1:0] walk_way;
  input logic [WAYS*2-1:0] walk_err;

  // Steps of wtn_ins and wtn_eng_seq
  localparam [3:0] STEP_BEGIN = 4'd0;
  localparam [3:0] STEP_DEFAULT = 4'd1;
  localparam [3:0] STEP_SPILL_KEY = 4'd2;
  localparam [3:0] STEP_PLACE = 4'd3;
  localparam [3:0] STEP_WALK = 4'd4;
  localparam [3:0] STEP_WRITE = 4'd5;
  localparam [3:0] STEP_PLACED = 4'd6;
  localparam [3:0] STEP_ROLL_START = 4'd7;
  localparam [3:0] STEP_ROLL = 4'd8;
  localparam [3:0] STEP_ROLLED = 4'd9;
  localparam [3:0] STEP_SPILL = 4'd10;
  localparam [3:0] STEP_FINISH = 4'd11;
  localparam [3:0] STEP_CHECK = 4'd13;

  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_DECODE = 3'd1;
  localparam [2:0] SEQ_STEP = 3'd2;
  localparam [2:0] SEQ_ISSUE = 3'd3;
  localparam [2:0] SEQ_WAIT = 3'd4;
  localparam [2:0] SEQ_DONE = 3'd5;

  // Moves of the copy being placed: one READ_MOVE per victim
  int moves = 0;
  logic walk_failed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      moves <= 0;
      walk_failed <= 1'b0;
    end else begin
      if (issue && mq_op_reg == MOP_READ_KEY) moves <= 0;
      if (issue && mq_op_reg == MOP_READ_MOVE) moves <= moves + 1;
      if (step && copy_failed && moves > 0) walk_failed <= 1'b1;
    end
  end

  wire placed = step && step_reg != STEP_PLACED && plan_step == STEP_PLACED;

  `define WTN_DEPTH(name, kind, depth) \
    name : cover property (@(posedge clk) disable iff (!rst_n) \
        placed && kind_reg == kind && moves == depth);

  `WTN_DEPTH(c_v4_depth_0, KIND_V4, 0)
  `WTN_DEPTH(c_v4_depth_1, KIND_V4, 1)
  `WTN_DEPTH(c_v4_depth_2, KIND_V4, 2)
  `WTN_DEPTH(c_v4_depth_3, KIND_V4, 3)
  `WTN_DEPTH(c_v4_depth_4, KIND_V4, 4)
  `WTN_DEPTH(c_v4_depth_5, KIND_V4, 5)
  `WTN_DEPTH(c_v4_depth_6, KIND_V4, 6)
  `WTN_DEPTH(c_v4_depth_7, KIND_V4, 7)
  `WTN_DEPTH(c_v4_depth_8, KIND_V4, 8)
  `WTN_DEPTH(c_v6s_depth_0, KIND_V6S, 0)
  `WTN_DEPTH(c_v6s_depth_1, KIND_V6S, 1)
  `WTN_DEPTH(c_v6s_depth_2, KIND_V6S, 2)
  `WTN_DEPTH(c_v6s_depth_3, KIND_V6S, 3)
  `WTN_DEPTH(c_v6s_depth_4, KIND_V6S, 4)
  `WTN_DEPTH(c_v6s_depth_5, KIND_V6S, 5)
  `WTN_DEPTH(c_v6s_depth_6, KIND_V6S, 6)
  `WTN_DEPTH(c_v6s_depth_7, KIND_V6S, 7)
  `WTN_DEPTH(c_v6s_depth_8, KIND_V6S, 8)
  `WTN_DEPTH(c_v6l_depth_0, KIND_V6L, 0)
  `WTN_DEPTH(c_v6l_depth_1, KIND_V6L, 1)
  `WTN_DEPTH(c_v6l_depth_2, KIND_V6L, 2)
  `WTN_DEPTH(c_v6l_depth_3, KIND_V6L, 3)
  `WTN_DEPTH(c_v6l_depth_4, KIND_V6L, 4)
  `WTN_DEPTH(c_v6l_depth_5, KIND_V6L, 5)
  `WTN_DEPTH(c_v6l_depth_6, KIND_V6L, 6)
  `WTN_DEPTH(c_v6l_depth_7, KIND_V6L, 7)
  `WTN_DEPTH(c_v6l_depth_8, KIND_V6L, 8)
  `undef WTN_DEPTH

  c_v4_walk_fails :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && copy_failed && moves > 0 && kind_reg == KIND_V4);

  c_v6s_walk_fails :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && copy_failed && moves > 0 && kind_reg == KIND_V6S);

  c_v6l_walk_fails :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && copy_failed && moves > 0 && kind_reg == KIND_V6L);

  // Overflow spills, plain and after a walk found no room
  wire spill = issue && mq_op_reg == MOP_OVF_WRITE && mq_evalid_reg;

  c_ovf_spill :
  cover property (@(posedge clk) disable iff (!rst_n) spill);

  c_ovf_spill_after_walk :
  cover property (@(posedge clk) disable iff (!rst_n) spill && walk_failed);

  // Errors in rows the walk takes a victim from
  localparam int KIND_WAYS[3] = '{1, 2, 4};

  logic [WAYS-1:0] victim_ways;

  always_comb begin
    int start_way, width;
    start_way = 0;
    for (int way = 0; way < WAYS; way++) if (walk_way[way]) start_way = way;
    width = (kind_reg <= KIND_V6L) ? KIND_WAYS[kind_reg] : 1;
    victim_ways = '0;
    for (int way = 0; way < WAYS; way++)
      victim_ways[way] = way >= start_way && way < start_way + width;
  end

  logic victim_corrected;
  logic row_uncorrectable;

  always_comb begin
    victim_corrected = 1'b0;
    row_uncorrectable = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (victim_ways[way] && walk_err[way*2+:2] == ERR_CORR) victim_corrected = 1'b1;
      if (walk_err[way*2+:2] == ERR_UNC) row_uncorrectable = 1'b1;
    end
  end

  c_walk_moves_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_push && !walk_room && victim_corrected);

  c_walk_row_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) walk_push && row_uncorrectable);

  // Step held in the cycle reset is applied
  logic rst_q = 1'b0;

  always_ff @(posedge clk) rst_q <= rst_n;

  wire reset_edge = !rst_n && rst_q;

  `define WTN_RESET(name, cond) \
    name : cover property (@(posedge clk) reset_edge && (cond));

  `WTN_RESET(c_reset_ins_begin, step_reg == STEP_BEGIN && seq_state != SEQ_IDLE)
  `WTN_RESET(c_reset_ins_default, step_reg == STEP_DEFAULT)
  `WTN_RESET(c_reset_ins_spill_key, step_reg == STEP_SPILL_KEY)
  `WTN_RESET(c_reset_ins_place, step_reg == STEP_PLACE)
  `WTN_RESET(c_reset_ins_walk, step_reg == STEP_WALK)
  `WTN_RESET(c_reset_ins_write, step_reg == STEP_WRITE)
  `WTN_RESET(c_reset_ins_placed, step_reg == STEP_PLACED)
  `WTN_RESET(c_reset_ins_roll_start, step_reg == STEP_ROLL_START)
  `WTN_RESET(c_reset_ins_roll, step_reg == STEP_ROLL)
  `WTN_RESET(c_reset_ins_rolled, step_reg == STEP_ROLLED)
  `WTN_RESET(c_reset_ins_spill, step_reg == STEP_SPILL)
  `WTN_RESET(c_reset_ins_finish, step_reg == STEP_FINISH && seq_state != SEQ_IDLE)
  `WTN_RESET(c_reset_ins_check, step_reg == STEP_CHECK)
  `WTN_RESET(c_reset_ins_seq_idle, seq_state == SEQ_IDLE)
  `WTN_RESET(c_reset_ins_seq_decode, seq_state == SEQ_DECODE)
  `WTN_RESET(c_reset_ins_seq_step, seq_state == SEQ_STEP)
  `WTN_RESET(c_reset_ins_seq_issue, seq_state == SEQ_ISSUE)
  `WTN_RESET(c_reset_ins_seq_wait, seq_state == SEQ_WAIT)
  `WTN_RESET(c_reset_ins_seq_done, seq_state == SEQ_DONE)
  `WTN_RESET(c_reset_walk_response, walk_busy)
  `WTN_RESET(c_reset_walk_search, step_reg == STEP_WALK && walk_depth > 0)
  `WTN_RESET(c_reset_walk_writes, step_reg == STEP_WRITE && walk_depth > 0)
  `undef WTN_RESET

endmodule

// Delete engine: the step held when reset arrives
module wtn_cover_del_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] step_reg,
    input logic [2:0] seq_state
);

  localparam [3:0] STEP_BEGIN = 4'd0;
  localparam [3:0] STEP_DEFAULT = 4'd1;
  localparam [3:0] STEP_KEY = 4'd2;
  localparam [3:0] STEP_KEY_WROTE = 4'd3;
  localparam [3:0] STEP_COPY_DONE = 4'd4;
  localparam [3:0] STEP_READ_SLOT = 4'd5;
  localparam [3:0] STEP_WRITE_SLOT = 4'd6;
  localparam [3:0] STEP_FLUSH_SET = 4'd7;
  localparam [3:0] STEP_FLUSH_ROW = 4'd8;
  localparam [3:0] STEP_FLUSH_WROTE = 4'd9;
  localparam [3:0] STEP_FLUSH_DEF0 = 4'd10;
  localparam [3:0] STEP_FLUSH_DEF1 = 4'd11;
  localparam [3:0] STEP_FLUSH_END = 4'd12;
  localparam [3:0] STEP_FINISH = 4'd13;

  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_DECODE = 3'd1;
  localparam [2:0] SEQ_STEP = 3'd2;
  localparam [2:0] SEQ_ISSUE = 3'd3;
  localparam [2:0] SEQ_WAIT = 3'd4;
  localparam [2:0] SEQ_DONE = 3'd5;

  logic rst_q = 1'b0;

  always_ff @(posedge clk) rst_q <= rst_n;

  wire reset_edge = !rst_n && rst_q;

  `define WTN_RESET(name, cond) \
    name : cover property (@(posedge clk) reset_edge && (cond));

  `WTN_RESET(c_reset_del_begin, step_reg == STEP_BEGIN && seq_state != SEQ_IDLE)
  `WTN_RESET(c_reset_del_default, step_reg == STEP_DEFAULT)
  `WTN_RESET(c_reset_del_key, step_reg == STEP_KEY)
  `WTN_RESET(c_reset_del_key_wrote, step_reg == STEP_KEY_WROTE)
  `WTN_RESET(c_reset_del_copy_done, step_reg == STEP_COPY_DONE)
  `WTN_RESET(c_reset_del_read_slot, step_reg == STEP_READ_SLOT)
  `WTN_RESET(c_reset_del_write_slot, step_reg == STEP_WRITE_SLOT)
  `WTN_RESET(c_reset_del_flush_set, step_reg == STEP_FLUSH_SET)
  `WTN_RESET(c_reset_del_flush_row, step_reg == STEP_FLUSH_ROW)
  `WTN_RESET(c_reset_del_flush_wrote, step_reg == STEP_FLUSH_WROTE)
  `WTN_RESET(c_reset_del_flush_def0, step_reg == STEP_FLUSH_DEF0)
  `WTN_RESET(c_reset_del_flush_def1, step_reg == STEP_FLUSH_DEF1)
  `WTN_RESET(c_reset_del_flush_end, step_reg == STEP_FLUSH_END)
  `WTN_RESET(c_reset_del_finish, step_reg == STEP_FINISH && seq_state != SEQ_IDLE)
  `WTN_RESET(c_reset_del_seq_idle, seq_state == SEQ_IDLE)
  `WTN_RESET(c_reset_del_seq_decode, seq_state == SEQ_DECODE)
  `WTN_RESET(c_reset_del_seq_step, seq_state == SEQ_STEP)
  `WTN_RESET(c_reset_del_seq_issue, seq_state == SEQ_ISSUE)
  `WTN_RESET(c_reset_del_seq_wait, seq_state == SEQ_WAIT)
  `WTN_RESET(c_reset_del_seq_done, seq_state == SEQ_DONE)
  `undef WTN_RESET

endmodule

// Command unit: the state held when reset arrives
module wtn_cover_cmd_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state_reg
);

  localparam [2:0] STATE_HEADER = 3'd0;
  localparam [2:0] STATE_BODY = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_DECIDE = 3'd3;
  localparam [2:0] STATE_START = 3'd4;
  localparam [2:0] STATE_WAIT = 3'd5;

  logic rst_q = 1'b0;

  always_ff @(posedge clk) rst_q <= rst_n;

  wire reset_edge = !rst_n && rst_q;

  c_reset_cmd_header : cover property (@(posedge clk) reset_edge && state_reg == STATE_HEADER);
  c_reset_cmd_body : cover property (@(posedge clk) reset_edge && state_reg == STATE_BODY);
  c_reset_cmd_drain : cover property (@(posedge clk) reset_edge && state_reg == STATE_DRAIN);
  c_reset_cmd_decide : cover property (@(posedge clk) reset_edge && state_reg == STATE_DECIDE);
  c_reset_cmd_start : cover property (@(posedge clk) reset_edge && state_reg == STATE_START);
  c_reset_cmd_wait : cover property (@(posedge clk) reset_edge && state_reg == STATE_WAIT);

endmodule

// Repair and scrub: full queues, dropped reports, scrub meeting repair on a
// row, and the state held when reset arrives
module wtn_cover_ecc_chk #(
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
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state_reg,
    input logic scrub_issue,
    input logic [SET_BITS-1:0] req_set_reg,
    input logic [NUM_BANKS:0] queue_head_valid,
    input logic [NUM_BANKS*SET_BITS-1:0] bank_head_set,
    input logic [VRF_BITS:0] def_head_key,
    input logic [NUM_BANKS-1:0] queue_push,
    input logic [NUM_BANKS-1:0] queue_drop,
    input logic [1:0] def_push,
    input logic [1:0] def_drop,
    input logic cur_valid_reg,
    input logic cur_is_def_reg,
    input logic [SET_BITS-1:0] cur_set_reg,
    input logic [$clog2(REPAIR_DEPTH+1)-1:0] bank0_count,
    input logic [$clog2(REPAIR_DEPTH+1)-1:0] def_count
);

  `include "wtn_defs.vh"

  localparam [2:0] ST_SWEEP = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;
  localparam [2:0] ST_SCRUB = 3'd5;

  // Full repair queues, and a report dropped on one
  c_bank_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(bank0_count) == REPAIR_DEPTH);

  c_default_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(def_count) == REPAIR_DEPTH);

  c_bank_queue_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |(queue_push & queue_drop));

  c_default_queue_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |(def_push & def_drop));

  // A scrub read of a row waiting at the head of a repair queue, or under repair
  logic scrub_meets_bank;
  logic scrub_meets_default;

  always_comb begin
    scrub_meets_bank = cur_valid_reg && !cur_is_def_reg && cur_set_reg == req_set_reg;
    for (int bank = 0; bank < NUM_BANKS; bank++)
      if (queue_head_valid[bank] && bank_head_set[bank*SET_BITS+:SET_BITS] == req_set_reg)
        scrub_meets_bank = 1'b1;
    scrub_meets_default = queue_head_valid[NUM_BANKS] &&
        SET_BITS'(def_head_key[VRF_BITS-1:0]) == req_set_reg;
  end

  c_scrub_meets_bank_repair :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_issue && scrub_meets_bank);

  c_scrub_meets_default_repair :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_issue && scrub_meets_default);

  logic rst_q = 1'b0;

  always_ff @(posedge clk) rst_q <= rst_n;

  wire reset_edge = !rst_n && rst_q;

  c_reset_ecc_sweep : cover property (@(posedge clk) reset_edge && state_reg == ST_SWEEP);
  c_reset_ecc_idle : cover property (@(posedge clk) reset_edge && state_reg == ST_IDLE);
  c_reset_ecc_read : cover property (@(posedge clk) reset_edge && state_reg == ST_READ);
  c_reset_ecc_wait : cover property (@(posedge clk) reset_edge && state_reg == ST_WAIT);
  c_reset_ecc_finish : cover property (@(posedge clk) reset_edge && state_reg == ST_FINISH);
  c_reset_ecc_scrub : cover property (@(posedge clk) reset_edge && state_reg == ST_SCRUB);

endmodule
