// wtn_ecc unit testbench against a slot scheduler and a behavioural memory
module tb_ecc #(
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
);
  `include "wtn_defs.vh"

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int REPAIR_BOUND = 4096;
  localparam int NO_GRANT = 0;
  localparam int ECC_GRANT = 1;
  localparam int OTHER_GRANT = 2;
  localparam int SEARCH_OFF = 0;
  localparam int SEARCH_FULL = 1;
  localparam int FBANK_DEF = NUM_BANKS;

  // Slot in flight, with the reads it made at cycle 3
  typedef struct {
    bit valid;
    bit search;
    int issue;
    bit [AGENT_BITS-1:0] agent;
    bit [MOP_BITS-1:0] op;
    bit last;
    logic [MQ_BITS-1:0] data;
    logic [NUM_BANKS*SET_BITS-1:0] sets;
    bit def_on;
    bit def_family;
    bit [VRF_BITS-1:0] def_vrf;
    logic [NUM_BANKS-1:0] rpt_valid;
    logic [NUM_BANKS*WAYS-1:0] rpt_corr;
    logic [NUM_BANKS*WAYS-1:0] rpt_unc;
    logic [NUM_BANKS*WAYS*SYN_BITS-1:0] rpt_syn;
    bit [1:0] def_rpt_valid;
    bit [VRF_BITS-1:0] def_rpt_vrf;
    bit [3:0] def_rpt_err;
    bit [2*DEF_SYN_BITS-1:0] def_rpt_syn;
    logic [MR_BITS-1:0] rsp;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic ecc_mq_valid;
  logic ecc_mq_ready;
  logic ecc_mq_last;
  logic [MQ_BITS-1:0] ecc_mq_data;
  logic mrsp_valid;
  logic [AGENT_BITS-1:0] mrsp_agent;
  logic [MOP_BITS-1:0] mrsp_op;
  logic [MR_BITS-1:0] mrsp_data;
  logic [NUM_BANKS-1:0] s7_rpt_valid;
  logic [NUM_BANKS*WAYS-1:0] s7_rpt_corr;
  logic [NUM_BANKS*WAYS-1:0] s7_rpt_unc;
  logic [NUM_BANKS*SET_BITS-1:0] s7_rpt_sets;
  logic [NUM_BANKS*WAYS*SYN_BITS-1:0] s7_rpt_syn;
  logic [1:0] def_rpt_valid;
  logic [VRF_BITS-1:0] def_rpt_vrf;
  logic [3:0] def_rpt_err;
  logic [2*DEF_SYN_BITS-1:0] def_rpt_syn;
  logic s3_valid;
  logic s3_search;
  logic [MOP_BITS-1:0] s3_op;
  logic [NUM_BANKS-1:0] s3_mask;
  logic [SET_BITS-1:0] s3_set;
  logic [WAYS-1:0] s3_raw;
  logic s3_family;
  logic [VRF_BITS-1:0] s3_vrf;
  logic clear_req = 1'b0;
  logic [31:0] scrub_rate = 32'd0;
  logic fault_pop = 1'b0;
  logic check_fault_valid = 1'b0;
  logic [BANK_BITS-1:0] check_fault_bank = '0;
  logic [SET_BITS-1:0] check_fault_set = '0;
  logic [WAYS-1:0] check_fault_ways = '0;
  logic init_done;
  logic sweeping;
  logic fault_valid;
  logic [4:0] fault_bank;
  logic [7:0] fault_way;
  logic [15:0] fault_set;
  logic [FAULT_KIND_BITS-1:0] fault_kind;
  logic [4:0] fault_count;
  logic [15:0] fault_lost;
  logic fault_overflow;
  logic report_dropped;
  logic cnt_dropped;
  logic cnt_scrub_pass;
  logic cnt_repair;
  logic cnt_stuck;

  wtn_ecc #(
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
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ecc_mq_valid  (ecc_mq_valid),
      .ecc_mq_ready  (ecc_mq_ready),
      .ecc_mq_last   (ecc_mq_last),
      .ecc_mq_data   (ecc_mq_data),
      .mrsp_valid    (mrsp_valid),
      .mrsp_agent    (mrsp_agent),
      .mrsp_op       (mrsp_op),
      .mrsp_data     (mrsp_data),
      .s7_rpt_valid  (s7_rpt_valid),
      .s7_rpt_corr   (s7_rpt_corr),
      .s7_rpt_unc    (s7_rpt_unc),
      .s7_rpt_sets   (s7_rpt_sets),
      .s7_rpt_syn    (s7_rpt_syn),
      .def_rpt_valid (def_rpt_valid),
      .def_rpt_vrf   (def_rpt_vrf),
      .def_rpt_err   (def_rpt_err),
      .def_rpt_syn   (def_rpt_syn),
      .check_fault_valid(check_fault_valid),
      .check_fault_bank (check_fault_bank),
      .check_fault_set  (check_fault_set),
      .check_fault_ways (check_fault_ways),
      .s3_valid      (s3_valid),
      .s3_search     (s3_search),
      .s3_op         (s3_op),
      .s3_mask       (s3_mask),
      .s3_set        (s3_set),
      .s3_raw        (s3_raw),
      .s3_family     (s3_family),
      .s3_vrf        (s3_vrf),
      .clear_req     (clear_req),
      .scrub_rate    (scrub_rate),
      .fault_pop     (fault_pop),
      .init_done     (init_done),
      .sweeping      (sweeping),
      .fault_valid   (fault_valid),
      .fault_bank    (fault_bank),
      .fault_way     (fault_way),
      .fault_set     (fault_set),
      .fault_kind    (fault_kind),
      .fault_count   (fault_count),
      .fault_lost    (fault_lost),
      .fault_overflow(fault_overflow),
      .report_dropped(report_dropped),
      .cnt_dropped   (cnt_dropped),
      .cnt_scrub_pass(cnt_scrub_pass),
      .cnt_repair    (cnt_repair),
      .cnt_stuck     (cnt_stuck)
  );

  // Memory model
  logic [63:0] mem_data[NUM_BANKS][SETS][WAYS];
  logic [7:0] mem_check[NUM_BANKS][SETS][WAYS];
  bit [1:0] mem_err[NUM_BANKS][SETS][WAYS];
  bit def_valid[2][VRFS];
  bit [NH_BITS-1:0] def_nh[2][VRFS];
  bit [1:0] def_err[2][VRFS];

  // Scoreboard
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int init_rows[SETS];
  int init_defs[SETS];
  int ovf_clears = 0;
  int last_clear_issue = -1;
  int repair_reads[string];
  int repair_writes[string];
  int first_report[string];

  // Slots in the poison list
  bit listed[string];

  // Hamming syndrome of each slot and default entry, reported with a
  // correctable error. A write of a healthy slot moves it on, so a later flip
  // never names the bit that repair last corrected by chance.
  bit [SYN_BITS-1:0] mem_syn[NUM_BANKS][SETS][WAYS];
  bit [DEF_SYN_BITS-1:0] def_syn[2][VRFS];

  // Stuck slots by slot id, each with the syndrome of its stuck bit. A stuck
  // slot reads correctable with that syndrome after every write.
  localparam int DEF_QUEUE = NUM_BANKS;
  localparam int DEF_ID_BASE = NUM_BANKS * SETS * WAYS;
  bit [SYN_BITS-1:0] stuck[int];

  // Slots we expect in the stuck lists, with their listed syndrome
  bit [SYN_BITS-1:0] stuck_listed[int];

  // Model of the stuck-slot rule: the last RECENT_DEPTH corrected slots of
  // each repair queue with the issue cycle of the repair write and the
  // syndrome it corrected, forgotten on an update. Every correctable report
  // is classed against it when it reaches the ecc agent in cycle 7.
  int model_repair[int];
  bit [SYN_BITS-1:0] model_syn[int];
  int model_recent[NUM_BANKS+1][$];
  int seen_repeat[int];
  int seen_flight[int];
  int seen_ignored[int];

  // Stuck window, 4,096 cycles at full size and 512 at the reduced size. A
  // report of a read made up to 7/8 of it after the repair write is a repeat,
  // one made more than the window after it is a fresh flip, and one in
  // between may go either way. A slot that has repeated waits for the fault
  // queue and stops ageing until it is listed or repaired.
  localparam int WINDOW = (SET_BITS == 3) ? 512 : 4096;
  localparam int WINDOW_SURE = WINDOW / 8 * 7;
  localparam int TICK_PERIOD = WINDOW / 8;
  bit model_waiting[int];
  bit band_open[int];
  int band_reports = 0;
  int band_repaired = 0;
  int band_listed = 0;

  // Class and age of every report of one watched slot, by the read's issue cycle
  int watch_id = -1;
  string watch_class[int];
  int watch_age[int];
  int last_write[int];
  int stuck_events = 0;
  int repair_count[int];
  int repair_read_count[int];

  // Probe search of one row at a set offset from its repair write
  bit probe_on = 1'b0;
  int probe_bank = 0;
  int probe_set = 0;
  int probe_offset = 0;
  int probe_read = -1;
  int probe_search = -1;

  // Timed search of one row, the first search issued at or after a cycle
  bit timed_on = 1'b0;
  int timed_bank = 0;
  int timed_set = 0;
  int timed_at = 0;
  int timed_issue = -1;

  function automatic int slot_id(int bank, int set, int way);
    return (bank * SETS + set) * WAYS + way;
  endfunction

  function automatic int def_id(int family, int vrf);
    return DEF_ID_BASE + family * VRFS + vrf;
  endfunction

  function automatic int queue_of(int id);
    return id >= DEF_ID_BASE ? DEF_QUEUE : id / (SETS * WAYS);
  endfunction

  function automatic int count_of(const ref int counts[int], input int id);
    return counts.exists(id) ? counts[id] : 0;
  endfunction

  function automatic string way_key(int bank, int set, int way);
    return $sformatf("bank %0d set %0d way %0d", bank, set, way);
  endfunction
  int worst_repair = 0;
  int worst_def_repair = 0;
  int def_writes = 0;
  int nops = 0;
  int repair_events = 0;
  int drop_events = 0;
  int drop_irq_events = 0;
  int overflow_events = 0;
  int pass_events = 0;
  int scrub_times[$];
  int scrub_sets[$];
  int init_done_rise = -1;
  int last_scrub_set = -1;
  bit squeeze_armed = 1'b0;
  bit squeeze_active = 1'b0;
  int squeeze_vrf = 0;
  int squeeze_issue = -1;
  int squeeze_index = 0;
  int squeeze_family[$];
  int squeeze_vrfs[$];
  int pass_times[$];

  // Model of the scrub ticks owed, from the rule in the specification
  localparam int OWED_LIMIT = 15;
  int model_timer = 0;
  int model_owed = 0;
  int model_lost = 0;
  int model_ticks = 0;
  int model_reads = 0;
  int tick_times[$];
  int worst_lag = 0;
  bit reset_seen = 1'b0;

  // Scheduler model
  int grant = NO_GRANT;
  int since_maint = 0;
  int search_mode = SEARCH_OFF;
  logic [NUM_BANKS*SET_BITS-1:0] search_sets;
  bit search_random = 1'b1;
  bit search_def_on = 1'b0;
  bit storm = 1'b0;
  logic [NUM_BANKS-1:0] search_fixed = '0;
  bit search_def_family = 1'b0;
  bit [VRF_BITS-1:0] search_def_vrf = '0;
  slot_t other_ops[$];
  slot_t pipe[1:7];
  bit search_waiting;
  bit ecc_can;
  bit other_can;
  bit maint_slot;

  function automatic string row_key(int bank, int set);
    return $sformatf("%0d/%0d", bank, set);
  endfunction

  function automatic string def_key(int family, int vrf);
    return $sformatf("def%0d/%0d", family, vrf);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  always_comb begin
    search_waiting = (search_mode != SEARCH_OFF) && init_done && !sweeping;
    ecc_can = ecc_mq_valid && (grant == ECC_GRANT || grant == NO_GRANT);
    other_can = (other_ops.size() != 0) && (grant == OTHER_GRANT || (grant == NO_GRANT && !ecc_mq_valid));
    maint_slot = (ecc_can || other_can) && (!search_waiting || since_maint >= MAINT_PERIOD - 1);
    ecc_mq_ready = maint_slot && ecc_can;
  end

  // Cycle-3 snoop and cycle-7 outputs from the slots in flight
  always_comb begin
    s3_valid = pipe[3].valid;
    s3_search = pipe[3].search;
    s3_op = pipe[3].op;
    s3_mask = pipe[3].data[MQ_MASK_LSB+:NUM_BANKS];
    s3_set = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (pipe[3].data[MQ_MASK_LSB+bank])
        s3_set = pipe[3].data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS];
    end
    s3_raw = pipe[3].data[MQ_RAW_LSB+:WAYS];
    s3_family = pipe[3].data[MQ_FAMILY_LSB];
    s3_vrf = pipe[3].data[MQ_VRF_LSB+:VRF_BITS];
    mrsp_valid = pipe[7].valid && !pipe[7].search;
    mrsp_agent = pipe[7].agent;
    mrsp_op = pipe[7].op;
    mrsp_data = pipe[7].rsp;
    s7_rpt_valid = pipe[7].valid ? pipe[7].rpt_valid : '0;
    s7_rpt_corr = pipe[7].rpt_corr;
    s7_rpt_unc = pipe[7].rpt_unc;
    s7_rpt_sets = pipe[7].sets;
    s7_rpt_syn = pipe[7].rpt_syn;
    def_rpt_valid = pipe[7].valid ? pipe[7].def_rpt_valid : 2'b00;
    def_rpt_vrf = pipe[7].def_rpt_vrf;
    def_rpt_err = pipe[7].def_rpt_err;
    def_rpt_syn = pipe[7].def_rpt_syn;
  end

  // Read one bank row into the report and the response
  task automatic read_row(inout slot_t slot, input int bank, input int set);
    for (int way = 0; way < WAYS; way++) begin
      int position = (bank * WAYS + way) * MR_WAY_BITS;
      slot.rsp[position+MR_WAY_DATA_LSB+:64] = mem_data[bank][set][way];
      slot.rsp[position+MR_WAY_CHK_LSB+:8] = mem_check[bank][set][way];
      slot.rsp[position+MR_WAY_ERR_LSB+:2] = mem_err[bank][set][way];
      slot.rpt_corr[bank*WAYS+way] = (mem_err[bank][set][way] == ERR_CORR);
      slot.rpt_unc[bank*WAYS+way] = (mem_err[bank][set][way] == ERR_UNC);

      // The syndrome means nothing without a correctable error, so it is random then
      slot.rpt_syn[(bank*WAYS+way)*SYN_BITS+:SYN_BITS] =
          mem_err[bank][set][way] == ERR_CORR ? mem_syn[bank][set][way] : SYN_BITS'($urandom);
      if (mem_err[bank][set][way] != ERR_NONE && !listed_bit(
              slot_id(bank, set, way), mem_syn[bank][set][way]
          ) && !first_report.exists(row_key(bank, set))) begin
        first_report[row_key(bank, set)] = cycle + 4;
      end
    end
    slot.rsp[MR_READ_LSB+bank] = 1'b1;
    slot.rpt_valid[bank] = |(slot.rpt_corr[bank*WAYS+:WAYS] | slot.rpt_unc[bank*WAYS+:WAYS]);
    slot.sets[bank*SET_BITS+:SET_BITS] = set[SET_BITS-1:0];
  endtask

  // A correctable report of a listed slot that names its listed bit
  function automatic bit listed_bit(int id, bit [SYN_BITS-1:0] syn);
    int bank;
    int set;
    int way;
    if (!stuck_listed.exists(id) || stuck_listed[id] != syn) return 1'b0;
    if (id >= DEF_ID_BASE) begin
      return def_err[(id-DEF_ID_BASE)/VRFS][(id-DEF_ID_BASE)%VRFS] == ERR_CORR;
    end
    bank = id / (SETS * WAYS);
    set  = (id / WAYS) % SETS;
    way  = id % WAYS;
    return mem_err[bank][set][way] == ERR_CORR;
  endfunction

  task automatic read_default(inout slot_t slot, input int family, input int vrf);
    slot.rsp[MR_DEF_VALID] = def_valid[family][vrf];
    slot.rsp[MR_DEF_NH_LSB+:NH_BITS] = def_nh[family][vrf];
    slot.rsp[MR_DEF_ERR_LSB+:2] = def_err[family][vrf];
    slot.def_rpt_vrf = vrf[VRF_BITS-1:0];
    slot.def_rpt_syn[family*DEF_SYN_BITS+:DEF_SYN_BITS] =
        def_err[family][vrf] == ERR_CORR ? def_syn[family][vrf] : DEF_SYN_BITS'($urandom);
    if (def_err[family][vrf] != ERR_NONE) begin
      slot.def_rpt_valid[family] = 1'b1;
      slot.def_rpt_err[family*2+:2] = def_err[family][vrf];
      if (!first_report.exists(def_key(family, vrf)) && !listed_bit(
              def_id(family, vrf), SYN_BITS'(def_syn[family][vrf])
          ))
        first_report[def_key(family, vrf)] = cycle + 4;
    end
  endtask

  // A slot written with fresh check bits: a stuck bit shows again at once
  task automatic written(int bank, int set, int way);
    int id = slot_id(bank, set, way);
    if (stuck.exists(id)) begin
      mem_err[bank][set][way] = ERR_CORR;
      mem_syn[bank][set][way] = stuck[id];
    end else begin
      mem_err[bank][set][way] = ERR_NONE;
      mem_syn[bank][set][way] = mem_syn[bank][set][way] + 1'b1;
    end
  endtask

  task automatic def_written(int family, int vrf);
    int id = def_id(family, vrf);
    if (stuck.exists(id)) begin
      def_err[family][vrf] = ERR_CORR;
      def_syn[family][vrf] = DEF_SYN_BITS'(stuck[id]);
    end else begin
      def_err[family][vrf] = ERR_NONE;
      def_syn[family][vrf] = def_syn[family][vrf] + 1'b1;
    end
  endtask

  // Cycle 3: the slot's reads and writes against the model
  task automatic execute(inout slot_t slot);
    int set;
    int bank;
    slot.rpt_valid = '0;
    slot.rpt_corr = '0;
    slot.rpt_unc = '0;
    slot.rsp = '0;
    slot.def_rpt_valid = 2'b00;
    slot.def_rpt_err = '0;
    if (slot.search) begin
      if (storm) mem_err[0][int'(slot.sets[0+:SET_BITS])][0] = ERR_CORR;
      for (bank = 0; bank < NUM_BANKS; bank++) begin
        read_row(slot, bank, int'(slot.sets[bank*SET_BITS+:SET_BITS]));
      end
      if (slot.def_on) begin
        read_default(slot, slot.def_family, slot.def_vrf);
      end
      return;
    end
    set = int'(slot.data[MQ_SETS_LSB+:SET_BITS]);
    case (slot.op)
      MOP_INIT_ROW: begin
        for (bank = 0; bank < NUM_BANKS; bank++) begin
          first_report.delete(row_key(bank, set));
          for (int way = 0; way < WAYS; way++) begin
            mem_data[bank][set][way]  = '0;
            mem_check[bank][set][way] = '0;
            written(bank, set, way);
          end
        end
        if (slot.data[MQ_INITDEF_LSB] && set < VRFS) begin
          for (int family = 0; family < 2; family++) begin
            def_valid[family][set] = 1'b0;
            def_nh[family][set] = '0;
            def_written(family, set);
            first_report.delete(def_key(family, set));
          end
        end
      end
      MOP_READ_SETS: begin
        slot.sets = slot.data[MQ_SETS_LSB+:NUM_BANKS*SET_BITS];
        for (bank = 0; bank < NUM_BANKS; bank++) begin
          if (slot.data[MQ_MASK_LSB+bank]) begin
            read_row(slot, bank, int'(slot.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS]));
          end
        end
        for (int family = 0; family < 2; family++) begin
          read_default(slot, family, set % VRFS);
        end
      end
      MOP_WRITE_ROW: begin
        bank = -1;
        for (int index = 0; index < NUM_BANKS; index++) begin
          if (slot.data[MQ_MASK_LSB+index]) begin
            check(bank < 0, "WRITE_ROW mask is not one-hot");
            bank = index;
          end
        end
        set = int'(slot.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS]);
        for (int way = 0; way < WAYS; way++) begin
          logic [71:0] word = slot.data[MQ_ROW_LSB+way*SLOT_BITS+:SLOT_BITS];
          check(slot.data[MQ_OLDV_LSB+way] === mem_data[bank][set][way][SLOT_VALID_BIT], $sformatf(
                "old_valid of %s way %0d", row_key(bank, set), way));
          if (slot.data[MQ_RAW_LSB+way]) begin
            check(
                (slot.agent != AGENT_ECC || mem_err[bank][set][way] == ERR_UNC ||
                 listed.exists(way_key(bank, set, way)) ||
                 listed_bit(slot_id(bank, set, way), mem_syn[bank][set][way])) &&
                  word === {mem_check[bank][set][way], mem_data[bank][set][way]},
                $sformatf(
                "raw write of %s way %0d is not the poisoned word", row_key(bank, set), way));
          end else begin
            if (slot.agent == AGENT_ECC)
              check(!listed.exists(way_key(bank, set, way)), $sformatf(
                    "repair gave listed %s fresh check bits", way_key(bank, set, way)));
            if (slot.agent == AGENT_ECC) begin
              check(mem_err[bank][set][way] != ERR_UNC && word[63:0] === mem_data[bank][set][way],
                    $sformatf("repair of %s way %0d writes wrong data", row_key(bank, set), way));
            end
            if (slot.agent != AGENT_ECC) first_report.delete(row_key(bank, set));
            mem_data[bank][set][way]  = word[63:0];
            mem_check[bank][set][way] = '0;
            written(bank, set, way);
            listed.delete(way_key(bank, set, way));
          end
        end

        // Reads between the repair's issue and its write found the old row
        if (slot.agent == AGENT_ECC) first_report.delete(row_key(bank, set));
      end
      MOP_DEF_READ: begin
        read_default(slot, slot.data[MQ_FAMILY_LSB], int'(slot.data[MQ_VRF_LSB+:VRF_BITS]));
      end
      MOP_DEF_WRITE: begin
        int family = slot.data[MQ_FAMILY_LSB];
        int vrf = int'(slot.data[MQ_VRF_LSB+:VRF_BITS]);
        if (slot.agent == AGENT_ECC) begin
          check(
              def_err[family][vrf] == ERR_CORR &&
                slot.data[MQ_EVALID_LSB] == def_valid[family][vrf] &&
                slot.data[MQ_NH_LSB+:NH_BITS] == def_nh[family][vrf],
              $sformatf("default repair of %0d/%0d", family, vrf));
        end
        def_valid[family][vrf] = slot.data[MQ_EVALID_LSB];
        def_nh[family][vrf] = slot.data[MQ_NH_LSB+:NH_BITS];
        def_written(family, vrf);
        first_report.delete(def_key(family, vrf));
      end
      default: ;
    endcase
  endtask

  // Stuck-slot model
  task automatic model_forget(int id);
    int queue = queue_of(id);
    model_repair.delete(id);
    model_waiting.delete(id);
    band_open.delete(id);
    stuck_listed.delete(id);
    for (int index = 0; index < model_recent[queue].size(); index++) begin
      if (model_recent[queue][index] == id) begin
        model_recent[queue].delete(index);
        break;
      end
    end
  endtask

  task automatic model_repaired(int id, bit [SYN_BITS-1:0] syn);
    int queue = queue_of(id);
    bit listed_now = stuck_listed.exists(id);
    bit [SYN_BITS-1:0] listed_syn = listed_now ? stuck_listed[id] : '0;

    // A report in the band that the design took for a fresh flip
    if (band_open.exists(id)) band_repaired++;
    model_forget(id);
    if (listed_now) stuck_listed[id] = listed_syn;
    model_repair[id] = cycle;
    model_syn[id] = syn;
    model_recent[queue].push_back(id);
    if (model_recent[queue].size() > RECENT_DEPTH) begin
      model_repair.delete(model_recent[queue][0]);
      model_waiting.delete(model_recent[queue][0]);
      band_open.delete(model_recent[queue][0]);
      void'(model_recent[queue].pop_front());
    end
  endtask

  // A slot seen in the fault queue with kind STUCK and so listed, which
  // settles a report in the band as a repeat
  task automatic model_listed(int id, bit [SYN_BITS-1:0] syn);
    if (band_open.exists(id)) band_listed++;
    band_open.delete(id);
    model_waiting.delete(id);
    stuck_listed[id] = syn;
  endtask

  // Repair writes of correctable slots are remembered, and every other write
  // that gives a slot fresh check bits is an update
  task automatic model_issue(slot_t slot);
    int bank = 0;
    int set;
    int family;
    int vrf;
    int id;
    for (int index = 0; index < NUM_BANKS; index++) begin
      if (slot.data[MQ_MASK_LSB+index]) bank = index;
    end
    case (slot.op)
      MOP_READ_SETS: begin
        set = int'(slot.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS]);
        id = slot_id(bank, set, 0);
        if (slot.agent == AGENT_ECC && !slot.last) begin
          repair_read_count[id] = count_of(repair_read_count, id) + 1;
        end
      end
      MOP_WRITE_ROW: begin
        set = int'(slot.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS]);
        id = slot_id(bank, set, 0);
        if (slot.agent == AGENT_ECC) begin
          last_write[id] = cycle;
          repair_count[id] = count_of(repair_count, id) + 1;
        end
        for (int way = 0; way < WAYS; way++) begin
          id = slot_id(bank, set, way);
          if (slot.data[MQ_RAW_LSB+way]) continue;
          if (slot.agent != AGENT_ECC) model_forget(id);
          else if (mem_err[bank][set][way] == ERR_CORR &&
                   !listed_bit(id, mem_syn[bank][set][way]))
            model_repaired(id, mem_syn[bank][set][way]);
        end
      end
      MOP_INIT_ROW: begin
        set = int'(slot.data[MQ_SETS_LSB+:SET_BITS]);
        for (int index = 0; index < NUM_BANKS; index++) begin
          for (int way = 0; way < WAYS; way++) model_forget(slot_id(index, set, way));
        end
        if (slot.data[MQ_INITDEF_LSB] && set < VRFS) begin
          model_forget(def_id(0, set));
          model_forget(def_id(1, set));
        end
      end
      MOP_DEF_WRITE: begin
        family = slot.data[MQ_FAMILY_LSB];
        vrf = int'(slot.data[MQ_VRF_LSB+:VRF_BITS]);
        id = def_id(family, vrf);
        if (slot.agent == AGENT_ECC) begin
          last_write[id] = cycle;
          repair_count[id] = count_of(repair_count, id) + 1;
          if (def_err[family][vrf] == ERR_CORR && !listed_bit(id, SYN_BITS'(def_syn[family][vrf])))
            model_repaired(id, SYN_BITS'(def_syn[family][vrf]));
        end else begin
          model_forget(id);
        end
      end
      default: ;
    endcase
  endtask

  // A correctable report that names the remembered bit is in flight when its
  // read came before the repair write, a repeat when it came within 7/8 of
  // the window after it, and a fresh flip when it came more than the window
  // after it. Any other report is a fresh flip too.
  task automatic classify_one(int id, bit [SYN_BITS-1:0] syn, int read_issue);
    int age = 0;
    string class_name = "fresh";
    if (stuck_listed.exists(id) && stuck_listed[id] == syn) begin
      seen_ignored[id] = count_of(seen_ignored, id) + 1;
      class_name = "ignored";
    end else if (model_repair.exists(id) && model_syn[id] == syn) begin
      age = read_issue - model_repair[id];
      if (age <= 0) begin
        seen_flight[id] = count_of(seen_flight, id) + 1;
        class_name = "in flight";
      end else if (age <= WINDOW_SURE || model_waiting.exists(id)) begin
        seen_repeat[id] = count_of(seen_repeat, id) + 1;
        model_waiting[id] = 1'b1;
        class_name = "repeat";
      end else if (age > WINDOW) begin
        class_name = "expired";
      end else begin
        band_open[id] = 1'b1;
        band_reports++;
        class_name = "band";
      end
    end
    if (id == watch_id) begin
      watch_class[read_issue] = class_name;
      watch_age[read_issue] = age;
    end
  endtask

  function automatic string class_of(int read_issue);
    return watch_class.exists(read_issue) ? watch_class[read_issue] : "none";
  endfunction

  task automatic classify(slot_t slot);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!slot.rpt_valid[bank]) continue;
      for (int way = 0; way < WAYS; way++) begin
        if (slot.rpt_corr[bank*WAYS+way]) begin
          classify_one(slot_id(bank, int'(slot.sets[bank*SET_BITS+:SET_BITS]), way),
                       slot.rpt_syn[(bank*WAYS+way)*SYN_BITS+:SYN_BITS], slot.issue);
        end
      end
    end
    for (int family = 0; family < 2; family++) begin
      if (slot.def_rpt_valid[family] && slot.def_rpt_err[family*2+:2] == ERR_CORR) begin
        classify_one(def_id(family, int'(slot.def_rpt_vrf)),
                     SYN_BITS'(slot.def_rpt_syn[family*DEF_SYN_BITS+:DEF_SYN_BITS]), slot.issue);
      end
    end
  endtask

  // Bookkeeping of the operations we issue
  task automatic record_ecc(slot_t slot);
    int set = int'(slot.data[MQ_SETS_LSB+:SET_BITS]);
    int bank = 0;
    for (int index = 0; index < NUM_BANKS; index++) begin
      if (slot.data[MQ_MASK_LSB+index]) bank = index;
    end
    case (slot.op)
      MOP_INIT_ROW: begin
        init_rows[set]++;
        if (slot.data[MQ_INITDEF_LSB]) init_defs[set]++;
        check(!slot.last, "INIT_ROW marked last");
        check(sweeping, "INIT_ROW while sweeping is low");
      end
      MOP_OVF_CLEAR: begin
        ovf_clears++;
        last_clear_issue = cycle;
        check(slot.last, "OVF_CLEAR not last");
      end
      MOP_READ_SETS: begin
        if (slot.last) begin
          check(&slot.data[MQ_MASK_LSB+:NUM_BANKS], "scrub read mask not all ones");
          scrub_times.push_back(cycle);
          scrub_sets.push_back(set);
          last_scrub_set = set;
        end else begin
          check($onehot(slot.data[MQ_MASK_LSB+:NUM_BANKS]), "repair read mask not one-hot");
          repair_reads[row_key(bank, set)]++;
        end
      end
      MOP_WRITE_ROW: begin
        string key = row_key(bank, set);
        check(slot.last, "repair WRITE_ROW not last");
        repair_writes[key]++;
        if (first_report.exists(key)) begin
          if (cycle + 3 - first_report[key] > worst_repair) begin
            worst_repair = cycle + 3 - first_report[key];
          end
          first_report.delete(key);
        end
      end
      MOP_DEF_WRITE: begin
        string key = def_key(slot.data[MQ_FAMILY_LSB], int'(slot.data[MQ_VRF_LSB+:VRF_BITS]));
        def_writes++;
        check(slot.last, "DEF_WRITE not last");
        if (first_report.exists(key)) begin
          if (cycle + 3 - first_report[key] > worst_def_repair) begin
            worst_def_repair = cycle + 3 - first_report[key];
          end
          first_report.delete(key);
        end
      end
      MOP_NOP: begin
        nops++;
        check(slot.last, "NOP not last");
      end
      default: ;
    endcase
  endtask

  // Slot issue and pipeline advance
  always @(posedge clk) begin
    slot_t issued;
    slot_t at_three;
    cycle <= cycle + 1;
    issued = '{default: '0};
    issued.issue = cycle;
    if (rst_n && pipe[7].valid) classify(pipe[7]);
    if (!rst_n) begin
      grant <= NO_GRANT;
      since_maint <= 0;
      other_ops.delete();
    end else if (maint_slot) begin
      since_maint <= 0;
      issued.valid = 1'b1;
      if (ecc_can) begin
        issued.agent = AGENT_ECC;
        issued.op = ecc_mq_data[MQ_OP_LSB+:MOP_BITS];
        issued.last = ecc_mq_last;
        issued.data = ecc_mq_data;
        grant <= ecc_mq_last ? NO_GRANT : ECC_GRANT;
        record_ecc(issued);
        model_issue(issued);

        // The repair read of the probe row fixes when the probe search goes
        if (probe_on && probe_read < 0 && issued.op == MOP_READ_SETS && !issued.last &&
            issued.data[MQ_MASK_LSB+probe_bank] &&
            int'(issued.data[MQ_SETS_LSB+probe_bank*SET_BITS+:SET_BITS]) == probe_set) begin
          probe_read = cycle;
        end
        if ($test$plusargs("trace"))
          $display(
              "%0d issue op %0d set %0d last %0d",
              cycle,
              issued.op,
              issued.data[MQ_SETS_LSB+:SET_BITS],
              issued.last
          );
      end else begin
        issued = other_ops.pop_front();
        issued.issue = cycle;
        grant <= issued.last ? NO_GRANT : OTHER_GRANT;
        model_issue(issued);
      end
    end else begin
      since_maint <= since_maint + 1;
      if (search_waiting) begin
        issued.valid  = 1'b1;
        issued.search = 1'b1;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          issued.sets[bank*SET_BITS+:SET_BITS] =
              search_random && !search_fixed[bank] ? SET_BITS'($urandom) :
              search_sets[bank*SET_BITS+:SET_BITS];
        end
        issued.def_on = search_def_on;
        issued.def_family = search_def_family;
        issued.def_vrf = search_def_vrf;

        // Under saturating search load the repair write goes MAINT_PERIOD
        // cycles after its read, so the probe lands at its offset from the write
        if (probe_on && probe_read >= 0 && cycle == probe_read + MAINT_PERIOD + probe_offset) begin
          issued.sets[probe_bank*SET_BITS+:SET_BITS] = SET_BITS'(probe_set);
          probe_search = cycle;
        end
        if (timed_on && timed_issue < 0 && cycle >= timed_at) begin
          issued.sets[timed_bank*SET_BITS+:SET_BITS] = SET_BITS'(timed_set);
          timed_issue = cycle;
        end

        // The last searches before a squeezed scrub read fill the default queue
        if (squeeze_active && since_maint >= MAINT_PERIOD - 1 - REPAIR_DEPTH) begin
          squeeze_index = since_maint - (MAINT_PERIOD - 1 - REPAIR_DEPTH);
          issued.def_on = 1'b1;
          issued.def_family = squeeze_family[squeeze_index][0];
          issued.def_vrf = VRF_BITS'(squeeze_vrfs[squeeze_index]);
        end
      end
    end

    // Arm the squeeze on a scrub read that waits for a forced slot
    if (rst_n && squeeze_armed && !maint_slot && search_waiting && ecc_mq_valid && ecc_mq_last &&
        ecc_mq_data[MQ_OP_LSB+:MOP_BITS] == MOP_READ_SETS &&
        since_maint < MAINT_PERIOD - 1 - REPAIR_DEPTH) begin
      squeeze_vrf = int'(ecc_mq_data[MQ_SETS_LSB+:SET_BITS]) % VRFS;
      for (int family = 0; family < 2; family++) begin
        def_valid[family][squeeze_vrf] = 1'b1;
        def_nh[family][squeeze_vrf] = NH_BITS'(family + 9);
        def_err[family][squeeze_vrf] = ERR_CORR;
      end
      squeeze_family.delete();
      squeeze_vrfs.delete();
      for (int index = 0; index < REPAIR_DEPTH; index++) begin
        squeeze_family.push_back(index % 2);
        squeeze_vrfs.push_back((squeeze_vrf + 1 + index / 2) % VRFS);
        def_valid[index%2][squeeze_vrfs[index]] = 1'b1;
        def_err[index%2][squeeze_vrfs[index]]   = ERR_CORR;
      end
      squeeze_armed  = 1'b0;
      squeeze_active = 1'b1;
    end
    if (rst_n && maint_slot && ecc_can && squeeze_active) begin
      squeeze_active = 1'b0;
      squeeze_issue  = cycle;
    end
    for (int stage = 7; stage > 1; stage--) begin
      pipe[stage] <= pipe[stage-1];
    end
    if (pipe[3].valid) begin
      at_three = pipe[3];
      execute(at_three);
      pipe[4] <= at_three;
    end
    pipe[1] <= issued;
    if (!rst_n) begin
      for (int stage = 1; stage <= 7; stage++) pipe[stage] <= '{default: '0};
    end
  end

  // Scrub tick model: a tick every scrub_rate cycles, owed up to the limit,
  // one owed tick taken by every scrub read
  always @(posedge clk) begin
    bit tick;
    bit read;
    int lag;
    if (!rst_n) begin
      model_timer = 0;
      model_owed  = 0;
      tick_times.delete();
    end else begin
      tick = (scrub_rate != 0) && (model_timer == 0);
      read = ecc_mq_ready && ecc_mq_last && ecc_mq_data[MQ_OP_LSB+:MOP_BITS] == MOP_READ_SETS;
      if (scrub_rate == 0) model_timer = 0;
      else if (tick) model_timer = int'(scrub_rate) - 1;
      else model_timer--;
      if (scrub_rate == 0 || sweeping) begin
        model_owed = 0;
        tick_times.delete();
      end else begin
        if (tick) model_ticks++;
        if (read) begin
          model_reads++;
          check(model_owed > 0, $sformatf("scrub read at cycle %0d with no tick owed", cycle));
        end
        if (tick && !read && model_owed == OWED_LIMIT) begin
          model_lost++;
        end else if (tick && !read) begin
          model_owed++;
          tick_times.push_back(cycle);
        end else if (read && model_owed > 0) begin
          lag = cycle - tick_times.pop_front();
          if (lag > worst_lag) worst_lag = lag;
          if (tick) tick_times.push_back(cycle);
          else model_owed--;
        end
      end
    end
  end

  // Event counters and init_done timing
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_repair) repair_events++;
      if (cnt_stuck) stuck_events++;
      if (cnt_dropped) drop_events++;
      if (report_dropped) drop_irq_events++;
      if (fault_overflow) overflow_events++;
      if (cnt_scrub_pass) begin
        pass_events++;
        pass_times.push_back(cycle);
      end
    end
    if (reset_seen) begin
      check(!ecc_mq_valid, "request valid during reset");
    end
    reset_seen <= !rst_n;
  end

  always @(posedge init_done) init_done_rise = cycle;

  initial begin
    #1;
    repeat (WATCHDOG_CYCLES) @(negedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Stimulus helpers
  task automatic step(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic logic [63:0] random_entry();
    return {1'b1, 3'(TYPE_V4), 28'($urandom), 32'($urandom)};
  endfunction

  task automatic fill_memory();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          mem_data[bank][set][way]  = {$urandom, $urandom};
          mem_check[bank][set][way] = 8'($urandom);
          mem_err[bank][set][way]   = 2'($urandom_range(0, 2));
        end
      end
    end
    for (int family = 0; family < 2; family++) begin
      for (int vrf = 0; vrf < VRFS; vrf++) begin
        def_valid[family][vrf] = 1'($urandom);
        def_nh[family][vrf] = NH_BITS'($urandom);
        def_err[family][vrf] = 2'($urandom_range(0, 2));
      end
    end
  endtask

  task automatic put_row(int bank, int set);
    for (int way = 0; way < WAYS; way++) begin
      mem_data[bank][set][way]  = random_entry();
      mem_check[bank][set][way] = 8'($urandom);
      mem_err[bank][set][way]   = ERR_NONE;
    end
  endtask

  task automatic wait_idle(int cycles);
    int quiet = 0;
    int guard = 0;
    while (quiet < cycles && guard < 100000) begin
      @(negedge clk);
      guard++;
      quiet = (ecc_mq_valid || grant != NO_GRANT) ? 0 : quiet + 1;
    end
    check(quiet >= cycles, "ECC agent never went idle");
  endtask

  // One search reading the given set in one bank and random sets elsewhere
  task automatic search_rows(int bank, int set, int count);
    search_random = 1'b0;
    for (int index = 0; index < NUM_BANKS; index++) begin
      search_sets[index*SET_BITS+:SET_BITS] = '0;
    end
    search_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'(set);
    search_mode = SEARCH_FULL;
    step(count);
    search_mode   = SEARCH_OFF;
    search_random = 1'b1;
  endtask

  task automatic other_write_row(int bank, int set, int way);
    slot_t slot = '{default: '0};
    slot.valid = 1'b1;
    slot.agent = AGENT_DEL;
    slot.op = MOP_WRITE_ROW;
    slot.last = 1'b1;
    slot.data[MQ_OP_LSB+:MOP_BITS] = MOP_WRITE_ROW;
    slot.data[MQ_MASK_LSB+bank] = 1'b1;
    slot.data[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS] = SET_BITS'(set);
    for (int index = 0; index < WAYS; index++) begin
      slot.data[MQ_ROW_LSB+index*SLOT_BITS+:SLOT_BITS] = {
        mem_check[bank][set][index], mem_data[bank][set][index]
      };
      slot.data[MQ_RAW_LSB+index] = (mem_err[bank][set][index] == ERR_UNC) && index != way;
      slot.data[MQ_OLDV_LSB+index] = mem_data[bank][set][index][SLOT_VALID_BIT];
    end
    slot.data[MQ_ROW_LSB+way*SLOT_BITS+:64] = random_entry();
    other_ops.push_back(slot);
  endtask

  task automatic other_nop();
    slot_t slot = '{default: '0};
    slot.valid = 1'b1;
    slot.agent = AGENT_DEL;
    slot.op = MOP_NOP;
    slot.last = 1'b1;
    slot.data[MQ_OP_LSB+:MOP_BITS] = MOP_NOP;
    other_ops.push_back(slot);
  endtask

  task automatic other_write_default(int family, int vrf);
    slot_t slot = '{default: '0};
    slot.valid = 1'b1;
    slot.agent = AGENT_CSR;
    slot.op = MOP_DEF_WRITE;
    slot.last = 1'b1;
    slot.data[MQ_OP_LSB+:MOP_BITS] = MOP_DEF_WRITE;
    slot.data[MQ_FAMILY_LSB] = family[0];
    slot.data[MQ_VRF_LSB+:VRF_BITS] = VRF_BITS'(vrf);
    slot.data[MQ_EVALID_LSB] = 1'b1;
    slot.data[MQ_NH_LSB+:NH_BITS] = NH_BITS'(vrf + 5);
    other_ops.push_back(slot);
  endtask

  task automatic pop_fault();
    @(negedge clk);
    fault_pop = 1'b1;
    @(negedge clk);
    fault_pop = 1'b0;
  endtask

  function automatic int reads_of(int bank, int set);
    return repair_reads.exists(row_key(bank, set)) ? repair_reads[row_key(bank, set)] : 0;
  endfunction

  function automatic int writes_of(int bank, int set);
    return repair_writes.exists(row_key(bank, set)) ? repair_writes[row_key(bank, set)] : 0;
  endfunction

  // Init sweep: every set once, then OVF_CLEAR and init_done 4 cycles later
  task automatic test_init(bit with_defaults);
    int guard = 0;
    while (!init_done && guard < SETS * 4 + 100) begin
      @(negedge clk);
      guard++;
    end
    check(init_done, "init sweep never ended");
    for (int set = 0; set < SETS; set++) begin
      check(init_rows[set] == 1, $sformatf("set %0d written %0d times", set, init_rows[set]));
      check(init_defs[set] == (with_defaults ? 1 : 0), $sformatf("set %0d initdef count", set));
    end
    check(ovf_clears == 1, "OVF_CLEAR count");
    check(init_done_rise == last_clear_issue + 4, $sformatf(
          "init_done rose at %0d, OVF_CLEAR issued at %0d", init_done_rise, last_clear_issue));
    check(!sweeping, "sweeping still high");
    check(guard <= SETS + 8, $sformatf("sweep took %0d cycles", guard));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (mem_err[bank][set][way] != ERR_NONE || mem_data[bank][set][way] != 0) begin
            fail($sformatf("row %s not clean after the sweep", row_key(bank, set)));
          end
        end
      end
    end
  endtask

  // Single-bit rows in one bank and across banks, one with a poisoned way too
  task automatic test_repair();
    int bank_last = NUM_BANKS - 1;
    int rows = 0;
    int events_before = repair_events;
    for (int set = 1; set <= 3; set++) begin
      put_row(0, set);
      mem_err[0][set][set%WAYS] = ERR_CORR;
      search_rows(0, set, 1);
      rows++;
    end
    for (int bank = 1; bank < NUM_BANKS; bank++) begin
      put_row(bank, 2);
      mem_err[bank][2][WAYS-1] = ERR_CORR;
      rows++;
    end
    put_row(bank_last, 4);
    mem_err[bank_last][4][0] = ERR_CORR;
    mem_err[bank_last][4][1] = ERR_UNC;
    search_random = 1'b0;
    search_sets = '0;
    for (int bank = 1; bank < NUM_BANKS; bank++) search_sets[bank*SET_BITS+:SET_BITS] = 2;
    search_mode = SEARCH_FULL;
    step(1);
    search_sets[bank_last*SET_BITS+:SET_BITS] = 4;
    step(1);
    search_mode   = SEARCH_OFF;
    search_random = 1'b1;
    rows++;

    // Saturating load with random sets while the repairs run
    search_mode = SEARCH_FULL;
    step(REPAIR_BOUND);
    search_mode = SEARCH_OFF;
    wait_idle(20);

    for (int set = 1; set <= 3; set++) begin
      check(writes_of(0, set) == 1, $sformatf(
            "row 0/%0d rewritten %0d times", set, writes_of(0, set)));
      check(mem_err[0][set][set%WAYS] == ERR_NONE, $sformatf("row 0/%0d not corrected", set));
    end
    for (int bank = 1; bank < NUM_BANKS; bank++) begin
      check(writes_of(bank, 2) == 1, $sformatf(
            "row %0d/2 rewritten %0d times", bank, writes_of(bank, 2)));
      check(mem_err[bank][2][WAYS-1] == ERR_NONE, $sformatf("row %0d/2 not corrected", bank));
    end
    check(writes_of(bank_last, 4) == 1, "mixed row not rewritten once");
    check(mem_err[bank_last][4][0] == ERR_NONE, "mixed row correctable way not corrected");
    check(mem_err[bank_last][4][1] == ERR_UNC, "mixed row poisoned way lost");
    check(fault_valid && fault_bank == bank_last && fault_set == 4 && fault_way == 1, $sformatf(
          "fault head %0d/%0d/%0d", fault_bank, fault_set, fault_way));
    check(fault_count == 1, $sformatf("fault count %0d after the mixed row", fault_count));
    check(repair_events - events_before == rows, $sformatf(
          "%0d repair events for %0d rows", repair_events - events_before, rows));
    check(worst_repair <= REPAIR_BOUND, $sformatf("repair took %0d cycles", worst_repair));
    $display("ecc: worst repair time at saturating search load %0d cycles", worst_repair);
    pop_fault();
    check(fault_count == 0, "fault queue not empty after the pop");
  endtask

  // Every queue filled by one burst of searches at saturating load
  task automatic test_backlog();
    int drops_before = drop_events;
    worst_repair = 0;
    for (int row = 0; row < REPAIR_DEPTH; row++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        put_row(bank, SETS - 1 - row);
        mem_err[bank][SETS-1-row][row%WAYS] = ERR_CORR;
      end
      def_valid[row%2][row%VRFS] = 1'b1;
      def_nh[row%2][row%VRFS] = NH_BITS'(row + 1);
      def_err[row%2][row%VRFS] = ERR_CORR;
    end
    def_writes = 0;
    search_random = 1'b0;
    search_def_on = 1'b1;
    search_mode = SEARCH_FULL;
    for (int row = 0; row < REPAIR_DEPTH; row++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        search_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'(SETS - 1 - row);
      end
      search_def_family = row[0];
      search_def_vrf = VRF_BITS'(row % VRFS);
      step(1);
    end
    search_def_on = 1'b0;
    search_random = 1'b1;
    step(REPAIR_BOUND);
    search_mode = SEARCH_OFF;
    wait_idle(20);
    for (int row = 0; row < REPAIR_DEPTH; row++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        check(mem_err[bank][SETS-1-row][row%WAYS] == ERR_NONE, $sformatf(
              "backlog row %s not repaired", row_key(bank, SETS - 1 - row)));
      end
      check(def_err[row%2][row%VRFS] == ERR_NONE, "backlog default entry not repaired");
    end
    check(drop_events == drops_before, "report dropped with room in its queue");
    check(worst_repair <= REPAIR_BOUND, $sformatf("backlog repair took %0d cycles", worst_repair));
    $display("ecc: worst repair time with every queue full at saturating load %0d cycles",
             worst_repair);
  endtask

  // Bank 0 keeps finding new errors; a row in the last bank must still get its turn
  task automatic test_fairness();
    int victim_set = 1;
    int guard = 0;
    int writes_before;
    put_row(NUM_BANKS - 1, victim_set);
    mem_err[NUM_BANKS-1][victim_set][0] = ERR_CORR;
    writes_before = writes_of(NUM_BANKS - 1, victim_set);
    search_sets = '0;
    search_fixed[NUM_BANKS-1] = 1'b1;
    storm = 1'b1;
    search_mode = SEARCH_FULL;
    step(200);
    search_sets[(NUM_BANKS-1)*SET_BITS+:SET_BITS] = SET_BITS'(victim_set);
    step(1);
    search_sets = '0;
    while (writes_of(
        NUM_BANKS - 1, victim_set
    ) == writes_before && guard < REPAIR_BOUND) begin
      step(1);
      guard++;
    end
    storm = 1'b0;
    search_fixed = '0;
    search_mode = SEARCH_OFF;
    wait_idle(20);

    // Rows whose reports were dropped in the storm are cleaned by backdoor
    for (int set = 0; set < SETS; set++) begin
      if (mem_err[0][set][0] == ERR_CORR) mem_err[0][set][0] = ERR_NONE;
    end
    check(writes_of(NUM_BANKS - 1, victim_set) > writes_before,
          "last bank starved by a storm of errors in bank 0");
    check(guard <= (NUM_BANKS + 1) * REPAIR_DEPTH * 2 * MAINT_PERIOD + 4 * MAINT_PERIOD, $sformatf(
          "last bank waited %0d cycles during the storm", guard));
    $display("ecc: repair wait during an error storm in another bank %0d cycles", guard);
  endtask

  // A hot row reported by every search is repaired once
  task automatic test_duplicates();
    put_row(1 % NUM_BANKS, 5);
    mem_err[1%NUM_BANKS][5][0] = ERR_CORR;
    search_rows(1 % NUM_BANKS, 5, 600);
    wait_idle(20);
    check(reads_of(1 % NUM_BANKS, 5) == 1, $sformatf(
          "hot row read %0d times by repair", reads_of(1 % NUM_BANKS, 5)));
    check(writes_of(1 % NUM_BANKS, 5) == 1, "hot row not rewritten once");
  endtask

  // More rows than the queue holds, reported faster than repair can drain
  task automatic test_drops();
    int count = REPAIR_DEPTH + 3;
    int drops_before = drop_events;
    int repaired = 0;
    int dropped;
    int writes_before[$];
    for (int index = 0; index < count; index++) begin
      writes_before.push_back(writes_of(0, SETS - 1 - index));
      put_row(0, SETS - 1 - index);
      mem_err[0][SETS-1-index][0] = ERR_CORR;
    end
    search_random = 1'b0;
    search_sets   = '0;
    search_mode   = SEARCH_FULL;
    for (int index = 0; index < count; index++) begin
      search_sets[0+:SET_BITS] = SET_BITS'(SETS - 1 - index);
      step(1);
    end
    search_mode   = SEARCH_OFF;
    search_random = 1'b1;
    wait_idle(40);
    for (int index = 0; index < count; index++) begin
      repaired += (writes_of(0, SETS - 1 - index) != writes_before[index]);
    end
    dropped = drop_events - drops_before;
    check(dropped >= 1, "no report was dropped");
    check(repaired + dropped == count, $sformatf(
          "%0d repaired and %0d dropped of %0d", repaired, dropped, count));
    check(drop_irq_events == drop_events, "report_dropped and cnt_dropped disagree");

    // A later read finds the dropped rows again
    for (int index = 0; index < count; index++) begin
      if (writes_of(0, SETS - 1 - index) == writes_before[index]) begin
        search_rows(0, SETS - 1 - index, 1);
      end
    end
    wait_idle(40);
    for (int index = 0; index < count; index++) begin
      check(mem_err[0][SETS-1-index][0] == ERR_NONE, "dropped row never repaired");
    end
  endtask

  // Rows for the poison test, never set 0 (read by every directed search) or row 0/6
  int pool_next = 0;

  task automatic fresh_row(output int bank, output int set);
    do begin
      bank = NUM_BANKS - 1 - (pool_next / (SETS - 1)) % NUM_BANKS;
      set  = SETS - 1 - pool_next % (SETS - 1);
      pool_next++;
    end while (bank == 0 && set == 6);
    put_row(bank, set);
  endtask

  task automatic report_row(int bank, int set);
    search_rows(bank, set, 1);
    wait_idle(20);
  endtask

  // Fault queue and known-poison rules
  task automatic test_poison();
    int lost_before;
    int reads_before;
    int made = 0;
    int fill_bank[$];
    int fill_set[$];
    int fill_way[$];
    int bank_a;
    int set_a;
    int bank_b;
    int set_b;
    int bank_c;
    int set_c;

    repair_reads.delete();
    repair_writes.delete();

    // A hot double-bit row: one repair, a NOP end, one fault entry
    put_row(0, 6);
    mem_err[0][6][1] = ERR_UNC;
    nops = 0;
    search_rows(0, 6, 2000);
    wait_idle(20);
    check(reads_of(0, 6) == 1, $sformatf("poisoned hot row read %0d times", reads_of(0, 6)));
    check(writes_of(0, 6) == 0, "poisoned-only row was rewritten");
    check(nops == 1, $sformatf("%0d NOP ends", nops));
    check(fault_count == 1 && fault_bank == 0 && fault_set == 6 && fault_way == 1,
          "poisoned hot row not in the fault queue once");

    // Removal by a re-encoding write, then the same slot goes bad again
    other_write_row(0, 6, 1);
    wait_idle(20);
    check(mem_err[0][6][1] == ERR_NONE, "other agent write not applied");
    mem_err[0][6][1] = ERR_UNC;
    search_rows(0, 6, 50);
    wait_idle(20);
    check(reads_of(0, 6) == 2, "poison entry not removed by the re-encoding write");
    check(fault_count == 1, "a queued location entered the fault queue twice");
    pop_fault();
    other_write_row(0, 6, 1);
    wait_idle(20);

    // Default entries: a correctable one is rewritten, an uncorrectable one faults
    def_valid[1][1] = 1'b1;
    def_nh[1][1] = NH_BITS'(3);
    def_err[1][1] = ERR_CORR;
    def_valid[0][2%VRFS] = 1'b1;
    def_err[0][2%VRFS] = ERR_UNC;
    def_writes = 0;
    search_def_on = 1'b1;
    search_def_family = 1'b1;
    search_def_vrf = 1;
    search_rows(0, 0, 30);
    search_def_family = 1'b0;
    search_def_vrf = VRF_BITS'(2 % VRFS);
    search_rows(0, 0, 300);
    wait_idle(20);
    check(def_writes == 1 && def_err[1][1] == ERR_NONE, "default entry not repaired once");
    check(fault_count == 1 && fault_bank == FBANK_DEF && fault_set == 2 % VRFS && fault_way == 0,
          $sformatf("default fault %0d/%0d/%0d", fault_bank, fault_set, fault_way));
    pop_fault();
    search_rows(0, 0, 30);
    wait_idle(20);
    check(fault_count == 0, "poisoned default entry faulted again");
    other_write_default(0, 2 % VRFS);
    wait_idle(20);
    def_err[0][2%VRFS] = ERR_UNC;
    search_rows(0, 0, 30);
    wait_idle(20);
    check(fault_count == 1, "default poison not removed by DEF_WRITE");
    pop_fault();
    other_write_default(0, 2 % VRFS);
    search_def_on  = 1'b0;
    search_def_vrf = '0;
    wait_idle(20);

    // Fill the fault queue to one short of full with distinct locations
    while (made < FAULT_DEPTH - 1) begin
      int bank;
      int set;
      fresh_row(bank, set);
      for (int way = 0; way < WAYS && made < FAULT_DEPTH - 1; way++) begin
        mem_err[bank][set][way] = ERR_UNC;
        fill_bank.push_back(bank);
        fill_set.push_back(set);
        fill_way.push_back(way);
        made++;
      end
      report_row(bank, set);
    end
    check(fault_count == FAULT_DEPTH - 1, $sformatf("fault count %0d", fault_count));

    // Four slots rewritten by another agent leave the poison list only
    for (int index = 0; index < 4; index++) begin
      other_write_row(fill_bank[index], fill_set[index], fill_way[index]);
      wait_idle(20);
    end
    check(fault_count == FAULT_DEPTH - 1, "a write changed the fault queue");

    // Two new rows queued together: the first fills the queue, the second overflows
    fresh_row(bank_a, set_a);
    mem_err[bank_a][set_a][0] = ERR_UNC;
    fresh_row(bank_b, set_b);
    mem_err[bank_b][set_b][0] = ERR_UNC;
    lost_before = fault_lost;
    search_random = 1'b0;
    search_sets = '0;
    search_sets[bank_a*SET_BITS+:SET_BITS] = SET_BITS'(set_a);
    search_mode = SEARCH_FULL;
    step(1);
    search_sets = '0;
    search_sets[bank_b*SET_BITS+:SET_BITS] = SET_BITS'(set_b);
    step(1);
    search_mode   = SEARCH_OFF;
    search_random = 1'b1;
    wait_idle(20);
    check(fault_count == FAULT_DEPTH, "fault queue not full");
    check(overflow_events == 1, $sformatf("%0d overflow events", overflow_events));
    check(fault_lost == lost_before + 1, "overflow not counted in fault_lost");

    // While full, an uncorrectable-only report is ignored and counted
    reads_before = reads_of(bank_b, set_b);
    lost_before  = fault_lost;
    search_rows(bank_b, set_b, 20);
    wait_idle(20);
    check(reads_of(bank_b, set_b) == reads_before,
          "report repaired while the fault queue was full");
    check(fault_lost > lost_before, "ignored reports not counted");

    // Room again: the slot that was not poisoned is found and queued
    pop_fault();
    check(fault_count == FAULT_DEPTH - 1, "pop did not free an entry");
    report_row(bank_b, set_b);
    check(reads_of(bank_b, set_b) == reads_before + 1, "overflowed slot was poisoned");
    check(fault_count == FAULT_DEPTH, "overflowed slot not queued once room was made");
    lost_before = fault_lost;
    search_rows(bank_b, set_b, 30);
    wait_idle(20);
    check(reads_of(bank_b, set_b) == reads_before + 1, "slot read again after it was poisoned");
    check(fault_lost == lost_before, "poisoned reports counted as lost");

    // A full poison list with room in the fault queue also ignores new slots
    while (fault_count != 0) pop_fault();
    made = 0;
    while (made < 3) begin
      int bank;
      int set;
      fresh_row(bank, set);
      for (int way = 0; way < WAYS && made < 3; way++) begin
        mem_err[bank][set][way] = ERR_UNC;
        made++;
      end
      report_row(bank, set);
    end
    check(fault_count == 3, $sformatf("fault count %0d before the poison list fills", fault_count));
    fresh_row(bank_c, set_c);
    mem_err[bank_c][set_c][WAYS-1] = ERR_UNC;
    lost_before = fault_lost;
    report_row(bank_c, set_c);
    check(reads_of(bank_c, set_c) == 0, "report repaired while the poison list was full");
    check(fault_lost == lost_before + 1, "report ignored on a full poison list not counted");
    other_write_row(fill_bank[5], fill_set[5], fill_way[5]);
    wait_idle(20);
    report_row(bank_c, set_c);
    check(reads_of(bank_c, set_c) == 1, "slot not repaired once the poison list had room");
    check(fault_count == 4, "slot not queued once the poison list had room");
    while (fault_count != 0) pop_fault();
  endtask

  // Scrub ticks every scrub_rate cycles at saturating search load. With no
  // other maintenance and a rate above the slot budget, every read is issued
  // a fixed time after its tick, so the spacing is exactly the rate.
  task automatic test_scrub(int rate);
    int start;
    int passes_before = pass_events;
    int guard = 0;
    scrub_times.delete();
    scrub_sets.delete();
    search_random = 1'b0;
    search_sets   = '0;
    search_mode   = SEARCH_FULL;
    @(negedge clk);
    scrub_rate = rate;
    start = cycle;
    while (scrub_times.size() < SETS + 2 && guard < rate * (SETS + 4)) begin
      @(negedge clk);
      guard++;
    end
    search_mode = SEARCH_OFF;
    check(scrub_times.size() >= SETS + 1, $sformatf("%0d scrub reads", scrub_times.size()));
    for (int index = 1; index < scrub_times.size(); index++) begin
      int late = scrub_times[index] - (scrub_times[0] + index * rate);
      check(late == 0, $sformatf("scrub read %0d issued %0d cycles after its tick", index, late));
      check(scrub_sets[index] == (scrub_sets[index-1] + 1) % SETS, "scrub set order");
    end
    check(scrub_times[0] - start <= rate + MAINT_PERIOD, "first scrub read late");
    check(pass_events - passes_before == 1, $sformatf(
          "%0d scrub passes counted", pass_events - passes_before));

    // A flip in a row no search reads is found by the scrubber
    put_row(0, SETS / 2);
    mem_err[0][SETS/2][0] = ERR_CORR;
    guard = 0;
    while (mem_err[0][SETS/2][0] != ERR_NONE && guard < rate * (SETS + 4)) begin
      @(negedge clk);
      guard++;
    end
    check(mem_err[0][SETS/2][0] == ERR_NONE, "scrub did not lead to a repair");
    @(negedge clk);
    scrub_rate = 0;
    wait_idle(20);
    scrub_times.delete();
    step(rate * 4);
    check(scrub_times.size() == 0, "scrub read with the rate at 0");
  endtask

  // Both default entries of one VRF found bad by one scrub read
  task automatic test_default_pair(int rate);
    int vrf;
    int guard = 0;
    int writes_before;
    int fbank;
    search_random = 1'b1;
    search_mode   = SEARCH_FULL;
    while (fault_count != 0) pop_fault();

    // Single-bit errors in both families: both rewritten within the bound
    vrf = ((last_scrub_set + 2) % SETS) % VRFS;
    for (int family = 0; family < 2; family++) begin
      def_valid[family][vrf] = 1'b1;
      def_nh[family][vrf] = NH_BITS'(family + 7);
      def_err[family][vrf] = ERR_CORR;
      first_report.delete(def_key(family, vrf));
    end
    writes_before = def_writes;
    worst_def_repair = 0;
    // The scrubber stops once one read has found the pair, so only that
    // read's reports can lead to the repairs
    @(negedge clk);
    scrub_rate = rate;
    while (!first_report.exists(
        def_key(0, vrf)
    ) && guard < rate * (SETS + 4)) begin
      @(negedge clk);
      guard++;
    end
    scrub_rate = 0;
    check(first_report.exists(def_key(0, vrf)) && first_report.exists(def_key(1, vrf)
          ) && first_report[def_key(0, vrf)] == first_report[def_key(1, vrf)],
          "default pair not found by one read");
    guard = 0;
    while ((def_err[0][vrf] != ERR_NONE || def_err[1][vrf] != ERR_NONE) && guard < REPAIR_BOUND) begin
      @(negedge clk);
      guard++;
    end
    check(def_err[0][vrf] == ERR_NONE, $sformatf("IPv4 default of VRF %0d not repaired", vrf));
    check(def_err[1][vrf] == ERR_NONE, $sformatf("IPv6 default of VRF %0d not repaired", vrf));
    check(def_writes - writes_before == 2, $sformatf(
          "%0d default writes for the pair", def_writes - writes_before));
    check(def_nh[0][vrf] == NH_BITS'(7) && def_nh[1][vrf] == NH_BITS'(8),
          "default pair rewritten with the wrong entries");
    check(worst_def_repair <= REPAIR_BOUND, $sformatf(
          "default pair repaired in %0d cycles", worst_def_repair));
    $display("ecc: default pair from one scrub read repaired within %0d cycles", worst_def_repair);

    // Double-bit errors in both families: both reach the fault queue
    vrf = ((last_scrub_set + 2) % SETS) % VRFS;
    for (int family = 0; family < 2; family++) begin
      def_valid[family][vrf] = 1'b1;
      def_err[family][vrf]   = ERR_UNC;
      first_report.delete(def_key(family, vrf));
    end
    guard = 0;
    @(negedge clk);
    scrub_rate = rate;
    while (!first_report.exists(
        def_key(1, vrf)
    ) && guard < rate * (SETS + 4)) begin
      @(negedge clk);
      guard++;
    end
    scrub_rate = 0;
    step(REPAIR_BOUND);
    search_mode = SEARCH_OFF;
    wait_idle(20);
    check(fault_count == 2, $sformatf("%0d faults for the uncorrectable pair", fault_count));
    for (int family = 0; family < 2; family++) begin
      fbank = fault_bank;
      check(fault_valid && fault_set == vrf && fault_way == 0, $sformatf(
            "default fault %0d/%0d/%0d", fault_bank, fault_set, fault_way));
      check(fbank == FBANK_DEF + family, $sformatf(
            "default fault of family %0d in bank %0d", family, fbank));
      pop_fault();
    end
    for (int family = 0; family < 2; family++) begin
      other_write_default(family, vrf);
    end
    wait_idle(20);
  endtask

  // A scrub read finds both default entries of a VRF bad while the default
  // queue has one free place: the IPv4 entry is queued, the IPv6 report is
  // dropped and counted, and a later read finds it again
  task automatic test_default_squeeze(int rate);
    int guard = 0;
    int drops_before;
    int vrf;
    while (fault_count != 0) pop_fault();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int set = 0; set < SETS; set++) begin
        for (int way = 0; way < WAYS; way++) mem_err[bank][set][way] = ERR_NONE;
      end
    end
    for (int family = 0; family < 2; family++) begin
      for (int index = 0; index < VRFS; index++) def_err[family][index] = ERR_NONE;
    end
    wait_idle(20);
    drops_before  = drop_events;
    squeeze_issue = -1;
    search_random = 1'b0;
    search_sets   = '0;
    search_mode   = SEARCH_FULL;

    // Another agent's NOP takes a forced slot, so the scrub read that the
    // first tick brings waits nearly a whole period for the next one
    other_nop();
    while (other_ops.size() != 0 && guard < 4 * MAINT_PERIOD) begin
      @(negedge clk);
      guard++;
    end
    squeeze_armed = 1'b1;
    scrub_rate = 4 * MAINT_PERIOD;
    guard = 0;
    while (squeeze_issue < 0 && guard < 4 * MAINT_PERIOD) begin
      @(negedge clk);
      guard++;
    end
    scrub_rate = 0;
    squeeze_armed = 1'b0;
    check(squeeze_issue >= 0, "no scrub read could be squeezed");
    vrf = squeeze_vrf;
    step(REPAIR_BOUND);
    check(def_err[0][vrf] == ERR_NONE, "IPv4 default not repaired with one free place");
    check(def_err[1][vrf] == ERR_CORR, "IPv6 default repaired although its report found no room");
    check(drop_events > drops_before, "dropped IPv6 default report not counted");
    for (int index = 0; index < squeeze_vrfs.size(); index++) begin
      check(def_err[squeeze_family[index]][squeeze_vrfs[index]] == ERR_NONE, $sformatf(
            "default %0d/%0d that filled the queue not repaired",
            squeeze_family[index],
            squeeze_vrfs[index]
            ));
    end

    // A later scrub read finds the dropped entry again
    guard = 0;
    @(negedge clk);
    scrub_rate = rate;
    while (def_err[1][vrf] != ERR_NONE && guard < rate * (SETS + 4) + REPAIR_BOUND) begin
      @(negedge clk);
      guard++;
    end
    check(def_err[1][vrf] == ERR_NONE, "dropped IPv6 default never repaired");
    check(def_nh[0][vrf] == NH_BITS'(9) && def_nh[1][vrf] == NH_BITS'(10),
          "squeezed default pair rewritten with the wrong entries");
    $display("ecc: default pair with one free place: IPv4 repaired, IPv6 dropped and found again");
    @(negedge clk);
    scrub_rate = 0;
    search_mode = SEARCH_OFF;
    search_random = 1'b1;
    wait_idle(20);
  endtask

  // Scrub under a continuous repair load at saturating search load: bank 0
  // finds a new error on every search, so a repair queue never empties.
  // With no tick lost each read trails its tick by at most 15 ticks, and
  // passes end SETS ticks apart.
  task automatic test_scrub_load(int rate, bit expect_loss);
    int lost_before = model_lost;
    int reads_before = model_reads;
    int repairs_before = repair_events;
    int passes_before;
    int worst_pass = 0;
    int best_pass = 0;
    int window;
    int ticks;
    int reads;
    int repairs;
    window = expect_loss ? rate * 60 : rate * (2 * SETS + 2);
    if (window < rate * 100) window = rate * 100;
    while (fault_count != 0) pop_fault();
    worst_lag = 0;
    search_random = 1'b1;
    search_mode = SEARCH_FULL;
    storm = 1'b1;
    step(200);
    @(negedge clk);
    scrub_rate = rate;
    ticks = model_ticks;
    passes_before = pass_times.size();
    step(window);
    ticks   = model_ticks - ticks;
    reads   = model_reads - reads_before;
    repairs = repair_events - repairs_before;

    // Rows whose reports were dropped in the storm are cleaned by backdoor,
    // then the owed reads catch up
    storm   = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      if (mem_err[0][set][0] == ERR_CORR) mem_err[0][set][0] = ERR_NONE;
    end
    step(OWED_LIMIT * rate * 2 + 200);
    search_mode = SEARCH_OFF;
    check(model_owed <= 1, $sformatf("%0d ticks still owed after the load", model_owed));
    @(negedge clk);
    scrub_rate = 0;
    wait_idle(20);

    // Pass ends under load
    for (int index = passes_before + 1; index < pass_times.size(); index++) begin
      int length = pass_times[index] - pass_times[index-1];
      if (length > worst_pass) worst_pass = length;
      if (best_pass == 0 || length < best_pass) best_pass = length;
    end
    if (expect_loss) begin
      check(model_lost > lost_before, $sformatf("no tick lost at rate %0d under repair load", rate
            ));
    end else begin
      check(model_lost == lost_before, $sformatf(
            "%0d ticks lost at rate %0d", model_lost - lost_before, rate));
      check(worst_lag <= OWED_LIMIT * rate, $sformatf(
            "a scrub read trailed its tick by %0d cycles", worst_lag));
      check(pass_times.size() - passes_before >= 2, $sformatf(
            "%0d scrub passes under load", pass_times.size() - passes_before));
      check(
          worst_pass <= SETS * rate + OWED_LIMIT * rate &&
              best_pass >= SETS * rate - OWED_LIMIT * rate,
          $sformatf("scrub pass took %0d to %0d cycles at rate %0d", best_pass, worst_pass, rate));
      check(repairs >= reads - 1, $sformatf(
            "%0d repairs against %0d scrub reads under load", repairs, reads));
      $display(
          "ecc: scrub at rate %0d under repair load: %0d ticks, %0d reads, %0d repairs, passes %0d to %0d cycles (stated %0d), worst lag %0d cycles",
          rate, ticks, reads, repairs, best_pass, worst_pass, SETS * rate, worst_lag);
    end
    if (expect_loss) begin
      $display("ecc: scrub at rate %0d under repair load: %0d ticks, %0d reads, %0d lost", rate,
               ticks, reads, model_lost - lost_before);
    end
  endtask

  // Clearing sweep forgets the poison list
  task automatic test_clear();
    int reads_before = reads_of(0, 3);
    put_row(0, 3);
    mem_err[0][3][0] = ERR_UNC;
    search_rows(0, 3, 40);
    wait_idle(20);
    check(reads_of(0, 3) == reads_before + 1, "poison setup");
    for (int set = 0; set < SETS; set++) begin
      init_rows[set] = 0;
      init_defs[set] = 0;
    end
    ovf_clears = 0;
    init_done_rise = -1;
    @(negedge clk);
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    step(2);
    check(sweeping, "sweeping did not rise");
    while (sweeping) @(negedge clk);
    for (int set = 0; set < SETS; set++) begin
      check(init_rows[set] == 1 && init_defs[set] == 0, $sformatf("clearing sweep set %0d", set));
    end
    check(ovf_clears == 1, "clearing sweep OVF_CLEAR");
    check(mem_err[0][3][0] == ERR_NONE, "clearing sweep left the row");
    mem_err[0][3][0] = ERR_UNC;
    search_rows(0, 3, 40);
    wait_idle(20);
    check(reads_of(0, 3) == reads_before + 2, "poison list survived the clearing sweep");
    while (fault_count != 0) pop_fault();
    other_write_row(0, 3, 0);
    wait_idle(20);
  endtask

  // A slot the flush check found bad: it enters the fault queue and the poison
  // list although it is correctable, its reports are then ignored, and repair
  // of a fresh flip beside it keeps it as its raw word
  task automatic test_check_fault();
    int bank = NUM_BANKS - 1;
    int set = 5 % SETS;
    string key = way_key(bank, set, 1);

    // A clearing sweep empties the poison list left by the cases before
    @(negedge clk);
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    step(2);
    while (sweeping) @(negedge clk);
    while (fault_count != 0) pop_fault();

    repair_reads.delete();
    repair_writes.delete();
    put_row(bank, set);
    mem_err[bank][set][1] = ERR_CORR;
    mem_syn[bank][set][1] = 1;
    stuck[slot_id(bank, set, 1)] = 1;
    @(negedge clk);
    check_fault_valid = 1'b1;
    check_fault_bank = BANK_BITS'(bank);
    check_fault_set = SET_BITS'(set);
    check_fault_ways = WAYS'(2);
    @(negedge clk);
    check_fault_valid = 1'b0;
    wait_idle(20);
    check(fault_count == 1 && fault_bank == bank && fault_set == set && fault_way == 1, $sformatf(
          "flush check fault reached the queue as %0d/%0d/%0d, %0d entries", fault_bank,
          fault_set, fault_way, fault_count));
    listed[key] = 1;

    search_rows(bank, set, 500);
    wait_idle(20);
    check(reads_of(bank, set) == 0, $sformatf(
          "listed correctable slot repaired %0d times", reads_of(bank, set)));
    first_report.delete(row_key(bank, set));

    mem_err[bank][set][0] = ERR_CORR;
    search_rows(bank, set, 50);
    wait_idle(20);
    check(reads_of(bank, set) == 1 && writes_of(bank, set) == 1, $sformatf(
          "fresh flip beside a listed slot: %0d reads, %0d writes", reads_of(bank, set),
          writes_of(bank, set)));
    check(mem_err[bank][set][0] == ERR_NONE, "fresh flip beside a listed slot not repaired");
    check(listed.exists(key), "repair took the slot off the poison list");
    search_rows(bank, set, 200);
    wait_idle(20);
    check(reads_of(bank, set) == 1, "listed slot reported again after the repair");

    // A re-encoding write takes it off the list, and it is repaired again
    other_write_row(bank, set, 1);
    wait_idle(20);
    check(mem_err[bank][set][1] == ERR_CORR, "stuck slot model lost its error");
    search_rows(bank, set, 50);
    wait_idle(20);
    check(reads_of(bank, set) >= 2, "poison entry of a stuck slot not removed by a write");
    pop_fault();
    stuck.delete(slot_id(bank, set, 1));
    other_write_row(bank, set, 1);
    wait_idle(20);
    check(fault_count == 0, "fault queue not empty after the check-fault case");
  endtask

  // Stuck-slot helpers
  task automatic make_stuck(int bank, int set, int way, int syn);
    stuck[slot_id(bank, set, way)] = SYN_BITS'(syn);
    mem_err[bank][set][way] = ERR_CORR;
    mem_syn[bank][set][way] = SYN_BITS'(syn);
  endtask

  task automatic flip(int bank, int set, int way, int syn);
    mem_err[bank][set][way] = ERR_CORR;
    mem_syn[bank][set][way] = SYN_BITS'(syn);
  endtask

  task automatic make_def_stuck(int family, int vrf, int syn, int nh);
    stuck[def_id(family, vrf)] = SYN_BITS'(syn);
    def_valid[family][vrf] = 1'b1;
    def_nh[family][vrf] = NH_BITS'(nh);
    def_err[family][vrf] = ERR_CORR;
    def_syn[family][vrf] = DEF_SYN_BITS'(syn);
  endtask

  // The stuck bit is gone and another agent gives the slot fresh check bits
  task automatic heal(int bank, int set, int way);
    stuck.delete(slot_id(bank, set, way));
    other_write_row(bank, set, way);
    wait_idle(20);
  endtask

  task automatic heal_default(int family, int vrf);
    stuck.delete(def_id(family, vrf));
    other_write_default(family, vrf);
    wait_idle(20);
  endtask

  // A write of the row by another agent that keeps one way as its raw word
  task automatic other_write_row_raw(int bank, int set, int way, int raw_way);
    slot_t slot;
    other_write_row(bank, set, way);
    slot = other_ops.pop_back();
    slot.data[MQ_RAW_LSB+raw_way] = 1'b1;
    other_ops.push_back(slot);
  endtask

  function automatic int repairs_row(int bank, int set);
    return count_of(repair_count, slot_id(bank, set, 0));
  endfunction

  function automatic int reads_row(int bank, int set);
    return count_of(repair_read_count, slot_id(bank, set, 0));
  endfunction

  function automatic int repairs_def(int family, int vrf);
    return count_of(repair_count, def_id(family, vrf));
  endfunction

  task automatic expect_head(bit [FAULT_KIND_BITS-1:0] kind, int bank, int set, int way,
                             string what);
    check(fault_valid && fault_kind == kind && int'(fault_bank) == bank &&
            int'(fault_set) == set && int'(fault_way) == way,
          $sformatf("%s: fault head valid %0d kind %0d at %0d/%0d/%0d, expected kind %0d at %0d/%0d/%0d",
                    what, fault_valid, fault_kind, fault_bank, fault_set, fault_way, kind, bank,
                    set, way));
  endtask

  task automatic clear_sweep();
    @(negedge clk);
    clear_req = 1'b1;
    @(negedge clk);
    clear_req = 1'b0;
    step(2);
    while (sweeping) @(negedge clk);
  endtask

  // Every case starts from empty queues and lists, with no stuck bank slot
  task automatic fresh_state(string name);
    int healed[$];
    $display("ecc: case %s", name);
    search_mode = SEARCH_OFF;
    search_def_on = 1'b0;
    search_random = 1'b1;
    search_sets = '0;
    scrub_rate = 0;
    probe_on = 1'b0;
    wait_idle(20);
    stuck_listed.delete();
    foreach (stuck[id]) begin
      if (id < DEF_ID_BASE) healed.push_back(id);
    end
    foreach (healed[index]) stuck.delete(healed[index]);
    clear_sweep();
    wait_idle(20);
    while (fault_count != 0) pop_fault();
    listed.delete();
    first_report.delete();
    repair_count.delete();
    repair_read_count.delete();
    seen_repeat.delete();
    seen_flight.delete();
    seen_ignored.delete();
    watch_id = -1;
    watch_class.delete();
    watch_age.delete();
    worst_repair = 0;
    worst_def_repair = 0;
  endtask

  // A fresh stuck slot read by every search: one repair, then one STUCK entry
  task automatic stuck_once(int bank, int set, int way, int syn, string what);
    int id = slot_id(bank, set, way);
    int repairs = repairs_row(bank, set);
    int events = repair_events;
    int listed_before = stuck_events;
    int repeats = count_of(seen_repeat, id);
    put_row(bank, set);
    make_stuck(bank, set, way, syn);
    search_rows(bank, set, 600);
    wait_idle(20);
    check(repairs_row(bank, set) - repairs == 1 && repair_events - events == 1, $sformatf(
          "%s: %0d repairs (%0d events), expected 1", what, repairs_row(bank, set) - repairs,
          repair_events - events));
    check(count_of(seen_repeat, id) > repeats, $sformatf("%s: no repeat report", what));
    check(fault_count == 1, $sformatf("%s: %0d faults, expected 1", what, fault_count));
    expect_head(FAULT_STUCK, bank, set, way, what);
    check(stuck_events - listed_before == 1, $sformatf(
          "%s: %0d stuck events, expected 1", what, stuck_events - listed_before));
    model_listed(id, SYN_BITS'(syn));
    first_report.delete(row_key(bank, set));
    pop_fault();
  endtask

  // Existing kinds: uncorrectable by repair, and a flush check
  task automatic test_fault_kinds();
    int bank = NUM_BANKS - 1;
    int set = 2;
    int way = 1 % WAYS;
    int vrf = 1 % VRFS;
    fresh_state("fault_kinds");

    // Uncorrectable slot found by repair
    put_row(bank, set);
    mem_err[bank][set][way] = ERR_UNC;
    report_row(bank, set);
    check(fault_count == 1, $sformatf("%0d faults after an uncorrectable slot", fault_count));
    expect_head(FAULT_UNCORR, bank, set, way, "uncorrectable slot");
    pop_fault();

    // Flush check of a rewritten row
    put_row(0, 3);
    @(negedge clk);
    check_fault_valid = 1'b1;
    check_fault_bank = '0;
    check_fault_set = SET_BITS'(3);
    check_fault_ways = WAYS'(1);
    @(negedge clk);
    check_fault_valid = 1'b0;
    wait_idle(20);
    check(fault_count == 1, $sformatf("%0d faults after a flush check fault", fault_count));
    expect_head(FAULT_FLUSH, 0, 3, 0, "flush check fault");
    listed[way_key(0, 3, 0)] = 1;
    pop_fault();

    // Uncorrectable IPv6 default entry
    def_valid[1][vrf] = 1'b1;
    def_err[1][vrf] = ERR_UNC;
    search_def_on = 1'b1;
    search_def_family = 1'b1;
    search_def_vrf = VRF_BITS'(vrf);
    search_rows(0, 0, 30);
    search_def_on = 1'b0;
    wait_idle(20);
    check(fault_count == 1, $sformatf("%0d faults after an uncorrectable default", fault_count));
    expect_head(FAULT_UNCORR, NUM_BANKS + 1, vrf, 0, "uncorrectable IPv6 default");
    pop_fault();

    other_write_row(bank, set, way);
    other_write_row(0, 3, 0);
    other_write_default(1, vrf);
    wait_idle(20);
  endtask

  // A stuck bit in a row that every search reads, scrubbed as well once listed
  task automatic stuck_hot(int bank, int set, int way, int syn, int window, int rate, string what);
    int id = slot_id(bank, set, way);
    int start;
    int repaired_at = -1;
    int listed_at = -1;
    int repairs_before = repair_events;
    int stuck_before = stuck_events;
    int drops_before = drop_events;
    int ignored_before = count_of(seen_ignored, id);
    int late_repairs;
    put_row(bank, set);
    make_stuck(bank, set, way, syn);
    search_random = 1'b0;
    search_sets = '0;
    search_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'(set);
    search_mode = SEARCH_FULL;
    start = cycle;
    for (int index = 0; index < window; index++) begin
      @(negedge clk);
      if (repaired_at < 0 && repairs_row(bank, set) != 0) repaired_at = cycle;
      if (listed_at < 0 && fault_valid) begin
        listed_at = cycle;
        late_repairs = repair_events;
        model_listed(id, SYN_BITS'(syn));
      end
      if (index == REPAIR_BOUND) scrub_rate = rate;
    end
    search_mode = SEARCH_OFF;
    scrub_rate = 0;
    search_random = 1'b1;
    wait_idle(20);
    if (listed_at < 0) late_repairs = repair_events;
    check(repairs_row(bank, set) == 1 && reads_row(bank, set) == 1, $sformatf(
          "%s: %0d repair reads and %0d repair writes, expected 1", what, reads_row(bank, set),
          repairs_row(bank, set)));
    check(repair_events - repairs_before == 1, $sformatf(
          "%s: %0d repair events, expected 1", what, repair_events - repairs_before));
    check(count_of(seen_repeat, id) > 0, $sformatf("%s: no repeat report", what));
    check(fault_count == 1, $sformatf("%s: %0d faults, expected 1", what, fault_count));
    expect_head(FAULT_STUCK, bank, set, way, what);
    check(stuck_events - stuck_before == 1, $sformatf(
          "%s: %0d stuck events, expected 1", what, stuck_events - stuck_before));
    check(repair_events == late_repairs, $sformatf(
          "%s: %0d repairs after the slot was listed", what, repair_events - late_repairs));
    check(drop_events == drops_before, $sformatf("%s: reports dropped", what));
    model_listed(id, SYN_BITS'(syn));
    first_report.delete(row_key(bank, set));
    $display(
        "ecc: stuck_repeat, %s: 1 repair %0d cycles after the first search, STUCK entry at %0d cycles, then %0d reports ignored over %0d cycles with %0d repairs",
        what, repaired_at - start, listed_at - start, count_of(seen_ignored, id) - ignored_before,
        start + window - listed_at, repair_events - late_repairs);
    pop_fault();
  endtask

  task automatic test_stuck_repeat(int rate);
    int window = 6 * REPAIR_BOUND;
    fresh_state("stuck_repeat");
    stuck_hot(1 % NUM_BANKS, 3, 1 % WAYS, 43, window, rate, "data bit");

    // The overall parity bit has syndrome 0
    stuck_hot(0, 4, 0, 0, 2 * REPAIR_BOUND, rate, "overall parity bit");
    heal(1 % NUM_BANKS, 3, 1 % WAYS);
    heal(0, 4, 0);
    check(fault_count == 0, "fault queue not empty after stuck_repeat");
  endtask

  // A probe search reads the stuck row once, at a set offset from its repair
  // write. Reads before the write are in flight and never make it stuck.
  task automatic test_stuck_in_flight();
    int offsets[$] = '{-10, -9, -8, -7, -6, -5, -4, -3, -2, -1, 1, 2, 3};
    fresh_state("stuck_in_flight");
    for (int index = 0; index < offsets.size(); index++) begin
      int offset = offsets[index];
      int bank = index % NUM_BANKS;
      int set = 1 + (index / NUM_BANKS) % (SETS - 1);
      int way = index % WAYS;
      int id = slot_id(bank, set, way);
      int stuck_before = stuck_events;
      int repeats = count_of(seen_repeat, id);
      int flights = count_of(seen_flight, id);
      int write;
      int guard = 0;
      bit listed_early;
      string outcome;
      put_row(bank, set);
      make_stuck(bank, set, way, 5 + index);
      probe_bank = bank;
      probe_set = set;
      probe_offset = offset;
      probe_read = -1;
      probe_search = -1;
      probe_on = 1'b1;
      search_random = 1'b0;
      search_sets = '0;
      search_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'(set);
      search_mode = SEARCH_FULL;
      step(1);
      search_sets = '0;
      while ((probe_search < 0 || cycle < probe_search + 40) && guard < 2 * REPAIR_BOUND) begin
        step(1);
        guard++;
      end
      step(60);
      search_mode = SEARCH_OFF;
      search_random = 1'b1;
      probe_on = 1'b0;
      wait_idle(20);
      write = last_write.exists(slot_id(bank, set, 0)) ? last_write[slot_id(bank, set, 0)] : -1;
      check(probe_search >= 0 && write >= 0 && probe_search - write == offset, $sformatf(
            "probe for offset %0d: search at %0d, repair write at %0d", offset, probe_search, write
            ));
      check(repairs_row(bank, set) == 1, $sformatf(
            "offset %0d: %0d repairs before any later read", offset, repairs_row(bank, set)));
      listed_early = fault_count != 0 || stuck_events != stuck_before;
      if (offset < 0) begin
        check(count_of(seen_repeat, id) == repeats, $sformatf(
              "offset %0d: the model took the probe for a repeat", offset));
        check(!listed_early, $sformatf(
              "offset %0d: a report read before the repair write made the slot stuck (%0d faults, %0d stuck events)",
              offset, fault_count, stuck_events - stuck_before));

        // A read after the write is a repeat
        report_row(bank, set);
      end
      check(count_of(seen_repeat, id) > repeats, $sformatf(
            "offset %0d: the model saw no repeat", offset));
      check(fault_count == 1 && stuck_events - stuck_before == 1, $sformatf(
            "offset %0d: %0d faults and %0d stuck events after a read after the write", offset,
            fault_count, stuck_events - stuck_before));
      expect_head(FAULT_STUCK, bank, set, way, $sformatf("offset %0d", offset));
      check(repairs_row(bank, set) == 1, $sformatf(
            "offset %0d: %0d repairs in all", offset, repairs_row(bank, set)));
      outcome = offset > 0 ? "listed" : listed_early ? "listed (wrong)" :
          "not listed, then listed by a later read";
      $display(
          "ecc: stuck_in_flight: probe issued %0d cycles from the repair write, its report %0d cycles after the write's cycle 3, %0d reports in flight after the write, %s",
          offset, offset + 4, count_of(seen_flight, id) - flights, outcome);
      pop_fault();
      heal(bank, set, way);
    end
  endtask

  task automatic test_stuck_second_flip();
    int bank = 0;
    int set = 2;
    int way = 0;
    int id = slot_id(bank, set, way);
    int bank_b = NUM_BANKS - 1;
    int set_b = 3;
    int way_b = WAYS - 1;
    int prior;
    int reads_before;
    int stuck_before;
    fresh_state("stuck_second_flip");

    // A repaired slot, then a flip of another bit: a fresh flip
    put_row(bank, set);
    flip(bank, set, way, 17);
    search_rows(bank, set, 300);
    wait_idle(20);
    check(repairs_row(bank, set) == 1 && mem_err[bank][set][way] == ERR_NONE && fault_count == 0,
          "first flip not repaired once");
    flip(bank, set, way, 34);
    worst_repair = 0;
    stuck_before = stuck_events;
    search_rows(bank, set, 300);
    wait_idle(20);
    check(count_of(seen_repeat, id) == 0, "the model took a flip of another bit for a repeat");
    check(repairs_row(bank, set) == 2 && mem_err[bank][set][way] == ERR_NONE, $sformatf(
          "flip of another bit in a repaired slot: %0d repairs in all, expected 2",
          repairs_row(bank, set)));
    check(fault_count == 0 && stuck_events == stuck_before,
          "flip of another bit in a repaired slot was listed");
    check(worst_repair <= REPAIR_BOUND, $sformatf(
          "flip of another bit repaired in %0d cycles", worst_repair));
    $display("ecc: stuck_second_flip: another bit of a repaired slot repaired in %0d cycles",
             worst_repair);

    // The bit just corrected flips again and is taken for a stuck bit
    flip(bank, set, way, 34);
    search_rows(bank, set, 300);
    wait_idle(20);
    check(repairs_row(bank, set) == 2, $sformatf(
          "second flip of the corrected bit: %0d repairs in all, expected 2", repairs_row(bank, set)
          ));
    check(fault_count == 1 && stuck_events - stuck_before == 1,
          "second flip of the corrected bit not listed");
    expect_head(FAULT_STUCK, bank, set, way, "second flip of the corrected bit");
    model_listed(id, SYN_BITS'(34));
    pop_fault();
    heal(bank, set, way);

    // A listed slot: another bit, read while the stuck bit agrees with the data
    stuck_once(bank_b, set_b, way_b, 51, "listed slot");
    prior = repairs_row(bank_b, set_b);
    stuck_before = stuck_events;
    worst_repair = 0;
    flip(bank_b, set_b, way_b, 12);
    search_rows(bank_b, set_b, REPAIR_BOUND / 2);
    wait_idle(20);
    check(repairs_row(bank_b, set_b) - prior == 1, $sformatf(
          "another bit of a listed slot: %0d repairs, expected 1",
          repairs_row(bank_b, set_b) - prior));
    check(fault_count == 0 && stuck_events == stuck_before,
          "another bit of a listed slot entered the fault queue");
    check(worst_repair <= REPAIR_BOUND, $sformatf(
          "another bit of a listed slot repaired in %0d cycles", worst_repair));
    $display("ecc: stuck_second_flip: another bit of a listed slot repaired in %0d cycles",
             worst_repair);

    // A flip in another way of the row: the row is rewritten and the slot stays listed
    prior = repairs_row(bank_b, set_b);
    worst_repair = 0;
    flip(bank_b, set_b, (way_b + 1) % WAYS, 66);
    search_rows(bank_b, set_b, REPAIR_BOUND / 2);
    wait_idle(20);
    check(repairs_row(bank_b, set_b) - prior == 1 && mem_err[bank_b][set_b][(way_b+1)%WAYS] ==
          ERR_NONE, $sformatf("flip beside a listed slot: %0d repairs, expected 1",
                              repairs_row(bank_b, set_b) - prior));
    check(fault_count == 0 && stuck_events == stuck_before,
          "flip beside a listed slot made a fault entry");
    check(worst_repair <= REPAIR_BOUND, $sformatf(
          "flip beside a listed slot repaired in %0d cycles", worst_repair));

    // The listed slot turns uncorrectable
    reads_before = reads_row(bank_b, set_b);
    mem_err[bank_b][set_b][way_b] = ERR_UNC;
    search_rows(bank_b, set_b, 300);
    wait_idle(20);
    check(reads_row(bank_b, set_b) == reads_before + 1, $sformatf(
          "uncorrectable listed slot: %0d repair reads, expected 1",
          reads_row(bank_b, set_b) - reads_before));
    check(fault_count == 1, $sformatf("uncorrectable listed slot: %0d faults", fault_count));
    expect_head(FAULT_UNCORR, bank_b, set_b, way_b, "uncorrectable listed slot");
    listed[way_key(bank_b, set_b, way_b)] = 1;
    pop_fault();
    heal(bank_b, set_b, way_b);
  endtask

  task automatic test_stuck_update();
    int bank = 0;
    int set = 1;
    int way = 0;
    int id = slot_id(bank, set, way);
    int bank_b = NUM_BANKS - 1;
    int set_b = 2;
    int way_b = WAYS - 1;
    int id_b = slot_id(bank_b, set_b, way_b);
    int stuck_before;
    int repeats;
    fresh_state("stuck_update");

    // An update between the repair and the next read: no repeat
    put_row(bank, set);
    make_stuck(bank, set, way, 29);
    report_row(bank, set);
    check(repairs_row(bank, set) == 1 && fault_count == 0, $sformatf(
          "one report of a stuck slot: %0d repairs, %0d faults", repairs_row(bank, set),
          fault_count));
    other_write_row(bank, set, (way + 1) % WAYS);
    wait_idle(20);
    stuck_before = stuck_events;
    repeats = count_of(seen_repeat, id);
    report_row(bank, set);
    check(count_of(seen_repeat, id) == repeats,
          "the model took a report after an update for a repeat");
    check(repairs_row(bank, set) == 2, $sformatf(
          "report after an update of the row: %0d repairs in all, expected 2",
          repairs_row(bank, set)));
    check(fault_count == 0 && stuck_events == stuck_before,
          "slot listed although an update came between its repair and the report");
    report_row(bank, set);
    check(repairs_row(bank, set) == 2 && fault_count == 1 && stuck_events - stuck_before == 1,
          "repeat after the second repair not listed once");
    expect_head(FAULT_STUCK, bank, set, way, "repeat after an update and a repair");
    model_listed(id, SYN_BITS'(29));
    pop_fault();

    // Writes of other rows, and of the row with the slot kept raw, are no update
    put_row(bank_b, set_b);
    make_stuck(bank_b, set_b, way_b, 60);
    report_row(bank_b, set_b);
    check(repairs_row(bank_b, set_b) == 1 && fault_count == 0, "one report of the second slot");
    if (NUM_BANKS > 1) other_write_row((bank_b + 1) % NUM_BANKS, set_b, way_b);
    other_write_row(bank_b, set_b + 1, way_b);
    other_write_row_raw(bank_b, set_b, (way_b + 1) % WAYS, way_b);
    wait_idle(20);
    stuck_before = stuck_events;
    report_row(bank_b, set_b);
    check(count_of(seen_repeat, id_b) > 0, "the model saw no repeat past other writes");
    check(repairs_row(bank_b, set_b) == 1, $sformatf(
          "slot repaired again after writes that were no update of it (%0d repairs)",
          repairs_row(bank_b, set_b)));
    check(fault_count == 1 && stuck_events - stuck_before == 1,
          "repeat not listed after writes that were no update of the slot");
    expect_head(FAULT_STUCK, bank_b, set_b, way_b, "repeat past other writes");
    model_listed(id_b, SYN_BITS'(60));
    pop_fault();

    // A listed slot that takes an update leaves the list
    other_write_row(bank, set, (way + 1) % WAYS);
    wait_idle(20);
    stuck_before = stuck_events;
    report_row(bank, set);
    check(repairs_row(bank, set) == 3 && fault_count == 0 && stuck_events == stuck_before,
          $sformatf("listed slot after an update: %0d repairs in all (expected 3), %0d faults",
                    repairs_row(bank, set), fault_count));
    report_row(bank, set);
    check(fault_count == 1 && stuck_events - stuck_before == 1,
          "slot not listed again after its update and repair");
    expect_head(FAULT_STUCK, bank, set, way, "listed again after an update");
    pop_fault();

    // A clearing sweep updates every row
    clear_sweep();
    wait_idle(20);
    stuck_before = stuck_events;
    report_row(bank_b, set_b);
    check(repairs_row(bank_b, set_b) == 2 && fault_count == 0 && stuck_events == stuck_before,
          $sformatf("listed slot after a clearing sweep: %0d repairs in all (expected 2), %0d faults",
                    repairs_row(bank_b, set_b), fault_count));
    report_row(bank_b, set_b);
    check(fault_count == 1 && stuck_events - stuck_before == 1,
          "slot not listed again after the clearing sweep");
    expect_head(FAULT_STUCK, bank_b, set_b, way_b, "listed again after a clearing sweep");
    pop_fault();
    heal(bank, set, way);
    heal(bank_b, set_b, way_b);
  endtask

  task automatic search_default(int family, int vrf, int count);
    search_def_on = 1'b1;
    search_def_family = family[0];
    search_def_vrf = VRF_BITS'(vrf);
    search_rows(0, 0, count);
    search_def_on = 1'b0;
    wait_idle(20);
  endtask

  // Default entries: bank NUM_BANKS + family, the VRF as set, way 0
  task automatic test_stuck_default();
    int vrfs[2] = '{1 % VRFS, 2 % VRFS};
    int syns[2] = '{7, 9};
    int third = 3 % VRFS;
    int prior;
    int stuck_before;
    int lost_before;
    int repairs;
    fresh_state("stuck_default");
    for (int family = 0; family < 2; family++) begin
      int vrf = vrfs[family];
      int id = def_id(family, vrf);
      prior = repairs_def(family, vrf);
      stuck_before = stuck_events;
      make_def_stuck(family, vrf, syns[family], 5 + family);
      search_default(family, vrf, 3 * REPAIR_BOUND / 4);
      check(repairs_def(family, vrf) - prior == 1, $sformatf(
            "stuck default %0d/%0d: %0d repairs, expected 1", family, vrf,
            repairs_def(family, vrf) - prior));
      check(count_of(seen_repeat, id) > 0, "the model saw no repeat of the default entry");
      check(fault_count == 1 && stuck_events - stuck_before == 1, $sformatf(
            "stuck default %0d/%0d: %0d faults, %0d stuck events", family, vrf, fault_count,
            stuck_events - stuck_before));
      expect_head(FAULT_STUCK, NUM_BANKS + family, vrf, 0, $sformatf(
                  "stuck default %0d/%0d", family, vrf));
      check(def_valid[family][vrf] && def_nh[family][vrf] == NH_BITS'(5 + family),
            "stuck default entry lost its contents");
      model_listed(id, SYN_BITS'(syns[family]));
      pop_fault();
    end

    // A third entry finds the default stuck list full
    prior = repairs_def(0, third);
    stuck_before = stuck_events;
    lost_before = fault_lost;
    worst_def_repair = 0;
    make_def_stuck(0, third, 3, 9);
    search_default(0, third, REPAIR_BOUND / 2);
    repairs = repairs_def(0, third) - prior;
    check(repairs >= 2, $sformatf(
          "default beyond the full stuck list repaired %0d times", repairs));
    check(int'(fault_lost) - lost_before >= (repairs > 2 ? repairs - 1 : 1), $sformatf(
          "default beyond the full stuck list: %0d losses for %0d repairs",
          int'(fault_lost) - lost_before, repairs));
    check(fault_count == 0 && stuck_events == stuck_before,
          "default listed beyond the stuck list depth");
    check(worst_def_repair <= REPAIR_BOUND, $sformatf(
          "default beyond the full stuck list waited %0d cycles for repair", worst_def_repair));
    $display("ecc: stuck_default: third stuck entry repaired %0d times in %0d cycles, %0d losses",
             repairs, REPAIR_BOUND / 2, int'(fault_lost) - lost_before);
    heal_default(0, third);

    // A DEF_CMD write releases a listed entry
    other_write_default(0, vrfs[0]);
    wait_idle(20);
    prior = repairs_def(0, vrfs[0]);
    stuck_before = stuck_events;
    search_default(0, vrfs[0], 1);
    check(repairs_def(0, vrfs[0]) - prior == 1 && fault_count == 0 && stuck_events == stuck_before,
          $sformatf("listed default after an update: %0d repairs, %0d faults",
                    repairs_def(0, vrfs[0]) - prior, fault_count));
    search_default(0, vrfs[0], 1);
    check(fault_count == 1 && stuck_events - stuck_before == 1,
          "default not listed again after its update and repair");
    expect_head(FAULT_STUCK, NUM_BANKS, vrfs[0], 0, "default listed again after an update");
    pop_fault();
    heal_default(0, vrfs[0]);
    heal_default(1, vrfs[1]);
  endtask

  // The memory of a repair lasts for RECENT_DEPTH corrected slots of its queue
  task automatic recent_probe(int bank, int set, int way, int syn, int other_rows,
                              bit other_queues, bit expect_listed, string what);
    int id = slot_id(bank, set, way);
    int stuck_before;
    int other_bank = (bank + 1) % NUM_BANKS;
    put_row(bank, set);
    make_stuck(bank, set, way, syn);
    report_row(bank, set);
    check(repairs_row(bank, set) == 1 && fault_count == 0, $sformatf(
          "%s: first report gave %0d repairs, %0d faults", what, repairs_row(bank, set),
          fault_count));

    // Fresh flips corrected in between, in this bank's queue or in others
    for (int index = 0; index < other_rows; index++) begin
      int flip_set = SETS - 1 - index;
      if (other_queues) begin
        put_row(other_bank, flip_set);
        flip(other_bank, flip_set, 0, 30 + 4 * syn + index);
        report_row(other_bank, flip_set);
        def_valid[index%2][index%VRFS] = 1'b1;
        def_err[index%2][index%VRFS] = ERR_CORR;
        def_syn[index%2][index%VRFS] = DEF_SYN_BITS'(1 + index);
        search_default(index % 2, index % VRFS, 1);
        check(mem_err[other_bank][flip_set][0] == ERR_NONE &&
                def_err[index%2][index%VRFS] == ERR_NONE, $sformatf(
              "%s: flip %0d in another queue not repaired", what, index));
      end else begin
        put_row(bank, flip_set);
        flip(bank, flip_set, index % WAYS, 30 + 4 * syn + index);
        report_row(bank, flip_set);
        check(mem_err[bank][flip_set][index%WAYS] == ERR_NONE, $sformatf(
              "%s: flip %0d in the same queue not repaired", what, index));
      end
    end
    stuck_before = stuck_events;
    report_row(bank, set);
    if (expect_listed) begin
      check(count_of(seen_repeat, id) > 0, $sformatf("%s: the model saw no repeat", what));
      check(repairs_row(bank, set) == 1 && fault_count == 1 && stuck_events - stuck_before == 1,
            $sformatf("%s: %0d repairs in all, %0d faults, %0d stuck events, expected 1, 1, 1",
                      what, repairs_row(bank, set), fault_count, stuck_events - stuck_before));
      expect_head(FAULT_STUCK, bank, set, way, what);
    end else begin
      check(count_of(seen_repeat, id) == 0, $sformatf("%s: the model saw a repeat", what));
      check(repairs_row(bank, set) == 2 && fault_count == 0 && stuck_events == stuck_before,
            $sformatf("%s: %0d repairs in all, %0d faults, %0d stuck events, expected 2, 0, 0",
                      what, repairs_row(bank, set), fault_count, stuck_events - stuck_before));

      // The repair just made is remembered
      report_row(bank, set);
      check(repairs_row(bank, set) == 2 && fault_count == 1 && stuck_events - stuck_before == 1,
            $sformatf("%s: repeat after the second repair: %0d repairs, %0d faults", what,
                      repairs_row(bank, set), fault_count));
      expect_head(FAULT_STUCK, bank, set, way, what);
    end
    $display("ecc: stuck_recent: %s: %0d repairs, then listed", what, repairs_row(bank, set));
    pop_fault();
    heal(bank, set, way);
  endtask

  task automatic test_stuck_recent();
    fresh_state("stuck_recent");
    recent_probe(0, 1, 0, 13, RECENT_DEPTH - 1, 1'b0, 1'b1,
                 "one other slot of the queue corrected");
    recent_probe(0, 2, WAYS - 1, 14, RECENT_DEPTH, 1'b0, 1'b0,
                 "two other slots of the queue corrected");
    if (NUM_BANKS > 1) begin
      recent_probe(0, 3, 0, 15, RECENT_DEPTH, 1'b1, 1'b1, "two slots of other queues corrected");
    end
  endtask

  // A bank with STUCK_DEPTH listed slots, then a full fault queue
  task automatic test_stuck_list_full();
    int bank = NUM_BANKS - 1;
    int id;
    int prior;
    int repairs;
    int mid;
    int lost_before;
    int overflow_before;
    int stuck_before;
    int drops_before;
    int made = 0;
    int flip_bank[$];
    int flip_set[$];
    int flip_way[$];
    int window = 5 * REPAIR_BOUND;
    fresh_state("stuck_list_full");
    for (int index = 0; index < STUCK_DEPTH; index++) begin
      stuck_once(bank, 1 + index, index % WAYS, 21 + index, $sformatf("stuck slot %0d of the bank",
                                                                       index));
    end

    // A further stuck slot: repaired at every report, the loss counted, while
    // fresh flips in other rows keep their bound
    put_row(bank, STUCK_DEPTH + 1);
    make_stuck(bank, STUCK_DEPTH + 1, 0, 40);
    id = slot_id(bank, STUCK_DEPTH + 1, 0);
    prior = repairs_row(bank, STUCK_DEPTH + 1);
    lost_before = fault_lost;
    stuck_before = stuck_events;
    drops_before = drop_events;
    worst_repair = 0;
    worst_def_repair = 0;
    search_random = 1'b0;
    search_sets = '0;
    search_sets[bank*SET_BITS+:SET_BITS] = SET_BITS'(STUCK_DEPTH + 1);
    search_mode = SEARCH_FULL;
    for (int index = 0; index < window / 256; index++) begin
      int other_bank = index % NUM_BANKS;
      int other_set = STUCK_DEPTH + 2 + (index / NUM_BANKS) % (SETS - STUCK_DEPTH - 2);
      int other_way = index % WAYS;
      put_row(other_bank, other_set);
      flip(other_bank, other_set, other_way, 1 + index % 70);
      flip_bank.push_back(other_bank);
      flip_set.push_back(other_set);
      flip_way.push_back(other_way);
      search_sets[other_bank*SET_BITS+:SET_BITS] = SET_BITS'(other_set);
      if (index % 4 == 3) begin
        int family = (index / 4) % 2;
        int vrf = (index / 8) % VRFS;
        def_valid[family][vrf] = 1'b1;
        def_nh[family][vrf] = NH_BITS'(index);
        def_err[family][vrf] = ERR_CORR;
        def_syn[family][vrf] = DEF_SYN_BITS'(1 + (index / 4) % 9);
        search_def_on = 1'b1;
        search_def_family = family[0];
        search_def_vrf = VRF_BITS'(vrf);
      end
      step(1);
      search_def_on = 1'b0;
      search_sets[other_bank*SET_BITS+:SET_BITS] =
          other_bank == bank ? SET_BITS'(STUCK_DEPTH + 1) : '0;
      step(255);
    end
    search_mode = SEARCH_OFF;
    search_random = 1'b1;
    wait_idle(20);
    repairs = repairs_row(bank, STUCK_DEPTH + 1) - prior;
    check(repairs >= 2, $sformatf("stuck slot beyond the full list repaired %0d times", repairs));
    check(int'(fault_lost) - lost_before >= (repairs > 2 ? repairs - 1 : 1), $sformatf(
          "stuck slot beyond the full list: %0d losses for %0d repairs",
          int'(fault_lost) - lost_before, repairs));
    check(fault_count == 0 && stuck_events == stuck_before,
          "stuck slot listed beyond STUCK_DEPTH");
    check(drop_events == drops_before, "report dropped with room in its queue");
    for (int index = 0; index < flip_bank.size(); index++) begin
      check(mem_err[flip_bank[index]][flip_set[index]][flip_way[index]] == ERR_NONE,
            $sformatf("flip at %s not repaired",
                      way_key(flip_bank[index], flip_set[index], flip_way[index])));
    end
    check(worst_repair <= REPAIR_BOUND, $sformatf(
          "a row waited %0d cycles for repair beside a stuck row", worst_repair));
    check(worst_def_repair <= REPAIR_BOUND, $sformatf(
          "a default entry waited %0d cycles for repair beside a stuck row", worst_def_repair));
    $display(
        "ecc: stuck_list_full: stuck slot beyond the list repaired %0d times in %0d cycles, %0d losses counted; worst repair of %0d other flips %0d cycles, of default entries %0d cycles",
        repairs, window, int'(fault_lost) - lost_before, flip_bank.size(), worst_repair,
        worst_def_repair);
    for (int index = 0; index <= STUCK_DEPTH; index++) heal(bank, 1 + index, index % WAYS);

    // A full fault queue, and with it a full known-poison list. A listed
    // stuck slot takes no room from the poison list.
    fresh_state("stuck_list_full, fault queue full");
    stuck_once(0, 2, WAYS - 1, 45, "stuck slot listed before the poison list fills");
    lost_before = fault_lost;
    pool_next = 0;
    while (made < FAULT_DEPTH) begin
      int fill_bank;
      int fill_set;
      fresh_row(fill_bank, fill_set);
      for (int way = 0; way < WAYS && made < FAULT_DEPTH; way++) begin
        mem_err[fill_bank][fill_set][way] = ERR_UNC;
        listed[way_key(fill_bank, fill_set, way)] = 1;
        made++;
      end
      report_row(fill_bank, fill_set);
    end
    check(fault_count == FAULT_DEPTH, $sformatf("fault queue holds %0d", fault_count));
    check(int'(fault_lost) == lost_before, $sformatf(
          "%0d uncorrectable slots lost beside a listed stuck slot",
          int'(fault_lost) - lost_before));
    put_row(0, 1);
    make_stuck(0, 1, 0, 44);
    prior = repairs_row(0, 1);
    lost_before = fault_lost;
    overflow_before = overflow_events;
    stuck_before = stuck_events;
    search_random = 1'b0;
    search_sets = '0;
    search_sets[0+:SET_BITS] = SET_BITS'(1);
    search_mode = SEARCH_FULL;
    step(REPAIR_BOUND);
    repairs = repairs_row(0, 1) - prior;
    check(repairs >= 2, $sformatf("stuck slot with the fault queue full repaired %0d times", repairs
          ));
    check(int'(fault_lost) - lost_before >= (repairs > 2 ? repairs - 1 : 1), $sformatf(
          "stuck slot with the fault queue full: %0d losses for %0d repairs",
          int'(fault_lost) - lost_before, repairs));
    check(overflow_events > overflow_before, "no fault_overflow event for a stuck slot lost");
    check(fault_count == FAULT_DEPTH && stuck_events == stuck_before,
          "stuck slot listed with the fault queue full");
    $display("ecc: stuck_list_full: with the fault queue full, %0d repairs in %0d cycles, %0d losses",
             repairs, REPAIR_BOUND, int'(fault_lost) - lost_before);

    // Room in the fault queue, none in the known-poison list: listed at the next repeat
    pop_fault();
    step(REPAIR_BOUND / 4);
    mid = repairs_row(0, 1);
    step(REPAIR_BOUND);
    search_mode = SEARCH_OFF;
    search_random = 1'b1;
    wait_idle(20);
    check(stuck_events - stuck_before == 1, $sformatf(
          "%0d stuck events once the fault queue had room", stuck_events - stuck_before));
    check(fault_count == FAULT_DEPTH, $sformatf("fault queue holds %0d", fault_count));
    check(repairs_row(0, 1) == mid, $sformatf(
          "%0d repairs after the slot was listed", repairs_row(0, 1) - mid));
    for (int index = 0; index < FAULT_DEPTH - 1; index++) begin
      check(fault_valid && fault_kind == FAULT_UNCORR, $sformatf(
            "fault %0d of the full queue has kind %0d", index, fault_kind));
      pop_fault();
    end
    expect_head(FAULT_STUCK, 0, 1, 0, "stuck slot listed once the fault queue had room");
    pop_fault();
    stuck.delete(slot_id(0, 1, 0));
    stuck.delete(slot_id(0, 2, WAYS - 1));
    fresh_state("stuck_list_full, cleanup");
  endtask

  // One search of a row issued in the given cycle. The agent must be idle,
  // so the search goes at once.
  task automatic read_at(int bank, int set, int at);
    check(cycle <= at, $sformatf("read for cycle %0d asked for at cycle %0d", at, cycle));
    while (cycle < at) @(negedge clk);
    search_rows(bank, set, 1);
    wait_idle(20);
  endtask

  // Flip a bit and have it repaired. Once the lag from report to repair write
  // is known, the report is timed so that the write lands on a given phase
  // of the tick period.
  task automatic repair_at_phase(int bank, int set, int way, int syn, int phase, inout int lag,
                                 input string what);
    int id = slot_id(bank, set, way);
    int repairs = repairs_row(bank, set);
    int report;
    if (lag >= 0) begin
      while ((cycle + lag) % TICK_PERIOD != phase) @(negedge clk);
    end
    flip(bank, set, way, syn);
    report = cycle;
    report_row(bank, set);
    check(repairs_row(bank, set) == repairs + 1 && mem_err[bank][set][way] == ERR_NONE &&
            fault_count == 0 && model_repair.exists(id), $sformatf(
          "%s: first flip not repaired once", what));
    lag = model_repair.exists(id) ? model_repair[id] - report : -1;
  endtask

  // The bit just corrected flips again and is read one cycle after the stuck
  // window: a fresh flip, repaired with no STUCK entry. Each repair starts the
  // next round. At the reduced size, whenever a repair write falls on a phase
  // of the tick period already tried, an update ends the chain and a new one
  // starts on a phase not yet tried.
  task automatic test_stuck_after_window();
    int bank = NUM_BANKS - 1;
    int set = 6 % SETS;
    int way = 1 % WAYS;
    int syn = 23;
    int id = slot_id(bank, set, way);
    int rounds = WINDOW < 4096 ? TICK_PERIOD : 2;
    int chains = 1;
    int lag = -1;
    bit phases[int];
    int write;
    int repairs;
    int events;
    int stuck_before;
    int lost_before;
    int drops_before;
    fresh_state("stuck_after_window");
    watch_id = id;
    put_row(bank, set);
    repair_at_phase(bank, set, way, syn, 0, lag, "stuck_after_window");
    stuck_before = stuck_events;
    lost_before  = int'(fault_lost);
    drops_before = drop_events;
    for (int round = 0; round < rounds; round++) begin
      string what = $sformatf("stuck_after_window, round %0d", round);
      write = model_repair.exists(id) ? model_repair[id] : cycle;
      if (phases.exists(write % TICK_PERIOD)) begin
        int phase = 0;
        while (phases.exists(phase)) phase++;
        other_write_row(bank, set, way);
        wait_idle(20);
        repair_at_phase(bank, set, way, syn, phase, lag, what);
        write = model_repair.exists(id) ? model_repair[id] : cycle;
        chains++;
      end
      phases[write%TICK_PERIOD] = 1'b1;
      repairs = repairs_row(bank, set);
      events = repair_events;
      flip(bank, set, way, syn);
      read_at(bank, set, write + WINDOW + 1);
      check(class_of(write + WINDOW + 1) == "expired", $sformatf(
            "%s: the model took the report of a read %0d cycles after the write for %s", what,
            WINDOW + 1, class_of(write + WINDOW + 1)));
      check(repairs_row(bank, set) == repairs + 1 && repair_events == events + 1 &&
              mem_err[bank][set][way] == ERR_NONE, $sformatf(
            "%s: %0d repairs (%0d events), expected 1", what, repairs_row(bank, set) - repairs,
            repair_events - events));
      check(fault_count == 0 && stuck_events == stuck_before, $sformatf(
            "%s: %0d faults, %0d stuck events after a fresh flip", what, fault_count,
            stuck_events - stuck_before));
    end
    check(int'(fault_lost) == lost_before && drop_events == drops_before, $sformatf(
          "stuck_after_window: %0d losses, %0d drops", int'(fault_lost) - lost_before,
          drop_events - drops_before));
    $display(
        "ecc: stuck_after_window: %0d second flips, each read %0d cycles after its repair write: %0d repairs in all, %0d STUCK entries, %0d listings, repair writes at %0d of %0d phases of the tick period in %0d chains",
        rounds, WINDOW + 1, repairs_row(bank, set), fault_count, stuck_events - stuck_before,
        phases.size(), TICK_PERIOD, chains);
  endtask

  // The bit just corrected flips again and is read 7/8 of the window after
  // the repair write: a repeat, listed as before. An update ends each round,
  // and at the reduced size every round aims its repair write at a phase of
  // the tick period not yet tried.
  task automatic test_stuck_inside_window();
    int bank = 0;
    int set = 5 % SETS;
    int way = WAYS - 1;
    int id = slot_id(bank, set, way);
    int rounds = WINDOW < 4096 ? TICK_PERIOD : 1;
    bit phases[int];
    int write;
    int repairs;
    int events;
    int ignored;
    int stuck_before;
    int listings = 0;
    int settled;
    string outcome;
    int lag = -1;
    fresh_state("stuck_inside_window");
    watch_id = id;
    put_row(bank, set);
    for (int round = 0; round < rounds; round++) begin
      string what = $sformatf("stuck_inside_window, round %0d", round);
      int syn = 40 + round;
      int phase = 0;
      while (phases.exists(phase)) phase++;
      repair_at_phase(bank, set, way, syn, phase, lag, what);
      write = model_repair.exists(id) ? model_repair[id] : cycle;
      phases[write%TICK_PERIOD] = 1'b1;
      repairs = repairs_row(bank, set);
      events = repair_events;
      stuck_before = stuck_events;
      flip(bank, set, way, syn);
      read_at(bank, set, write + WINDOW_SURE);
      check(class_of(write + WINDOW_SURE) == "repeat", $sformatf(
            "%s: the model took the report of a read %0d cycles after the write for %s", what,
            WINDOW_SURE, class_of(write + WINDOW_SURE)));
      check(repairs_row(bank, set) == repairs && repair_events == events, $sformatf(
            "%s: repeat repaired %0d times", what, repairs_row(bank, set) - repairs));
      check(fault_count == 1 && stuck_events - stuck_before == 1, $sformatf(
            "%s: %0d faults, %0d stuck events, expected 1 and 1", what, fault_count,
            stuck_events - stuck_before));
      expect_head(FAULT_STUCK, bank, set, way, what);
      model_listed(id, SYN_BITS'(syn));
      listings += stuck_events - stuck_before;

      // Listed, so a later report of the bit is ignored
      ignored = count_of(seen_ignored, id);
      report_row(bank, set);
      check(count_of(seen_ignored, id) == ignored + 1 && repairs_row(bank, set) == repairs &&
              fault_count == 1 && stuck_events - stuck_before == 1, $sformatf(
            "%s: report of the listed bit not ignored", what));
      pop_fault();
      other_write_row(bank, set, way);
      wait_idle(20);
    end
    $display(
        "ecc: stuck_inside_window: %0d second flips, each read %0d cycles after its repair write: %0d repairs in all, %0d listings, repair writes at %0d of %0d phases of the tick period",
        rounds, WINDOW_SURE, repairs_row(bank, set), listings, phases.size(), TICK_PERIOD);

    // A read between 7/8 of the window and the window may go either way, and
    // the model follows the design
    repair_at_phase(bank, set, way, 60, 0, lag, "stuck_inside_window, band");
    write = model_repair.exists(id) ? model_repair[id] : cycle;
    repairs = repairs_row(bank, set);
    events = repair_events;
    stuck_before = stuck_events;
    settled = band_listed + band_repaired;
    flip(bank, set, way, 60);
    read_at(bank, set, write + WINDOW_SURE + TICK_PERIOD / 2);
    check(class_of(write + WINDOW_SURE + TICK_PERIOD / 2) == "band", $sformatf(
          "stuck_inside_window, band: the model took the report for %s",
          class_of(write + WINDOW_SURE + TICK_PERIOD / 2)));
    if (fault_count != 0) begin
      check(fault_count == 1 && stuck_events - stuck_before == 1 && repairs_row(bank, set) == repairs,
            $sformatf("stuck_inside_window, band: listed with %0d faults, %0d stuck events, %0d repairs",
                      fault_count, stuck_events - stuck_before, repairs_row(bank, set) - repairs));
      expect_head(FAULT_STUCK, bank, set, way, "stuck_inside_window, band");
      model_listed(id, SYN_BITS'(60));
      pop_fault();
    end else begin
      check(repairs_row(bank, set) == repairs + 1 && repair_events == events + 1 &&
              stuck_events == stuck_before && mem_err[bank][set][way] == ERR_NONE, $sformatf(
            "stuck_inside_window, band: neither listed nor repaired once (%0d repairs)",
            repairs_row(bank, set) - repairs));
    end
    check(band_listed + band_repaired == settled + 1,
          "stuck_inside_window, band: the model did not follow the design");
    outcome = stuck_events != stuck_before ? "listed" : "repaired";
    $display("ecc: stuck_inside_window: a second flip read %0d cycles after its repair write was %s",
             WINDOW_SURE + TICK_PERIOD / 2, outcome);
  endtask

  // A stuck bit read once every window plus a few cycles, at saturating
  // search load while rows of the other banks and default entries take fresh
  // flips: one repair per read, never listed, and the other repairs keep
  // their bound
  task automatic test_stuck_sparse();
    int bank = 0;
    int set = 3 % SETS;
    int way = 0;
    int syn = 52;
    int id = slot_id(bank, set, way);
    int reads = WINDOW < 4096 ? 12 : 3;
    int flips = 0;
    int shortest = 0;
    int longest = 0;
    int repeats;
    int stuck_before;
    int lost_before;
    int drops_before;
    int flip_bank[$];
    int flip_set[$];
    int flip_way[$];
    int flip_family[$];
    int flip_vrf[$];
    fresh_state("stuck_sparse");
    watch_id = id;
    put_row(bank, set);
    make_stuck(bank, set, way, syn);
    report_row(bank, set);
    check(repairs_row(bank, set) == 1 && fault_count == 0, $sformatf(
          "stuck_sparse: first report gave %0d repairs, %0d faults", repairs_row(bank, set),
          fault_count));
    repeats = count_of(seen_repeat, id);
    stuck_before = stuck_events;
    lost_before = int'(fault_lost);
    drops_before = drop_events;
    search_random = 1'b0;
    search_sets = '0;
    search_mode = SEARCH_FULL;
    for (int index = 0; index < reads; index++) begin
      int repairs = repairs_row(bank, set);
      int guard = 0;
      int age;
      timed_bank = bank;
      timed_set = set;
      timed_at = model_repair[id] + WINDOW + 2 + index % 5;
      timed_issue = -1;
      timed_on = 1'b1;
      search_sets = '0;
      search_def_on = 1'b0;
      while (repairs_row(bank, set) == repairs && guard < 2 * WINDOW) begin
        @(negedge clk);
        guard++;

        // A fresh flip every 256 cycles, read by two searches since a
        // maintenance slot can take one
        if (guard % 256 == 3) begin
          search_sets   = '0;
          search_def_on = 1'b0;
        end
        if (guard % 256 == 1 && NUM_BANKS > 1) begin
          int other_bank = (bank + 1 + flips % (NUM_BANKS - 1)) % NUM_BANKS;
          int other_set = 1 + (flips / (NUM_BANKS - 1)) % (SETS - 1);
          int other_way = flips % WAYS;
          flip(other_bank, other_set, other_way, 1 + flips % 60);
          flip_bank.push_back(other_bank);
          flip_set.push_back(other_set);
          flip_way.push_back(other_way);
          search_sets[other_bank*SET_BITS+:SET_BITS] = SET_BITS'(other_set);
          if (flips % 4 == 3) begin
            int family = (flips / 4) % 2;
            int vrf = (flips / 8) % VRFS;
            def_valid[family][vrf] = 1'b1;
            def_err[family][vrf] = ERR_CORR;
            def_syn[family][vrf] = DEF_SYN_BITS'(1 + flips % 9);
            flip_family.push_back(family);
            flip_vrf.push_back(vrf);
            search_def_on = 1'b1;
            search_def_family = family[0];
            search_def_vrf = VRF_BITS'(vrf);
          end
          flips++;
        end
      end
      timed_on = 1'b0;
      age = watch_age.exists(timed_issue) ? watch_age[timed_issue] : 0;
      if (index == 0 || age < shortest) shortest = age;
      if (age > longest) longest = age;
      check(timed_issue >= 0 && class_of(timed_issue) == "expired", $sformatf(
            "stuck_sparse, read %0d: the model took the report of a read %0d cycles after the write for %s",
            index, age, class_of(timed_issue)));
      check(repairs_row(bank, set) == repairs + 1, $sformatf(
            "stuck_sparse, read %0d: %0d repairs, expected 1", index, repairs_row(bank, set) - repairs
            ));
    end
    search_def_on = 1'b0;
    search_mode = SEARCH_OFF;
    search_random = 1'b1;
    wait_idle(20);
    check(repairs_row(bank, set) == reads + 1 && reads_row(bank, set) == reads + 1, $sformatf(
          "stuck_sparse: %0d repair reads and %0d repair writes for %0d reads",
          reads_row(bank, set), repairs_row(bank, set), reads + 1));
    check(count_of(seen_repeat, id) == repeats, $sformatf(
          "stuck_sparse: the model saw %0d repeats", count_of(seen_repeat, id) - repeats));
    check(fault_count == 0 && stuck_events == stuck_before, $sformatf(
          "stuck_sparse: %0d faults, %0d stuck events", fault_count, stuck_events - stuck_before));
    check(int'(fault_lost) == lost_before && drop_events == drops_before, $sformatf(
          "stuck_sparse: %0d losses, %0d drops", int'(fault_lost) - lost_before,
          drop_events - drops_before));
    for (int index = 0; index < flip_bank.size(); index++) begin
      check(mem_err[flip_bank[index]][flip_set[index]][flip_way[index]] == ERR_NONE, $sformatf(
            "stuck_sparse: flip at %s not repaired",
            way_key(flip_bank[index], flip_set[index], flip_way[index])));
    end
    for (int index = 0; index < flip_family.size(); index++) begin
      check(def_err[flip_family[index]][flip_vrf[index]] == ERR_NONE, $sformatf(
            "stuck_sparse: default %0d/%0d not repaired", flip_family[index], flip_vrf[index]));
    end
    check(worst_repair <= REPAIR_BOUND && worst_def_repair <= REPAIR_BOUND, $sformatf(
          "stuck_sparse: repairs took up to %0d cycles, of default entries %0d", worst_repair,
          worst_def_repair));
    $display(
        "ecc: stuck_sparse: %0d reads %0d to %0d cycles after the repair write: %0d repairs in all, %0d listings; worst repair of %0d other flips %0d cycles, of default entries %0d cycles",
        reads, shortest, longest, repairs_row(bank, set), stuck_events - stuck_before,
        flip_bank.size() + flip_family.size(), worst_repair, worst_def_repair);
    heal(bank, set, way);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    step(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int rate;
    int load_rate;
    string group;
    if (!$value$plusargs("scrub_rate=%d", rate)) rate = 24;
    if (!$value$plusargs("load_rate=%d", load_rate)) load_rate = 64;
    if (!$value$plusargs("group=%s", group)) group = "base";
    fill_memory();
    step(3);
    @(negedge clk);
    rst_n = 1'b1;
    test_init(1'b1);

    // Stuck slots
    if (group == "stuck") begin
      test_fault_kinds();
      test_stuck_repeat(rate);
      test_stuck_in_flight();
      test_stuck_second_flip();
      test_stuck_update();
      test_stuck_recent();
      test_stuck_default();
      test_stuck_list_full();
      test_stuck_after_window();
      test_stuck_inside_window();
      test_stuck_sparse();
      $display("ecc: stuck window: %0d reports of reads in the band, %0d of them repaired, %0d listed",
               band_reports, band_repaired, band_listed);
      $display("ecc: %0d checks, %0d errors", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    test_repair();
    test_backlog();
    test_fairness();
    test_duplicates();
    test_drops();
    test_scrub(rate);
    test_default_pair(rate);
    test_default_squeeze(rate);
    test_scrub_load(load_rate, 1'b0);
    test_scrub_load(load_rate / 2, 1'b1);
    test_clear();
    test_poison();
    test_check_fault();

    // Reset in the middle of a repair, then a clean init sweep again
    put_row(0, 2);
    mem_err[0][2][0] = ERR_CORR;
    search_rows(0, 2, 1);
    step(9);
    for (int set = 0; set < SETS; set++) begin
      init_rows[set] = 0;
      init_defs[set] = 0;
    end
    ovf_clears = 0;
    do_reset();
    fill_memory();
    check(ecc_mq_valid == 1'b0, "request valid in the first cycle after reset");
    test_init(1'b1);
    check(fault_count == 0 && fault_lost == 0, "fault state survived reset");

    $display("ecc: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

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

