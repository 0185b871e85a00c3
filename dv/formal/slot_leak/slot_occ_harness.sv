// Occupancy counters against the valid slots of the banks, maintenance free

module slot_occ_harness #(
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
    parameter ACL_OVF_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                s_search_valid,
    input wire [VRF_BITS-1:0] s_search_vrf,
    input wire                s_search_family,
    input wire [ V6_BITS-1:0] s_search_addr,
    input wire [        15:0] s_search_tag,
    input wire                m_result_ready
);

  `include "wtn_defs.vh"

  // Commands idle
  wire        s_cmd_tvalid = 1'b0;
  wire        s_cmd_tready;
  wire [63:0] s_cmd_tdata = 64'd0;
  wire        s_cmd_tlast = 1'b0;
  wire        m_cpl_tvalid;
  wire        m_cpl_tready = 1'b1;
  wire [63:0] m_cpl_tdata;
  wire        m_cpl_tlast;

  // Design, with the agents cut by the script
  `include "slot_leak_top.vh"

  // Start in reset
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // Issued operations, carried to their cycle 3
  wire issue_maint = u_top.issue_maint;
  wire [MQ_BITS-1:0] issue_data = u_top.issue_data;
  wire [NUM_BANKS*BO_BITS-1:0] bank_owner = u_top.bank_owner;
  wire [NUM_CLASSES*OCC_BITS-1:0] class_occ = u_top.class_occ_reg;

  reg [3:1] op_valid_reg;
  reg [MQ_BITS-1:0] op_data_reg[1:3];

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 3'b000;
    end else begin
      op_valid_reg <= {op_valid_reg[2:1], issue_maint};
    end
    op_data_reg[1] <= issue_data;
    op_data_reg[2] <= op_data_reg[1];
    op_data_reg[3] <= op_data_reg[2];
  end

  wire [MOP_BITS-1:0] issue_op = issue_data[MQ_OP_LSB+:MOP_BITS];
  wire [NUM_BANKS-1:0] issue_mask = issue_data[MQ_MASK_LSB+:NUM_BANKS];

  wire [MQ_BITS-1:0] op_data = op_data_reg[3];
  wire [MOP_BITS-1:0] op = op_data[MQ_OP_LSB+:MOP_BITS];
  wire [NUM_BANKS-1:0] op_mask = op_data[MQ_MASK_LSB+:NUM_BANKS];
  wire [NUM_BANKS*SET_BITS-1:0] op_sets = op_data[MQ_SETS_LSB+:NUM_BANKS*SET_BITS];
  wire [WAYS-1:0] op_old_valid = op_data[MQ_OLDV_LSB+:WAYS];
  wire op_write = op_valid_reg[3] && op == MOP_WRITE_ROW;
  wire op_init = op_valid_reg[3] && op == MOP_INIT_ROW;
  wire [SET_BITS-1:0] init_set = op_sets[0+:SET_BITS];

  // Bank contents
  reg [ROW_BITS-1:0] rows[0:NUM_BANKS-1][0:SETS-1];
  integer bank;
  integer set;
  integer way;

  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      rows[0][set] = u_top.g_bank[0].u_bank.u_ram.mem[set];
      rows[1][set] = u_top.g_bank[1].u_bank.u_ram.mem[set];
    end
  end

  // Written row and its valid bits before the write
  reg [BANK_BITS-1:0] write_bank;
  reg [SET_BITS-1:0] write_set;
  reg [WAYS-1:0] write_valid_now;

  always @(*) begin
    write_bank = {BANK_BITS{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (op_mask[bank]) begin
        write_bank = bank[BANK_BITS-1:0];
      end
    end
    write_set = op_sets[write_bank*SET_BITS+:SET_BITS];
    for (way = 0; way < WAYS; way = way + 1) begin
      write_valid_now[way] = rows[write_bank][write_set][way*SLOT_BITS+SLOT_VALID_BIT];
    end
  end

  // Swept rows
  // A row counts once an INIT_ROW has cleared it after the last INIT_ROW of
  // set 0, which zeroes the counters. Reset or a change of bank ownership
  // starts over, because the counters then no longer match the banks.
  reg [SETS-1:0] swept_reg;
  reg [NUM_BANKS*BO_BITS-1:0] owner_seen_reg;
  wire owner_same = bank_owner == owner_seen_reg;
  wire counting = swept_reg[0] && owner_same;

  always @(posedge clk) begin
    owner_seen_reg <= bank_owner;
    if (!rst_n || !owner_same) begin
      swept_reg <= {SETS{1'b0}};
    end else if (op_init && init_set == {SET_BITS{1'b0}}) begin
      swept_reg <= {{(SETS - 1) {1'b0}}, 1'b1};
    end else if (op_init && swept_reg[0]) begin
      swept_reg[init_set] <= 1'b1;
    end
  end

  // Row write obligations of the agents
  always @(*) begin
    if (op_init && init_set != {SET_BITS{1'b0}}) begin
      assume (!swept_reg[init_set]);
    end
    if (issue_maint && issue_op == MOP_WRITE_ROW) begin
      assume (issue_mask != {NUM_BANKS{1'b0}} && (issue_mask & (issue_mask - 1'b1)) == {NUM_BANKS{1'b0}});
    end
    if (op_write) begin
      assume (op_old_valid == write_valid_now);
      assume (counting && swept_reg[write_set]);
    end
  end

  // Valid slots of the swept rows, per bank and then per class
  localparam COUNT_BITS = $clog2(SETS * WAYS + 1);

  reg [COUNT_BITS-1:0] bank_count[0:NUM_BANKS-1];
  reg [OCC_BITS-1:0] slot_count[0:NUM_CLASSES-1];
  integer class_index;

  always @(*) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      bank_count[bank] = {COUNT_BITS{1'b0}};
      for (set = 0; set < SETS; set = set + 1) begin
        for (way = 0; way < WAYS; way = way + 1) begin
          bank_count[bank] = bank_count[bank] +
              {{(COUNT_BITS - 1) {1'b0}}, swept_reg[set] && rows[bank][set][way*SLOT_BITS+SLOT_VALID_BIT]};
        end
      end
    end
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      slot_count[class_index] = {OCC_BITS{1'b0}};
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (bank_owner[bank*BO_BITS+BO_BITS-1] && !bank_owner[bank*BO_BITS+BO_ACL_BIT] &&
            bank_owner[bank*BO_BITS+:CLASS_BITS] == class_index[CLASS_BITS-1:0]) begin
          slot_count[class_index] = slot_count[class_index] +
              {{(OCC_BITS - COUNT_BITS) {1'b0}}, bank_count[bank]};
        end
      end
    end
  end

  // Occupancy equals the valid slots
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CLASSES; gc = gc + 1) begin : g_class
      always @(*) begin
        if (rst_n && counting) begin
          assert (class_occ[gc*OCC_BITS+:OCC_BITS] == slot_count[gc]);
        end
      end
    end
  endgenerate

endmodule
