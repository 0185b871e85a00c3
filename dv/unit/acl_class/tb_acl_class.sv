// wtn_acl_class against the ACL model's class choice

module tb_acl_class #(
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
    parameter LAYOUTS        = 400,
    parameter RULES          = 60
);

  `include "wtn_defs.vh"

  // Bank ownership {owned, class[3:0]}, as the unit takes it
  localparam OWNER_BITS = OWNER_CLASS_BITS + 1;
  localparam NO_CLASS = -1;

  // DUT
  logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  logic [    NUM_BANKS*OWNER_BITS-1:0] bank_owner;
  logic                                family;
  logic [                LEN_BITS-1:0] dst_len;
  logic [                LEN_BITS-1:0] src_len;
  logic [           ACL_KIND_BITS-1:0] proto_kind;
  logic [           ACL_KIND_BITS-1:0] dport_kind;
  logic [           ACL_KIND_BITS-1:0] sport_kind;
  logic                                found;
  logic [                         1:0] acl_class;
  logic [               NUM_BANKS-1:0] bank_mask;

  wtn_acl_class #(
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
  ) u_class (
      .acl_class_cfg(acl_class_cfg),
      .bank_owner   (bank_owner),
      .family       (family),
      .dst_len      (dst_len),
      .src_len      (src_len),
      .proto_kind   (proto_kind),
      .dport_kind   (dport_kind),
      .sport_kind   (sport_kind),
      .found        (found),
      .acl_class    (acl_class),
      .bank_mask    (bank_mask)
  );

  wtn_acl_pkg::wtn_acl_model model;

  int errors = 0;
  int checks = 0;
  int found_checks = 0;
  int class_hits[NUM_ACL_CLASSES];
  int shapeless_checks = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL: %s", what);
  endtask

  // Class table and ownership as the testbench draws them
  typedef struct {
    bit enabled;
    bit family;
    int dst_min;
    int dst_max;
    int src_min;
    int src_max;
    bit exact_proto;
    bit exact_dport;
    bit exact_sport;
  } class_t;

  class_t classes[NUM_ACL_CLASSES];
  bit owned[NUM_BANKS];
  int owner[NUM_BANKS];

  function automatic int family_width(bit rule_family);
    return rule_family ? V6_BITS : V4_BITS;
  endfunction

  // Drive the class bus and ownership and give the model the same plan. A
  // bank is in ACL class c when it is owned and names class 8 + c.
  task automatic load_classes();
    int banks[$];
    acl_class_cfg = '0;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      acl_class_cfg[c*ACC_BITS+ACC_ENABLED_BIT] = classes[c].enabled;
      acl_class_cfg[c*ACC_BITS+ACC_FAMILY_BIT] = classes[c].family;
      acl_class_cfg[c*ACC_BITS+ACC_PROTO_BIT] = classes[c].exact_proto;
      acl_class_cfg[c*ACC_BITS+ACC_DPORT_BIT] = classes[c].exact_dport;
      acl_class_cfg[c*ACC_BITS+ACC_SPORT_BIT] = classes[c].exact_sport;
      acl_class_cfg[c*ACC_BITS+ACC_DMIN_LSB+:LEN_BITS] = LEN_BITS'(classes[c].dst_min);
      acl_class_cfg[c*ACC_BITS+ACC_DMAX_LSB+:LEN_BITS] = LEN_BITS'(classes[c].dst_max);
      acl_class_cfg[c*ACC_BITS+ACC_SMIN_LSB+:LEN_BITS] = LEN_BITS'(classes[c].src_min);
      acl_class_cfg[c*ACC_BITS+ACC_SMAX_LSB+:LEN_BITS] = LEN_BITS'(classes[c].src_max);
      banks.delete();
      for (int bank = 0; bank < NUM_BANKS; bank++)
      if (owned[bank] && owner[bank] == ACL_OWNER_BASE + c) banks.push_back(bank);
      if (classes[c].enabled)
        model.set_class(c, classes[c].family, classes[c].dst_min, classes[c].dst_max,
                        classes[c].src_min, classes[c].src_max, classes[c].exact_proto,
                        classes[c].exact_dport, classes[c].exact_sport, banks);
      else model.disable_class(c);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++)
      bank_owner[bank*OWNER_BITS+:OWNER_BITS] = {owned[bank], OWNER_CLASS_BITS'(owner[bank])};
  endtask

  // The model's rule key; a protocol spec is exact only with kind 1
  function automatic wtn_acl_pkg::acl_key_t rule_key(bit rule_family, int rule_dst_len,
                                                     int rule_src_len, int rule_proto_kind,
                                                     int rule_dport_kind, int rule_sport_kind);
    wtn_acl_pkg::acl_key_t key = '0;
    key.family = rule_family;
    key.dst_len = 8'(rule_dst_len);
    key.src_len = 8'(rule_src_len);
    key.proto_exact = rule_proto_kind == int'(SPEC_EXACT);
    key.dport_kind = 2'(rule_dport_kind);
    key.sport_kind = 2'(rule_sport_kind);
    return key;
  endfunction

  function automatic logic [NUM_BANKS-1:0] class_banks(int c);
    logic [NUM_BANKS-1:0] mask = '0;
    if (c == NO_CLASS) return mask;
    foreach (model.classes[c].banks[i]) mask[model.classes[c].banks[i]] = 1'b1;
    return mask;
  endfunction

  // One rule against the model; the class index is free when there is none
  task automatic check_rule(input string name, input bit rule_family, input int rule_dst_len,
                            input int rule_src_len, input int rule_proto_kind,
                            input int rule_dport_kind, input int rule_sport_kind,
                            output int wanted);
    logic [NUM_BANKS-1:0] wanted_mask;
    wtn_acl_pkg::acl_key_t key;
    string rule_text;
    key = rule_key(rule_family, rule_dst_len, rule_src_len, rule_proto_kind, rule_dport_kind,
                   rule_sport_kind);
    wanted = model.class_of(key);
    wanted_mask = class_banks(wanted);
    family = rule_family;
    dst_len = LEN_BITS'(rule_dst_len);
    src_len = LEN_BITS'(rule_src_len);
    proto_kind = ACL_KIND_BITS'(rule_proto_kind);
    dport_kind = ACL_KIND_BITS'(rule_dport_kind);
    sport_kind = ACL_KIND_BITS'(rule_sport_kind);
    #1;
    checks++;
    if (wanted != NO_CLASS) begin
      found_checks++;
      class_hits[wanted]++;
    end
    if (!wtn_acl_pkg::acl_storable(key)) shapeless_checks++;
    if (found !== (wanted != NO_CLASS) || (wanted != NO_CLASS && acl_class !== 2'(wanted)) ||
        bank_mask !== wanted_mask) begin
      rule_text = $sformatf(
          "IPv%0d dst /%0d src /%0d kinds %0d %0d %0d",
          rule_family ? 6 : 4,
          rule_dst_len,
          rule_src_len,
          rule_proto_kind,
          rule_dport_kind,
          rule_sport_kind
      );
      fail($sformatf(
           "%s, %s: found %b class %0d banks %b, model class %0d banks %b",
           name,
           rule_text,
           found,
           acl_class,
           bank_mask,
           wanted,
           wanted_mask
           ));
    end
  endtask

  // A directed case also states the class it was written for, so a case
  // that no longer tests what it says is caught
  task automatic expect_rule(input string name, input bit rule_family, input int rule_dst_len,
                             input int rule_src_len, input int rule_proto_kind,
                             input int rule_dport_kind, input int rule_sport_kind,
                             input int written_for);
    int wanted;
    check_rule(name, rule_family, rule_dst_len, rule_src_len, rule_proto_kind, rule_dport_kind,
               rule_sport_kind, wanted);
    checks++;
    if (wanted != written_for)
      fail($sformatf(
           "%s: model gives class %0d, the case was written for %0d", name, wanted, written_for));
  endtask

  function automatic class_t make_class(bit class_family, int dst_min, int dst_max, int src_min,
                                        int src_max, bit exact_proto, bit exact_dport,
                                        bit exact_sport);
    class_t entry;
    entry.enabled = 1'b1;
    entry.family = class_family;
    entry.dst_min = dst_min;
    entry.dst_max = dst_max;
    entry.src_min = src_min;
    entry.src_max = src_max;
    entry.exact_proto = exact_proto;
    entry.exact_dport = exact_dport;
    entry.exact_sport = exact_sport;
    return entry;
  endfunction

  task automatic clear_layout();
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      classes[c] = make_class(0, 0, 0, 0, 0, 0, 0, 0);
      classes[c].enabled = 1'b0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = 1'b0;
      owner[bank] = 0;
    end
  endtask

  // Every bank to an ACL class in turn
  task automatic spread_banks();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = 1'b1;
      owner[bank] = ACL_OWNER_BASE + bank % NUM_ACL_CLASSES;
    end
  endtask

  // Directed edges
  task automatic run_directed();
    int low = V4_BITS / 4;
    int high = 3 * V4_BITS / 4;
    int last_bank = NUM_BANKS - 1;

    // Lengths at and beyond both ends of both ranges
    clear_layout();
    spread_banks();
    classes[0] = make_class(FAMILY_V4, low, high, low, high, 0, 0, 0);
    load_classes();
    expect_rule("dst at min", FAMILY_V4, low, low, 0, 0, 0, 0);
    expect_rule("dst at max", FAMILY_V4, high, high, 0, 0, 0, 0);
    expect_rule("dst below min", FAMILY_V4, low - 1, low, 0, 0, 0, NO_CLASS);
    expect_rule("dst above max", FAMILY_V4, high + 1, high, 0, 0, 0, NO_CLASS);
    expect_rule("src below min", FAMILY_V4, low, low - 1, 0, 0, 0, NO_CLASS);
    expect_rule("src above max", FAMILY_V4, high, high + 1, 0, 0, 0, NO_CLASS);
    expect_rule("other family", FAMILY_V6, low, low, 0, 0, 0, NO_CLASS);

    // Whole ranges, 0 and the family width, and a class past it
    classes[1] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0);
    classes[2] = make_class(FAMILY_V4, 0, 255, 0, 255, 0, 0, 0);
    load_classes();
    expect_rule("both lengths 0", FAMILY_V4, 0, 0, 0, 0, 0, 1);
    expect_rule("both at the width", FAMILY_V4, V4_BITS, V4_BITS, 0, 0, 0, 1);
    expect_rule("past the width", FAMILY_V4, V4_BITS + 1, 0, 0, 0, 0, 2);
    expect_rule("length 255", FAMILY_V4, 255, 255, 0, 0, 0, 2);
    expect_rule("lowest of three", FAMILY_V4, low, high, 0, 0, 0, 0);

    // Disabled classes
    classes[0].enabled = 1'b0;
    load_classes();
    expect_rule("first class disabled", FAMILY_V4, low, high, 0, 0, 0, 1);
    classes[1].enabled = 1'b0;
    classes[2].enabled = 1'b0;
    load_classes();
    expect_rule("every class disabled", FAMILY_V4, low, high, 0, 0, 0, NO_CLASS);

    // Each flag against every kind, with a catch-all behind it
    clear_layout();
    spread_banks();
    classes[3] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0);
    classes[0] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 1, 0, 0);
    classes[1] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 1, 0);
    classes[2] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 1);
    load_classes();
    for (int kind = 0; kind < 4; kind++) begin
      expect_rule($sformatf("exact_proto, kind %0d", kind), FAMILY_V4, low, low, kind, 0, 0,
                  kind == int'(SPEC_EXACT) ? 0 : 3);
      expect_rule($sformatf("exact_dport, kind %0d", kind), FAMILY_V4, low, low, 0, kind, 0,
                  kind == int'(SPEC_EXACT) ? 1 : 3);
      expect_rule($sformatf("exact_sport, kind %0d", kind), FAMILY_V4, low, low, 0, 0, kind,
                  kind == int'(SPEC_EXACT) ? 2 : 3);
    end
    classes[0] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 1, 1, 1);
    load_classes();
    expect_rule("every flag met", FAMILY_V4, low, low, 1, 1, 1, 0);
    expect_rule("sport range fails class 0", FAMILY_V4, low, low, 1, 1, 2, 1);
    expect_rule("three flags, protocol any", FAMILY_V4, low, low, 0, 1, 1, 1);

    // Family: the IPv6 class is found past a lower IPv4 one
    clear_layout();
    spread_banks();
    classes[0] = make_class(FAMILY_V4, 0, 255, 0, 255, 0, 0, 0);
    classes[2] = make_class(FAMILY_V6, 0, V6_BITS, 0, V6_BITS, 0, 0, 0);
    load_classes();
    expect_rule("IPv6 past an IPv4 class", FAMILY_V6, 1, 1, 0, 0, 0, 2);
    expect_rule("IPv4 in class 0", FAMILY_V4, 1, 1, 0, 0, 0, 0);

    // Stored shapes of IPv6 rules; IPv4 always has one
    expect_rule("short, both at half", FAMILY_V6, V6_HALF, V6_HALF, 0, 0, 0, 2);
    expect_rule("destination side, src 0", FAMILY_V6, V6_HALF + 1, 0, 0, 0, 0, 2);
    expect_rule("destination side, full", FAMILY_V6, V6_BITS, 0, 0, 0, 0, 2);
    expect_rule("source side, dst 0", FAMILY_V6, 0, V6_BITS, 0, 0, 0, 2);
    expect_rule("no shape, dst above half", FAMILY_V6, V6_HALF + 1, 1, 0, 0, 0, NO_CLASS);
    expect_rule("no shape, src above half", FAMILY_V6, 1, V6_HALF + 1, 0, 0, 0, NO_CLASS);
    expect_rule("no shape, both full", FAMILY_V6, V6_BITS, V6_BITS, 0, 0, 0, NO_CLASS);
    expect_rule("IPv4 past half", FAMILY_V4, V4_BITS, V4_BITS, 0, 0, 0, 0);

    // No class of any kind
    clear_layout();
    load_classes();
    expect_rule("no class enabled", FAMILY_V4, 0, 0, 0, 0, 0, NO_CLASS);
    expect_rule("no class enabled, IPv6", FAMILY_V6, 0, 0, 0, 0, 0, NO_CLASS);

    // Ownership: owned bit, route classes with the same low bits, codes 12
    // to 15, and more than one bank per class
    clear_layout();
    classes[1] = make_class(FAMILY_V4, 0, V4_BITS, 0, V4_BITS, 0, 0, 0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = 1'b1;
      case (bank % 4)
        0: owner[bank] = ACL_OWNER_BASE + 1;
        1: owner[bank] = 1;
        2: owner[bank] = ACL_OWNER_BASE + NUM_ACL_CLASSES + 1;
        default: owner[bank] = ACL_OWNER_BASE + 2;
      endcase
    end
    owned[last_bank] = 1'b0;
    owner[last_bank] = ACL_OWNER_BASE + 1;
    load_classes();
    expect_rule("mixed owners", FAMILY_V4, low, low, 0, 0, 0, 1);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      checks++;
      if (bank_mask[bank] !== (owned[bank] && owner[bank] == ACL_OWNER_BASE + 1))
        fail($sformatf(
             "mixed owners: bank %0d mask %b, owner %0d owned %b",
             bank,
             bank_mask[bank],
             owner[bank],
             owned[bank]
             ));
    end
    classes[1].enabled = 1'b0;
    load_classes();
    expect_rule("banks of a disabled class", FAMILY_V4, low, low, 0, 0, 0, NO_CLASS);
  endtask

  // Random class tables: most within the enable check's limits, some
  // anywhere in the 8-bit fields
  function automatic int draw_length(int width);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return width;
      2: return int'($urandom_range(255));
      default: return int'($urandom_range(width));
    endcase
  endfunction

  task automatic random_layout();
    int width;
    int first;
    int second;
    bit anywhere;
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      classes[c].enabled = $urandom_range(3) != 0;
      classes[c].family = 1'($urandom);
      classes[c].exact_proto = $urandom_range(3) == 0;
      classes[c].exact_dport = $urandom_range(3) == 0;
      classes[c].exact_sport = $urandom_range(3) == 0;
      width = family_width(classes[c].family);
      anywhere = $urandom_range(7) == 0;
      first = anywhere ? int'($urandom_range(255)) : draw_length(width);
      second = anywhere ? int'($urandom_range(255)) : draw_length(width);
      classes[c].dst_min = anywhere || first <= second ? first : second;
      classes[c].dst_max = anywhere || first <= second ? second : first;
      first = anywhere ? int'($urandom_range(255)) : draw_length(width);
      second = anywhere ? int'($urandom_range(255)) : draw_length(width);
      classes[c].src_min = anywhere || first <= second ? first : second;
      classes[c].src_max = anywhere || first <= second ? second : first;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned[bank] = $urandom_range(5) != 0;
      owner[bank] = $urandom_range(1) != 0 ? ACL_OWNER_BASE + int'(
          $urandom_range(NUM_ACL_CLASSES - 1)) : int'($urandom_range((1 << OWNER_CLASS_BITS) - 1));
    end
    load_classes();
  endtask

  // A length inside a class's range, at or next to one of its ends, or
  // anywhere
  function automatic int rule_length(int min_length, int max_length, int width);
    int length;
    case ($urandom_range(
        7
    ))
      0, 1, 2:
      length = min_length +
          int'($urandom_range(max_length > min_length ? max_length - min_length : 0));
      3: length = min_length + int'($urandom_range(2)) - 1;
      4: length = max_length + int'($urandom_range(2)) - 1;
      5: length = int'($urandom_range(width));
      6: length = int'($urandom_range(V6_HALF + 1));
      default: length = int'($urandom_range(255));
    endcase
    if (length < 0) length = 0;
    if (length > 255) length = 255;
    return length;
  endfunction

  // A spec kind, exact half the time
  function automatic int rule_kind();
    return $urandom_range(1) != 0 ? int'(SPEC_EXACT) : int'($urandom_range(3));
  endfunction

  // Each rule is aimed at a random class, whose family it mostly takes
  task automatic run_random();
    int wanted;
    int c;
    bit rule_family;
    for (int layout = 0; layout < LAYOUTS; layout++) begin
      random_layout();
      for (int n = 0; n < RULES; n++) begin
        c = $urandom_range(NUM_ACL_CLASSES - 1);
        rule_family = $urandom_range(7) == 0 ? !classes[c].family : classes[c].family;
        check_rule($sformatf("layout %0d rule %0d", layout, n), rule_family, rule_length(
                   classes[c].dst_min, classes[c].dst_max, family_width(rule_family)), rule_length(
                   classes[c].src_min, classes[c].src_max, family_width(rule_family)), rule_kind(),
                   rule_kind(), rule_kind(), wanted);
      end
    end
  endtask

  initial begin
    acl_class_cfg = '0;
    bank_owner = '0;
    family = 1'b0;
    dst_len = '0;
    src_len = '0;
    proto_kind = '0;
    dport_kind = '0;
    sport_kind = '0;
    foreach (class_hits[c]) class_hits[c] = 0;

    // The model's package takes its size from WTN_REDUCED
    checks++;
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || V4_BITS != wtn_tb_pkg::V4_BITS ||
        V6_BITS != wtn_tb_pkg::V6_BITS || ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS) begin
      fail("testbench and model sizes differ; build the reduced size with WTN_REDUCED");
    end else begin
      model = new();
      run_directed();
      run_random();
    end

    $display("acl_class: %0d checks, %0d rules with a class (by class %0d %0d %0d %0d)", checks,
             found_checks, class_hits[0], class_hits[1], class_hits[2], class_hits[3]);
    $display("acl_class: %0d IPv6 rules with no stored shape, %0d errors", shapeless_checks,
             errors);
    foreach (class_hits[c])
    if (class_hits[c] < LAYOUTS * RULES / 50) fail($sformatf("too few rules in class %0d", c));
    if (shapeless_checks < LAYOUTS * RULES / 100) fail("too few rules with no stored shape");
    if (found_checks < LAYOUTS * RULES / 10) fail("too few rules with a class");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
