// Command order: every command completes once, in order, never ahead
//
// We number command packets as their header beats are accepted and
// completion packets as their first beats leave m_cpl. One command, picked
// by a free number that holds for the whole run, has its opcode and tag
// recorded, and the completion with the same number must carry them. The
// engines and wtn_csr are free inputs, held only to their interface rules.
module cmd_order_harness #(
    parameter NUM_BANKS      = 2,
    parameter SET_BITS       = 3,
    parameter WAYS           = 2,
    parameter V4_BITS        = 8,
    parameter V6_BITS        = 8,
    parameter VRF_BITS       = 2,
    parameter NH_BITS        = 4,
    parameter OVF_DEPTH      = 4,
    parameter REPAIR_DEPTH   = 2,
    parameter ACL_ID_BITS    = 2,
    parameter RANGE_CHECKERS = 2,
    parameter ACL_OVF_DEPTH  = 4
) (
    clk,
    rst_n,
    init_done,
    sweeping,
    enabled,
    s_cmd_tvalid,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tready,
    ins_start_ready,
    del_start_ready,
    ins_done_valid,
    ins_done_status,
    del_done_valid,
    del_done_status,
    del_rd_data,
    del_rd_check,
    del_rd_err,
    del_rd_prefix,
    del_rd_aoe
);

  `include "wtn_defs.vh"

  // Command numbers wrap; at most OUTSTANDING_LIMIT commands are ever
  // between their header and their completion, below the wrap
  localparam NUMBER_BITS = 3;
  localparam CPL_DEPTH = 4;
  localparam OUTSTANDING_LIMIT = CPL_DEPTH + 2;

  input clk;
  input rst_n;
  input init_done;
  input sweeping;
  input enabled;
  input s_cmd_tvalid;
  input [63:0] s_cmd_tdata;
  input s_cmd_tlast;
  input m_cpl_tready;
  input ins_start_ready;
  input del_start_ready;
  input ins_done_valid;
  input [3:0] ins_done_status;
  input del_done_valid;
  input [3:0] del_done_status;
  input [SLOT_DATA_BITS-1:0] del_rd_data;
  input [SLOT_CHECK_BITS-1:0] del_rd_check;
  input [1:0] del_rd_err;
  input [ADDR_BITS-1:0] del_rd_prefix;
  input [AOR_BITS-1:0] del_rd_aoe;

  wire s_cmd_tready;
  wire m_cpl_tvalid;
  wire [63:0] m_cpl_tdata;
  wire m_cpl_tlast;
  wire ins_start_valid;
  wire del_start_valid;
  wire cmd_busy;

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
      .init_done       (init_done),
      .sweeping        (sweeping),
      .enabled         (enabled),
      .s_cmd_tvalid    (s_cmd_tvalid),
      .s_cmd_tready    (s_cmd_tready),
      .s_cmd_tdata     (s_cmd_tdata),
      .s_cmd_tlast     (s_cmd_tlast),
      .m_cpl_tvalid    (m_cpl_tvalid),
      .m_cpl_tready    (m_cpl_tready),
      .m_cpl_tdata     (m_cpl_tdata),
      .m_cpl_tlast     (m_cpl_tlast),
      .ins_start_valid (ins_start_valid),
      .ins_start_ready (ins_start_ready),
      .del_start_valid (del_start_valid),
      .del_start_ready (del_start_ready),
      .cmd_op          (),
      .cmd_family      (),
      .cmd_vrf         (),
      .cmd_len         (),
      .cmd_addr        (),
      .cmd_nh          (),
      .cmd_loc_space   (),
      .cmd_loc_bank    (),
      .cmd_loc_index   (),
      .cmd_loc_way     (),
      .cmd_wdata       (),
      .cmd_acl_key     (),
      .cmd_prio        (),
      .cmd_evalid      (),
      .ins_done_valid  (ins_done_valid),
      .ins_done_status (ins_done_status),
      .del_done_valid  (del_done_valid),
      .del_done_status (del_done_status),
      .del_rd_data     (del_rd_data),
      .del_rd_check    (del_rd_check),
      .del_rd_err      (del_rd_err),
      .del_rd_prefix   (del_rd_prefix),
      .del_rd_aoe      (del_rd_aoe),
      .cmd_busy        (cmd_busy),
      .cpl_count_valid (),
      .cpl_count_status()
  );

  // Reset first
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Engines: a done pulse only for a command the engine has taken and not
  // yet finished, at the earliest in the cycle after the start handshake
  reg ins_running;
  reg del_running;

  always @(posedge clk) begin
    if (!rst_n) begin
      ins_running <= 1'b0;
      del_running <= 1'b0;
    end else begin
      if (ins_start_valid && ins_start_ready) ins_running <= 1'b1;
      else if (ins_done_valid) ins_running <= 1'b0;
      if (del_start_valid && del_start_ready) del_running <= 1'b1;
      else if (del_done_valid) del_running <= 1'b0;
    end
  end

  always @(*) begin
    if (ins_done_valid) assume (ins_running);
    if (del_done_valid) assume (del_running);
  end

  // The watched command number, free and fixed for the run
  reg [NUMBER_BITS-1:0] watch;

  always @(posedge clk) watch <= watch;

  // Packet numbering
  wire cmd_beat = s_cmd_tvalid && s_cmd_tready;
  wire cpl_beat = m_cpl_tvalid && m_cpl_tready;
  reg in_command;
  reg in_completion;
  wire cmd_header = cmd_beat && !in_command;
  wire cpl_header = cpl_beat && !in_completion;

  reg [NUMBER_BITS-1:0] commands;
  reg [NUMBER_BITS-1:0] completions;
  reg watched_seen;
  reg watched_done;
  reg [3:0] watched_op;
  reg [15:0] watched_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_command    <= 1'b0;
      in_completion <= 1'b0;
      commands      <= {NUMBER_BITS{1'b0}};
      completions   <= {NUMBER_BITS{1'b0}};
      watched_seen  <= 1'b0;
      watched_done  <= 1'b0;
    end else begin
      if (cmd_beat) in_command <= !s_cmd_tlast;
      if (cpl_beat) in_completion <= !m_cpl_tlast;

      if (cmd_header) begin
        commands <= commands + 1'b1;
        if (commands == watch) begin
          watched_seen <= 1'b1;
          watched_done <= 1'b0;
          watched_op   <= s_cmd_tdata[HDR_OPCODE_LSB+:4];
          watched_tag  <= s_cmd_tdata[HDR_TAG_LSB+:16];
        end
      end

      if (cpl_header) begin
        completions <= completions + 1'b1;
        if (completions == watch) watched_done <= 1'b1;
      end
    end
  end

  wire [NUMBER_BITS-1:0] outstanding = commands - completions;
  wire watched_cpl = cpl_header && completions == watch;

  // The watched command's completion carries its opcode and tag
  a_order_op :
  assert property (@(posedge clk) !rst_n || !watched_cpl ||
      m_cpl_tdata[CPL_OPCODE_LSB+:4] == watched_op);

  a_order_tag :
  assert property (@(posedge clk) !rst_n || !watched_cpl ||
      m_cpl_tdata[CPL_TAG_LSB+:16] == watched_tag);

  // It completes only after it was accepted, and only once
  a_once :
  assert property (@(posedge clk) !rst_n || !watched_cpl || (watched_seen && !watched_done));

  // Completions never outnumber commands, and few are ever outstanding
  a_not_ahead :
  assert property (@(posedge clk) !rst_n || !cpl_header || outstanding != {NUMBER_BITS{1'b0}});

  a_outstanding :
  assert property (@(posedge clk) !rst_n || outstanding <= OUTSTANDING_LIMIT);

  // Nothing is left behind once the unit reports idle
  a_idle :
  assert property (@(posedge clk) !rst_n || cmd_busy || (outstanding == {NUMBER_BITS{1'b0}} &&
      !in_completion));

  // Induction strengthening. The completion of every command in wtn_cmd is
  // followed through the parser, the completion builder and each FIFO slot,
  // with its number kept beside it here. The states are wtn_cmd's own.
  localparam [2:0] STATE_HEADER = 3'd0;
  localparam [2:0] STATE_BODY = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_DECIDE = 3'd3;
  localparam [2:0] STATE_START = 3'd4;
  localparam [2:0] STATE_WAIT = 3'd5;

  wire [2:0] state = u_cmd.state_reg;
  wire parser_holds = state != STATE_HEADER;
  wire builder_busy = u_cmd.cpl_left_reg != 4'd0;
  wire builder_header = builder_busy && u_cmd.cpl_index_reg == 3'd0;
  wire cpl_load = u_cmd.cpl_load_self || u_cmd.cpl_load_done;
  wire [1:0] fifo_read = u_cmd.u_cpl_fifo.rd_ptr_reg;
  wire [1:0] fifo_write = u_cmd.u_cpl_fifo.wr_ptr_reg;
  wire [2:0] fifo_count = u_cmd.u_cpl_fifo.count_reg;
  wire [CPL_DEPTH*65-1:0] fifo_entries = u_cmd.u_cpl_fifo.entries_reg;

  reg [NUMBER_BITS-1:0] builder_number;
  reg [CPL_DEPTH*NUMBER_BITS-1:0] slot_number;
  reg [CPL_DEPTH-1:0] slot_header;

  always @(posedge clk) begin
    if (cpl_load) builder_number <= commands - 1'b1;
    if (u_cmd.push) begin
      slot_number[fifo_write*NUMBER_BITS+:NUMBER_BITS] <= builder_number;
      slot_header[fifo_write] <= u_cmd.cpl_index_reg == 3'd0;
    end
  end

  // Headers in the FIFO, oldest first, and the number each slot should hold
  reg [CPL_DEPTH-1:0] slot_held;
  reg [CPL_DEPTH*NUMBER_BITS-1:0] slot_expected;
  reg [NUMBER_BITS-1:0] fifo_headers;
  reg [1:0] last_slot;
  integer offset;
  reg [1:0] slot;

  always @(*) begin
    fifo_headers = {NUMBER_BITS{1'b0}};
    slot_held = {CPL_DEPTH{1'b0}};
    last_slot = fifo_read;
    for (offset = 0; offset < CPL_DEPTH; offset = offset + 1) begin
      slot = fifo_read + offset[1:0];
      slot_expected[slot*NUMBER_BITS+:NUMBER_BITS] = completions - 1'b1;
      if (offset < fifo_count) begin
        slot_held[slot] = 1'b1;
        last_slot = slot;
        if (slot_header[slot]) fifo_headers = fifo_headers + 1'b1;
        slot_expected[slot*NUMBER_BITS+:NUMBER_BITS] = completions - 1'b1 + fifo_headers;
      end
    end
  end

  // Parser
  a_parser_packet :
  assert property (@(posedge clk) !rst_n || in_command == (state == STATE_BODY ||
      state == STATE_DRAIN));

  a_parser_state :
  assert property (@(posedge clk) !rst_n || state <= STATE_WAIT);

  a_parser_watched :
  assert property (@(posedge clk) !rst_n || !parser_holds || commands - 1'b1 != watch ||
      (watched_seen && !watched_done && u_cmd.op_reg == watched_op &&
      u_cmd.tag_reg == watched_tag));

  a_parser_builder :
  assert property (@(posedge clk) !rst_n || !(state == STATE_START || state == STATE_WAIT) ||
      !builder_busy);

  wire insert_op = u_cmd.op_reg == OP_INSERT || u_cmd.op_reg == OP_ACL_INS;

  a_parser_engines :
  assert property (@(posedge clk) !rst_n || (ins_running == (state == STATE_WAIT && insert_op) &&
      del_running == (state == STATE_WAIT && !insert_op)));

  // Builder
  wire [4:0] builder_length = u_cmd.cpl_index_reg + u_cmd.cpl_left_reg;

  a_builder_shape :
  assert property (@(posedge clk) !rst_n || !builder_busy || (u_cmd.cpl_left_reg <= 4'd8 &&
      (builder_length == 5'd1 || builder_length == 5'd2 || builder_length == 5'd4 ||
      builder_length == 5'd8)));

  a_builder_number :
  assert property (@(posedge clk) !rst_n || !builder_busy ||
      builder_number == completions - 1'b1 + fifo_headers + builder_header);

  a_builder_watched :
  assert property (@(posedge clk) !rst_n || !builder_header || builder_number != watch ||
      (watched_seen && !watched_done && u_cmd.cpl_op_reg == watched_op &&
      u_cmd.cpl_tag_reg == watched_tag));

  // FIFO slots: numbers, packet boundaries and the watched header
  genvar entry;
  generate
    for (entry = 0; entry < CPL_DEPTH; entry = entry + 1) begin : g_slot
      wire [64:0] beat = fifo_entries[entry*65+:65];
      wire [ 1:0] next_slot = entry + 1;

      a_slot_number :
      assert property (@(posedge clk) !rst_n || !slot_held[entry] ||
          slot_number[entry*NUMBER_BITS+:NUMBER_BITS] ==
          slot_expected[entry*NUMBER_BITS+:NUMBER_BITS]);

      a_slot_watched :
      assert property (@(posedge clk) !rst_n || !slot_held[entry] || !slot_header[entry] ||
          slot_number[entry*NUMBER_BITS+:NUMBER_BITS] != watch || (watched_seen && !watched_done &&
          beat[CPL_OPCODE_LSB+:4] == watched_op && beat[CPL_TAG_LSB+:16] == watched_tag));

      a_slot_boundary :
      assert property (@(posedge clk) !rst_n || !slot_held[entry] || !slot_held[next_slot] ||
          next_slot == fifo_read || slot_header[next_slot] == beat[64]);
    end
  endgenerate

  a_fifo_first :
  assert property (@(posedge clk) !rst_n || fifo_count == 3'd0 ||
      slot_header[fifo_read] == !in_completion);

  a_fifo_last :
  assert property (@(posedge clk) !rst_n || fifo_count == 3'd0 ||
      fifo_entries[last_slot*65+64] == !(builder_busy && !builder_header));

  a_fifo_empty :
  assert property (@(posedge clk) !rst_n || fifo_count != 3'd0 || in_completion ==
      (builder_busy && !builder_header));

  a_fifo_shape :
  assert property (@(posedge clk) !rst_n || (fifo_count <= CPL_DEPTH &&
      fifo_write - fifo_read == fifo_count[1:0]));

  // Every outstanding command is in the parser, the builder or the FIFO
  a_outstanding_place :
  assert property (@(posedge clk) !rst_n || outstanding == fifo_headers + builder_header +
      parser_holds);

endmodule
