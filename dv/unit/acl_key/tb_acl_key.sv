// wtn_acl_mask, wtn_acl_hash behind it, and wtn_acl_range against the ACL model

module tb_acl_key #(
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
    parameter ACL_OVF_DEPTH  = 32,
    parameter RANDOM_WORDS   = 3000,
    parameter CLASS_PLANS    = 12,
    parameter PLAN_RULES     = 100,
    parameter RANDOM_PORTS   = 3000
);

  `include "wtn_defs.vh"

  import wtn_tb_pkg::addr_t;
  import wtn_tb_pkg::addr_in;
  import wtn_tb_pkg::random_addr;
  import wtn_acl_pkg::acl_key_t;
  import wtn_acl_pkg::acl_search_t;
  import wtn_acl_pkg::checker_pool_t;

  typedef logic [ACL_MAT_BITS-1:0] word_t;
  typedef logic [SET_BITS-1:0] set_t;
  // One class on the configuration bus
  typedef struct packed {
    logic enabled;
    logic family;
    logic exact_proto;
    logic exact_dport;
    logic exact_sport;
    logic [7:0] src_max;
    logic [7:0] src_min;
    logic [7:0] dst_max;
    logic [7:0] dst_min;
  } class_word_t;
  typedef logic [RANGE_CHECKERS*32-1:0] pool_bus_t;

  // Search or rule fields that enter the material
  typedef struct {
    int table_id;
    addr_t dst;
    addr_t src;
    int proto;
    int dport;
    int sport;
  } fields_t;

  // Checker register value from the specification
  localparam logic [31:0] SPEC_RANGE_RESET = 32'h0000_FFFF;
  localparam int RESET_PORTS[6] = '{0, 1, 255, 32768, 65534, 65535};

  // DUT
  word_t material;
  class_word_t acl_class;
  word_t masked;
  set_t hash[NUM_BANKS];
  logic [ACL_PORT_BITS-1:0] port;
  pool_bus_t range_cfg;
  logic [RANGE_CHECKERS-1:0] hit;

  wtn_acl_mask #(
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
  ) u_mask (
      .material (material),
      .acl_class(acl_class),
      .masked   (masked)
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    wtn_acl_hash #(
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
        .BANK          (bank)
    ) u_hash (
        .material(masked),
        .hash    (hash[bank])
    );
  end

  wtn_acl_range #(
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
  ) u_range (
      .port     (port),
      .range_cfg(range_cfg),
      .hit      (hit)
  );

  wtn_acl_pkg::wtn_acl_model model;

  int errors = 0;
  int mask_checks = 0;
  int set_checks = 0;
  int row_checks = 0;
  int range_checks = 0;
  int sanity_checks = 0;

  // A fault shows in thousands of checks, so only the first failures are
  // printed
  localparam int PRINTED_FAILURES = 40;

  task automatic fail(input string what);
    errors++;
    if (errors <= PRINTED_FAILURES) $display("FAIL: %s", what);
  endtask

  // Helpers that touch no testbench state are kept out of line
  // (no_inline_task), which keeps the C++ of the initial block small
  function automatic class_word_t make_class_word(bit enabled, bit family, bit exact_proto,
                                                  bit exact_dport, bit exact_sport, int src_max,
                                                  int src_min, int dst_max, int dst_min);
    /*verilator no_inline_task*/
    return
    '{
        enabled,
        family,
        exact_proto,
        exact_dport,
        exact_sport,
        8'(src_max),
        8'(src_min),
        8'(dst_max),
        8'(dst_min)
    }
    ;
  endfunction

  function automatic class_word_t model_class_word(wtn_acl_pkg::acl_class_t setup);
    /*verilator no_inline_task*/
    return make_class_word(
        setup.enabled,
        setup.family,
        setup.exact_proto,
        setup.exact_dport,
        setup.exact_sport,
        setup.src_max,
        setup.src_min,
        setup.dst_max,
        setup.dst_min
    );
  endfunction

  // Material with every field kept, so the DUT sees the unmasked word
  function automatic word_t unmasked(fields_t fields);
    /*verilator no_inline_task*/
    return word_t'(wtn_acl_pkg::acl_material(
        fields.table_id,
        fields.dst,
        ADDR_BITS,
        fields.src,
        ADDR_BITS,
        1'b1,
        fields.proto,
        1'b1,
        fields.dport,
        1'b1,
        fields.sport
    ));
  endfunction

  function automatic word_t expected_material(class_word_t word, fields_t fields);
    /*verilator no_inline_task*/
    return word_t'(wtn_acl_pkg::acl_material(
        fields.table_id,
        fields.dst,
        int'(word.dst_min),
        fields.src,
        int'(word.src_min),
        word.exact_proto,
        fields.proto,
        word.exact_dport,
        fields.dport,
        word.exact_sport,
        fields.sport
    ));
  endfunction

  function automatic fields_t random_fields(bit family);
    /*verilator no_inline_task*/
    fields_t fields;
    fields.table_id = int'($urandom_range((1 << ACL_ID_BITS) - 1));
    fields.dst = random_addr(family);
    fields.src = random_addr(family);
    fields.proto = int'($urandom_range(255));
    fields.dport = int'($urandom_range(65535));
    fields.sport = int'($urandom_range(65535));
    return fields;
  endfunction

  function automatic fields_t ones_fields();
    /*verilator no_inline_task*/
    fields_t fields;
    fields.table_id = (1 << ACL_ID_BITS) - 1;
    fields.dst = '1;
    fields.src = '1;
    fields.proto = 255;
    fields.dport = 65535;
    fields.sport = 65535;
    return fields;
  endfunction

  function automatic fields_t rule_fields(acl_key_t key);
    /*verilator no_inline_task*/
    fields_t fields;
    fields.table_id = int'(key.table_id);
    fields.dst = key.dst;
    fields.src = key.src;
    fields.proto = int'(key.proto);
    fields.dport = int'(key.dport);
    fields.sport = int'(key.sport);
    return fields;
  endfunction

  function automatic fields_t search_fields(acl_search_t search);
    /*verilator no_inline_task*/
    fields_t fields;
    fields.table_id = int'(search.table_id);
    fields.dst = search.dst;
    fields.src = search.src;
    fields.proto = int'(search.proto);
    fields.dport = int'(search.dport);
    fields.sport = int'(search.sport);
    return fields;
  endfunction

  task automatic apply(input class_word_t word, input fields_t fields);
    acl_class = word;
    material  = unmasked(fields);
    #1;
  endtask

  // Mask cases are queued and driven from one place, because Verilator
  // inlines a task with a delay at every call site
  typedef struct {
    string name;
    class_word_t word;
    fields_t fields;
  } mask_case_t;

  mask_case_t mask_cases[$];

  function automatic void add_mask(ref mask_case_t cases[$], input string name, class_word_t word,
                                   fields_t fields);
    /*verilator no_inline_task*/
    cases.push_back('{name, word, fields});
  endfunction

  // Mask and every bank's set against the model's material and matrices
  task automatic run_mask_cases();
    word_t wanted;
    set_t  wanted_set;
    foreach (mask_cases[i]) begin
      apply(mask_cases[i].word, mask_cases[i].fields);
      wanted = expected_material(mask_cases[i].word, mask_cases[i].fields);
      mask_checks++;
      if (masked !== wanted)
        fail($sformatf(
             "%s: class %h masked %h, model %h (material %h)",
             mask_cases[i].name,
             mask_cases[i].word,
             masked,
             wanted,
             material
             ));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        wanted_set = model.rule_set_of(bank, wtn_acl_pkg::material_t'(wanted));
        set_checks++;
        if (hash[bank] !== wanted_set)
          fail($sformatf(
               "%s: class %h bank %0d set %h, model %h",
               mask_cases[i].name,
               mask_cases[i].word,
               bank,
               hash[bank],
               wanted_set
               ));
      end
    end
    mask_cases.delete();
  endtask

  function automatic int random_min();
    /*verilator no_inline_task*/
    int specials[$] = '{
        0,
        1,
        V4_BITS - 1,
        V4_BITS,
        V4_BITS + 1,
        V6_BITS / 2,
        V6_BITS - 1,
        V6_BITS,
        V6_BITS + 1,
        255
    };
    case ($urandom_range(
        3
    ))
      0: return int'($urandom_range(255));
      1: return specials[$urandom_range(specials.size()-1)];
      default: return int'($urandom_range(V6_BITS));
    endcase
  endfunction

  function automatic class_word_t random_class_word();
    /*verilator no_inline_task*/
    class_word_t word = class_word_t'(ACC_BITS'({$urandom, $urandom}));
    word.dst_min = 8'(random_min());
    word.src_min = 8'(random_min());
    return word;
  endfunction

  // Directed masks: each flag alone, every minimum of each address, the
  // family widths, and a disabled or reset class word
  function automatic void add_mask_directed(ref mask_case_t cases[$]);
    /*verilator no_inline_task*/
    fields_t fields;
    class_word_t word;
    class_word_t proto_only;
    class_word_t dport_only;
    class_word_t sport_only;

    proto_only = make_class_word(1, 1, 1, 0, 0, V6_BITS, 0, V6_BITS, 0);
    dport_only = make_class_word(1, 1, 0, 1, 0, V6_BITS, 0, V6_BITS, 0);
    sport_only = make_class_word(1, 1, 0, 0, 1, V6_BITS, 0, V6_BITS, 0);
    fields = ones_fields();
    add_mask(cases, "no flag", make_class_word(1, 1, 0, 0, 0, V6_BITS, 0, V6_BITS, 0), fields);
    add_mask(cases, "exact_proto alone", proto_only, fields);
    add_mask(cases, "exact_dport alone", dport_only, fields);
    add_mask(cases, "exact_sport alone", sport_only, fields);
    add_mask(cases, "every flag", make_class_word(1, 1, 1, 1, 1, V6_BITS, 0, V6_BITS, 0), fields);
    add_mask(cases, "reset class word", '0, fields);
    add_mask(cases, "all-ones class word", '1, fields);
    repeat (20) begin
      fields = random_fields(1'($urandom));
      add_mask(cases, "exact_proto alone, random fields", proto_only, fields);
      add_mask(cases, "exact_dport alone, random fields", dport_only, fields);
      add_mask(cases, "exact_sport alone, random fields", sport_only, fields);
    end

    // Every minimum up to 255, past the widths too
    fields = ones_fields();
    for (int min = 0; min < 256; min++) begin
      word = make_class_word(1, 1, 0, 0, 0, 255, 0, 255, min);
      add_mask(cases, $sformatf("dst_min %0d", min), word, fields);
      word = make_class_word(1, 1, 0, 0, 0, 255, min, 255, 0);
      add_mask(cases, $sformatf("src_min %0d", min), word, fields);
      word = make_class_word(1, 0, 1, 1, 1, 255, min, 255, min);
      add_mask(cases, $sformatf("both minimums %0d", min), word, random_fields(1));
    end

    repeat (20) begin
      word = make_class_word(1, 1, 0, 0, 0, V6_BITS, V6_BITS, V6_BITS, V6_BITS);
      add_mask(cases, "IPv6 minimums at V6_BITS", word, random_fields(1));
      word = make_class_word(1, 1, 0, 0, 0, V6_BITS, 0, V6_BITS, 0);
      add_mask(cases, "IPv6 minimums 0", word, random_fields(1));
      word = make_class_word(1, 0, 0, 0, 0, V4_BITS, 0, V4_BITS, 0);
      add_mask(cases, "IPv4 minimums 0", word, random_fields(0));
    end

    // An IPv4 search may carry address bits past V4_BITS, which minimums at
    // V4_BITS must drop
    repeat (50) begin
      word = make_class_word(1, 0, 1'($urandom), 1'($urandom), 1'($urandom), V4_BITS, V4_BITS,
                             V4_BITS, V4_BITS);
      add_mask(cases, "IPv4 minimums at V4_BITS, low bits set", word, random_fields(1));
      add_mask(cases, "IPv4 minimums at V4_BITS", word, random_fields(0));
    end

    // Disabled class words are masked by their minimums and flags
    repeat (100) begin
      word = random_class_word();
      word.enabled = 1'b0;
      add_mask(cases, "disabled class word", word, random_fields(1'($urandom)));
    end
  endfunction

  function automatic void add_mask_random(ref mask_case_t cases[$]);
    /*verilator no_inline_task*/
    fields_t fields;
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      fields = random_fields(1'($urandom));
      add_mask(cases, $sformatf("random word %0d", n), random_class_word(), fields);
    end
  endfunction

  // The specification's worked example: table 3, IPv4 class with dst_min 24,
  // src_min 0 and no flag, rule 198.51.100.0/24 any proto 6 dport 22. The
  // reduced size keeps the first V4_BITS bits of the address.
  localparam int EXAMPLE_LEN = V4_BITS < 24 ? V4_BITS : 24;

  task automatic run_example();
    fields_t fields;
    acl_key_t key;
    class_word_t word;
    word_t example;

    key = '0;
    key.family = FAMILY_V4;
    key.table_id = 3;
    key.dst = addr_t'({32'hC633_6400, addr_t'(0)} >> 32);
    key.dst_len = EXAMPLE_LEN;
    key.proto_exact = 1'b1;
    key.proto = 6;
    key.dport_kind = SPEC_EXACT;
    key.dport = 22;
    key = wtn_acl_pkg::acl_norm(key);
    fields = rule_fields(key);

    model.set_class(0, FAMILY_V4, EXAMPLE_LEN, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
    word = model_class_word(model.classes[0]);
    add_mask(mask_cases, "example rule", word, fields);
    apply(word, fields);
    sanity_checks++;
    if (model.class_of(key) != 0) fail("example rule: the model gives it no class 0");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      set_checks++;
      if (hash[bank] !== model.rule_set(0, key, bank))
        fail($sformatf(
             "example rule bank %0d: set %h, model %h",
             bank,
             hash[bank],
             model.rule_set(
                 0, key, bank
             )
             ));
    end
    if (ACL_MAT_BITS == 304 && SET_BITS == 12) begin
      example = word_t'(304'h03C63364 << 272);
      mask_checks++;
      if (masked !== example)
        fail($sformatf("example rule: masked %h, specification %h", masked, example));
      set_checks += 2;
      if (hash[0] !== set_t'(12'hD6C))
        fail($sformatf("example rule in bank 0: set %h, specification d6c", hash[0]));
      if (hash[1] !== set_t'(12'h9E0))
        fail($sformatf("example rule in bank 1: set %h, specification 9e0", hash[1]));
    end

    // The same rule in a class that fixes only the table id
    model.set_class(0, FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0, '{0});
    word = model_class_word(model.classes[0]);
    add_mask(mask_cases, "example table-only", word, fields);
    apply(word, fields);
    if (ACL_MAT_BITS == 304 && SET_BITS == 12) begin
      example = word_t'(304'd3 << 296);
      mask_checks++;
      if (masked !== example)
        fail($sformatf("example table-only: masked %h, specification %h", masked, example));
      set_checks++;
      if (hash[0] !== set_t'(12'h9CB))
        fail($sformatf("example table-only in bank 0: set %h, specification 9cb", hash[0]));
    end
    model.disable_class(0);
  endtask

  // A class plan the enable check accepts, with one class of four sometimes
  // left disabled. Each ACL class owns its share of the banks.
  task automatic random_plan();
    int width;
    int dst_min;
    int src_min;
    int banks[$];
    bit family;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      family = 1'($urandom);
      width  = family ? V6_BITS : V4_BITS;
      case ($urandom_range(
          3
      ))
        0: dst_min = 0;
        1: dst_min = width;
        default: dst_min = int'($urandom_range(width));
      endcase
      src_min = $urandom_range(2) == 0 ? int'($urandom_range(width)) : 0;
      banks.delete();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if ((NUM_BANKS >= NUM_ACL_CLASSES ? bank / (NUM_BANKS / NUM_ACL_CLASSES) : bank) == c)
          banks.push_back(bank);
      end
      model.set_class(c, family, dst_min, int'($urandom_range(width - dst_min)) + dst_min, src_min,
                      int'($urandom_range(width - src_min)) + src_min, $urandom_range(2) == 0,
                      $urandom_range(2) == 0, $urandom_range(2) == 0, banks);
      if ($urandom_range(5) == 0) model.disable_class(c);
    end
  endtask

  function automatic int random_len(int width);
    /*verilator no_inline_task*/
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return width;
      default: return int'($urandom_range(width));
    endcase
  endfunction

  function automatic acl_key_t random_rule();
    /*verilator no_inline_task*/
    acl_key_t key;
    int width;
    key = '0;
    key.family = 1'($urandom);
    width = key.family ? V6_BITS : V4_BITS;
    key.table_id = ACL_ID_BITS'($urandom);
    key.dst = random_addr(key.family);
    key.src = random_addr(key.family);
    key.dst_len = 8'(random_len(width));
    key.src_len = 8'(random_len(width));
    key.proto_exact = 1'($urandom);
    key.proto = 8'($urandom);
    key.dport_kind = 2'($urandom_range(2));
    key.dport = key.dport_kind == SPEC_RANGE ? 16'($urandom_range(RANGE_CHECKERS - 1)) :
        16'($urandom);
    key.sport_kind = 2'($urandom_range(2));
    key.sport = key.sport_kind == SPEC_RANGE ? 16'($urandom_range(RANGE_CHECKERS - 1)) :
        16'($urandom);
    return wtn_acl_pkg::acl_norm(key);
  endfunction

  // A search that the rule matches with every checker open
  function automatic acl_search_t matching_search(acl_key_t key);
    /*verilator no_inline_task*/
    acl_search_t search;
    search.family = key.family;
    search.table_id = key.table_id;
    search.dst = addr_in(key.dst, int'(key.dst_len), key.family);
    search.src = addr_in(key.src, int'(key.src_len), key.family);
    search.proto = key.proto_exact ? key.proto : 8'($urandom);
    search.dport = key.dport_kind == SPEC_EXACT ? key.dport : 16'($urandom);
    search.sport = key.sport_kind == SPEC_EXACT ? key.sport : 16'($urandom);
    search.l4_valid = 1'b1;
    return search;
  endfunction

  function automatic acl_search_t random_search();
    /*verilator no_inline_task*/
    acl_search_t search;
    search.family = 1'($urandom);
    search.table_id = ACL_ID_BITS'($urandom);
    search.dst = random_addr(search.family);
    search.src = random_addr(search.family);
    search.proto = 8'($urandom);
    search.dport = 16'($urandom);
    search.sport = 16'($urandom);
    search.l4_valid = 1'($urandom);
    return search;
  endfunction

  // Rows of a search, bank * SETS + set, in the model's order: every enabled
  // class of the family, each of its banks
  task automatic dut_search_rows(input acl_search_t search, ref int rows[$]);
    rows.delete();
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      if (!model.classes[c].enabled || model.classes[c].family != search.family) continue;
      apply(model_class_word(model.classes[c]), search_fields(search));
      foreach (model.classes[c].banks[i]) begin
        rows.push_back(model.classes[c].banks[i] * SETS + int'(hash[model.classes[c].banks[i]]));
      end
    end
  endtask

  // Mask and hash of rules and searches against the model's set of a rule,
  // its class and its search rows
  task automatic run_rules();
    acl_key_t key;
    acl_search_t search;
    checker_pool_t open_pool;
    int owner;
    int wanted_rows[$];
    int seen_rows[$];
    foreach (open_pool[n]) open_pool[n] = 32'hFFFF_0000;

    for (int plan = 0; plan < CLASS_PLANS; plan++) begin
      random_plan();
      for (int n = 0; n < PLAN_RULES; n++) begin
        key = random_rule();

        // The rule under every class word, enabled or not
        for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
          apply(model_class_word(model.classes[c]), rule_fields(key));
          mask_checks++;
          if (masked !== word_t'(model.material(c, key)))
            fail($sformatf(
                 "plan %0d class %0d rule %s: masked %h, model %h",
                 plan,
                 c,
                 wtn_acl_pkg::acl_key_str(
                     key
                 ),
                 masked,
                 model.material(
                     c, key
                 )
                 ));
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            set_checks++;
            if (hash[bank] !== model.rule_set(c, key, bank))
              fail($sformatf(
                   "plan %0d class %0d bank %0d rule %s: set %h, model %h",
                   plan,
                   c,
                   bank,
                   wtn_acl_pkg::acl_key_str(
                       key
                   ),
                   hash[bank],
                   model.rule_set(
                       c, key, bank
                   )
                   ));
          end
        end

        // A search the rule matches reaches the rule's set in every bank of
        // its class
        owner = model.class_of(key);
        if (owner >= 0) begin
          search = matching_search(key);
          sanity_checks++;
          if (!wtn_acl_pkg::acl_match(key, search, open_pool, open_pool))
            fail($sformatf(
                 "bench: search built for %s does not match it", wtn_acl_pkg::acl_key_str(key)));
          apply(model_class_word(model.classes[owner]), search_fields(search));
          foreach (model.classes[owner].banks[i]) begin
            set_checks++;
            if (hash[model.classes[owner].banks[i]] !== model.rule_set(
                    owner, key, model.classes[owner].banks[i]
                ))
              fail($sformatf(
                   "plan %0d class %0d bank %0d: matching search set %h, rule set %h (%s)",
                   plan,
                   owner,
                   model.classes[owner].banks[i],
                   hash[model.classes[owner].banks[i]],
                   model.rule_set(
                       owner, key, model.classes[owner].banks[i]
                   ),
                   wtn_acl_pkg::acl_key_str(
                       key
                   )
                   ));
          end
        end

        // Rows of a random search
        search = $urandom_range(1) == 1 ? random_search() : matching_search(key);
        model.search_rows(search, wanted_rows);
        dut_search_rows(search, seen_rows);
        row_checks++;
        if (seen_rows != wanted_rows)
          fail($sformatf("plan %0d: search rows %p, model %p", plan, seen_rows, wanted_rows));
      end
    end
  endtask

  // Range cases, queued like the mask cases
  typedef struct {
    string name;
    pool_bus_t pool;
    int port;
  } range_case_t;

  range_case_t range_cases[$];

  function automatic void add_range(ref range_case_t cases[$], input string name, pool_bus_t pool,
                                    int value);
    /*verilator no_inline_task*/
    cases.push_back('{name, pool, value});
  endfunction

  function automatic logic [31:0] checker_of(pool_bus_t pool, int n);
    /*verilator no_inline_task*/
    return pool[n*32+:32];
  endfunction

  task automatic run_range_cases();
    bit wanted;
    foreach (range_cases[i]) begin
      range_cfg = range_cases[i].pool;
      port = 16'(range_cases[i].port);
      #1;
      for (int n = 0; n < RANGE_CHECKERS; n++) begin
        wanted = wtn_acl_pkg::checker_hit(checker_of(range_cfg, n), port);
        range_checks++;
        if (hit[n] !== wanted)
          fail($sformatf(
               "%s: port %0d checker %0d (lo %0d hi %0d) hit %b, model %b",
               range_cases[i].name,
               port,
               n,
               checker_of(
                   range_cfg, n
               ) & 32'hFFFF,
               checker_of(
                   range_cfg, n
               ) >> 16,
               hit[n],
               wanted
               ));
      end
    end
    range_cases.delete();
  endtask

  function automatic pool_bus_t random_pool();
    /*verilator no_inline_task*/
    pool_bus_t pool;
    for (int n = 0; n < RANGE_CHECKERS; n++) pool[n*32+:32] = $urandom;
    return pool;
  endfunction

  // Ports at and around the bounds of checker n, the others random
  function automatic void add_bounds(ref range_case_t cases[$], input string name, int n, int low,
                                     int high);
    /*verilator no_inline_task*/
    pool_bus_t pool = random_pool();
    pool[n*32+:32] = {16'(high), 16'(low)};
    add_range(cases, {name, " at lo"}, pool, low);
    add_range(cases, {name, " at hi"}, pool, high);
    if (low > 0) add_range(cases, {name, " at lo - 1"}, pool, low - 1);
    if (high < 65535) add_range(cases, {name, " at hi + 1"}, pool, high + 1);
    add_range(cases, {name, " at 0"}, pool, 0);
    add_range(cases, {name, " at 65535"}, pool, 65535);
    if (low <= high) add_range(cases, {name, " inside"}, pool, int'($urandom_range(high, low)));
    else add_range(cases, {name, " between hi and lo"}, pool, int'($urandom_range(low, high)));
  endfunction

  function automatic void add_ranges(ref range_case_t cases[$]);
    /*verilator no_inline_task*/
    int low;
    int high;
    int above;
    int n;
    pool_bus_t pool;

    // The reset value hits nothing
    pool = {RANGE_CHECKERS{SPEC_RANGE_RESET}};
    foreach (RESET_PORTS[i]) add_range(cases, "reset value", pool, RESET_PORTS[i]);
    repeat (50) add_range(cases, "reset value", pool, int'($urandom_range(65535)));

    for (n = 0; n < RANGE_CHECKERS; n++) begin
      low  = int'($urandom_range(65535));
      high = int'($urandom_range(65535, low));
      add_bounds(cases, $sformatf("checker %0d", n), n, low, high);
      add_bounds(cases, $sformatf("checker %0d single port", n), n, low, low);
      add_bounds(cases, $sformatf("checker %0d whole range", n), n, 0, 65535);
      add_bounds(cases, $sformatf("checker %0d from 0", n), n, 0, high);
      add_bounds(cases, $sformatf("checker %0d to 65535", n), n, low, 65535);
      if (low < 65535) begin
        above = int'($urandom_range(65535, low + 1));
        add_bounds(cases, $sformatf("checker %0d lo above hi", n), n, above, low);
        add_bounds(cases, $sformatf("checker %0d lo one above hi", n), n, low + 1, low);
      end
      add_bounds(cases, $sformatf("checker %0d reset value", n), n, 65535, 0);
    end

    // Random pools, ports on and next to random bounds
    for (int k = 0; k < RANDOM_PORTS; k++) begin
      if (k % 16 == 0) pool = random_pool();
      n = int'($urandom_range(RANGE_CHECKERS - 1));
      low = int'(checker_of(pool, n) & 32'hFFFF);
      high = int'(checker_of(pool, n) >> 16);
      case ($urandom_range(
          4
      ))
        0: add_range(cases, "random pool at lo", pool, low);
        1: add_range(cases, "random pool at hi", pool, high);
        2: add_range(cases, "random pool at lo - 1", pool, (low + 65535) % 65536);
        3: add_range(cases, "random pool at hi + 1", pool, (high + 1) % 65536);
        default: add_range(cases, "random pool", pool, int'($urandom_range(65535)));
      endcase
    end
  endfunction

  initial begin
    material = '0;
    acl_class = '0;
    port = '0;
    range_cfg = '0;

    // The model's package takes its size from WTN_REDUCED
    sanity_checks++;
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || SET_BITS != wtn_tb_pkg::SET_BITS ||
        V4_BITS != wtn_tb_pkg::V4_BITS || V6_BITS != wtn_tb_pkg::V6_BITS ||
        ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS ||
        RANGE_CHECKERS != wtn_tb_pkg::RANGE_CHECKERS ||
        ACL_MAT_BITS != wtn_acl_pkg::ACL_MATERIAL_BITS || ACC_BITS != $bits(
            class_word_t
        )) begin
      fail("testbench and model sizes differ; build the reduced size with WTN_REDUCED");
    end else begin
      model = new();
      run_example();
      add_mask_directed(mask_cases);
      add_mask_random(mask_cases);
      run_mask_cases();
      run_rules();

      sanity_checks++;
      if (RANGE_RESET !== SPEC_RANGE_RESET)
        fail($sformatf("RANGE_RESET %h, specification %h", RANGE_RESET, SPEC_RANGE_RESET));
      add_ranges(range_cases);
      run_range_cases();
    end

    $display("acl_key: %0d masks, %0d sets, %0d search row lists, %0d checker hits", mask_checks,
             set_checks, row_checks, range_checks);
    $display("acl_key: %0d testbench and model checks, %0d errors", sanity_checks, errors);
    if (mask_checks < RANDOM_WORDS + CLASS_PLANS * PLAN_RULES * NUM_ACL_CLASSES ||
        set_checks < NUM_BANKS * (RANDOM_WORDS + CLASS_PLANS * PLAN_RULES * NUM_ACL_CLASSES) ||
        row_checks < CLASS_PLANS * PLAN_RULES ||
        range_checks < RANGE_CHECKERS * RANDOM_PORTS)
      fail("fewer checks than stimuli driven");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
