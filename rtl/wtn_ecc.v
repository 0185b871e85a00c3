// Memory maintenance agent: init and clearing sweeps, repair and scrub
//
// After reset, and on each clearing request, we write an empty row to every
// set as one back-to-back transaction. Error reports from searches and scrub
// reads enter a repair queue per bank plus one for the default table, and
// one queued row at a time is re-read and written back with its correctable
// slots re-encoded. Uncorrectable slots, and slots that a flush found bad
// after rewriting them, go to the fault queue and the known-poison list, and
// a slot whose repaired bit comes back goes to the fault queue and a stuck
// list (wtn_ecc_stuck). The scrubber reads one set of every bank per tick,
// owing ticks it cannot serve at once and taking turns with repair to catch up.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ecc #(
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
    ecc_mq_valid,
    ecc_mq_ready,
    ecc_mq_last,
    ecc_mq_data,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    mrsp_data,
    s7_rpt_valid,
    s7_rpt_corr,
    s7_rpt_unc,
    s7_rpt_sets,
    s7_rpt_syn,
    def_rpt_valid,
    def_rpt_vrf,
    def_rpt_err,
    def_rpt_syn,
    check_fault_valid,
    check_fault_bank,
    check_fault_set,
    check_fault_ways,
    s3_valid,
    s3_search,
    s3_op,
    s3_mask,
    s3_set,
    s3_raw,
    s3_family,
    s3_vrf,
    clear_req,
    scrub_rate,
    fault_pop,
    init_done,
    sweeping,
    fault_valid,
    fault_bank,
    fault_way,
    fault_set,
    fault_kind,
    fault_count,
    fault_lost,
    fault_overflow,
    report_dropped,
    cnt_dropped,
    cnt_scrub_pass,
    cnt_repair,
    cnt_stuck
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QUEUES = NUM_BANKS + 1;
  localparam DEF_QUEUE = NUM_BANKS;
  localparam QUEUE_BITS = $clog2(QUEUES);
  localparam DEF_KEY_BITS = VRF_BITS + 1;
  localparam FBANK_BITS = $clog2(NUM_BANKS + 2);
  localparam FAULT_COUNT_BITS = $clog2(FAULT_DEPTH + 1);
  localparam LOST_BITS = 16;
  localparam LOST_STEP_BITS = $clog2(2 * QUEUES + 3);
  localparam RESPONSE_DELAY = 7;
  localparam SWEEP_TAIL = 3;
  localparam OWED_BITS = 4;
  localparam [OWED_BITS-1:0] OWED_MAX = 4'd15;

  localparam [2:0] ST_SWEEP = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_READ = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;
  localparam [2:0] ST_SCRUB = 3'd5;

  input clk;
  input rst_n;
  output ecc_mq_valid;
  input ecc_mq_ready;
  output ecc_mq_last;
  output reg [MQ_BITS-1:0] ecc_mq_data;
  input mrsp_valid;
  input [AGENT_BITS-1:0] mrsp_agent;
  input [MOP_BITS-1:0] mrsp_op;
  // Only the row fields and the default entry of the response are used
  /* verilator lint_off UNUSEDSIGNAL */
  input [MR_BITS-1:0] mrsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input [NUM_BANKS-1:0] s7_rpt_valid;
  input [NUM_BANKS*WAYS-1:0] s7_rpt_corr;
  input [NUM_BANKS*WAYS-1:0] s7_rpt_unc;
  input [NUM_BANKS*SET_BITS-1:0] s7_rpt_sets;
  input [NUM_BANKS*WAYS*SYN_BITS-1:0] s7_rpt_syn;
  input [1:0] def_rpt_valid;
  input [VRF_BITS-1:0] def_rpt_vrf;
  input [3:0] def_rpt_err;
  input [2*DEF_SYN_BITS-1:0] def_rpt_syn;
  input check_fault_valid;
  input [BANK_BITS-1:0] check_fault_bank;
  input [SET_BITS-1:0] check_fault_set;
  input [WAYS-1:0] check_fault_ways;
  input s3_valid;
  input s3_search;
  input [MOP_BITS-1:0] s3_op;
  input [NUM_BANKS-1:0] s3_mask;
  input [SET_BITS-1:0] s3_set;
  input [WAYS-1:0] s3_raw;
  input s3_family;
  input [VRF_BITS-1:0] s3_vrf;
  input clear_req;
  input [31:0] scrub_rate;
  input fault_pop;
  output init_done;
  output sweeping;
  output fault_valid;
  output reg [4:0] fault_bank;
  output reg [7:0] fault_way;
  output reg [15:0] fault_set;
  output [FAULT_KIND_BITS-1:0] fault_kind;
  output [4:0] fault_count;
  output [15:0] fault_lost;
  output fault_overflow;
  output report_dropped;
  output cnt_dropped;
  output cnt_scrub_pass;
  output cnt_repair;
  output cnt_stuck;

  // Configuration limits
  generate
    if (VRF_BITS > SET_BITS || SET_BITS > 16 || FBANK_BITS > 5 || WAY_BITS > 8 || WAYS < 2)
    begin : g_bad_config
      // Default entries are swept and scrubbed by set number, so a VRF must
      // fit in a set index, and fault locations must fit the FAULT_HEAD fields.
      // The stuck lists keep the two default families in the place of ways.
      wtn_ecc_unsupported_configuration u_stop ();
    end
  endgenerate

  // Request
  reg [2:0] state_reg;
  reg req_valid_reg;
  reg req_last_reg;
  reg [MOP_BITS-1:0] req_op_reg;
  reg [NUM_BANKS-1:0] req_mask_reg;
  reg [SET_BITS-1:0] req_set_reg;
  reg req_initdef_reg;
  reg [ROW_BITS-1:0] row_reg;
  reg [WAYS-1:0] raw_reg;
  reg [WAYS-1:0] old_valid_reg;
  reg def_valid_reg;
  reg [NH_BITS-1:0] def_nh_reg;

  // Sweeps
  reg [SET_BITS-1:0] sweep_set_reg;
  reg sweep_initdef_reg;
  reg sweeping_reg;
  reg init_done_reg;
  reg [1:0] tail_reg;
  reg clear_pending_reg;

  // Row under repair and the one just finished
  reg cur_valid_reg;
  reg cur_is_def_reg;
  reg [BANK_BITS-1:0] cur_bank_reg;
  reg [SET_BITS-1:0] cur_set_reg;
  reg [DEF_KEY_BITS-1:0] cur_def_reg;
  reg [2:0] recent_count_reg;
  reg recent_is_def_reg;
  reg [BANK_BITS-1:0] recent_bank_reg;
  reg [SET_BITS-1:0] recent_set_reg;
  reg [DEF_KEY_BITS-1:0] recent_def_reg;
  reg [2:0] wait_reg;
  reg [QUEUE_BITS-1:0] last_queue_reg;

  // Faulty slots waiting for the fault queue
  reg [WAYS-1:0] add_ways_reg;
  reg [FBANK_BITS-1:0] add_bank_reg;
  reg [SET_BITS-1:0] add_set_reg;
  reg [FAULT_KIND_BITS-1:0] add_kind_reg;

  // Flush check faults waiting for the feed above
  reg [WAYS-1:0] check_ways_reg;
  reg [BANK_BITS-1:0] check_bank_reg;
  reg [SET_BITS-1:0] check_set_reg;

  // Scrub
  reg [31:0] scrub_timer_reg;
  reg [OWED_BITS-1:0] scrub_owed_reg;
  reg scrub_last_reg;
  reg [SET_BITS-1:0] scrub_set_reg;

  // Events
  reg report_dropped_reg;
  reg fault_overflow_reg;
  reg scrub_pass_reg;
  reg repair_reg;
  reg [LOST_BITS-1:0] fault_lost_reg;

  wire handshake;
  wire recent_valid;
  wire [NUM_BANKS-1:0] queue_push;
  wire [NUM_BANKS-1:0] queue_dup;
  wire [NUM_BANKS-1:0] queue_drop;
  wire [1:0] def_push;
  wire [1:0] def_dup;
  wire [1:0] def_drop;
  wire [NUM_BANKS-1:0] lost_drop;
  wire def_lost_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire def_lost_dup;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [QUEUES-1:0] queue_pop;
  wire [QUEUES-1:0] queue_head_valid;
  wire [NUM_BANKS*SET_BITS-1:0] bank_head_set;
  wire [DEF_KEY_BITS-1:0] def_head_key;
  wire [NUM_BANKS*WAYS-1:0] poison_hit;
  wire [1:0] def_poison_hit;
  wire fault_full;
  wire poison_full;
  wire add_lost;
  wire add_taken;
  wire add_hold;
  wire [NUM_BANKS*WAYS-1:0] stuck_hit;
  wire [1:0] def_stuck_hit;
  wire record_valid;
  reg [QUEUE_BITS-1:0] record_queue;
  reg [SET_BITS-1:0] record_set;
  reg [WAYS-1:0] record_ways;
  wire stuck_feed_valid;
  wire [FBANK_BITS-1:0] stuck_feed_bank;
  wire [WAY_BITS-1:0] stuck_feed_way;
  wire [SET_BITS-1:0] stuck_feed_set;
  wire stuck_take;
  wire [NUM_BANKS-1:0] stuck_lost_push;
  wire [NUM_BANKS*SET_BITS-1:0] stuck_lost_set;
  wire stuck_def_lost_push;
  wire [DEF_KEY_BITS-1:0] stuck_def_lost_key;
  wire [QUEUES-1:0] list_lost;
  wire fault_head_valid;
  wire [FBANK_BITS-1:0] fault_head_bank;
  wire [WAY_BITS-1:0] fault_head_way;
  wire [SET_BITS-1:0] fault_head_set;
  wire [FAULT_KIND_BITS-1:0] fault_head_kind;
  wire [FAULT_COUNT_BITS-1:0] fault_entries;
  wire sweep_start;
  wire repair_start;
  wire repair_wanted;
  wire scrub_start;
  wire scrub_tick;
  wire scrub_issue;
  wire scrub_owed;
  wire [1:0] def_err_seen;
  wire [1:0] def_busy;
  wire [1:0] def_lost;
  wire [2*DEF_KEY_BITS-1:0] def_rpt_key;
  wire [NUM_BANKS-1:0] bank_lost;
  reg [FBANK_BITS-1:0] cur_fault_bank;
  reg [LOST_STEP_BITS-1:0] lost_step;
  reg [QUEUE_BITS-1:0] pick_queue;
  reg [WAYS-1:0] add_pick;
  reg [WAY_BITS-1:0] add_way;
  reg [SET_BITS-1:0] rsp_vrf_set;
  reg [WAYS*MR_WAY_BITS-1:0] rsp_ways;
  reg [ROW_BITS-1:0] rsp_row;
  reg [WAYS-1:0] rsp_corr;
  reg [WAYS-1:0] rsp_unc;
  reg [WAYS-1:0] rsp_valid_bits;
  reg [WAYS-1:0] rsp_listed;
  reg [WAYS-1:0] rsp_stuck;
  reg [WAYS-1:0] stuck_way_pick;
  reg [FBANK_BITS-1:0] check_fault_bank_wide;
  wire check_feed;
  wire rsp_ok;
  wire [1:0] rsp_def_err;
  integer head_index;
  integer field_bank;
  integer lost_bank;
  integer lost_queue;
  integer pick_index;
  integer add_index;
  integer rsp_bank;
  integer rsp_way;
  integer pop_index;

  assign handshake    = req_valid_reg && ecc_mq_ready;
  assign recent_valid = (recent_count_reg != 3'd0);
  assign ecc_mq_valid = req_valid_reg;
  assign ecc_mq_last  = req_last_reg;
  assign init_done    = init_done_reg;
  assign sweeping     = sweeping_reg;

  // Request bundle
  always @* begin
    ecc_mq_data                         = {MQ_BITS{1'b0}};
    ecc_mq_data[MQ_OP_LSB+:MOP_BITS]    = req_op_reg;
    ecc_mq_data[MQ_FAMILY_LSB]          = cur_def_reg[VRF_BITS];
    ecc_mq_data[MQ_VRF_LSB+:VRF_BITS]   = cur_def_reg[VRF_BITS-1:0];
    ecc_mq_data[MQ_MASK_LSB+:NUM_BANKS] = req_mask_reg;
    for (field_bank = 0; field_bank < NUM_BANKS; field_bank = field_bank + 1) begin
      ecc_mq_data[MQ_SETS_LSB+field_bank*SET_BITS+:SET_BITS] = req_set_reg;
    end
    ecc_mq_data[MQ_ROW_LSB+:ROW_BITS] = row_reg;
    ecc_mq_data[MQ_RAW_LSB+:WAYS]     = raw_reg;
    ecc_mq_data[MQ_OLDV_LSB+:WAYS]    = old_valid_reg;
    ecc_mq_data[MQ_NH_LSB+:NH_BITS]   = def_nh_reg;
    ecc_mq_data[MQ_EVALID_LSB]        = def_valid_reg;
    ecc_mq_data[MQ_INITDEF_LSB]       = req_initdef_reg;
  end

  // Report intake. Slots issued before our last op can still report the
  // old row up to six cycles after it, so the finished row stays busy that long.
  assign def_rpt_key = {FAMILY_V6, def_rpt_vrf, FAMILY_V4, def_rpt_vrf};

  genvar gbank;
  generate
    for (gbank = 0; gbank < NUM_BANKS; gbank = gbank + 1) begin : g_bank
      wire [WAYS-1:0] corr;
      wire [WAYS-1:0] unc;
      wire [WAYS-1:0] fresh;
      wire [SET_BITS-1:0] set;
      wire busy;
      // Only a drop of a returned repeat is counted
      /* verilator lint_off UNUSEDSIGNAL */
      wire lost_dup;
      /* verilator lint_on UNUSEDSIGNAL */

      assign set = s7_rpt_sets[gbank*SET_BITS+:SET_BITS];
      assign corr = s7_rpt_valid[gbank] ? s7_rpt_corr[gbank*WAYS+:WAYS] : {WAYS{1'b0}};
      assign unc = s7_rpt_valid[gbank] ? s7_rpt_unc[gbank*WAYS+:WAYS] : {WAYS{1'b0}};
      assign fresh = (corr | unc) & ~poison_hit[gbank*WAYS+:WAYS] & ~stuck_hit[gbank*WAYS+:WAYS];
      assign busy  = (cur_valid_reg && !cur_is_def_reg && cur_bank_reg == gbank &&
                      cur_set_reg == set) ||
                     (recent_valid && !recent_is_def_reg && recent_bank_reg == gbank &&
                      recent_set_reg == set);
      assign bank_lost[gbank] = (|fresh) && !(|corr) && (fault_full || poison_full) &&
                                !busy && !queue_dup[gbank] && !sweeping_reg;
      assign queue_push[gbank] = (|fresh) && !bank_lost[gbank] && !busy && !sweeping_reg;

      wtn_ecc_queue #(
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
          .KEY_BITS      (SET_BITS),
          .PUSHES        (2)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (sweep_start),
          .push_valid({stuck_lost_push[gbank], queue_push[gbank]}),
          .push_key  ({stuck_lost_set[gbank*SET_BITS+:SET_BITS], set}),
          .push_dup  ({lost_dup, queue_dup[gbank]}),
          .push_drop ({lost_drop[gbank], queue_drop[gbank]}),
          .pop       (queue_pop[gbank]),
          .head_valid(queue_head_valid[gbank]),
          .head_key  (bank_head_set[gbank*SET_BITS+:SET_BITS])
      );
    end
  endgenerate

  // Both families of the reported VRF, IPv4 first, after a returned repeat
  genvar gfamily;
  generate
    for (gfamily = 0; gfamily < 2; gfamily = gfamily + 1) begin : g_family
      wire [DEF_KEY_BITS-1:0] key;
      wire [1:0] err;

      assign key = def_rpt_key[gfamily*DEF_KEY_BITS+:DEF_KEY_BITS];
      assign err = def_rpt_err[gfamily*2+:2];
      assign def_err_seen[gfamily] = def_rpt_valid[gfamily] && (err != ERR_NONE) &&
                                     !def_poison_hit[gfamily] && !def_stuck_hit[gfamily];
      assign def_busy[gfamily] = (cur_valid_reg && cur_is_def_reg && cur_def_reg == key) ||
                                 (recent_valid && recent_is_def_reg && recent_def_reg == key);
      assign def_lost[gfamily] = def_err_seen[gfamily] && (err == ERR_UNC) &&
                                 (fault_full || poison_full) && !def_busy[gfamily] &&
                                 !def_dup[gfamily];
      assign def_push[gfamily] = def_err_seen[gfamily] && !def_lost[gfamily] &&
                                 !def_busy[gfamily] && !sweeping_reg;
    end
  endgenerate

  wtn_ecc_queue #(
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
      .KEY_BITS      (DEF_KEY_BITS),
      .PUSHES        (3)
  ) u_def_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (sweep_start),
      .push_valid({def_push, stuck_def_lost_push}),
      .push_key  ({def_rpt_key, stuck_def_lost_key}),
      .push_dup  ({def_dup, def_lost_dup}),
      .push_drop ({def_drop, def_lost_drop}),
      .pop       (queue_pop[DEF_QUEUE]),
      .head_valid(queue_head_valid[DEF_QUEUE]),
      .head_key  (def_head_key)
  );

  // Reports ignored while the fault queue or the poison list is full, and
  // repeats that found the fault queue or their stuck list full
  always @* begin
    lost_step = {{(LOST_STEP_BITS - 1) {1'b0}}, def_lost[FAMILY_V4] && !sweeping_reg} +
                {{(LOST_STEP_BITS - 1) {1'b0}}, def_lost[FAMILY_V6] && !sweeping_reg};
    for (lost_bank = 0; lost_bank < NUM_BANKS; lost_bank = lost_bank + 1) begin
      lost_step = lost_step + {{(LOST_STEP_BITS - 1) {1'b0}}, bank_lost[lost_bank]};
    end
    for (lost_queue = 0; lost_queue < QUEUES; lost_queue = lost_queue + 1) begin
      lost_step = lost_step + {{(LOST_STEP_BITS - 1) {1'b0}}, list_lost[lost_queue]};
    end
    lost_step = lost_step + {{(LOST_STEP_BITS - 1) {1'b0}}, add_lost};
  end

  // Round-robin choice of the next queue, starting after the last one served
  always @* begin
    pick_queue = {QUEUE_BITS{1'b0}};
    for (pick_index = QUEUES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (queue_head_valid[pick_index]) begin
        pick_queue = pick_index[QUEUE_BITS-1:0];
      end
    end
    for (pick_index = QUEUES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (queue_head_valid[pick_index] && (pick_index > last_queue_reg)) begin
        pick_queue = pick_index[QUEUE_BITS-1:0];
      end
    end
  end

  // Fault queue and poison list
  always @* begin
    add_pick = {WAYS{1'b0}};
    add_way  = {WAY_BITS{1'b0}};
    for (add_index = WAYS - 1; add_index >= 0; add_index = add_index - 1) begin
      if (add_ways_reg[add_index]) begin
        add_pick            = {WAYS{1'b0}};
        add_pick[add_index] = 1'b1;
        add_way             = add_index[WAY_BITS-1:0];
      end
    end
  end

  wtn_ecc_fault #(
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
      .FBANK_BITS    (FBANK_BITS)
  ) u_fault (
      .clk           (clk),
      .rst_n         (rst_n),
      .poison_clear  (sweep_start),
      .add_valid     (|add_ways_reg),
      .add_bank      (add_bank_reg),
      .add_way       (add_way),
      .add_set       (add_set_reg),
      .add_kind      (add_kind_reg),
      .add_lost      (add_lost),
      .add_taken     (add_taken),
      .fault_pop     (fault_pop),
      .head_valid    (fault_head_valid),
      .head_bank     (fault_head_bank),
      .head_way      (fault_head_way),
      .head_set      (fault_head_set),
      .head_kind     (fault_head_kind),
      .fault_count   (fault_entries),
      .fault_full    (fault_full),
      .poison_full   (poison_full),
      .rpt_sets      (s7_rpt_sets),
      .poison_hit    (poison_hit),
      .def_vrf       (def_rpt_vrf),
      .def_poison_hit(def_poison_hit),
      .s3_valid      (s3_valid),
      .s3_search     (s3_search),
      .s3_op         (s3_op),
      .s3_mask       (s3_mask),
      .s3_set        (s3_set),
      .s3_raw        (s3_raw),
      .s3_family     (s3_family),
      .s3_vrf        (s3_vrf)
  );

  assign fault_valid = fault_head_valid;
  assign fault_count = fault_entries;
  assign fault_kind  = fault_head_kind;

  always @* begin
    fault_bank                 = 5'd0;
    fault_bank[FBANK_BITS-1:0] = fault_head_bank;
    fault_way                  = 8'd0;
    fault_way[WAY_BITS-1:0]    = fault_head_way;
    fault_set                  = 16'd0;
    fault_set[SET_BITS-1:0]    = fault_head_set;
  end

  // Repair response, taken for the bank under repair
  assign rsp_ok = mrsp_valid && (mrsp_agent == AGENT_ECC) &&
                  (mrsp_op == (cur_is_def_reg ? MOP_DEF_READ : MOP_READ_SETS));
  assign rsp_def_err = mrsp_data[MR_DEF_ERR_LSB+:2];

  always @* begin
    rsp_ways   = {WAYS * MR_WAY_BITS{1'b0}};
    rsp_listed = {WAYS{1'b0}};
    rsp_stuck  = {WAYS{1'b0}};
    for (rsp_bank = 0; rsp_bank < NUM_BANKS; rsp_bank = rsp_bank + 1) begin
      if (cur_bank_reg == rsp_bank[BANK_BITS-1:0]) begin
        rsp_ways   = mrsp_data[rsp_bank*WAYS*MR_WAY_BITS+:WAYS*MR_WAY_BITS];
        rsp_listed = poison_hit[rsp_bank*WAYS+:WAYS];
        rsp_stuck  = stuck_hit[rsp_bank*WAYS+:WAYS];
      end
    end
    for (rsp_way = 0; rsp_way < WAYS; rsp_way = rsp_way + 1) begin
      rsp_row[rsp_way*SLOT_BITS+:SLOT_BITS] = {
        rsp_ways[rsp_way*MR_WAY_BITS+MR_WAY_CHK_LSB+:SLOT_CHECK_BITS],
        rsp_ways[rsp_way*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS]
      };
      rsp_corr[rsp_way] = (rsp_ways[rsp_way*MR_WAY_BITS+MR_WAY_ERR_LSB+:2] == ERR_CORR);
      rsp_unc[rsp_way] = (rsp_ways[rsp_way*MR_WAY_BITS+MR_WAY_ERR_LSB+:2] == ERR_UNC);
      rsp_valid_bits[rsp_way] = rsp_ways[rsp_way*MR_WAY_BITS+MR_WAY_DATA_LSB+SLOT_VALID_BIT];
    end
    rsp_vrf_set = {SET_BITS{1'b0}};
    rsp_vrf_set[VRF_BITS-1:0] = cur_def_reg[VRF_BITS-1:0];
    cur_fault_bank = {FBANK_BITS{1'b0}};
    cur_fault_bank[BANK_BITS-1:0] = cur_bank_reg;
    check_fault_bank_wide = {FBANK_BITS{1'b0}};
    check_fault_bank_wide[BANK_BITS-1:0] = check_bank_reg;
    if (cur_is_def_reg) begin
      cur_fault_bank = NUM_BANKS[FBANK_BITS-1:0] +
                       {{(FBANK_BITS - 1) {1'b0}}, cur_def_reg[VRF_BITS]};
    end
  end

  // Slots corrected by this repair, remembered by wtn_ecc_stuck
  always @* begin
    record_queue = {QUEUE_BITS{1'b0}};
    record_queue[BANK_BITS-1:0] = cur_bank_reg;
    record_set = cur_set_reg;
    record_ways = rsp_corr & ~rsp_listed & ~rsp_stuck;
    if (cur_is_def_reg) begin
      record_queue = DEF_QUEUE[QUEUE_BITS-1:0];
      record_set = rsp_vrf_set;
      record_ways = {WAYS{1'b0}};
      record_ways[0] = !cur_def_reg[VRF_BITS] && (rsp_def_err == ERR_CORR) &&
                       !def_stuck_hit[FAMILY_V4];
      record_ways[1] = cur_def_reg[VRF_BITS] && (rsp_def_err == ERR_CORR) &&
                       !def_stuck_hit[FAMILY_V6];
    end
    stuck_way_pick = {WAYS{1'b0}};
    stuck_way_pick[stuck_feed_way] = 1'b1;
  end

  assign record_valid = (state_reg == ST_WAIT) && (wait_reg == 3'd0) && rsp_ok && (|record_ways);

  wtn_ecc_stuck #(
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
      .FBANK_BITS    (FBANK_BITS)
  ) u_stuck (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (sweep_start || sweeping_reg),
      .rpt_valid     (s7_rpt_valid),
      .rpt_corr      (s7_rpt_corr),
      .rpt_sets      (s7_rpt_sets),
      .rpt_syn       (s7_rpt_syn),
      .poison_hit    (poison_hit),
      .def_rpt_valid (def_rpt_valid),
      .def_rpt_vrf   (def_rpt_vrf),
      .def_rpt_err   (def_rpt_err),
      .def_rpt_syn   (def_rpt_syn),
      .def_poison_hit(def_poison_hit),
      .stuck_hit     (stuck_hit),
      .def_stuck_hit (def_stuck_hit),
      .record_valid  (record_valid),
      .record_queue  (record_queue),
      .record_set    (record_set),
      .record_ways   (record_ways),
      .issue         (handshake),
      .s3_valid      (s3_valid),
      .s3_search     (s3_search),
      .s3_op         (s3_op),
      .s3_mask       (s3_mask),
      .s3_set        (s3_set),
      .s3_raw        (s3_raw),
      .s3_family     (s3_family),
      .s3_vrf        (s3_vrf),
      .feed_valid    (stuck_feed_valid),
      .feed_bank     (stuck_feed_bank),
      .feed_way      (stuck_feed_way),
      .feed_set      (stuck_feed_set),
      .feed_take     (stuck_take),
      .add_valid     (|add_ways_reg),
      .add_kind      (add_kind_reg),
      .add_bank      (add_bank_reg),
      .add_way       (add_way),
      .add_set       (add_set_reg),
      .add_taken     (add_taken),
      .lost_push     (stuck_lost_push),
      .lost_set      (stuck_lost_set),
      .def_lost_push (stuck_def_lost_push),
      .def_lost_key  (stuck_def_lost_key),
      .list_lost     (list_lost),
      .cnt_stuck     (cnt_stuck)
  );

  // Control, with scrub and repair taking turns while both wait
  assign scrub_tick = (scrub_rate != 32'd0) && (scrub_timer_reg == 32'd0);
  assign scrub_issue = (state_reg == ST_SCRUB) && handshake;
  assign scrub_owed = (scrub_owed_reg != {OWED_BITS{1'b0}});
  assign check_feed = (|check_ways_reg) && !(|add_ways_reg) && (state_reg != ST_WAIT);
  assign stuck_take = stuck_feed_valid && !(|add_ways_reg) && !(|check_ways_reg) &&
                      (state_reg != ST_WAIT);
  assign add_hold = (|add_ways_reg) && (add_kind_reg != FAULT_STUCK);
  assign repair_wanted = |queue_head_valid;
  assign sweep_start = (state_reg == ST_IDLE) && clear_pending_reg && !(|add_ways_reg);
  assign repair_start  = (state_reg == ST_IDLE) && !clear_pending_reg && !add_hold &&
                         repair_wanted && (!scrub_owed || scrub_last_reg);
  assign scrub_start   = (state_reg == ST_IDLE) && !clear_pending_reg && scrub_owed &&
                         !(repair_wanted && scrub_last_reg);

  always @* begin
    queue_pop = {QUEUES{1'b0}};
    for (pop_index = 0; pop_index < QUEUES; pop_index = pop_index + 1) begin
      if (repair_start && pick_queue == pop_index[QUEUE_BITS-1:0]) begin
        queue_pop[pop_index] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg                     <= ST_SWEEP;
      req_valid_reg                 <= 1'b0;
      req_last_reg                  <= 1'b0;
      req_op_reg                    <= MOP_NOP;
      sweep_set_reg                 <= {SET_BITS{1'b0}};
      sweep_initdef_reg             <= 1'b1;
      sweeping_reg                  <= 1'b1;
      init_done_reg                 <= 1'b0;
      tail_reg                      <= 2'd0;
      clear_pending_reg             <= 1'b0;
      cur_valid_reg                 <= 1'b0;
      {cur_is_def_reg, cur_def_reg} <= {(DEF_KEY_BITS + 1) {1'b0}};
      recent_count_reg              <= 3'd0;
      wait_reg                      <= 3'd0;
      last_queue_reg                <= {QUEUE_BITS{1'b0}};
      add_ways_reg                  <= {WAYS{1'b0}};
      add_kind_reg                  <= FAULT_UNCORR;
      check_ways_reg                <= {WAYS{1'b0}};
      scrub_timer_reg               <= 32'd0;
      scrub_owed_reg                <= {OWED_BITS{1'b0}};
      scrub_last_reg                <= 1'b0;
      scrub_set_reg                 <= {SET_BITS{1'b0}};
      repair_reg                    <= 1'b0;
      scrub_pass_reg                <= 1'b0;
    end else begin
      repair_reg     <= 1'b0;
      scrub_pass_reg <= 1'b0;

      if (clear_req) begin
        clear_pending_reg <= 1'b1;
      end

      if (recent_valid) begin
        recent_count_reg <= recent_count_reg - 3'd1;
      end

      // Sweep end
      if (tail_reg != 2'd0) begin
        tail_reg <= tail_reg - 2'd1;
        if (tail_reg == 2'd1) begin
          sweeping_reg  <= 1'b0;
          init_done_reg <= 1'b1;
        end
      end

      // Fault queue feed, one slot per cycle. A flush check fault or a stuck
      // slot waits while a repair read is out, whose end loads the feed itself.
      if (|add_ways_reg) begin
        add_ways_reg <= add_ways_reg & ~add_pick;
      end else if (check_feed) begin
        add_ways_reg <= check_ways_reg;
        add_bank_reg <= check_fault_bank_wide;
        add_set_reg  <= check_set_reg;
        add_kind_reg <= FAULT_FLUSH;
      end else if (stuck_take) begin
        add_ways_reg <= stuck_way_pick;
        add_bank_reg <= stuck_feed_bank;
        add_set_reg  <= stuck_feed_set;
        add_kind_reg <= FAULT_STUCK;
      end

      if (check_fault_valid) begin
        check_ways_reg <= check_fault_ways;
        check_bank_reg <= check_fault_bank;
        check_set_reg  <= check_fault_set;
      end else if (check_feed) begin
        check_ways_reg <= {WAYS{1'b0}};
      end

      // Scrub ticks owed. A tick that finds the count at its limit is lost,
      // and the sweeps owe nothing because they rewrite every row.
      if (scrub_rate == 32'd0) begin
        scrub_timer_reg <= 32'd0;
      end else if (scrub_tick) begin
        scrub_timer_reg <= scrub_rate - 32'd1;
      end else begin
        scrub_timer_reg <= scrub_timer_reg - 32'd1;
      end

      if (scrub_rate == 32'd0 || sweeping_reg) begin
        scrub_owed_reg <= {OWED_BITS{1'b0}};
      end else if (scrub_tick && !scrub_issue && scrub_owed_reg != OWED_MAX) begin
        scrub_owed_reg <= scrub_owed_reg + 1'b1;
      end else if (!scrub_tick && scrub_issue && scrub_owed) begin
        scrub_owed_reg <= scrub_owed_reg - 1'b1;
      end

      case (state_reg)
        ST_SWEEP: begin
          if (!req_valid_reg) begin
            req_valid_reg   <= 1'b1;
            req_last_reg    <= 1'b0;
            req_op_reg      <= MOP_INIT_ROW;
            req_mask_reg    <= {NUM_BANKS{1'b1}};
            req_set_reg     <= {SET_BITS{1'b0}};
            req_initdef_reg <= sweep_initdef_reg;
            sweep_set_reg   <= {SET_BITS{1'b0}};
          end else if (ecc_mq_ready) begin
            if (req_op_reg == MOP_OVF_CLEAR) begin
              req_valid_reg <= 1'b0;
              req_last_reg  <= 1'b0;
              tail_reg      <= SWEEP_TAIL[1:0];
              state_reg     <= ST_IDLE;
            end else if (sweep_set_reg == {SET_BITS{1'b1}}) begin
              req_op_reg      <= MOP_OVF_CLEAR;
              req_last_reg    <= 1'b1;
              req_initdef_reg <= 1'b0;
            end else begin
              sweep_set_reg <= sweep_set_reg + 1'b1;
              req_set_reg   <= sweep_set_reg + 1'b1;
            end
          end
        end

        ST_IDLE: begin
          if (sweep_start) begin
            clear_pending_reg <= 1'b0;
            sweep_initdef_reg <= 1'b0;
            sweeping_reg      <= 1'b1;
            tail_reg          <= 2'd0;
            state_reg         <= ST_SWEEP;
          end else if (|queue_pop) begin
            cur_valid_reg  <= 1'b1;
            scrub_last_reg <= 1'b0;
            last_queue_reg <= pick_queue;
            req_valid_reg  <= 1'b1;
            req_last_reg   <= 1'b0;
            if (queue_pop[DEF_QUEUE]) begin
              cur_is_def_reg <= 1'b1;
              cur_def_reg    <= def_head_key;
              req_op_reg     <= MOP_DEF_READ;
              req_mask_reg   <= {NUM_BANKS{1'b0}};
            end else begin
              cur_is_def_reg <= 1'b0;
              cur_bank_reg   <= pick_queue[BANK_BITS-1:0];
              req_op_reg     <= MOP_READ_SETS;
              req_mask_reg   <= {NUM_BANKS{1'b0}};
              for (head_index = 0; head_index < NUM_BANKS; head_index = head_index + 1) begin
                if (pick_queue == head_index[QUEUE_BITS-1:0]) begin
                  cur_set_reg              <= bank_head_set[head_index*SET_BITS+:SET_BITS];
                  req_set_reg              <= bank_head_set[head_index*SET_BITS+:SET_BITS];
                  req_mask_reg[head_index] <= 1'b1;
                end
              end
            end
            state_reg <= ST_READ;
          end else if (scrub_start) begin
            scrub_last_reg <= 1'b1;
            req_valid_reg  <= 1'b1;
            req_last_reg   <= 1'b1;
            req_op_reg     <= MOP_READ_SETS;
            req_mask_reg   <= {NUM_BANKS{1'b1}};
            req_set_reg    <= scrub_set_reg;
            state_reg      <= ST_SCRUB;
          end
        end

        ST_READ: begin
          if (ecc_mq_ready) begin
            req_valid_reg <= 1'b0;
            wait_reg      <= RESPONSE_DELAY[2:0] - 3'd1;
            state_reg     <= ST_WAIT;
          end
        end

        // The response is picked by its delay, not by its op, because a scrub
        // read issued just before ours answers one cycle earlier.
        ST_WAIT: begin
          if (wait_reg != 3'd0) begin
            wait_reg <= wait_reg - 3'd1;
          end else begin
            req_valid_reg <= 1'b1;
            req_last_reg  <= 1'b1;
            state_reg     <= ST_FINISH;
            add_bank_reg  <= cur_fault_bank;
            add_kind_reg  <= FAULT_UNCORR;

            // With nothing to correct we still owe the scheduler a last op
            // to release the grant, so a NOP ends the transaction.
            req_op_reg    <= MOP_NOP;
            if (cur_is_def_reg) begin
              if (rsp_ok && (|record_ways)) begin
                req_op_reg <= MOP_DEF_WRITE;
              end
              if (rsp_ok && rsp_def_err == ERR_UNC) begin
                add_ways_reg <= {{(WAYS - 1) {1'b0}}, 1'b1};
              end
              add_set_reg <= rsp_vrf_set;
            end else begin
              if (rsp_ok && (|record_ways)) begin
                req_op_reg <= MOP_WRITE_ROW;
              end
              if (rsp_ok) begin
                add_ways_reg <= rsp_unc;
              end
              add_set_reg <= cur_set_reg;
            end
          end
        end

        ST_FINISH: begin
          if (ecc_mq_ready) begin
            req_valid_reg     <= 1'b0;
            req_last_reg      <= 1'b0;
            cur_valid_reg     <= 1'b0;
            recent_count_reg  <= RESPONSE_DELAY[2:0] - 3'd1;
            recent_is_def_reg <= cur_is_def_reg;
            recent_bank_reg   <= cur_bank_reg;
            recent_set_reg    <= cur_set_reg;
            recent_def_reg    <= cur_def_reg;
            repair_reg        <= (req_op_reg != MOP_NOP);
            state_reg         <= ST_IDLE;
          end
        end

        ST_SCRUB: begin
          if (ecc_mq_ready) begin
            req_valid_reg  <= 1'b0;
            req_last_reg   <= 1'b0;
            scrub_set_reg  <= scrub_set_reg + 1'b1;
            scrub_pass_reg <= (scrub_set_reg == {SET_BITS{1'b1}});
            state_reg      <= ST_IDLE;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Repair data, taken with the response
  always @(posedge clk) begin
    if (state_reg == ST_WAIT && wait_reg == 3'd0) begin
      row_reg       <= rsp_row;
      raw_reg       <= rsp_unc | rsp_listed;
      old_valid_reg <= rsp_valid_bits;
      def_valid_reg <= mrsp_data[MR_DEF_VALID];
      def_nh_reg    <= mrsp_data[MR_DEF_NH_LSB+:NH_BITS];
    end
  end

  // Events and the lost-fault count
  always @(posedge clk) begin
    if (!rst_n) begin
      report_dropped_reg <= 1'b0;
      fault_overflow_reg <= 1'b0;
      fault_lost_reg     <= {LOST_BITS{1'b0}};
    end else begin
      report_dropped_reg <= (|queue_drop) || (|def_drop) || (|lost_drop) || def_lost_drop;
      fault_overflow_reg <= add_lost;
      if ({1'b0, fault_lost_reg} + {{(LOST_BITS + 1 - LOST_STEP_BITS) {1'b0}}, lost_step} >
          {1'b0, {LOST_BITS{1'b1}}}) begin
        fault_lost_reg <= {LOST_BITS{1'b1}};
      end else begin
        fault_lost_reg <= fault_lost_reg + {{(LOST_BITS - LOST_STEP_BITS) {1'b0}}, lost_step};
      end
    end
  end

  assign fault_overflow = fault_overflow_reg;
  assign fault_lost     = fault_lost_reg;
  assign report_dropped = report_dropped_reg;
  assign cnt_dropped    = report_dropped_reg;
  assign cnt_scrub_pass = scrub_pass_reg;
  assign cnt_repair     = repair_reg;

endmodule
