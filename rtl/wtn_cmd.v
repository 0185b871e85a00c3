// Command parser and completion builder
//
// We take one command packet at a time from s_cmd, check it as its beats
// arrive and then either complete it ourselves (BAD_COMMAND, DISABLED) or
// start wtn_ins or wtn_del and wait for its done pulse. Completions are built
// beat by beat into a small FIFO in front of m_cpl, so the next packet can be
// received while an earlier completion still waits for m_cpl_tready.
/* verilator lint_off UNUSEDPARAM */
module wtn_cmd #(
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
    init_done,
    sweeping,
    enabled,
    s_cmd_tvalid,
    s_cmd_tready,
    s_cmd_tdata,
    s_cmd_tlast,
    m_cpl_tvalid,
    m_cpl_tready,
    m_cpl_tdata,
    m_cpl_tlast,
    ins_start_valid,
    ins_start_ready,
    del_start_valid,
    del_start_ready,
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
    ins_done_valid,
    ins_done_status,
    del_done_valid,
    del_done_status,
    del_rd_data,
    del_rd_check,
    del_rd_err,
    del_rd_prefix,
    cmd_busy,
    cpl_count_valid,
    cpl_count_status
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_BITS = 64;
  localparam WIDE_BITS = 128;
  localparam CPL_DEPTH = 4;
  localparam CPL_COUNT_BITS = $clog2(CPL_DEPTH + 1);

  localparam [2:0] STATE_HEADER = 3'd0;
  localparam [2:0] STATE_BODY = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_DECIDE = 3'd3;
  localparam [2:0] STATE_START = 3'd4;
  localparam [2:0] STATE_WAIT = 3'd5;


  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire sweeping;
  input wire enabled;

  input wire s_cmd_tvalid;
  output wire s_cmd_tready;
  input wire [BEAT_BITS-1:0] s_cmd_tdata;
  input wire s_cmd_tlast;

  output wire m_cpl_tvalid;
  input wire m_cpl_tready;
  output wire [BEAT_BITS-1:0] m_cpl_tdata;
  output wire m_cpl_tlast;

  output wire ins_start_valid;
  input wire ins_start_ready;
  output wire del_start_valid;
  input wire del_start_ready;

  output wire [3:0] cmd_op;
  output wire cmd_family;
  output wire [VRF_BITS-1:0] cmd_vrf;
  output wire [LEN_BITS-1:0] cmd_len;
  output wire [ADDR_BITS-1:0] cmd_addr;
  output wire [NH_BITS-1:0] cmd_nh;
  output wire cmd_loc_space;
  output wire [BANK_BITS-1:0] cmd_loc_bank;
  output wire [LOC_INDEX_BITS-1:0] cmd_loc_index;
  output wire [WAY_BITS-1:0] cmd_loc_way;
  output wire [SLOT_DATA_BITS-1:0] cmd_wdata;

  input wire ins_done_valid;
  input wire [3:0] ins_done_status;
  input wire del_done_valid;
  input wire [3:0] del_done_status;
  input wire [SLOT_DATA_BITS-1:0] del_rd_data;
  input wire [SLOT_CHECK_BITS-1:0] del_rd_check;
  input wire [1:0] del_rd_err;
  input wire [ADDR_BITS-1:0] del_rd_prefix;

  output wire cmd_busy;
  output wire cpl_count_valid;
  output wire [3:0] cpl_count_status;

  reg [2:0] state_reg;
  reg [2:0] beat_reg;
  reg bad_reg;

  reg [3:0] op_reg;
  reg family_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [VRF_BITS-1:0] vrf_reg;
  reg [15:0] tag_reg;
  reg [ADDR_BITS-1:0] addr_reg;
  reg space_reg;
  reg [BANK_BITS-1:0] bank_reg;
  reg [LOC_INDEX_BITS-1:0] index_reg;
  reg [WAY_BITS-1:0] way_reg;
  reg [SLOT_DATA_BITS-1:0] wdata_reg;

  reg [2:0] cpl_left_reg;
  reg [1:0] cpl_index_reg;
  reg [3:0] cpl_op_reg;
  reg [3:0] cpl_status_reg;
  reg [15:0] cpl_tag_reg;
  reg [1:0] cpl_err_reg;
  reg [SLOT_CHECK_BITS-1:0] cpl_check_reg;
  reg [SLOT_DATA_BITS-1:0] cpl_data_reg;
  reg [ADDR_BITS-1:0] cpl_prefix_reg;
  reg count_valid_reg;
  reg [3:0] count_status_reg;

  // Ready and handshake
  wire header_open = init_done && !sweeping;
  wire ready_int = (state_reg == STATE_HEADER && header_open) ||
      state_reg == STATE_BODY || state_reg == STATE_DRAIN;
  wire beat = s_cmd_tvalid && s_cmd_tready;

  assign s_cmd_tready = ready_int && rst_n;

  // Header fields
  wire [3:0] hdr_op = s_cmd_tdata[HDR_OPCODE_LSB+:4];
  wire hdr_family = s_cmd_tdata[HDR_FAMILY_BIT];
  wire [LEN_BITS-1:0] hdr_len = s_cmd_tdata[HDR_LEN_LSB+:LEN_BITS];
  wire [HDR_VRF_FIELD-1:0] hdr_vrf = s_cmd_tdata[HDR_VRF_LSB+:HDR_VRF_FIELD];
  wire [15:0] hdr_tag = s_cmd_tdata[HDR_TAG_LSB+:16];

  wire hdr_known = hdr_op >= OP_INSERT && hdr_op <= OP_FLUSH_VRF;
  wire hdr_len_bad = hdr_family ? ({24'd0, hdr_len} > V6_BITS) : ({24'd0, hdr_len} > V4_BITS);
  wire hdr_vrf_bad = {16'd0, hdr_vrf} >= VRFS;
  wire hdr_bad = !hdr_known || hdr_len_bad || hdr_vrf_bad;
  wire hdr_alone = hdr_op == OP_FLUSH_VRF;

  // Location fields
  wire loc_space = s_cmd_tdata[LOC_SPACE_BIT];
  wire [7:0] loc_bank = s_cmd_tdata[LOC_BANK_LSB+:8];
  wire [31:0] loc_index = s_cmd_tdata[LOC_INDEX_LSB+:32];
  wire [7:0] loc_way = s_cmd_tdata[LOC_WAY_LSB+:8];

  wire loc_bank_bad = {24'd0, loc_bank} >= NUM_BANKS || loc_index >= SETS ||
      {24'd0, loc_way} >= WAYS;
  wire loc_ovf_bad = loc_index >= OVF_DEPTH;
  wire loc_bad = loc_space ? loc_ovf_bad : loc_bank_bad;

  // Body beat roles
  wire route_op = op_reg == OP_INSERT || op_reg == OP_DELETE || op_reg == OP_MODIFY;
  wire slot_op = op_reg == OP_READ_SLOT || op_reg == OP_WRITE_SLOT;
  wire [2:0] addr_beats = family_reg ? 3'd2 : 3'd1;

  reg [2:0] body_total;
  always @(*) begin
    case (op_reg)
      OP_INSERT, OP_MODIFY: body_total = addr_beats + 3'd1;
      OP_DELETE: body_total = addr_beats;
      OP_READ_SLOT: body_total = 3'd1;
      OP_WRITE_SLOT: body_total = space_reg ? 3'd4 : 3'd2;
      default: body_total = 3'd0;
    endcase
  end

  wire body_last = (beat_reg + 3'd1) == body_total;
  wire is_addr_high = (route_op && beat_reg == 3'd0) || (op_reg == OP_WRITE_SLOT && beat_reg == 3'd2);
  wire is_addr_low = (route_op && family_reg && beat_reg == 3'd1) ||
      (op_reg == OP_WRITE_SLOT && beat_reg == 3'd3);
  wire is_loc = slot_op && beat_reg == 3'd0;
  wire is_data = ((op_reg == OP_INSERT || op_reg == OP_MODIFY) && beat_reg == addr_beats) ||
      (op_reg == OP_WRITE_SLOT && beat_reg == 3'd1);

  // Address beats map onto a left-aligned 128-bit field
  wire [ADDR_BITS-1:0] beat_high;
  wire [ADDR_BITS-1:0] beat_low;
  generate
    if (ADDR_BITS > BEAT_BITS) begin : g_addr_two
      assign beat_high = {s_cmd_tdata, {(ADDR_BITS - BEAT_BITS) {1'b0}}};
      assign beat_low  = {{BEAT_BITS{1'b0}}, s_cmd_tdata[BEAT_BITS-1-:ADDR_BITS-BEAT_BITS]};
    end else begin : g_addr_one
      assign beat_high = s_cmd_tdata[BEAT_BITS-1-:ADDR_BITS];
      assign beat_low  = {ADDR_BITS{1'b0}};
    end
  endgenerate
  wire [ADDR_BITS-1:0] len_mask = ~({ADDR_BITS{1'b1}} >> len_reg);

  // Completion builder
  wire cpl_busy = cpl_left_reg != 3'd0;
  wire done_seen = (op_reg == OP_INSERT) ? ins_done_valid : del_done_valid;
  wire [3:0] done_status = (op_reg == OP_INSERT) ? ins_done_status : del_done_status;
  wire read_ok = op_reg == OP_READ_SLOT && done_status == ST_OK;
  wire cpl_load_self = state_reg == STATE_DECIDE && !cpl_busy && (bad_reg || !enabled);
  wire cpl_load_done = state_reg == STATE_WAIT && done_seen;
  wire [3:0] self_status = bad_reg ? ST_BAD_COMMAND : ST_DISABLED;

  // Parser state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_HEADER;
      beat_reg  <= 3'd0;
      bad_reg   <= 1'b0;
    end else begin
      case (state_reg)
        STATE_HEADER: begin
          if (beat) begin
            beat_reg <= 3'd0;
            if (s_cmd_tlast) begin
              bad_reg   <= hdr_bad || !hdr_alone;
              state_reg <= STATE_DECIDE;
            end else if (hdr_alone || !hdr_known) begin
              bad_reg   <= 1'b1;
              state_reg <= STATE_DRAIN;
            end else begin
              bad_reg   <= hdr_bad;
              state_reg <= STATE_BODY;
            end
          end
        end

        STATE_BODY: begin
          if (beat) begin
            if (is_loc && loc_bad) bad_reg <= 1'b1;
            if (s_cmd_tlast) begin
              if (!body_last) bad_reg <= 1'b1;
              state_reg <= STATE_DECIDE;
            end else if (body_last) begin
              bad_reg   <= 1'b1;
              state_reg <= STATE_DRAIN;
            end else begin
              beat_reg <= beat_reg + 3'd1;
            end
          end
        end

        STATE_DRAIN: begin
          if (beat && s_cmd_tlast) state_reg <= STATE_DECIDE;
        end

        STATE_DECIDE: begin
          if (!cpl_busy) state_reg <= (bad_reg || !enabled) ? STATE_HEADER : STATE_START;
        end

        STATE_START: begin
          if (ins_start_valid && ins_start_ready) state_reg <= STATE_WAIT;
          if (del_start_valid && del_start_ready) state_reg <= STATE_WAIT;
        end

        STATE_WAIT: begin
          if (done_seen) state_reg <= STATE_HEADER;
        end

        default: state_reg <= STATE_HEADER;
      endcase
    end
  end

  // Command fields
  always @(posedge clk) begin
    if (state_reg == STATE_HEADER && beat) begin
      op_reg     <= hdr_op;
      family_reg <= hdr_family;
      len_reg    <= hdr_len;
      vrf_reg    <= hdr_vrf[VRF_BITS-1:0];
      tag_reg    <= hdr_tag;
      addr_reg   <= {ADDR_BITS{1'b0}};
      space_reg  <= SPACE_BANK;
    end

    if (state_reg == STATE_BODY && beat) begin
      if (is_addr_high) addr_reg <= beat_high;
      if (is_addr_low) addr_reg <= addr_reg | beat_low;
      if (is_data) wdata_reg <= s_cmd_tdata;
      if (is_loc) begin
        space_reg <= loc_space;
        bank_reg  <= loc_bank[BANK_BITS-1:0];
        index_reg <= loc_index[LOC_INDEX_BITS-1:0];
        way_reg   <= loc_way[WAY_BITS-1:0];
      end
    end

    // Overflow prefixes are written as given
    if (state_reg == STATE_DECIDE && op_reg != OP_WRITE_SLOT) addr_reg <= addr_reg & len_mask;
  end

  assign cmd_op = op_reg;
  assign cmd_family = family_reg;
  assign cmd_vrf = vrf_reg;
  assign cmd_len = len_reg;
  assign cmd_addr = addr_reg;
  assign cmd_nh = wdata_reg[NH_BITS-1:0];
  assign cmd_loc_space = space_reg;
  assign cmd_loc_bank = bank_reg;
  assign cmd_loc_index = index_reg;
  assign cmd_loc_way = way_reg;
  assign cmd_wdata = wdata_reg;

  assign ins_start_valid = state_reg == STATE_START && op_reg == OP_INSERT;
  assign del_start_valid = state_reg == STATE_START && op_reg != OP_INSERT;

  // Completion contents
  always @(posedge clk) begin
    if (cpl_load_self) begin
      cpl_op_reg     <= op_reg;
      cpl_status_reg <= self_status;
      cpl_tag_reg    <= tag_reg;
      cpl_err_reg    <= ERR_NONE;
      cpl_check_reg  <= {SLOT_CHECK_BITS{1'b0}};
    end

    if (cpl_load_done) begin
      cpl_op_reg     <= op_reg;
      cpl_status_reg <= done_status;
      cpl_tag_reg    <= tag_reg;
      cpl_err_reg    <= (read_ok && !space_reg) ? del_rd_err : ERR_NONE;
      cpl_check_reg  <= (read_ok && !space_reg) ? del_rd_check : {SLOT_CHECK_BITS{1'b0}};
      cpl_data_reg   <= del_rd_data;
      cpl_prefix_reg <= del_rd_prefix;
    end
  end

  // Completion beat sequencing
  wire fifo_ready;
  wire push = cpl_busy && fifo_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_left_reg     <= 3'd0;
      cpl_index_reg    <= 2'd0;
      count_valid_reg  <= 1'b0;
      count_status_reg <= ST_OK;
    end else begin
      count_valid_reg <= cpl_load_self || cpl_load_done;
      if (cpl_load_self) count_status_reg <= self_status;
      if (cpl_load_done) count_status_reg <= done_status;

      if (cpl_load_self) begin
        cpl_left_reg  <= 3'd1;
        cpl_index_reg <= 2'd0;
      end else if (cpl_load_done) begin
        cpl_left_reg  <= !read_ok ? 3'd1 : (space_reg ? 3'd4 : 3'd2);
        cpl_index_reg <= 2'd0;
      end else if (push) begin
        cpl_left_reg  <= cpl_left_reg - 3'd1;
        cpl_index_reg <= cpl_index_reg + 2'd1;
      end
    end
  end

  assign cpl_count_valid  = count_valid_reg;
  assign cpl_count_status = count_status_reg;

  wire [BEAT_BITS-1:0] cpl_header = {
    cpl_op_reg, cpl_status_reg, 14'd0, cpl_err_reg, cpl_check_reg, 16'd0, cpl_tag_reg
  };

  wire [WIDE_BITS-1:0] prefix_wide;
  generate
    if (ADDR_BITS < WIDE_BITS) begin : g_prefix_pad
      assign prefix_wide = {cpl_prefix_reg, {(WIDE_BITS - ADDR_BITS) {1'b0}}};
    end else begin : g_prefix_full
      assign prefix_wide = cpl_prefix_reg;
    end
  endgenerate

  reg [BEAT_BITS-1:0] push_data;
  always @(*) begin
    case (cpl_index_reg)
      2'd0: push_data = cpl_header;
      2'd1: push_data = cpl_data_reg;
      2'd2: push_data = prefix_wide[WIDE_BITS-1-:BEAT_BITS];
      default: push_data = prefix_wide[BEAT_BITS-1:0];
    endcase
  end

  wire push_last = cpl_left_reg == 3'd1;

  // Completion queue
  wire fifo_valid;
  wire [BEAT_BITS:0] fifo_data;
  wire [CPL_COUNT_BITS-1:0] fifo_count;

  wtn_fifo #(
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
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
      .WIDTH(BEAT_BITS + 1),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data({push_last, push_data}),
      .m_valid(fifo_valid),
      .m_ready(m_cpl_tready && rst_n),
      .m_data(fifo_data),
      .count(fifo_count)
  );

  assign m_cpl_tvalid = fifo_valid && rst_n;
  assign m_cpl_tdata = fifo_data[BEAT_BITS-1:0];
  assign m_cpl_tlast = fifo_data[BEAT_BITS];

  assign cmd_busy = state_reg != STATE_HEADER || cpl_busy || fifo_count != {CPL_COUNT_BITS{1'b0}};

endmodule
