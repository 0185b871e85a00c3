// Design with the register port idle, shared by the slot proofs
//
// The including harness declares the search and command channel signals
// under the port names of wtn_top, so each proof drives or ties off its own.

  wtn_top #(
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
  ) u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_search_valid (s_search_valid),
      .s_search_ready (),
      .s_search_vrf   (s_search_vrf),
      .s_search_family(s_search_family),
      .s_search_addr  (s_search_addr),
      .s_search_tag   (s_search_tag),
      .s_search_src_addr({V6_BITS{1'b0}}),
      .s_search_proto (8'd0),
      .s_search_sport (16'd0),
      .s_search_dport (16'd0),
      .s_search_l4_valid(1'b0),
      .s_search_acl_id({ACL_ID_BITS{1'b0}}),
      .m_result_valid (),
      .m_result_ready (m_result_ready),
      .m_result_tag   (),
      .m_result_hit   (),
      .m_result_len   (),
      .m_result_nh    (),
      .m_result_error (),
      .m_result_acl_hit(),
      .m_result_acl_result(),
      .m_result_acl_priority(),
      .m_result_acl_error(),
      .s_cmd_tvalid   (s_cmd_tvalid),
      .s_cmd_tready   (s_cmd_tready),
      .s_cmd_tdata    (s_cmd_tdata),
      .s_cmd_tlast    (s_cmd_tlast),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (m_cpl_tready),
      .m_cpl_tdata    (m_cpl_tdata),
      .m_cpl_tlast    (m_cpl_tlast),
      .s_axil_awvalid (1'b0),
      .s_axil_awready (),
      .s_axil_awaddr  (12'd0),
      .s_axil_awprot  (3'd0),
      .s_axil_wvalid  (1'b0),
      .s_axil_wready  (),
      .s_axil_wdata   (32'd0),
      .s_axil_wstrb   (4'd0),
      .s_axil_bvalid  (),
      .s_axil_bready  (1'b1),
      .s_axil_bresp   (),
      .s_axil_arvalid (1'b0),
      .s_axil_arready (),
      .s_axil_araddr  (12'd0),
      .s_axil_arprot  (3'd0),
      .s_axil_rvalid  (),
      .s_axil_rready  (1'b1),
      .s_axil_rdata   (),
      .s_axil_rresp   (),
      .irq            ()
  );

  // Low in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end
