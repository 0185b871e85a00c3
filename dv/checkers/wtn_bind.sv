// Checker bindings; wtn_arb_chk and wtn_fifo_chk carry their own
bind wtn_top wtn_top_chk #(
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
) u_top_chk (.*);

bind wtn_sched wtn_sched_chk #(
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
) u_sched_chk (.*);

bind wtn_cmd wtn_cmd_chk #(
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
) u_cmd_chk (.*);

bind wtn_ins wtn_engine_chk #(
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
    .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
    .AGENT       (AGENT_INS),
    .WALKS       (1)
) u_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(ins_start_valid),
    .start_ready(ins_start_ready),
    .done_valid (ins_done_valid),
    .mq_valid   (ins_mq_valid),
    .mq_ready   (ins_mq_ready),
    .mq_last    (ins_mq_last),
    .mq_data    (ins_mq_data),
    .mrsp_valid (mrsp_valid),
    .mrsp_agent (mrsp_agent),
    .mrsp_op    (mrsp_op),
    .walk_depth (walk_depth),
    .class_cfg  (class_cfg),
    .cmd_op     (cmd_op),
    .cmd_family (cmd_family),
    .cmd_len    (cmd_len)
);

bind wtn_del wtn_engine_chk #(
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
    .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
    .AGENT       (AGENT_DEL),
    .WALKS       (0)
) u_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(del_start_valid),
    .start_ready(del_start_ready),
    .done_valid (del_done_valid),
    .mq_valid   (del_mq_valid),
    .mq_ready   (del_mq_ready),
    .mq_last    (del_mq_last),
    .mq_data    (del_mq_data),
    .mrsp_valid (mrsp_valid),
    .mrsp_agent (mrsp_agent),
    .mrsp_op    (mrsp_op),
    .walk_depth ('0),
    .class_cfg  (class_cfg),
    .cmd_op     (cmd_op),
    .cmd_family (cmd_family),
    .cmd_len    (cmd_len)
);

bind wtn_bank wtn_bank_chk #(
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
) u_bank_chk (.*);

bind wtn_csr wtn_csr_chk #(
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
) u_csr_chk (.*);

bind wtn_ecc wtn_ecc_chk #(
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
    .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
    .MQ_WIDTH    (MQ_BITS)
) u_ecc_chk (.*);

bind wtn_ecc_queue wtn_ecc_queue_chk #(
    .REPAIR_DEPTH(REPAIR_DEPTH),
    .ACL_ID_BITS(ACL_ID_BITS),
    .RANGE_CHECKERS(RANGE_CHECKERS),
    .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
    .KEY_BITS    (KEY_BITS)
) u_queue_chk (.*);

bind wtn_ecc_fault wtn_ecc_fault_chk #(
    .LOC_BITS      (LOC_BITS),
    .FAULT_ENTRIES (FAULT_DEPTH),
    .POISON_ENTRIES(POISON_DEPTH)
) u_fault_chk (.*);

bind wtn_ecc_stuck wtn_ecc_stuck_chk #(
    .NUM_BANKS (NUM_BANKS),
    .SET_BITS  (SET_BITS),
    .WAY_W     (WAY_BITS),
    .FBANK_BITS(FBANK_BITS),
    .RECENT    (RECENT_DEPTH),
    .LISTS     (STUCK_DEPTH),
    .STATE_BITS(STATE_BITS),
    .KIND_STUCK(FAULT_STUCK)
) u_stuck_chk (.*);

bind wtn_ecc wtn_ecc_list_chk #(
    .NUM_BANKS (NUM_BANKS),
    .SET_BITS  (SET_BITS),
    .WAY_BITS  (WAY_BITS),
    .FBANK_BITS(FBANK_BITS),
    .LISTS     (STUCK_DEPTH),
    .POISONS   (POISON_DEPTH)
) u_list_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .poison_reg      (u_fault.poison_reg),
    .poison_valid_reg(u_fault.poison_valid_reg),
    .list_valid_reg  (u_stuck.list_valid_reg),
    .list_set_reg    (u_stuck.list_set_reg),
    .list_way_reg    (u_stuck.list_way_reg)
);

// Test plan cover points
bind wtn_top wtn_cover_top_chk #(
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
) u_cover_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_result_valid(m_result_valid),
    .m_result_ready(m_result_ready),
    .m_cpl_tvalid  (m_cpl_tvalid),
    .m_cpl_tready  (m_cpl_tready),
    .m_cpl_tdata   (m_cpl_tdata),
    .m_cpl_tlast   (m_cpl_tlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .class_cfg     (class_cfg),
    .bank_owner    (bank_owner),
    .en_state      (u_csr.en_state_reg),
    .check_pass    (u_csr.check_pass),
    .s7_valid      (s7_valid),
    .s7_search     (s7_search),
    .s7_force_miss (s7_force_miss),
    .s7_family     (s7_family),
    .s7_bank_hit   (s7_bank_hit),
    .s7_bank_len   (s7_bank_len),
    .s7_ovf_hit    (s7_ovf_hit),
    .s7_ovf_len    (s7_ovf_len),
    .s7_def_hit    (u_arb.s7_def_hit_reg),
    .s7_rpt_valid  (s7_rpt_valid),
    .s7_rpt_corr   (s7_rpt_corr),
    .s7_rpt_unc    (s7_rpt_unc),
    .def_rpt_valid (def_rpt_valid),
    .def_rpt_err   (def_rpt_err),
    .ovf_count     (ovf_count)
);

bind wtn_ins wtn_cover_ins_chk #(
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
) u_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .step_reg     (step_reg),
    .plan_step    (plan_step),
    .step         (step),
    .issue        (issue),
    .start        (start),
    .copy_failed  (copy_failed),
    .mq_op_reg    (mq_op_reg),
    .mq_evalid_reg(mq_evalid_reg),
    .kind_reg     (kind_reg),
    .seq_state    (u_seq.state_reg),
    .walk_busy    (walk_busy),
    .walk_depth   (4'(walk_depth)),
    .walk_push    (u_walk.push),
    .walk_room    (u_walk.s1_room_reg),
    .walk_way     (u_walk.pick_way_hot),
    .walk_err     (u_walk.s1_err_reg)
);

bind wtn_del wtn_cover_del_chk u_cover_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .step_reg (step_reg),
    .seq_state(u_seq.state_reg)
);

bind wtn_cmd wtn_cover_cmd_chk u_cover_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .state_reg(state_reg)
);

bind wtn_ecc wtn_cover_ecc_chk #(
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
) u_cover_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_reg       (state_reg),
    .scrub_issue     (scrub_issue),
    .req_set_reg     (req_set_reg),
    .queue_head_valid(queue_head_valid),
    .bank_head_set   (bank_head_set),
    .def_head_key    (def_head_key),
    .queue_push      (queue_push),
    .queue_drop      (queue_drop),
    .def_push        (def_push),
    .def_drop        (def_drop),
    .cur_valid_reg   (cur_valid_reg),
    .cur_is_def_reg  (cur_is_def_reg),
    .cur_set_reg     (cur_set_reg),
    .bank0_count     (g_bank[0].u_queue.count_reg),
    .def_count       (u_def_queue.count_reg)
);

bind wtn_del wtn_flush_chk #(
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
) u_flush_chk (.*);

bind wtn_acl_ovf wtn_acl_ovf_chk #(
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
    .ENTRY_BITS    (ENTRY_BITS)
) u_acl_ovf_chk (.*);

bind wtn_ovf wtn_ovf_chk #(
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
) u_ovf_chk (.*);
