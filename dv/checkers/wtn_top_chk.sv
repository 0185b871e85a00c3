// Top-level checker: port handshakes, result credit and result order
module wtn_top_chk #(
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

    input logic                s_search_valid,
    input logic                s_search_ready,
    input logic [VRF_BITS-1:0] s_search_vrf,
    input logic                s_search_family,
    input logic [ V6_BITS-1:0] s_search_addr,
    input logic [        15:0] s_search_tag,
    input logic [ V6_BITS-1:0] s_search_src_addr,
    input logic [         7:0] s_search_proto,
    input logic [        15:0] s_search_sport,
    input logic [        15:0] s_search_dport,
    input logic                s_search_l4_valid,
    input logic [ACL_ID_BITS-1:0] s_search_acl_id,

    input logic               m_result_valid,
    input logic               m_result_ready,
    input logic [       15:0] m_result_tag,
    input logic               m_result_hit,
    input logic [        7:0] m_result_len,
    input logic [NH_BITS-1:0] m_result_nh,
    input logic               m_result_error,
    input logic               m_result_acl_hit,
    input logic [NH_BITS-1:0] m_result_acl_result,
    input logic [       15:0] m_result_acl_priority,
    input logic               m_result_acl_error,

    input logic        s_cmd_tvalid,
    input logic        s_cmd_tready,
    input logic [63:0] s_cmd_tdata,
    input logic        s_cmd_tlast,
    input logic        m_cpl_tvalid,
    input logic        m_cpl_tready,
    input logic [63:0] m_cpl_tdata,
    input logic        m_cpl_tlast,

    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,

    input logic [4:0] credit_reg
);

  `include "wtn_defs.vh"

  // Input streams are held by the source
  a_search_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_search_valid && !s_search_ready |=> s_search_valid &&
      $stable(
      {s_search_vrf, s_search_family, s_search_addr, s_search_tag, s_search_src_addr,
       s_search_proto, s_search_sport, s_search_dport, s_search_l4_valid, s_search_acl_id}
  ));

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
      {s_cmd_tdata, s_cmd_tlast}
  ));

  // Output streams are held by the block
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_ready |=> m_result_valid &&
      $stable(
      {m_result_tag, m_result_hit, m_result_len, m_result_nh, m_result_error, m_result_acl_hit,
       m_result_acl_result, m_result_acl_priority, m_result_acl_error}
  ));

  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      {m_cpl_tdata, m_cpl_tlast}
  ));

  // Registered outputs are cleared by the first reset edge, so the valid
  // checks start from the second cycle of a reset
  logic reset_edge_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_edge_seen <= !rst_n;
  end

  a_reset_search_ready :
  assert property (@(posedge clk) !rst_n |-> !s_search_ready);

  a_reset_ready :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |->
      !s_cmd_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_reset_valid :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |->
      !m_result_valid && !m_cpl_tvalid && !s_axil_bvalid && !s_axil_rvalid);

  // Result credit
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= RESULT_FIFO_DEPTH);

  // Every accepted search gets exactly one result, in order
  logic [15:0] tag_queue[$];
  logic [15:0] expected_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_queue.delete();
    end else begin
      if (m_result_valid && m_result_ready) begin
        a_result_expected :
        assert (tag_queue.size() > 0)
        else $error("wtn_top_chk: result with no search outstanding");
        if (tag_queue.size() > 0) begin
          expected_tag = tag_queue.pop_front();
          a_result_order :
          assert (m_result_tag == expected_tag)
          else $error("wtn_top_chk: result tag %h, expected %h", m_result_tag, expected_tag);
        end
      end
      if (s_search_valid && s_search_ready) begin
        tag_queue.push_back(s_search_tag);
      end
      a_outstanding_bound :
      assert (tag_queue.size() <= RESULT_FIFO_DEPTH)
      else $error("wtn_top_chk: %0d searches outstanding", tag_queue.size());
    end
  end

  c_result_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_result_valid && !m_result_ready);

  c_credit_full :
  cover property (@(posedge clk) disable iff (!rst_n) credit_reg == RESULT_FIFO_DEPTH);

endmodule
