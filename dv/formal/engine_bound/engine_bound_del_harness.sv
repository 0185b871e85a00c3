// Command bound of the delete engine against a free scheduler and free responses
module engine_bound_del_harness #(
    parameter NUM_BANKS    = 2,
    parameter SET_BITS     = 3,
    parameter WAYS         = 2,
    parameter V4_BITS      = 8,
    parameter V6_BITS      = 8,
    parameter VRF_BITS     = 2,
    parameter NH_BITS      = 4,
    parameter OVF_DEPTH    = 4,
    parameter REPAIR_DEPTH = 2,
    parameter ACL_ID_BITS = 2,
    parameter RANGE_CHECKERS = 2,
    parameter ACL_OVF_DEPTH = 4,
    parameter GRANT_WAIT   = 16,
    parameter PROPERTIES   = 7
) (
    clk,
    class_cfg,
    acl_class_cfg,
    bank_owner,
    start_valid,
    cmd_op,
    cmd_family,
    cmd_vrf,
    cmd_len,
    cmd_addr,
    cmd_nh,
    cmd_loc_space,
    cmd_loc_bank,
    cmd_loc_index,
    cmd_loc_way,
    cmd_wdata,
    cmd_acl_key,
    cmd_prio,
    cmd_evalid,
    grant,
    other_valid,
    other_agent,
    other_op,
    mrsp_data
);
  `include "wtn_defs.vh"

  input clk;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input start_valid;
  input [3:0] cmd_op;
  input cmd_family;
  input [VRF_BITS-1:0] cmd_vrf;
  input [LEN_BITS-1:0] cmd_len;
  input [ADDR_BITS-1:0] cmd_addr;
  input [NH_BITS-1:0] cmd_nh;
  input [1:0] cmd_loc_space;
  input [BANK_BITS-1:0] cmd_loc_bank;
  input [LOC_INDEX_BITS-1:0] cmd_loc_index;
  input [WAY_BITS-1:0] cmd_loc_way;
  input [SLOT_DATA_BITS-1:0] cmd_wdata;
  input [ACL_KEY_BITS-1:0] cmd_acl_key;
  input [PRIORITY_BITS-1:0] cmd_prio;
  input cmd_evalid;

  localparam [AGENT_BITS-1:0] AGENT = AGENT_DEL;

  // Proven limits
  localparam QUIET_MAX = 4;
  localparam START_QUIET = 2;
  localparam WRITE_QUIET = 1;
  localparam RESPONSE_QUIET = 1;
  localparam TXN_OPS = 2 * NUM_BANKS + 1;
  localparam NEXT_OFFER = 9;

  // Property groups, one bit each, so a proof can take a few: progress,
  // transactions, copies, and cover points for complete commands and the
  // progress limits
  localparam CHECK_PROGRESS = PROPERTIES[0];
  localparam CHECK_TRANSACTIONS = PROPERTIES[1];
  localparam CHECK_COPIES = PROPERTIES[2];
  localparam CHECK_REACH = PROPERTIES[3];
  localparam OPS_BITS = $clog2(TXN_OPS + 2);

  // wtn_cmd starts this engine for these commands only
  always @* begin
    assume ((cmd_op == OP_DELETE) || (cmd_op == OP_MODIFY) || (cmd_op == OP_READ_SLOT) ||
            (cmd_op == OP_WRITE_SLOT) || (cmd_op == OP_FLUSH_VRF) || (cmd_op == OP_ACL_DEL) ||
            (cmd_op == OP_ACL_MOD));
  end

  wire [SLOT_DATA_BITS-1:0] rd_data;
  wire [SLOT_CHECK_BITS-1:0] rd_check;
  wire [1:0] rd_err;
  wire [ADDR_BITS-1:0] rd_prefix;
  wire [AOR_BITS-1:0] rd_aoe;

  `include "engine_bound_env.vh"

  wtn_del #(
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
  ) u_del (
      .clk            (clk),
      .rst_n          (rst_n),
      .class_cfg      (class_cfg),
      .acl_class_cfg  (acl_class_cfg),
      .bank_owner     (bank_owner),
      .del_start_valid(start_valid),
      .del_start_ready(start_ready),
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
      .cmd_acl_key    (cmd_acl_key),
      .cmd_prio       (cmd_prio),
      .cmd_evalid     (cmd_evalid),
      .del_done_valid (done_valid),
      .del_done_status(done_status),
      .del_rd_data    (rd_data),
      .del_rd_check   (rd_check),
      .del_rd_err     (rd_err),
      .del_rd_prefix  (rd_prefix),
      .del_rd_aoe     (rd_aoe),
      .del_mq_valid   (mq_valid),
      .del_mq_ready   (mq_ready),
      .del_mq_last    (mq_last),
      .del_mq_data    (mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  assign is_read = (op == MOP_READ_KEY) || (op == MOP_READ_SETS) || (op == MOP_DEF_READ) ||
      (op == MOP_OVF_READ) || (op == MOP_ACL_KEY) || (op == MOP_ACL_OVF_READ);

  // Command and transaction watchdogs. A route command (DELETE, MODIFY) runs
  // one transaction per copy, copy 0 first; ACL_DELETE and ACL_MODIFY run
  // one, opened by ACL_KEY.
  reg route_reg;
  reg acl_reg;
  reg flush_reg;
  reg [OPS_BITS-1:0] txn_ops_reg;
  reg [1:0] cmd_ops_reg;
  reg [BANK_BITS:0] txn_reads_reg;
  reg [MAX_EXPAND_LOG-1:0] txn_copy_reg;
  reg copy_seen_reg;

  assign txn_open = (txn_ops_reg != {OPS_BITS{1'b0}});
  wire acl_cmd = (cmd_op == OP_ACL_DEL) || (cmd_op == OP_ACL_MOD);
  wire route_cmd = (cmd_op == OP_DELETE) || (cmd_op == OP_MODIFY) || acl_cmd;

  wire [MAX_EXPAND_LOG-1:0] copy = u_del.copy_reg;
  wire [MAX_EXPAND_LOG-1:0] last_copy = u_del.last_copy;
  wire txn_first = issue && !txn_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_reg <= 1'b0;
      acl_reg <= 1'b0;
      flush_reg <= 1'b0;
      txn_ops_reg <= {OPS_BITS{1'b0}};
      cmd_ops_reg <= 2'd0;
      txn_reads_reg <= {(BANK_BITS + 1) {1'b0}};
      copy_seen_reg <= 1'b0;
    end else begin
      if (start) begin
        route_reg <= route_cmd;
        acl_reg <= acl_cmd;
        flush_reg <= (cmd_op == OP_FLUSH_VRF);
        cmd_ops_reg <= 2'd0;
        copy_seen_reg <= 1'b0;
      end

      if (issue) begin
        if (cmd_ops_reg != 2'd3) cmd_ops_reg <= cmd_ops_reg + 1'b1;
        if (mq_last || (txn_ops_reg == {OPS_BITS{1'b1}})) begin
          txn_ops_reg <= {OPS_BITS{1'b0}};
        end else begin
          txn_ops_reg <= txn_ops_reg + 1'b1;
        end
        if (mq_last) begin
          txn_reads_reg <= {(BANK_BITS + 1) {1'b0}};
        end else if (is_read && (txn_reads_reg != {(BANK_BITS + 1) {1'b1}})) begin
          txn_reads_reg <= txn_reads_reg + 1'b1;
        end
      end

      if (txn_first) begin
        txn_copy_reg  <= copy;
        copy_seen_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_TRANSACTIONS) begin
      // Every transaction ends within TXN_OPS operations, NUM_BANKS of them
      // reads (two operations outside DELETE and MODIFY)
      if (issue) begin
        assert (txn_ops_reg < TXN_OPS);
        if (is_read) begin
          assert (txn_reads_reg < NUM_BANKS);
        end
        if (!route_reg) begin
          assert (txn_ops_reg < 2);
        end
      end

      // READ_SLOT and WRITE_SLOT take at most two operations
      if (issue && !route_reg && !flush_reg) begin
        assert (cmd_ops_reg < 2);
      end
    end

    if (rst_n && CHECK_COPIES) begin
      // A route command takes one transaction per copy, in order, up to its
      // last copy, and every copy's transaction starts with its key read
      if (issue && route_reg) begin
        assert (copy <= last_copy);
        if (txn_first && acl_reg) begin
          assert ((op == MOP_ACL_KEY) && !copy_seen_reg);
        end else if (txn_first) begin
          assert ((op == MOP_READ_KEY) || (op == MOP_DEF_READ));
          if (copy_seen_reg) begin
            assert ({1'b0, copy} == {1'b0, txn_copy_reg} + 1'b1);
          end else begin
            assert (copy == {MAX_EXPAND_LOG{1'b0}});
          end
        end else begin
          assert (copy == txn_copy_reg);
        end
      end
    end

    if (rst_n && CHECK_REACH) begin
      cover (done_valid && (done_status == ST_OK) && route_reg && copy_seen_reg &&
             (txn_copy_reg != {MAX_EXPAND_LOG{1'b0}}));
      cover (issue && (txn_ops_reg == TXN_OPS - 1));
      cover (issue && flush_reg && (op == MOP_WRITE_ROW));
    end
  end

endmodule
