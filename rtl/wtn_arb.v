// Default table, length and priority arbitration and result FIFO
//
// The per-VRF /0 defaults sit in one SECDED-protected RAM per family, accessed
// in cycle 3 like the banks and decoded by cycle 7. From cycle 7 the per-bank
// bests are reduced four banks at a time, then against the overflow result,
// and a miss falls back to the family's default. Beside them the ACL bank
// results are reduced by priority the same way, then against the ACL overflow
// result. Both results are padded to enter the FIFO together at the end of
// cycle 11, so they leave in cycle 12.
module wtn_arb #(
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
    s3_valid,
    s3_search,
    s3_op,
    s3_family,
    s3_vrf,
    s3_nh,
    s3_evalid,
    s3_initdef,
    s7_valid,
    s7_search,
    s7_tag,
    s7_force_miss,
    s7_family,
    s7_bank_hit,
    s7_bank_len,
    s7_bank_nh,
    s7_error,
    s7_ovf_hit,
    s7_ovf_len,
    s7_ovf_nh,
    s7_acl_force_miss,
    s7_acl_bank_hit,
    s7_acl_bank_prio,
    s7_acl_bank_result,
    s7_acl_error,
    s7_acl_ovf_hit,
    s7_acl_ovf_prio,
    s7_acl_ovf_result,
    def_rsp_valid,
    def_rsp_nh,
    def_rsp_err,
    def_rpt_valid,
    def_rpt_vrf,
    def_rpt_err,
    def_rpt_syn,
    m_result_valid,
    m_result_ready,
    m_result_tag,
    m_result_hit,
    m_result_len,
    m_result_nh,
    m_result_error,
    m_result_acl_hit,
    m_result_acl_result,
    m_result_acl_priority,
    m_result_acl_error,
    res_push,
    res_hit,
    res_err,
    res_acl_hit,
    res_acl_err
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP = 4;
  localparam GROUPS = (NUM_BANKS + GROUP - 1) / GROUP;
  localparam ROUTE_BITS = SEARCH_TAG_BITS + 1 + LEN_BITS + NH_BITS + 1;
  localparam ACL_FIELD_BITS = 1 + NH_BITS + PRIORITY_BITS + 1;
  localparam RESULT_BITS = ROUTE_BITS + ACL_FIELD_BITS;
  localparam RES_HIT_BIT = RESULT_BITS - SEARCH_TAG_BITS - 1;
  localparam RES_ERR_BIT = ACL_FIELD_BITS;
  localparam RES_ACL_HIT_BIT = ACL_FIELD_BITS - 1;
  localparam RES_ACL_ERR_BIT = 0;
  localparam FIFO_COUNT_BITS = $clog2(RESULT_FIFO_DEPTH + 1);

  input clk;
  input rst_n;
  input s3_valid;
  input s3_search;
  input [MOP_BITS-1:0] s3_op;
  input s3_family;
  input [VRF_BITS-1:0] s3_vrf;
  input [NH_BITS-1:0] s3_nh;
  input s3_evalid;
  input s3_initdef;
  input s7_valid;
  input s7_search;
  input [SEARCH_TAG_BITS-1:0] s7_tag;
  input s7_force_miss;
  input s7_family;
  input [NUM_BANKS-1:0] s7_bank_hit;
  input [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  input [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  input s7_error;
  input s7_ovf_hit;
  input [LEN_BITS-1:0] s7_ovf_len;
  input [NH_BITS-1:0] s7_ovf_nh;
  input s7_acl_force_miss;
  input [NUM_BANKS-1:0] s7_acl_bank_hit;
  input [NUM_BANKS*PRIORITY_BITS-1:0] s7_acl_bank_prio;
  input [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result;
  input s7_acl_error;
  input s7_acl_ovf_hit;
  input [PRIORITY_BITS-1:0] s7_acl_ovf_prio;
  input [NH_BITS-1:0] s7_acl_ovf_result;
  output reg def_rsp_valid;
  output reg [NH_BITS-1:0] def_rsp_nh;
  output reg [1:0] def_rsp_err;
  output reg [1:0] def_rpt_valid;
  output reg [VRF_BITS-1:0] def_rpt_vrf;
  output reg [3:0] def_rpt_err;
  output reg [2*DEF_SYN_BITS-1:0] def_rpt_syn;
  output m_result_valid;
  input m_result_ready;
  output [SEARCH_TAG_BITS-1:0] m_result_tag;
  output m_result_hit;
  output [LEN_BITS-1:0] m_result_len;
  output [NH_BITS-1:0] m_result_nh;
  output m_result_error;
  output m_result_acl_hit;
  output [NH_BITS-1:0] m_result_acl_result;
  output [PRIORITY_BITS-1:0] m_result_acl_priority;
  output m_result_acl_error;
  output res_push;
  output res_hit;
  output res_err;
  output res_acl_hit;
  output res_acl_err;

  // Cycle 3: default table access
  wire maintenance = s3_valid && !s3_search;
  wire init_write = maintenance && (s3_op == MOP_INIT_ROW) && s3_initdef;
  wire def_write = maintenance && (s3_op == MOP_DEF_WRITE);
  wire scrub_read = maintenance && (s3_op == MOP_READ_SETS);
  wire family_read = (s3_valid && s3_search) || (maintenance && (s3_op == MOP_DEF_READ));

  wire [1:0] table_read;
  wire [1:0] table_write;

  assign table_read[FAMILY_V4]  = scrub_read || (family_read && s3_family == FAMILY_V4);
  assign table_read[FAMILY_V6]  = scrub_read || (family_read && s3_family == FAMILY_V6);
  assign table_write[FAMILY_V4] = init_write || (def_write && s3_family == FAMILY_V4);
  assign table_write[FAMILY_V6] = init_write || (def_write && s3_family == FAMILY_V6);

  // Initialization writes an empty entry with valid check bits
  wire [ DEF_DATA_BITS-1:0] write_data = init_write ? {DEF_DATA_BITS{1'b0}} : {s3_evalid, s3_nh};
  wire [DEF_CHECK_BITS-1:0] write_check;

  wtn_secded_enc #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .DATA_BITS     (DEF_DATA_BITS),
      .CHECK_BITS    (DEF_CHECK_BITS)
  ) u_enc (
      .data (write_data),
      .check(write_check)
  );

  wire [DEF_BITS-1:0] v4_rdata;
  wire [DEF_BITS-1:0] v6_rdata;

  wtn_ram_sp #(
      .DEPTH(VRFS),
      .WIDTH(DEF_BITS)
  ) u_def_v4 (
      .clk  (clk),
      .en   (table_read[FAMILY_V4] || table_write[FAMILY_V4]),
      .we   (table_write[FAMILY_V4]),
      .addr (s3_vrf),
      .wdata({write_check, write_data}),
      .rdata(v4_rdata)
  );

  wtn_ram_sp #(
      .DEPTH(VRFS),
      .WIDTH(DEF_BITS)
  ) u_def_v6 (
      .clk  (clk),
      .en   (table_read[FAMILY_V6] || table_write[FAMILY_V6]),
      .we   (table_write[FAMILY_V6]),
      .addr (s3_vrf),
      .wdata({write_check, write_data}),
      .rdata(v6_rdata)
  );

  // Cycles 4 to 6: capture, decode, select
  reg  [                1:0] s4_read_reg;
  reg                        s4_family_reg;
  reg  [       VRF_BITS-1:0] s4_vrf_reg;
  reg  [                1:0] s5_read_reg;
  reg                        s5_family_reg;
  reg  [       VRF_BITS-1:0] s5_vrf_reg;
  reg  [     2*DEF_BITS-1:0] s5_word_reg;
  reg  [                1:0] s6_read_reg;
  reg                        s6_family_reg;
  reg  [       VRF_BITS-1:0] s6_vrf_reg;
  reg  [                1:0] s6_valid_reg;
  reg  [      2*NH_BITS-1:0] s6_nh_reg;
  reg  [                3:0] s6_err_reg;
  reg  [ 2*DEF_SYN_BITS-1:0] s6_syn_reg;

  wire [2*DEF_DATA_BITS-1:0] decoded_data;
  wire [                3:0] decoded_err;
  wire [ 2*DEF_SYN_BITS-1:0] decoded_syn;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_read_reg <= 2'b00;
      s5_read_reg <= 2'b00;
      s6_read_reg <= 2'b00;
    end else begin
      s4_read_reg <= table_read & ~table_write;
      s5_read_reg <= s4_read_reg;
      s6_read_reg <= s5_read_reg;
    end
  end

  always @(posedge clk) begin
    s4_family_reg <= s3_family;
    s4_vrf_reg    <= s3_vrf;
    s5_family_reg <= s4_family_reg;
    s5_vrf_reg    <= s4_vrf_reg;
    s5_word_reg   <= {v6_rdata, v4_rdata};
    s6_family_reg <= s5_family_reg;
    s6_vrf_reg    <= s5_vrf_reg;
  end

  genvar family;
  generate
    for (family = 0; family < 2; family = family + 1) begin : g_dec
      wtn_secded_dec #(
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
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
          .DATA_BITS     (DEF_DATA_BITS),
          .CHECK_BITS    (DEF_CHECK_BITS)
      ) u_dec (
          .data    (s5_word_reg[family*DEF_BITS+:DEF_DATA_BITS]),
          .check   (s5_word_reg[family*DEF_BITS+DEF_DATA_BITS+:DEF_CHECK_BITS]),
          .data_out(decoded_data[family*DEF_DATA_BITS+:DEF_DATA_BITS]),
          .err     (decoded_err[family*2+:2]),
          .syndrome(decoded_syn[family*DEF_SYN_BITS+:DEF_SYN_BITS])
      );

      always @(posedge clk) begin
        s6_valid_reg[family] <= decoded_data[family*DEF_DATA_BITS+NH_BITS];
        s6_nh_reg[family*NH_BITS+:NH_BITS] <= decoded_data[family*DEF_DATA_BITS+:NH_BITS];
        s6_err_reg[family*2+:2] <= s5_read_reg[family] ? decoded_err[family*2+:2] : ERR_NONE;
        s6_syn_reg[family*DEF_SYN_BITS+:DEF_SYN_BITS] <=
            decoded_syn[family*DEF_SYN_BITS+:DEF_SYN_BITS];
      end
    end
  endgenerate

  // Defaults for the search, one per family until the family is known
  reg     [          1:0] s7_def_hit_reg;
  reg     [2*NH_BITS-1:0] s7_def_nh_reg;
  reg     [          1:0] s7_def_err_reg;
  integer                 table_family;

  // The error flags have no reset, so after a reset of one edge they can
  // still hold a read from before it. The read bits keep that out of the report.
  always @(posedge clk) begin
    if (!rst_n) begin
      def_rpt_valid <= 2'b00;
    end else begin
      def_rpt_valid[FAMILY_V4] <= s6_read_reg[FAMILY_V4] && s6_err_reg[FAMILY_V4*2+:2] != ERR_NONE;
      def_rpt_valid[FAMILY_V6] <= s6_read_reg[FAMILY_V6] && s6_err_reg[FAMILY_V6*2+:2] != ERR_NONE;
    end
  end

  always @(posedge clk) begin
    def_rsp_valid <= s6_valid_reg[s6_family_reg];
    def_rsp_nh    <= s6_nh_reg[s6_family_reg*NH_BITS+:NH_BITS];
    def_rsp_err   <= s6_err_reg[s6_family_reg*2+:2];
    def_rpt_vrf   <= s6_vrf_reg;
    def_rpt_err   <= s6_err_reg;
    def_rpt_syn   <= s6_syn_reg;
    s7_def_nh_reg <= s6_nh_reg;
    for (table_family = 0; table_family < 2; table_family = table_family + 1) begin
      s7_def_hit_reg[table_family] <= s6_read_reg[table_family] && s6_valid_reg[table_family] &&
          (s6_err_reg[table_family*2+:2] != ERR_UNC);
      s7_def_err_reg[table_family] <= (s6_err_reg[table_family*2+:2] != ERR_NONE);
    end
  end

  // Cycle 7: best of each group of four banks
  wire [GROUPS-1:0] group_hit;
  wire [GROUPS*LEN_BITS-1:0] group_len;
  wire [GROUPS*NH_BITS-1:0] group_nh;

  wtn_ovf_level #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .INPUTS        (NUM_BANKS),
      .OUTPUTS       (GROUPS),
      .GROUP         (GROUP)
  ) u_groups (
      .in_hit (s7_bank_hit),
      .in_len (s7_bank_len),
      .in_nh  (s7_bank_nh),
      .out_hit(group_hit),
      .out_len(group_len),
      .out_nh (group_nh)
  );

  // Cycle 7: highest ACL priority of each group of four banks
  wire [GROUPS-1:0] acl_group_hit;
  wire [GROUPS*PRIORITY_BITS-1:0] acl_group_prio;
  wire [GROUPS*NH_BITS-1:0] acl_group_result;

  wtn_prio_level #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .INPUTS        (NUM_BANKS),
      .OUTPUTS       (GROUPS),
      .GROUP         (GROUP),
      .PRIO_BITS     (PRIORITY_BITS),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_acl_groups (
      .in_hit     (s7_acl_bank_hit),
      .in_prio    (s7_acl_bank_prio),
      .in_payload (s7_acl_bank_result),
      .out_hit    (acl_group_hit),
      .out_prio   (acl_group_prio),
      .out_payload(acl_group_result)
  );

  reg                            s8_valid_reg;
  reg [     SEARCH_TAG_BITS-1:0] s8_tag_reg;
  reg                            s8_force_reg;
  reg                            s8_error_reg;
  reg [              GROUPS-1:0] s8_hit_reg;
  reg [     GROUPS*LEN_BITS-1:0] s8_len_reg;
  reg [      GROUPS*NH_BITS-1:0] s8_nh_reg;
  reg                            s8_ovf_hit_reg;
  reg [            LEN_BITS-1:0] s8_ovf_len_reg;
  reg [             NH_BITS-1:0] s8_ovf_nh_reg;
  reg                            s8_def_hit_reg;
  reg [             NH_BITS-1:0] s8_def_nh_reg;
  reg                            s8_acl_force_reg;
  reg                            s8_acl_error_reg;
  reg [              GROUPS-1:0] s8_acl_hit_reg;
  reg [GROUPS*PRIORITY_BITS-1:0] s8_acl_prio_reg;
  reg [      GROUPS*NH_BITS-1:0] s8_acl_result_reg;
  reg                            s8_acl_ovf_hit_reg;
  reg [       PRIORITY_BITS-1:0] s8_acl_ovf_prio_reg;
  reg [             NH_BITS-1:0] s8_acl_ovf_result_reg;

  always @(posedge clk) begin
    if (!rst_n) s8_valid_reg <= 1'b0;
    else s8_valid_reg <= s7_valid && s7_search;
  end

  always @(posedge clk) begin
    s8_tag_reg            <= s7_tag;
    s8_force_reg          <= s7_force_miss;
    s8_error_reg          <= s7_error || s7_def_err_reg[s7_family];
    s8_hit_reg            <= group_hit;
    s8_len_reg            <= group_len;
    s8_nh_reg             <= group_nh;
    s8_ovf_hit_reg        <= s7_ovf_hit;
    s8_ovf_len_reg        <= s7_ovf_len;
    s8_ovf_nh_reg         <= s7_ovf_nh;
    s8_def_hit_reg        <= s7_def_hit_reg[s7_family];
    s8_def_nh_reg         <= s7_def_nh_reg[s7_family*NH_BITS+:NH_BITS];
    s8_acl_force_reg      <= s7_acl_force_miss;
    s8_acl_error_reg      <= s7_acl_error;
    s8_acl_hit_reg        <= acl_group_hit;
    s8_acl_prio_reg       <= acl_group_prio;
    s8_acl_result_reg     <= acl_group_result;
    s8_acl_ovf_hit_reg    <= s7_acl_ovf_hit;
    s8_acl_ovf_prio_reg   <= s7_acl_ovf_prio;
    s8_acl_ovf_result_reg <= s7_acl_ovf_result;
  end

  // Cycle 8: banks against the overflow store, which comes last on a tie
  wire best_hit;
  wire [LEN_BITS-1:0] best_len;
  wire [NH_BITS-1:0] best_nh;
  wire [GROUPS:0] unused_select;

  wtn_len_pick #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .COUNT         (GROUPS + 1),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_best (
      .in_hit     ({s8_ovf_hit_reg, s8_hit_reg}),
      .in_len     ({s8_ovf_len_reg, s8_len_reg}),
      .in_payload ({s8_ovf_nh_reg, s8_nh_reg}),
      .out_hit    (best_hit),
      .out_len    (best_len),
      .out_payload(best_nh),
      .out_select (unused_select)
  );

  // Cycle 8: ACL groups against the ACL overflow store, last on a tie
  wire acl_best_hit;
  wire [PRIORITY_BITS-1:0] acl_best_prio;
  wire [NH_BITS-1:0] acl_best_result;
  wire [GROUPS:0] unused_acl_select;

  wtn_prio_pick #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .COUNT         (GROUPS + 1),
      .PRIO_BITS     (PRIORITY_BITS),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_acl_best (
      .in_hit     ({s8_acl_ovf_hit_reg, s8_acl_hit_reg}),
      .in_prio    ({s8_acl_ovf_prio_reg, s8_acl_prio_reg}),
      .in_payload ({s8_acl_ovf_result_reg, s8_acl_result_reg}),
      .out_hit    (acl_best_hit),
      .out_prio   (acl_best_prio),
      .out_payload(acl_best_result),
      .out_select (unused_acl_select)
  );

  reg                       s9_valid_reg;
  reg [SEARCH_TAG_BITS-1:0] s9_tag_reg;
  reg                       s9_force_reg;
  reg                       s9_error_reg;
  reg                       s9_hit_reg;
  reg [       LEN_BITS-1:0] s9_len_reg;
  reg [        NH_BITS-1:0] s9_nh_reg;
  reg                       s9_def_hit_reg;
  reg [        NH_BITS-1:0] s9_def_nh_reg;
  reg                       s9_acl_force_reg;
  reg                       s9_acl_error_reg;
  reg                       s9_acl_hit_reg;
  reg [  PRIORITY_BITS-1:0] s9_acl_prio_reg;
  reg [        NH_BITS-1:0] s9_acl_result_reg;

  always @(posedge clk) begin
    if (!rst_n) s9_valid_reg <= 1'b0;
    else s9_valid_reg <= s8_valid_reg;
  end

  always @(posedge clk) begin
    s9_tag_reg        <= s8_tag_reg;
    s9_force_reg      <= s8_force_reg;
    s9_error_reg      <= s8_error_reg;
    s9_hit_reg        <= best_hit;
    s9_len_reg        <= best_len;
    s9_nh_reg         <= best_nh;
    s9_def_hit_reg    <= s8_def_hit_reg;
    s9_def_nh_reg     <= s8_def_nh_reg;
    s9_acl_force_reg  <= s8_acl_force_reg;
    s9_acl_error_reg  <= s8_acl_error_reg;
    s9_acl_hit_reg    <= acl_best_hit;
    s9_acl_prio_reg   <= acl_best_prio;
    s9_acl_result_reg <= acl_best_result;
  end

  // Cycle 9: default fallback and forced misses
  reg                     s10_valid_reg;
  reg [  RESULT_BITS-1:0] s10_result_reg;
  reg                     s11_valid_reg;
  reg [  RESULT_BITS-1:0] s11_result_reg;
  reg                     result_hit;
  reg [     LEN_BITS-1:0] result_len;
  reg [      NH_BITS-1:0] result_nh;
  reg                     result_acl_hit;
  reg [PRIORITY_BITS-1:0] result_acl_prio;
  reg [      NH_BITS-1:0] result_acl_result;

  always @(*) begin
    result_hit = s9_hit_reg;
    result_len = s9_len_reg;
    result_nh  = s9_nh_reg;
    if (!s9_hit_reg && s9_def_hit_reg) begin
      result_hit = 1'b1;
      result_len = {LEN_BITS{1'b0}};
      result_nh  = s9_def_nh_reg;
    end
    if (s9_force_reg) begin
      result_hit = 1'b0;
      result_len = {LEN_BITS{1'b0}};
      result_nh  = {NH_BITS{1'b0}};
    end
  end

  // A forced ACL miss keeps acl_error, which reports the slots read
  always @(*) begin
    result_acl_hit    = s9_acl_hit_reg;
    result_acl_prio   = s9_acl_prio_reg;
    result_acl_result = s9_acl_result_reg;
    if (s9_acl_force_reg) begin
      result_acl_hit    = 1'b0;
      result_acl_prio   = {PRIORITY_BITS{1'b0}};
      result_acl_result = {NH_BITS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s10_valid_reg <= 1'b0;
      s11_valid_reg <= 1'b0;
    end else begin
      s10_valid_reg <= s9_valid_reg;
      s11_valid_reg <= s10_valid_reg;
    end
  end

  // Cycle 10 is padding to keep the latency at RESULT_LATENCY
  always @(posedge clk) begin
    s10_result_reg <= {
      s9_tag_reg,
      result_hit,
      result_len,
      result_nh,
      s9_error_reg,
      result_acl_hit,
      result_acl_result,
      result_acl_prio,
      s9_acl_error_reg
    };
    s11_result_reg <= s10_result_reg;
  end

  // Cycle 11: into the FIFO
  wire [    RESULT_BITS-1:0] head;
  wire                       head_valid;
  wire                       unused_ready;
  wire [FIFO_COUNT_BITS-1:0] unused_count;

  wtn_fifo #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .WIDTH         (RESULT_BITS),
      .DEPTH         (RESULT_FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s11_valid_reg),
      .s_ready(unused_ready),
      .s_data (s11_result_reg),
      .m_valid(head_valid),
      .m_ready(m_result_ready && rst_n),
      .m_data (head),
      .count  (unused_count)
  );

  // Nothing is offered while reset is asserted
  assign m_result_valid = head_valid && rst_n;
  assign {
    m_result_tag,
    m_result_hit,
    m_result_len,
    m_result_nh,
    m_result_error,
    m_result_acl_hit,
    m_result_acl_result,
    m_result_acl_priority,
    m_result_acl_error
  } = head;

  // Counter strobes
  assign res_push = s11_valid_reg;
  assign res_hit = s11_valid_reg && s11_result_reg[RES_HIT_BIT];
  assign res_err = s11_valid_reg && s11_result_reg[RES_ERR_BIT];
  assign res_acl_hit = s11_valid_reg && s11_result_reg[RES_ACL_HIT_BIT];
  assign res_acl_err = s11_valid_reg && s11_result_reg[RES_ACL_ERR_BIT];

endmodule
