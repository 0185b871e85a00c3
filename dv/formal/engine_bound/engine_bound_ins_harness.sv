// Command bound of the insert engine against a free scheduler and free responses
module engine_bound_ins_harness #(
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
    parameter PROPERTIES   = 23
) (
    clk,
    class_cfg,
    bank_owner,
    start_valid,
    cmd_family,
    cmd_vrf,
    cmd_len,
    cmd_addr,
    cmd_nh,
    grant,
    other_valid,
    other_agent,
    other_op,
    mrsp_data
);
  `include "wtn_defs.vh"

  input clk;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input start_valid;
  input cmd_family;
  input [VRF_BITS-1:0] cmd_vrf;
  input [LEN_BITS-1:0] cmd_len;
  input [ADDR_BITS-1:0] cmd_addr;
  input [NH_BITS-1:0] cmd_nh;

  localparam [AGENT_BITS-1:0] AGENT = AGENT_INS;

  // Proven limits
  localparam QUIET_MAX = 4;
  localparam START_QUIET = 2;
  localparam WRITE_QUIET = 1;
  localparam RESPONSE_QUIET = 3;
  localparam TXN_OPS = 2 * WALK_DEPTH + 3;
  localparam TXN_READS = WALK_DEPTH + 1;
  localparam FAILED_OPS = WALK_DEPTH + 2;
  localparam NEXT_OFFER = 11;

  // Property groups, one bit each, so a proof can take a few: progress,
  // transactions, copies, cover points for complete commands and the
  // progress limits, and the finer limits of a transaction by its kind
  localparam CHECK_PROGRESS = PROPERTIES[0];
  localparam CHECK_TRANSACTIONS = PROPERTIES[1];
  localparam CHECK_COPIES = PROPERTIES[2];
  localparam CHECK_REACH = PROPERTIES[3];
  localparam CHECK_LIMITS = PROPERTIES[4];

  `include "engine_bound_env.vh"

  wtn_ins #(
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
  ) u_ins (
      .clk            (clk),
      .rst_n          (rst_n),
      .class_cfg      (class_cfg),
      .bank_owner     (bank_owner),
      .acl_class_cfg  ('0),
      .ins_start_valid(start_valid),
      .ins_start_ready(start_ready),
      .cmd_op         (OP_INSERT),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_acl_key    ('0),
      .cmd_prio       ('0),
      .ins_done_valid (done_valid),
      .ins_done_status(done_status),
      .ins_mq_valid   (mq_valid),
      .ins_mq_ready   (mq_ready),
      .ins_mq_last    (mq_last),
      .ins_mq_data    (mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  assign is_read = (op == MOP_READ_KEY) || (op == MOP_READ_MOVE) || (op == MOP_DEF_READ);
  wire is_key = (op == MOP_READ_KEY) || (op == MOP_DEF_READ);

  // Transaction and phase watchdogs. A phase starts at each key read
  // (READ_KEY or DEF_READ) and runs to the next one or to the completion.
  reg [4:0] txn_ops_reg;
  reg [3:0] txn_reads_reg;
  reg txn_pending_reg;
  reg txn_by_pending_reg;
  reg [MOP_BITS-1:0] last_op_reg;
  reg phase_open_reg;
  reg phase_down_reg;
  reg [MAX_EXPAND_LOG-1:0] phase_copy_reg;
  reg [4:0] phase_ops_reg;
  reg [3:0] phase_reads_reg;
  reg [1:0] phase_txns_reg;
  reg checking_reg;
  reg [MAX_EXPAND_LOG:0] check_reads_reg;
  reg [MAX_EXPAND_LOG:0] checked_reg;

  assign txn_open = (txn_ops_reg != 5'd0);
  wire pending_set = (op == MOP_PENDING) && mq_data[MQ_EVALID_LSB];

  wire [MAX_EXPAND_LOG-1:0] copy = u_ins.copy_reg;
  wire [MAX_EXPAND_LOG-1:0] last_copy = u_ins.last_copy;
  wire key_issue = issue && is_key;
  wire going_down = phase_open_reg && ({1'b0, copy} + 1'b1 == {1'b0, phase_copy_reg});
  wire going_up = phase_open_reg && !phase_down_reg &&
      ({1'b0, copy} == {1'b0, phase_copy_reg} + 1'b1);
  wire phase_end = key_issue || done_valid;
  wire phase_first = (phase_copy_reg == {MAX_EXPAND_LOG{1'b0}});
  wire phase_last = (phase_copy_reg == last_copy);

  // The check phase reads copies up from copy 0, then copy 0 again opens
  // the placement
  wire restart = key_issue && checking_reg && phase_open_reg && (copy == {MAX_EXPAND_LOG{1'b0}});

  // Limits of the phase that ends now
  wire [4:0] down_ops = 5'd2 + {3'd0, phase_first, 1'b0};
  wire [1:0] up_txns = 2'd1 + {1'b0, phase_last};
  wire [1:0] down_txns = 2'd1 + {1'b0, phase_first};

  always @(posedge clk) begin
    if (!rst_n) begin
      txn_ops_reg <= 5'd0;
      txn_reads_reg <= 4'd0;
      txn_pending_reg <= 1'b0;
      txn_by_pending_reg <= 1'b0;
      phase_open_reg <= 1'b0;
      phase_down_reg <= 1'b0;
      phase_copy_reg <= {MAX_EXPAND_LOG{1'b0}};
      phase_ops_reg <= 5'd0;
      phase_reads_reg <= 4'd0;
      phase_txns_reg <= 2'd0;
      checking_reg <= 1'b0;
      check_reads_reg <= {(MAX_EXPAND_LOG + 1) {1'b0}};
      checked_reg <= {(MAX_EXPAND_LOG + 1) {1'b0}};
    end else begin
      if (issue) begin
        txn_ops_reg <= mq_last ? 5'd0 : txn_ops_reg + 1'b1;
        last_op_reg <= op;
        if (mq_last) begin
          txn_reads_reg   <= 4'd0;
          txn_pending_reg <= 1'b0;
        end else begin
          if (is_read && (txn_reads_reg != 4'd15)) txn_reads_reg <= txn_reads_reg + 1'b1;
          if (pending_set) txn_pending_reg <= 1'b1;
          if (!txn_open) txn_by_pending_reg <= (op == MOP_PENDING);
        end
      end

      // Phases
      if (done_valid) begin
        phase_open_reg <= 1'b0;
        phase_down_reg <= 1'b0;
      end else if (key_issue) begin
        phase_open_reg <= 1'b1;
        phase_down_reg <= !restart && (phase_down_reg || going_down);
        phase_copy_reg <= copy;
      end

      // Check phase
      if (start) begin
        checking_reg <= 1'b1;
        check_reads_reg <= {(MAX_EXPAND_LOG + 1) {1'b0}};
        checked_reg <= {(MAX_EXPAND_LOG + 1) {1'b0}};
      end else if (restart) begin
        checking_reg <= 1'b0;
        checked_reg  <= check_reads_reg;
      end else if (issue && checking_reg) begin
        if (op == MOP_READ_KEY) begin
          check_reads_reg <= check_reads_reg + 1'b1;
        end else if (op != MOP_NOP) begin
          checking_reg <= 1'b0;
        end
      end
      if (key_issue) begin
        phase_ops_reg   <= 5'd1;
        phase_reads_reg <= 4'd1;
        phase_txns_reg  <= {1'b0, mq_last};
      end else if (issue) begin
        // Saturating, so an endless phase cannot wrap below its limit
        if (phase_ops_reg != 5'd31) phase_ops_reg <= phase_ops_reg + 1'b1;
        if (is_read && (phase_reads_reg != 4'd15)) phase_reads_reg <= phase_reads_reg + 1'b1;
        if (mq_last && (phase_txns_reg != 2'd3)) phase_txns_reg <= phase_txns_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_TRANSACTIONS) begin
      // Every transaction ends within TXN_OPS operations
      if (issue) begin
        assert (txn_ops_reg < TXN_OPS);
      end
    end

    if (rst_n && CHECK_LIMITS) begin
      // Finer limits: TXN_READS reads, one operation less without the raise
      // of the pending register, FAILED_OPS for a copy that ends in a NOP,
      // and for one opened by PENDING nothing but an overflow write after it
      if (issue) begin
        if (is_read) begin
          assert (txn_reads_reg < TXN_READS);
        end
        if (!txn_pending_reg && !pending_set) begin
          assert (txn_ops_reg < TXN_OPS - 1);
        end
        if (mq_last && (op == MOP_NOP)) begin
          assert (txn_ops_reg < FAILED_OPS);
        end
        if (txn_open && txn_by_pending_reg) begin
          assert ((txn_ops_reg < 2) && (op == MOP_OVF_WRITE));
        end
      end
    end

    if (rst_n && CHECK_COPIES) begin
      // The copy goes up by one per phase, then down by one per phase after
      // a failure, never past the route's last copy
      if (key_issue) begin
        assert (copy <= last_copy);
        if (!phase_open_reg) begin
          assert (copy == {MAX_EXPAND_LOG{1'b0}});
        end else if (!restart) begin
          assert (going_up || going_down);
        end
      end
      if (done_valid && phase_down_reg) begin
        assert (phase_first);
      end

      // Only copy 0 of a route of several copies raises the pending register,
      // and only after a check read of every copy
      if (issue && pending_set) begin
        assert ((copy == {MAX_EXPAND_LOG{1'b0}}) && (last_copy != {MAX_EXPAND_LOG{1'b0}}));
        assert (!checking_reg && (checked_reg == {1'b0, last_copy} + 1'b1));
      end

      // A failed copy ends in a NOP, and the second transaction of a placing
      // phase is the PENDING that clears the register
      if (key_issue && going_down && !phase_down_reg && !restart) begin
        assert (last_op_reg == MOP_NOP);
      end
      if (issue && !txn_open && !key_issue && phase_open_reg && !phase_down_reg &&
          (phase_txns_reg != 2'd0)) begin
        assert (op == MOP_PENDING);
      end

      // Transactions of the phase that ends, and the operations and reads of
      // a rollback phase
      if (phase_end && phase_open_reg) begin
        if (phase_down_reg) begin
          assert (phase_ops_reg <= down_ops);
          assert (phase_reads_reg <= 4'd1);
          assert (phase_txns_reg <= down_txns);
        end else begin
          assert (phase_txns_reg <= up_txns);
        end
      end
    end

    if (rst_n && CHECK_REACH) begin
      cover (done_valid && (done_status == ST_OK) && phase_open_reg && !phase_first);
      cover (key_issue && going_down);
      cover (done_valid && phase_down_reg);
    end
  end

endmodule
