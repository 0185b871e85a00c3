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
    .REPAIR_DEPTH(REPAIR_DEPTH)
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
    .REPAIR_DEPTH(REPAIR_DEPTH)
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
    .REPAIR_DEPTH(REPAIR_DEPTH)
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
    .walk_depth (walk_depth)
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
    .walk_depth ('0)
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
    .REPAIR_DEPTH(REPAIR_DEPTH)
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
    .REPAIR_DEPTH(REPAIR_DEPTH)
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
    .MQ_WIDTH    (MQ_BITS)
) u_ecc_chk (.*);

bind wtn_ecc_queue wtn_ecc_queue_chk #(
    .REPAIR_DEPTH(REPAIR_DEPTH),
    .KEY_BITS    (KEY_BITS)
) u_queue_chk (.*);

bind wtn_ecc_fault wtn_ecc_fault_chk #(
    .LOC_BITS      (LOC_BITS),
    .FAULT_ENTRIES (FAULT_DEPTH),
    .POISON_ENTRIES(POISON_DEPTH)
) u_fault_chk (.*);

bind wtn_del wtn_flush_chk #(
    .NUM_BANKS   (NUM_BANKS),
    .SET_BITS    (SET_BITS),
    .WAYS        (WAYS),
    .V4_BITS     (V4_BITS),
    .V6_BITS     (V6_BITS),
    .VRF_BITS    (VRF_BITS),
    .NH_BITS     (NH_BITS),
    .OVF_DEPTH   (OVF_DEPTH),
    .REPAIR_DEPTH(REPAIR_DEPTH)
) u_flush_chk (.*);
