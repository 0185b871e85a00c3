// Command unit checker: stream rules, engine handshakes, completion order
module wtn_cmd_chk #(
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
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_done,
    input logic                            sweeping,
    input logic                            s_cmd_tvalid,
    input logic                            s_cmd_tready,
    input logic [                    63:0] s_cmd_tdata,
    input logic                            s_cmd_tlast,
    input logic                            m_cpl_tvalid,
    input logic                            m_cpl_tready,
    input logic [                    63:0] m_cpl_tdata,
    input logic                            m_cpl_tlast,
    input logic                            ins_start_valid,
    input logic                            ins_start_ready,
    input logic                            del_start_valid,
    input logic                            del_start_ready,
    input logic [                     3:0] cmd_op,
    input logic                            cmd_family,
    input logic [            VRF_BITS-1:0] cmd_vrf,
    input logic [                     7:0] cmd_len,
    input logic [             V6_BITS-1:0] cmd_addr,
    input logic [                    63:0] cmd_wdata,
    input logic [                     1:0] cmd_loc_space,
    input logic [ACL_ID_BITS+V6_BITS+54:0] cmd_acl_key,
    input logic [                    15:0] cmd_prio,
    input logic                            cmd_evalid,
    input logic                            ins_done_valid,
    input logic                            del_done_valid,
    input logic                            cmd_busy,
    input logic                            cpl_count_valid
);

  `include "wtn_defs.vh"

  // Completion FIFO plus the one completion being built
  localparam MAX_QUEUED = 5;

  wire cmd_beat = s_cmd_tvalid && s_cmd_tready;
  wire cpl_beat = m_cpl_tvalid && m_cpl_tready;
  wire started = (ins_start_valid && ins_start_ready) || (del_start_valid && del_start_ready);
  wire start_offered = ins_start_valid || del_start_valid;
  wire done = ins_done_valid || del_done_valid;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_tready && !m_cpl_tvalid);

  // Stream stability
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
      s_cmd_tdata
  ) && $stable(
      s_cmd_tlast
  ));

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      m_cpl_tdata
  ) && $stable(
      m_cpl_tlast
  ));

  // Engine start handshakes
  a_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !(ins_start_valid && del_start_valid));

  a_ins_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_start_valid && !ins_start_ready |=> ins_start_valid && $stable(
      cmd_op
  ) && $stable(
      cmd_family
  ) && $stable(
      cmd_addr
  ) && $stable(
      cmd_len
  ) && $stable(
      cmd_vrf
  ) && $stable(
      cmd_wdata
  ) && $stable(
      cmd_loc_space
  ) && $stable(
      cmd_acl_key
  ) && $stable(
      cmd_prio
  ) && $stable(
      cmd_evalid
  ));

  a_del_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      del_start_valid && !del_start_ready |=> del_start_valid && $stable(
      cmd_op
  ) && $stable(
      cmd_family
  ) && $stable(
      cmd_addr
  ) && $stable(
      cmd_len
  ) && $stable(
      cmd_vrf
  ) && $stable(
      cmd_wdata
  ) && $stable(
      cmd_loc_space
  ) && $stable(
      cmd_acl_key
  ) && $stable(
      cmd_prio
  ) && $stable(
      cmd_evalid
  ));

  // Engine choice: inserts to wtn_ins, everything else to wtn_del
  a_ins_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_start_valid |-> cmd_op == OP_INSERT || cmd_op == OP_ACL_INS);

  a_del_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      del_start_valid |-> cmd_op != OP_INSERT && cmd_op != OP_ACL_INS);

  // FLUSH_ACL is refused in wtn_cmd until wtn_del runs the flush
  a_flush_acl_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_offered |-> cmd_op != OP_ACL_FLUSH);

  // Engines see normalized rules: no prefix bit past its length, no value
  // behind a spec of kind any
  wire [ACL_KEY_BITS-1:0] key = cmd_acl_key;
  wire [V6_BITS-1:0] key_src = key[ACLK_SRC_LSB+:V6_BITS];
  wire [7:0] key_src_len = key[ACLK_SLEN_LSB+:8];
  wire rule_start = cmd_op == OP_ACL_INS || cmd_op == OP_ACL_DEL || cmd_op == OP_ACL_MOD ||
      (cmd_op == OP_WRITE_SLOT && cmd_loc_space == SPACE_ACL_OVF && cmd_evalid);
  wire rule_normal = (cmd_addr & ({V6_BITS{1'b1}} >> cmd_len)) == '0 &&
      (key_src & ({V6_BITS{1'b1}} >> key_src_len)) == '0 &&
      (key[ACLK_PKIND_LSB+:2] != SPEC_ANY || key[ACLK_PROTO_LSB+:8] == '0) &&
      (key[ACLK_DKIND_LSB+:2] != SPEC_ANY || key[ACLK_DPORT_LSB+:16] == '0) &&
      (key[ACLK_SKIND_LSB+:2] != SPEC_ANY || key[ACLK_SPORT_LSB+:16] == '0) &&
      !key[ACLK_L4_BIT];

  a_rule_normal :
  assert property (@(posedge clk) disable iff (!rst_n) start_offered && rule_start |-> rule_normal);

  // Packet and completion bookkeeping
  //
  // Commands are numbered as their header beats are taken and completions as
  // their first beats leave. Completion n must carry the opcode and tag of
  // command n.
  localparam NUMBER_BITS = 5;
  localparam OUTSTANDING_LIMIT = 6;

  logic in_packet;
  logic cpl_first;
  logic engine_busy;
  int unsigned packets_in;
  int unsigned counted;
  int unsigned cpl_out;
  logic [NUMBER_BITS-1:0] commands;
  logic [NUMBER_BITS-1:0] completions;
  logic [19:0] headers[2**NUMBER_BITS];

  wire cmd_header = cmd_beat && !in_packet;
  wire cpl_header = cpl_beat && cpl_first;
  wire [NUMBER_BITS-1:0] outstanding = commands - completions;
  wire [19:0] cpl_key = {m_cpl_tdata[63:60], m_cpl_tdata[15:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      cpl_first   <= 1'b1;
      engine_busy <= 1'b0;
      packets_in  <= 0;
      counted     <= 0;
      cpl_out     <= 0;
      commands    <= '0;
      completions <= '0;
    end else begin
      if (cmd_beat) begin
        in_packet <= !s_cmd_tlast;
        if (s_cmd_tlast) packets_in <= packets_in + 1;
      end
      if (cmd_header) begin
        headers[commands] <= {s_cmd_tdata[63:60], s_cmd_tdata[15:0]};
        commands <= commands + 1'b1;
      end

      if (cpl_count_valid) counted <= counted + 1;

      if (cpl_beat) begin
        cpl_first <= m_cpl_tlast;
        if (m_cpl_tlast) cpl_out <= cpl_out + 1;
      end
      if (cpl_header) completions <= completions + 1'b1;

      if (started) engine_busy <= 1'b1;
      if (done) engine_busy <= 1'b0;
    end
  end

  // Each command completes once, in order, never ahead of its command
  a_cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_header |-> outstanding != '0 && cpl_key == headers[completions]);

  a_cpl_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_LIMIT);

  a_cpl_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_header |-> m_cpl_tlast == !(m_cpl_tdata[63:60] == OP_READ_SLOT &&
      m_cpl_tdata[59:56] == ST_OK));

  a_flush_acl_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_header && m_cpl_tdata[63:60] == OP_ACL_FLUSH |-> m_cpl_tdata[59:56] == ST_BAD_COMMAND);

  // Engines finish only what they started, one at a time
  a_done_started :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> engine_busy);

  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> !engine_busy);

  // Header beats wait for the init and clearing sweeps
  a_header_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_packet && (!init_done || sweeping) |-> !s_cmd_tready);

  // Completion counts
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) counted <= packets_in && cpl_out <= counted);

  a_one_behind :
  assert property (@(posedge clk) disable iff (!rst_n) packets_in - counted <= 1);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) counted - cpl_out <= MAX_QUEUED);

  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_busy |-> !in_packet && !engine_busy && packets_in == cpl_out && outstanding == '0);

  a_busy_running :
  assert property (@(posedge clk) disable iff (!rst_n) engine_busy |-> cmd_busy);

endmodule
