// Witney-LPM top level
//
// Every cycle one slot enters the pipeline, either a search from s_search or
// one operation of the granted maintenance agent, and both kinds walk the same
// key, bank, compare and arbitration stages. Here we wire the units, keep the
// result credit that protects the output FIFO, move the per-class occupancy
// counters with each row write and assemble the maintenance response.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_top #(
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
    input wire clk,
    input wire rst_n,

    input  wire                   s_search_valid,
    output wire                   s_search_ready,
    input  wire [   VRF_BITS-1:0] s_search_vrf,
    input  wire                   s_search_family,
    input  wire [    V6_BITS-1:0] s_search_addr,
    input  wire [           15:0] s_search_tag,
    input  wire [    V6_BITS-1:0] s_search_src_addr,
    input  wire [            7:0] s_search_proto,
    input  wire [           15:0] s_search_sport,
    input  wire [           15:0] s_search_dport,
    input  wire                   s_search_l4_valid,
    input  wire [ACL_ID_BITS-1:0] s_search_acl_id,

    output wire               m_result_valid,
    input  wire               m_result_ready,
    output wire [       15:0] m_result_tag,
    output wire               m_result_hit,
    output wire [        7:0] m_result_len,
    output wire [NH_BITS-1:0] m_result_nh,
    output wire               m_result_error,
    output wire               m_result_acl_hit,
    output wire [NH_BITS-1:0] m_result_acl_result,
    output wire [       15:0] m_result_acl_priority,
    output wire               m_result_acl_error,

    input  wire        s_cmd_tvalid,
    output wire        s_cmd_tready,
    input  wire [63:0] s_cmd_tdata,
    input  wire        s_cmd_tlast,
    output wire        m_cpl_tvalid,
    input  wire        m_cpl_tready,
    output wire [63:0] m_cpl_tdata,
    output wire        m_cpl_tlast,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire irq
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_AGENTS = 1 << AGENT_BITS;
  localparam SETS_BITS = NUM_BANKS * SET_BITS;
  localparam CLASS_TAG_BITS = FAMILY_CLASSES * TAG_BITS;
  localparam DELTA_BITS = $clog2(WAYS + 1) + 1;
  localparam CREDIT_BITS = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam [CREDIT_BITS-1:0] CREDIT_MAX = RESULT_FIFO_DEPTH;
  localparam BANK_SLOTS = NUM_BANKS * WAYS;

  // Configuration and status
  wire [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  wire [NUM_BANKS*BO_BITS-1:0] bank_owner;
  wire [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  wire [2*RANGE_CHECKERS*RANGE_REG_BITS-1:0] range_cfg;
  wire enabled;
  wire clear_req;
  wire [31:0] scrub_rate;
  wire fault_pop;
  wire init_done;
  wire sweeping;
  wire cmd_busy;
  wire pipe_empty;
  wire [OVF_CNT_BITS-1:0] ovf_count;
  wire [ACL_OVF_CNT_BITS-1:0] acl_ovf_count;

  // Fault queue and error events
  wire fault_valid;
  wire [4:0] fault_bank;
  wire [7:0] fault_way;
  wire [15:0] fault_set;
  wire [FAULT_KIND_BITS-1:0] fault_kind;
  wire [4:0] fault_count;
  wire [15:0] fault_lost;
  wire fault_overflow;
  wire report_dropped;
  wire cnt_dropped;
  wire cnt_scrub_pass;
  wire cnt_repair;
  wire cnt_stuck;

  // Result counter events
  wire res_push;
  wire res_hit;
  wire res_err;
  wire res_acl_hit;
  wire res_acl_err;
  wire cpl_count_valid;
  wire [3:0] cpl_count_status;

  // Maintenance requests
  wire ecc_mq_valid;
  wire ecc_mq_ready;
  wire ecc_mq_last;
  wire [MQ_BITS-1:0] ecc_mq_data;
  wire csr_mq_valid;
  wire csr_mq_ready;
  wire csr_mq_last;
  wire [MQ_BITS-1:0] csr_mq_data;
  wire ins_mq_valid;
  wire ins_mq_ready;
  wire ins_mq_last;
  wire [MQ_BITS-1:0] ins_mq_data;
  wire del_mq_valid;
  wire del_mq_ready;
  wire del_mq_last;
  wire [MQ_BITS-1:0] del_mq_data;

  wire [NUM_AGENTS-1:0] mq_valid = {del_mq_valid, ins_mq_valid, csr_mq_valid, ecc_mq_valid};
  wire [NUM_AGENTS-1:0] mq_last = {del_mq_last, ins_mq_last, csr_mq_last, ecc_mq_last};
  wire [NUM_AGENTS-1:0] mq_ready;

  assign ecc_mq_ready = mq_ready[AGENT_ECC];
  assign csr_mq_ready = mq_ready[AGENT_CSR];
  assign ins_mq_ready = mq_ready[AGENT_INS];
  assign del_mq_ready = mq_ready[AGENT_DEL];

  // Maintenance response
  wire mrsp_valid;
  wire [AGENT_BITS-1:0] mrsp_agent;
  wire [MOP_BITS-1:0] mrsp_op;
  wire [MR_BITS-1:0] mrsp_data;

  // Command engine handshakes
  wire ins_start_valid;
  wire ins_start_ready;
  wire del_start_valid;
  wire del_start_ready;
  wire [3:0] cmd_op;
  wire cmd_family;
  wire [VRF_BITS-1:0] cmd_vrf;
  wire [LEN_BITS-1:0] cmd_len;
  wire [ADDR_BITS-1:0] cmd_addr;
  wire [NH_BITS-1:0] cmd_nh;
  wire [1:0] cmd_loc_space;
  wire [ACL_KEY_BITS-1:0] cmd_acl_key;
  wire [15:0] cmd_prio;
  wire cmd_evalid;
  wire [AOR_BITS-1:0] del_rd_aoe;
  wire [BANK_BITS-1:0] cmd_loc_bank;
  wire [LOC_INDEX_BITS-1:0] cmd_loc_index;
  wire [WAY_BITS-1:0] cmd_loc_way;
  wire [SLOT_DATA_BITS-1:0] cmd_wdata;
  wire ins_done_valid;
  wire [3:0] ins_done_status;
  wire del_done_valid;
  wire [3:0] del_done_status;
  wire [SLOT_DATA_BITS-1:0] del_rd_data;
  wire [SLOT_CHECK_BITS-1:0] del_rd_check;
  wire [1:0] del_rd_err;
  wire [ADDR_BITS-1:0] del_rd_prefix;
  wire del_fault_valid;
  wire [BANK_BITS-1:0] del_fault_bank;
  wire [SET_BITS-1:0] del_fault_set;
  wire [WAYS-1:0] del_fault_ways;

  // Slot issue
  wire issue_search;
  wire issue_maint;
  wire [AGENT_BITS-1:0] issue_agent;
  wire credit_ok;
  reg [MQ_BITS-1:0] issue_data;

  wtn_sched #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .sweeping      (sweeping),
      .credit_ok     (credit_ok),
      .s_search_valid(s_search_valid),
      .s_search_ready(s_search_ready),
      .mq_valid      (mq_valid),
      .mq_last       (mq_last),
      .mq_ready      (mq_ready),
      .issue_search  (issue_search),
      .issue_maint   (issue_maint),
      .issue_agent   (issue_agent)
  );

  always @(*) begin
    case (issue_agent)
      AGENT_ECC: issue_data = ecc_mq_data;
      AGENT_CSR: issue_data = csr_mq_data;
      AGENT_INS: issue_data = ins_mq_data;
      default:   issue_data = del_mq_data;
    endcase
  end

  // Result credit
  reg [CREDIT_BITS-1:0] credit_reg;
  wire result_taken = m_result_valid && m_result_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {CREDIT_BITS{1'b0}};
    end else if (issue_search && !result_taken) begin
      credit_reg <= credit_reg + 1'b1;
    end else if (!issue_search && result_taken) begin
      credit_reg <= credit_reg - 1'b1;
    end
  end

  assign credit_ok = credit_reg != CREDIT_MAX;

  // Slot context
  wire s1_valid;
  wire s1_search;
  wire [MOP_BITS-1:0] s1_op;
  wire s1_family;
  wire [VRF_BITS-1:0] s1_vrf;
  wire [ADDR_BITS-1:0] s1_addr;
  wire [NUM_BANKS-1:0] s1_mask;
  wire [SETS_BITS-1:0] s1_sets;
  wire s1_enabled;
  wire [ACL_KEY_BITS-1:0] s1_acl_key;

  wire s3_valid;
  wire s3_search;
  wire s3_enabled;
  wire [MOP_BITS-1:0] s3_op;
  wire s3_family;
  wire [VRF_BITS-1:0] s3_vrf;
  wire [LEN_BITS-1:0] s3_len;
  wire [ADDR_BITS-1:0] s3_addr;
  wire [NUM_BANKS-1:0] s3_mask;
  wire [SET_BITS-1:0] s3_first_set;
  wire [ROW_BITS-1:0] s3_row;
  wire [WAYS-1:0] s3_raw;
  wire [NH_BITS-1:0] s3_nh;
  wire s3_evalid;
  wire [OVF_IDX_BITS-1:0] s3_ovf_idx;
  wire s3_initdef;
  wire [DELTA_BITS-1:0] s3_occ_delta;
  wire [BANK_BITS-1:0] s3_written_bank;
  wire [SET_BITS-1:0] s3_written_set;
  wire [NUM_BANKS-1:0] s3_en;
  wire [NUM_BANKS-1:0] s3_we;
  wire [SETS_BITS-1:0] s3_set;
  wire [CLASS_TAG_BITS-1:0] s3_class_tag;
  wire [ACL_KEY_BITS-1:0] s3_acl_key;
  wire [PRIORITY_BITS-1:0] s3_prio;
  wire [ACL_OVF_IDX_BITS-1:0] s3_acl_idx;
  wire [RANGE_CHECKERS-1:0] s3_sport_hit;
  wire [RANGE_CHECKERS-1:0] s3_dport_hit;

  wire s5_valid;
  wire s5_search;
  wire [MOP_BITS-1:0] s5_op;
  wire s5_family;
  wire [VRF_BITS-1:0] s5_vrf;
  wire [LEN_BITS-1:0] s5_len;
  wire [CLASS_TAG_BITS-1:0] s5_class_tag;
  wire s5_hide_valid;
  wire [LEN_BITS-1:0] s5_hide_len;
  wire [ADDR_BITS-1:0] s5_addr;
  wire [ACL_KEY_BITS-1:0] s5_acl_key;
  wire [RANGE_CHECKERS-1:0] s5_sport_hit;
  wire [RANGE_CHECKERS-1:0] s5_dport_hit;

  wire s7_valid;
  wire s7_search;
  wire [MOP_BITS-1:0] s7_op;
  wire [AGENT_BITS-1:0] s7_agent;
  wire s7_family;
  wire [SEARCH_TAG_BITS-1:0] s7_tag;
  wire s7_force_miss;
  wire s7_acl_force_miss;

  wtn_slot_pipe #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .enabled          (enabled),
      .issue_search     (issue_search),
      .issue_maint      (issue_maint),
      .issue_agent      (issue_agent),
      .search_vrf       (s_search_vrf),
      .search_family    (s_search_family),
      .search_addr      (s_search_addr),
      .search_tag       (s_search_tag),
      .search_src_addr  (s_search_src_addr),
      .search_proto     (s_search_proto),
      .search_sport     (s_search_sport),
      .search_dport     (s_search_dport),
      .search_l4_valid  (s_search_l4_valid),
      .search_acl_id    (s_search_acl_id),
      .mq_data          (issue_data),
      .s1_valid         (s1_valid),
      .s1_search        (s1_search),
      .s1_op            (s1_op),
      .s1_family        (s1_family),
      .s1_vrf           (s1_vrf),
      .s1_addr          (s1_addr),
      .s1_mask          (s1_mask),
      .s1_sets          (s1_sets),
      .s1_enabled       (s1_enabled),
      .s1_acl_key       (s1_acl_key),
      .s3_valid         (s3_valid),
      .s3_search        (s3_search),
      .s3_op            (s3_op),
      .s3_family        (s3_family),
      .s3_vrf           (s3_vrf),
      .s3_len           (s3_len),
      .s3_addr          (s3_addr),
      .s3_mask          (s3_mask),
      .s3_first_set     (s3_first_set),
      .s3_row           (s3_row),
      .s3_raw           (s3_raw),
      .s3_nh            (s3_nh),
      .s3_evalid        (s3_evalid),
      .s3_ovf_idx       (s3_ovf_idx),
      .s3_initdef       (s3_initdef),
      .s3_occ_delta     (s3_occ_delta),
      .s3_written_bank  (s3_written_bank),
      .s3_written_set   (s3_written_set),
      .s3_class_tag     (s3_class_tag),
      .s3_enabled       (s3_enabled),
      .s3_acl_key       (s3_acl_key),
      .s3_prio          (s3_prio),
      .s3_acl_idx       (s3_acl_idx),
      .s3_sport_hit     (s3_sport_hit),
      .s3_dport_hit     (s3_dport_hit),
      .s5_valid         (s5_valid),
      .s5_search        (s5_search),
      .s5_op            (s5_op),
      .s5_family        (s5_family),
      .s5_vrf           (s5_vrf),
      .s5_len           (s5_len),
      .s5_class_tag     (s5_class_tag),
      .s5_hide_valid    (s5_hide_valid),
      .s5_hide_len      (s5_hide_len),
      .s5_addr          (s5_addr),
      .s5_acl_key       (s5_acl_key),
      .s5_sport_hit     (s5_sport_hit),
      .s5_dport_hit     (s5_dport_hit),
      .s7_valid         (s7_valid),
      .s7_search        (s7_search),
      .s7_op            (s7_op),
      .s7_agent         (s7_agent),
      .s7_family        (s7_family),
      .s7_tag           (s7_tag),
      .s7_force_miss    (s7_force_miss),
      .s7_acl_force_miss(s7_acl_force_miss),
      .pipe_empty       (pipe_empty)
  );

  // Key formation
  wtn_key #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .s1_valid     (s1_valid),
      .s1_search    (s1_search),
      .s1_op        (s1_op),
      .s1_family    (s1_family),
      .s1_vrf       (s1_vrf),
      .s1_addr      (s1_addr),
      .s1_mask      (s1_mask),
      .s1_sets      (s1_sets),
      .s1_enabled   (s1_enabled),
      .class_cfg    (class_cfg),
      .bank_owner   (bank_owner),
      .s3_en        (s3_en),
      .s3_we        (s3_we),
      .s3_set       (s3_set),
      .s1_acl_key   (s1_acl_key),
      .acl_class_cfg(acl_class_cfg),
      .range_cfg    (range_cfg),
      .s3_sport_hit (s3_sport_hit),
      .s3_dport_hit (s3_dport_hit),
      .s3_class_tag (s3_class_tag)
  );

  // Banks
  wire [NUM_BANKS-1:0] rd_valid;
  wire [SETS_BITS-1:0] rd_set;
  wire [NUM_BANKS*ROW_BITS-1:0] rd_row;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wtn_bank #(
          .NUM_BANKS     (NUM_BANKS),
          .SET_BITS      (SET_BITS),
          .WAYS          (WAYS),
          .V4_BITS       (V4_BITS),
          .V6_BITS       (V6_BITS),
          .VRF_BITS      (VRF_BITS),
          .NH_BITS       (NH_BITS),
          .OVF_DEPTH     (OVF_DEPTH),
          .REPAIR_DEPTH  (REPAIR_DEPTH),
          .ACL_ID_BITS   (ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
      ) u_bank (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (s3_en[b]),
          .we      (s3_we[b]),
          .set     (s3_set[b*SET_BITS+:SET_BITS]),
          .wdata   (s3_row),
          .rd_valid(rd_valid[b]),
          .rd_set  (rd_set[b*SET_BITS+:SET_BITS]),
          .rd_row  (rd_row[b*ROW_BITS+:ROW_BITS])
      );
    end
  endgenerate

  // Compare
  wire [NUM_BANKS-1:0] s7_bank_hit;
  wire [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  wire [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  wire s7_error;
  wire [NUM_BANKS-1:0] s7_rpt_valid;
  wire [BANK_SLOTS-1:0] s7_rpt_corr;
  wire [BANK_SLOTS-1:0] s7_rpt_unc;
  wire [SETS_BITS-1:0] s7_rpt_sets;
  wire [BANK_SLOTS*SYN_BITS-1:0] s7_rpt_syn;
  wire [7:0] s7_corr_count;
  wire [7:0] s7_unc_count;
  wire [MR_ROWS_BITS-1:0] s7_mrsp_rows;
  wire [NUM_BANKS-1:0] s7_mrsp_read;
  wire [NUM_BANKS-1:0] s7_acl_bank_hit;
  wire [NUM_BANKS*PRIORITY_BITS-1:0] s7_acl_bank_prio;
  wire [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result;
  wire s7_acl_error;

  wtn_cmp #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_cmp (
      .clk               (clk),
      .rst_n             (rst_n),
      .s5_valid          (s5_valid),
      .s5_search         (s5_search),
      .s5_op             (s5_op),
      .s5_family         (s5_family),
      .s5_vrf            (s5_vrf),
      .s5_len            (s5_len),
      .s5_class_tag      (s5_class_tag),
      .s5_hide_valid     (s5_hide_valid),
      .s5_hide_len       (s5_hide_len),
      .s5_rows           (rd_row),
      .s5_read           (rd_valid),
      .s5_sets           (rd_set),
      .class_cfg         (class_cfg),
      .bank_owner        (bank_owner),
      .s7_bank_hit       (s7_bank_hit),
      .s7_bank_len       (s7_bank_len),
      .s7_bank_nh        (s7_bank_nh),
      .s7_error          (s7_error),
      .s7_rpt_valid      (s7_rpt_valid),
      .s7_rpt_corr       (s7_rpt_corr),
      .s7_rpt_unc        (s7_rpt_unc),
      .s7_rpt_sets       (s7_rpt_sets),
      .s7_rpt_syn        (s7_rpt_syn),
      .s7_corr_count     (s7_corr_count),
      .s7_unc_count      (s7_unc_count),
      .acl_class_cfg     (acl_class_cfg),
      .s5_addr           (s5_addr),
      .s5_acl_key        (s5_acl_key),
      .s5_sport_hit      (s5_sport_hit),
      .s5_dport_hit      (s5_dport_hit),
      .s7_acl_bank_hit   (s7_acl_bank_hit),
      .s7_acl_bank_prio  (s7_acl_bank_prio),
      .s7_acl_bank_result(s7_acl_bank_result),
      .s7_acl_error      (s7_acl_error),
      .s7_mrsp_rows      (s7_mrsp_rows),
      .s7_mrsp_read      (s7_mrsp_read)
  );

  // Overflow store
  wire s7_ovf_hit;
  wire [LEN_BITS-1:0] s7_ovf_len;
  wire [NH_BITS-1:0] s7_ovf_nh;
  wire s7_ovf_exact_hit;
  wire s7_ovf_free_hit;
  wire [OVF_IDX_BITS-1:0] s7_ovf_free_idx;
  wire [OVF_CNT_BITS-1:0] s7_ovf_count;
  wire s7_ovf_rd_valid;
  wire s7_ovf_rd_family;
  wire [VRF_BITS-1:0] s7_ovf_rd_vrf;
  wire [LEN_BITS-1:0] s7_ovf_rd_len;
  wire [ADDR_BITS-1:0] s7_ovf_rd_addr;
  wire [NH_BITS-1:0] s7_ovf_rd_nh;

  wtn_ovf #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_ovf (
      .clk         (clk),
      .rst_n       (rst_n),
      .s3_valid    (s3_valid),
      .s3_search   (s3_search),
      .s3_op       (s3_op),
      .s3_family   (s3_family),
      .s3_vrf      (s3_vrf),
      .s3_len      (s3_len),
      .s3_addr     (s3_addr),
      .s3_nh       (s3_nh),
      .s3_evalid   (s3_evalid),
      .s3_idx      (s3_ovf_idx),
      .s7_hit      (s7_ovf_hit),
      .s7_len      (s7_ovf_len),
      .s7_nh       (s7_ovf_nh),
      .s7_exact_hit(s7_ovf_exact_hit),
      .s7_free_hit (s7_ovf_free_hit),
      .s7_free_idx (s7_ovf_free_idx),
      .s7_count    (s7_ovf_count),
      .s7_rd_valid (s7_ovf_rd_valid),
      .s7_rd_family(s7_ovf_rd_family),
      .s7_rd_vrf   (s7_ovf_rd_vrf),
      .s7_rd_len   (s7_ovf_rd_len),
      .s7_rd_addr  (s7_ovf_rd_addr),
      .s7_rd_nh    (s7_ovf_rd_nh),
      .count       (ovf_count)
  );

  // ACL overflow store
  wire s7_acl_ovf_hit;
  wire [PRIORITY_BITS-1:0] s7_acl_ovf_prio;
  wire [NH_BITS-1:0] s7_acl_ovf_result;
  wire s7_aovf_exact_hit;
  wire s7_aovf_free_hit;
  wire [ACL_OVF_IDX_BITS-1:0] s7_aovf_free_idx;
  wire [ACL_OVF_CNT_BITS-1:0] s7_aovf_count;
  wire s7_aovf_rd_valid;
  wire s7_aovf_rd_family;
  wire [LEN_BITS-1:0] s7_aovf_rd_len;
  wire [ADDR_BITS-1:0] s7_aovf_rd_addr;
  wire [ACL_KEY_BITS-1:0] s7_aovf_rd_key;
  wire [PRIORITY_BITS-1:0] s7_aovf_rd_prio;
  wire [NH_BITS-1:0] s7_aovf_rd_result;

  wtn_acl_ovf #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_acl_ovf (
      .clk         (clk),
      .rst_n       (rst_n),
      .s3_valid    (s3_valid),
      .s3_search   (s3_search),
      .s3_op       (s3_op),
      .s3_family   (s3_family),
      .s3_len      (s3_len),
      .s3_addr     (s3_addr),
      .s3_nh       (s3_nh),
      .s3_evalid   (s3_evalid),
      .s3_acl_key  (s3_acl_key),
      .s3_prio     (s3_prio),
      .s3_acl_idx  (s3_acl_idx),
      .s3_sport_hit(s3_sport_hit),
      .s3_dport_hit(s3_dport_hit),
      .s7_hit      (s7_acl_ovf_hit),
      .s7_prio     (s7_acl_ovf_prio),
      .s7_result   (s7_acl_ovf_result),
      .s7_exact_hit(s7_aovf_exact_hit),
      .s7_free_hit (s7_aovf_free_hit),
      .s7_free_idx (s7_aovf_free_idx),
      .s7_count    (s7_aovf_count),
      .s7_rd_valid (s7_aovf_rd_valid),
      .s7_rd_family(s7_aovf_rd_family),
      .s7_rd_len   (s7_aovf_rd_len),
      .s7_rd_addr  (s7_aovf_rd_addr),
      .s7_rd_key   (s7_aovf_rd_key),
      .s7_rd_prio  (s7_aovf_rd_prio),
      .s7_rd_result(s7_aovf_rd_result),
      .count       (acl_ovf_count)
  );

  // Arbitration, default table and result FIFO
  wire s7_def_valid;
  wire [NH_BITS-1:0] s7_def_nh;
  wire [1:0] s7_def_err;
  wire [1:0] def_rpt_valid;
  wire [VRF_BITS-1:0] def_rpt_vrf;
  wire [3:0] def_rpt_err;
  wire [2*DEF_SYN_BITS-1:0] def_rpt_syn;

  // The sweep and scrub address the default table by set number
  wire s3_by_set = !s3_search && (s3_op == MOP_INIT_ROW || s3_op == MOP_READ_SETS);
  wire [VRF_BITS-1:0] s3_table_vrf;

  // A search taken while disabled leaves the default table alone, so it
  // cannot pick up an error flag there
  wire s3_table_valid = s3_valid && (s3_enabled || !s3_search);

  // ACL configuration limits
  generate
    if (ACL_ID_BITS > 8 || RANGE_CHECKERS > 32 || RANGE_CHECKERS < 1 || ACL_OVF_DEPTH < 1)
    begin : g_bad_acl_config
      // The rule layout holds an 8-bit table and the checker fields 5 bits
      wtn_top_unsupported_acl_configuration u_stop ();
    end
  endgenerate

  generate
    if (VRF_BITS > SET_BITS) begin : g_vrf_wide
      assign s3_table_vrf = s3_by_set ? {{(VRF_BITS - SET_BITS) {1'b0}}, s3_first_set} : s3_vrf;
    end else begin : g_vrf_narrow
      assign s3_table_vrf = s3_by_set ? s3_first_set[VRF_BITS-1:0] : s3_vrf;
    end
  endgenerate

  wtn_arb #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s3_valid             (s3_table_valid),
      .s3_search            (s3_search),
      .s3_op                (s3_op),
      .s3_family            (s3_family),
      .s3_vrf               (s3_table_vrf),
      .s3_nh                (s3_nh),
      .s3_evalid            (s3_evalid),
      .s3_initdef           (s3_initdef),
      .s7_valid             (s7_valid),
      .s7_search            (s7_search),
      .s7_tag               (s7_tag),
      .s7_force_miss        (s7_force_miss),
      .s7_family            (s7_family),
      .s7_bank_hit          (s7_bank_hit),
      .s7_bank_len          (s7_bank_len),
      .s7_bank_nh           (s7_bank_nh),
      .s7_error             (s7_error),
      .s7_ovf_hit           (s7_ovf_hit),
      .s7_ovf_len           (s7_ovf_len),
      .s7_ovf_nh            (s7_ovf_nh),
      .s7_acl_force_miss    (s7_acl_force_miss),
      .s7_acl_bank_hit      (s7_acl_bank_hit),
      .s7_acl_bank_prio     (s7_acl_bank_prio),
      .s7_acl_bank_result   (s7_acl_bank_result),
      .s7_acl_error         (s7_acl_error),
      .s7_acl_ovf_hit       (s7_acl_ovf_hit),
      .s7_acl_ovf_prio      (s7_acl_ovf_prio),
      .s7_acl_ovf_result    (s7_acl_ovf_result),
      .def_rsp_valid        (s7_def_valid),
      .def_rsp_nh           (s7_def_nh),
      .def_rsp_err          (s7_def_err),
      .def_rpt_valid        (def_rpt_valid),
      .def_rpt_vrf          (def_rpt_vrf),
      .def_rpt_err          (def_rpt_err),
      .def_rpt_syn          (def_rpt_syn),
      .m_result_valid       (m_result_valid),
      .m_result_ready       (m_result_ready),
      .m_result_tag         (m_result_tag),
      .m_result_hit         (m_result_hit),
      .m_result_len         (m_result_len),
      .m_result_nh          (m_result_nh),
      .m_result_error       (m_result_error),
      .m_result_acl_hit     (m_result_acl_hit),
      .m_result_acl_result  (m_result_acl_result),
      .m_result_acl_priority(m_result_acl_priority),
      .m_result_acl_error   (m_result_acl_error),
      .res_push             (res_push),
      .res_hit              (res_hit),
      .res_err              (res_err),
      .res_acl_hit          (res_acl_hit),
      .res_acl_err          (res_acl_err)
  );

  // Maintenance response
  assign mrsp_valid = s7_valid && !s7_search;
  assign mrsp_agent = s7_agent;
  assign mrsp_op    = s7_op;

  assign mrsp_data[0+:MR_ROWS_BITS] = s7_mrsp_rows;
  assign mrsp_data[MR_READ_LSB+:NUM_BANKS] = s7_mrsp_read;
  assign mrsp_data[MR_OVF_HIT_LSB] = s7_ovf_exact_hit;
  assign mrsp_data[MR_OVF_FREE_LSB] = s7_ovf_free_hit;
  assign mrsp_data[MR_OVF_FIDX_LSB+:OVF_IDX_BITS] = s7_ovf_free_idx;
  assign mrsp_data[MR_OVF_CNT_LSB+:OVF_CNT_BITS] = s7_ovf_count;
  assign mrsp_data[MR_OVE_VALID] = s7_ovf_rd_valid;
  assign mrsp_data[MR_OVE_FAMILY] = s7_ovf_rd_family;
  assign mrsp_data[MR_OVE_VRF_LSB+:VRF_BITS] = s7_ovf_rd_vrf;
  assign mrsp_data[MR_OVE_LEN_LSB+:LEN_BITS] = s7_ovf_rd_len;
  assign mrsp_data[MR_OVE_ADDR_LSB+:ADDR_BITS] = s7_ovf_rd_addr;
  assign mrsp_data[MR_OVE_NH_LSB+:NH_BITS] = s7_ovf_rd_nh;
  assign mrsp_data[MR_DEF_VALID] = s7_def_valid;
  assign mrsp_data[MR_DEF_NH_LSB+:NH_BITS] = s7_def_nh;
  assign mrsp_data[MR_DEF_ERR_LSB+:2] = s7_def_err;
  assign mrsp_data[MR_SETS_LSB+:SETS_BITS] = s7_rpt_sets;
  assign mrsp_data[MR_AOVF_EXACT] = s7_aovf_exact_hit;
  assign mrsp_data[MR_AOVF_FREE] = s7_aovf_free_hit;
  assign mrsp_data[MR_AOVF_FIDX_LSB+:ACL_OVF_IDX_BITS] = s7_aovf_free_idx;
  assign mrsp_data[MR_AOVF_CNT_LSB+:ACL_OVF_CNT_BITS] = s7_aovf_count;
  assign mrsp_data[MR_AOE_VALID] = s7_aovf_rd_valid;
  assign mrsp_data[MR_AOE_FAMILY] = s7_aovf_rd_family;
  assign mrsp_data[MR_AOE_LEN_LSB+:LEN_BITS] = s7_aovf_rd_len;
  assign mrsp_data[MR_AOE_ADDR_LSB+:ADDR_BITS] = s7_aovf_rd_addr;
  assign mrsp_data[MR_AOE_KEY_LSB+:ACL_KEY_BITS] = s7_aovf_rd_key;
  assign mrsp_data[MR_AOE_PRIO_LSB+:PRIORITY_BITS] = s7_aovf_rd_prio;
  assign mrsp_data[MR_AOE_RES_LSB+:NH_BITS] = s7_aovf_rd_result;

  // Occupancy per class, route and ACL
  reg [NUM_CLASSES*OCC_BITS-1:0] class_occ_reg;
  reg [NUM_ACL_CLASSES*OCC_BITS-1:0] acl_occ_reg;
  wire [BO_BITS-1:0] written_owner = bank_owner[s3_written_bank*BO_BITS+:BO_BITS];
  wire written_acl = written_owner[BO_ACL_BIT];
  wire [CLASS_BITS-1:0] written_class = written_owner[CLASS_BITS-1:0];
  wire s3_maint = s3_valid && !s3_search;
  wire occ_clear = s3_maint && s3_op == MOP_INIT_ROW && s3_first_set == {SET_BITS{1'b0}};
  wire occ_move = s3_maint && s3_op == MOP_WRITE_ROW && written_owner[BO_BITS-1];
  wire [OCC_BITS-1:0] occ_delta = {
    {(OCC_BITS - DELTA_BITS) {s3_occ_delta[DELTA_BITS-1]}}, s3_occ_delta
  };
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      class_occ_reg <= {(NUM_CLASSES * OCC_BITS) {1'b0}};
    end else if (occ_clear) begin
      class_occ_reg <= {(NUM_CLASSES * OCC_BITS) {1'b0}};
    end else if (occ_move && !written_acl) begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (written_class == c[CLASS_BITS-1:0]) begin
          class_occ_reg[c*OCC_BITS+:OCC_BITS] <= class_occ_reg[c*OCC_BITS+:OCC_BITS] + occ_delta;
        end
      end
    end
  end

  // Owner classes 12 to 15 fail the enable check, so the ACL counters only
  // look at classes 8 to 11
  always @(posedge clk) begin
    if (!rst_n) begin
      acl_occ_reg <= {(NUM_ACL_CLASSES * OCC_BITS) {1'b0}};
    end else if (occ_clear) begin
      acl_occ_reg <= {(NUM_ACL_CLASSES * OCC_BITS) {1'b0}};
    end else if (occ_move && written_acl) begin
      for (c = 0; c < NUM_ACL_CLASSES; c = c + 1) begin
        if (written_class == c[CLASS_BITS-1:0]) begin
          acl_occ_reg[c*OCC_BITS+:OCC_BITS] <= acl_occ_reg[c*OCC_BITS+:OCC_BITS] + occ_delta;
        end
      end
    end
  end

  // Counter events
  wire cnt_search = issue_search;
  wire cnt_maint_cmd = issue_maint && (issue_agent == AGENT_INS || issue_agent == AGENT_DEL);

  // Registers and interrupts
  wtn_csr #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .class_cfg       (class_cfg),
      .acl_class_cfg   (acl_class_cfg),
      .range_cfg       (range_cfg),
      .acl_class_occ   (acl_occ_reg),
      .acl_ovf_count   (acl_ovf_count),
      .cnt_res_acl_hit (res_acl_hit),
      .cnt_res_acl_err (res_acl_err),
      .bank_owner      (bank_owner),
      .enabled         (enabled),
      .clear_req       (clear_req),
      .scrub_rate      (scrub_rate),
      .fault_pop       (fault_pop),
      .init_done       (init_done),
      .sweeping        (sweeping),
      .cmd_busy        (cmd_busy),
      .pipe_empty      (pipe_empty),
      .class_occ       (class_occ_reg),
      .ovf_count       (ovf_count),
      .fault_valid     (fault_valid),
      .fault_bank      (fault_bank),
      .fault_way       (fault_way),
      .fault_set       (fault_set),
      .fault_kind      (fault_kind),
      .fault_count     (fault_count),
      .fault_lost      (fault_lost),
      .fault_overflow  (fault_overflow),
      .report_dropped  (report_dropped),
      .cnt_search      (cnt_search),
      .cnt_res_push    (res_push),
      .cnt_res_hit     (res_hit),
      .cnt_res_err     (res_err),
      .cpl_count_valid (cpl_count_valid),
      .cpl_count_status(cpl_count_status),
      .cnt_maint_cmd   (cnt_maint_cmd),
      .cnt_corr        (s7_corr_count),
      .cnt_unc         (s7_unc_count),
      .cnt_dropped     (cnt_dropped),
      .cnt_scrub_pass  (cnt_scrub_pass),
      .cnt_repair      (cnt_repair),
      .cnt_stuck       (cnt_stuck),
      .csr_mq_valid    (csr_mq_valid),
      .csr_mq_ready    (csr_mq_ready),
      .csr_mq_last     (csr_mq_last),
      .csr_mq_data     (csr_mq_data),
      .mrsp_valid      (mrsp_valid),
      .mrsp_agent      (mrsp_agent),
      .mrsp_op         (mrsp_op),
      .mrsp_data       (mrsp_data)
  );

  // Command parser and completions
  wtn_cmd #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_cmd_tvalid    (s_cmd_tvalid),
      .s_cmd_tready    (s_cmd_tready),
      .s_cmd_tdata     (s_cmd_tdata),
      .s_cmd_tlast     (s_cmd_tlast),
      .m_cpl_tvalid    (m_cpl_tvalid),
      .m_cpl_tready    (m_cpl_tready),
      .m_cpl_tdata     (m_cpl_tdata),
      .m_cpl_tlast     (m_cpl_tlast),
      .init_done       (init_done),
      .sweeping        (sweeping),
      .enabled         (enabled),
      .cmd_busy        (cmd_busy),
      .ins_start_valid (ins_start_valid),
      .ins_start_ready (ins_start_ready),
      .del_start_valid (del_start_valid),
      .del_start_ready (del_start_ready),
      .cmd_op          (cmd_op),
      .cmd_family      (cmd_family),
      .cmd_vrf         (cmd_vrf),
      .cmd_len         (cmd_len),
      .cmd_addr        (cmd_addr),
      .cmd_nh          (cmd_nh),
      .cmd_loc_space   (cmd_loc_space),
      .cmd_loc_bank    (cmd_loc_bank),
      .cmd_loc_index   (cmd_loc_index),
      .cmd_loc_way     (cmd_loc_way),
      .cmd_wdata       (cmd_wdata),
      .ins_done_valid  (ins_done_valid),
      .ins_done_status (ins_done_status),
      .del_done_valid  (del_done_valid),
      .del_done_status (del_done_status),
      .del_rd_data     (del_rd_data),
      .del_rd_check    (del_rd_check),
      .del_rd_err      (del_rd_err),
      .cmd_acl_key     (cmd_acl_key),
      .cmd_prio        (cmd_prio),
      .cmd_evalid      (cmd_evalid),
      .del_rd_aoe      (del_rd_aoe),
      .del_rd_prefix   (del_rd_prefix),
      .cpl_count_valid (cpl_count_valid),
      .cpl_count_status(cpl_count_status)
  );

  // Insert engine
  wtn_ins #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_ins (
      .clk            (clk),
      .rst_n          (rst_n),
      .acl_class_cfg  (acl_class_cfg),
      .cmd_op         (cmd_op),
      .cmd_acl_key    (cmd_acl_key),
      .cmd_prio       (cmd_prio),
      .class_cfg      (class_cfg),
      .bank_owner     (bank_owner),
      .ins_start_valid(ins_start_valid),
      .ins_start_ready(ins_start_ready),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .ins_done_valid (ins_done_valid),
      .ins_done_status(ins_done_status),
      .ins_mq_valid   (ins_mq_valid),
      .ins_mq_ready   (ins_mq_ready),
      .ins_mq_last    (ins_mq_last),
      .ins_mq_data    (ins_mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  // Delete, modify, flush and slot access engine
  wtn_del #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_del (
      .clk            (clk),
      .rst_n          (rst_n),
      .acl_class_cfg  (acl_class_cfg),
      .cmd_acl_key    (cmd_acl_key),
      .cmd_prio       (cmd_prio),
      .cmd_evalid     (cmd_evalid),
      .del_rd_aoe     (del_rd_aoe),
      .class_cfg      (class_cfg),
      .bank_owner     (bank_owner),
      .del_start_valid(del_start_valid),
      .del_start_ready(del_start_ready),
      .cmd_op         (cmd_op),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_loc_space  (cmd_loc_space),
      .cmd_loc_bank   (cmd_loc_bank),
      .cmd_loc_index  (cmd_loc_index),
      .cmd_loc_way    (cmd_loc_way),
      .cmd_wdata      (cmd_wdata),
      .del_done_valid (del_done_valid),
      .del_done_status(del_done_status),
      .del_rd_data    (del_rd_data),
      .del_rd_check   (del_rd_check),
      .del_rd_err     (del_rd_err),
      .del_rd_prefix  (del_rd_prefix),
      .del_fault_valid(del_fault_valid),
      .del_fault_bank (del_fault_bank),
      .del_fault_set  (del_fault_set),
      .del_fault_ways (del_fault_ways),
      .del_mq_valid   (del_mq_valid),
      .del_mq_ready   (del_mq_ready),
      .del_mq_last    (del_mq_last),
      .del_mq_data    (del_mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  // Init sweep, repair, scrub and fault queue
  wtn_ecc #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_ecc (
      .clk              (clk),
      .rst_n            (rst_n),
      .s7_rpt_valid     (s7_rpt_valid),
      .s7_rpt_corr      (s7_rpt_corr),
      .s7_rpt_unc       (s7_rpt_unc),
      .s7_rpt_sets      (s7_rpt_sets),
      .s7_rpt_syn       (s7_rpt_syn),
      .def_rpt_valid    (def_rpt_valid),
      .def_rpt_vrf      (def_rpt_vrf),
      .def_rpt_err      (def_rpt_err),
      .def_rpt_syn      (def_rpt_syn),
      .check_fault_valid(del_fault_valid),
      .check_fault_bank (del_fault_bank),
      .check_fault_set  (del_fault_set),
      .check_fault_ways (del_fault_ways),
      .mrsp_valid       (mrsp_valid),
      .mrsp_agent       (mrsp_agent),
      .mrsp_op          (mrsp_op),
      .mrsp_data        (mrsp_data),
      .s3_valid         (s3_valid),
      .s3_search        (s3_search),
      .s3_op            (s3_op),
      .s3_mask          (s3_mask),
      .s3_set           (s3_written_set),
      .s3_raw           (s3_raw),
      .s3_family        (s3_family),
      .s3_vrf           (s3_vrf),
      .clear_req        (clear_req),
      .scrub_rate       (scrub_rate),
      .fault_pop        (fault_pop),
      .ecc_mq_valid     (ecc_mq_valid),
      .ecc_mq_ready     (ecc_mq_ready),
      .ecc_mq_last      (ecc_mq_last),
      .ecc_mq_data      (ecc_mq_data),
      .init_done        (init_done),
      .sweeping         (sweeping),
      .fault_valid      (fault_valid),
      .fault_bank       (fault_bank),
      .fault_way        (fault_way),
      .fault_set        (fault_set),
      .fault_kind       (fault_kind),
      .fault_count      (fault_count),
      .fault_lost       (fault_lost),
      .fault_overflow   (fault_overflow),
      .report_dropped   (report_dropped),
      .cnt_dropped      (cnt_dropped),
      .cnt_scrub_pass   (cnt_scrub_pass),
      .cnt_repair       (cnt_repair),
      .cnt_stuck        (cnt_stuck)
  );

endmodule
