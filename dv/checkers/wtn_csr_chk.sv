// Register block checker: AXI4-Lite rules, default window port, enable rules
module wtn_csr_chk #(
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
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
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
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    class_cfg,
    bank_owner,
    acl_class_cfg,
    range_cfg,
    enabled,
    clear_req,
    fault_pop,
    init_done,
    sweeping,
    csr_mq_valid,
    csr_mq_ready,
    csr_mq_last,
    csr_mq_data
);

  `include "wtn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [11:0] s_axil_awaddr;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [11:0] s_axil_araddr;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [31:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input logic [2*RANGE_CHECKERS*RANGE_REG_BITS-1:0] range_cfg;
  input logic enabled;
  input logic clear_req;
  input logic fault_pop;
  input logic init_done;
  input logic sweeping;
  input logic csr_mq_valid;
  input logic csr_mq_ready;
  input logic csr_mq_last;
  input logic [MQ_BITS-1:0] csr_mq_data;

  wire aw_beat = s_axil_awvalid && s_axil_awready;
  wire w_beat = s_axil_wvalid && s_axil_wready;
  wire b_beat = s_axil_bvalid && s_axil_bready;
  wire ar_beat = s_axil_arvalid && s_axil_arready;
  wire r_beat = s_axil_rvalid && s_axil_rready;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !csr_mq_valid);

  // Master side rules
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Responses held until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b11);

  // One read and one write at a time
  logic read_open;
  logic aw_open;
  logic w_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      aw_open   <= 1'b0;
      w_open    <= 1'b0;
    end else begin
      if (ar_beat) read_open <= 1'b1;
      if (r_beat) read_open <= 1'b0;
      if (aw_beat) aw_open <= 1'b1;
      if (w_beat) w_open <= 1'b1;
      if (b_beat) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
    end
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_beat |-> !read_open);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open);

  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_beat |-> !aw_open);

  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_beat |-> !w_open);

  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

  // Default window requests
  a_mq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_mq_valid && !csr_mq_ready |=> csr_mq_valid && $stable(
      csr_mq_data
  ));

  a_mq_single :
  assert property (@(posedge clk) disable iff (!rst_n) csr_mq_valid |-> csr_mq_last);

  a_mq_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) csr_mq_valid |-> init_done);

  a_mq_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_mq_valid |-> csr_mq_data[MQ_OP_LSB+:MOP_BITS] == MOP_DEF_READ ||
      csr_mq_data[MQ_OP_LSB+:MOP_BITS] == MOP_DEF_WRITE);

  // Enable rules
  a_enabled_settled :
  assert property (@(posedge clk) disable iff (!rst_n) enabled |-> init_done && !sweeping);

  a_clear_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) clear_req |-> !enabled);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) clear_req |=> !clear_req);

  // Class and ownership registers hold while enabled
  a_layout_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled |=> $stable(class_cfg) && $stable(bank_owner) && $stable(acl_class_cfg));

  // A checker changes whole, one register per write, as the write response rises
  logic [2*RANGE_CHECKERS*RANGE_REG_BITS-1:0] range_before;
  logic [2*RANGE_CHECKERS-1:0] range_moved;
  always_ff @(posedge clk) range_before <= range_cfg;
  always_comb
    for (int index = 0; index < 2 * RANGE_CHECKERS; index++)
      range_moved[index] = range_cfg[index*RANGE_REG_BITS+:RANGE_REG_BITS] !=
          range_before[index*RANGE_REG_BITS+:RANGE_REG_BITS];

  a_range_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> $onehot0(range_moved));

  a_range_at_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && range_moved != 0 |-> s_axil_bvalid && !$past(s_axil_bvalid));

  a_pop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fault_pop |=> !fault_pop);

endmodule
