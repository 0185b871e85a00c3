// wtn_acl_hash of every bank against the set-function vectors and the ACL model

module tb_acl_hash #(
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
    parameter RANDOM_WORDS   = 4000
);

  `include "wtn_defs.vh"

  typedef logic [ACL_MAT_BITS-1:0] word_t;
  typedef logic [SET_BITS-1:0] set_t;

  // Row 0 of A_0 and A_1 and the example sets, from the specification's
  // worked example of the set function
  localparam logic [303:0] SPEC_ROW_A0 =
      304'h12F24E8EAB5071EB724DAB0F2668E816212BAFC8E0E31C0471F54AFCC14615414656FCC825D9;
  localparam logic [303:0] SPEC_ROW_A1 =
      304'hE752CDEF978BA1392DFF2B2F26AFD5021C4E536AD658E49CE837E80D81731C94699843C945C6;

  // DUT, one instance per bank on one material word
  word_t material;
  set_t  hash     [NUM_BANKS];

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
        .material(material),
        .hash    (hash[bank])
    );
  end

  wtn_acl_pkg::wtn_acl_model model;

  int errors = 0;
  int checks = 0;
  int model_checks = 0;
  int vector_rows = 0;
  int vector_sets = 0;

  // Column k of every bank's matrix as the DUT gives it
  set_t column[NUM_BANKS][ACL_MAT_BITS];

  task automatic fail(input string what);
    errors++;
    $display("FAIL: %s", what);
  endtask

  task automatic apply(input word_t word);
    material = word;
    #1;
  endtask

  // Every bank against the model's kept matrices
  task automatic check_model(input string name, input word_t word);
    set_t wanted;
    apply(word);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wanted = model.rule_set_of(bank, wtn_acl_pkg::material_t'(word));
      checks++;
      model_checks++;
      if (hash[bank] !== wanted)
        fail($sformatf(
             "%s: bank %0d set %h, model %h, material %h", name, bank, hash[bank], wanted, word));
    end
  endtask

  function automatic word_t random_word();
    word_t word = '0;
    for (int i = 0; i < ACL_MAT_BITS; i += 32) word = (word << 32) | word_t'($urandom);
    return word;
  endfunction

  // Single-bit words give the columns
  task automatic run_columns();
    word_t one = '0;
    one[0] = 1'b1;
    for (int k = 0; k < ACL_MAT_BITS; k++) begin
      check_model($sformatf("column %0d", k), one << k);
      for (int bank = 0; bank < NUM_BANKS; bank++) column[bank][k] = hash[bank];
    end
  endtask

  function automatic word_t dut_row(int bank, int row);
    word_t value = '0;
    for (int k = 0; k < ACL_MAT_BITS; k++) value[k] = column[bank][k][row];
    return value;
  endfunction

  // The specification's example
  task automatic run_example();
    word_t table_only;
    word_t with_destination;
    checks++;
    if (dut_row(0, 0) !== SPEC_ROW_A0[ACL_MAT_BITS-1:0])
      fail($sformatf(
           "row 0 of A_0 %h, specification %h", dut_row(0, 0), SPEC_ROW_A0[ACL_MAT_BITS-1:0]));
    if (NUM_BANKS > 1) begin
      checks++;
      if (dut_row(1, 0) !== SPEC_ROW_A1[ACL_MAT_BITS-1:0])
        fail($sformatf(
             "row 0 of A_1 %h, specification %h", dut_row(1, 0), SPEC_ROW_A1[ACL_MAT_BITS-1:0]));
    end

    // Table 3, destination 198.51.100.0/24 at dst_min 24, full size only
    if (ACL_MAT_BITS == 304 && SET_BITS == 12) begin
      table_only = word_t'(3) << 296;
      with_destination = table_only | (word_t'(24'hC63364) << 272);
      apply(with_destination);
      checks += 2;
      if (hash[0] !== set_t'(12'hD6C))
        fail($sformatf("example rule in bank 0: %h, expected d6c", hash[0]));
      if (hash[1] !== set_t'(12'h9E0))
        fail($sformatf("example rule in bank 1: %h, expected 9e0", hash[1]));
      apply(table_only);
      checks++;
      if (hash[0] !== set_t'(12'h9CB))
        fail($sformatf("table-only example in bank 0: %h, expected 9cb", hash[0]));
    end
  endtask

  // Words of a vector line, a 0x prefix taken off
  function automatic void split_words(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (word.len() > 0) begin
          if (word.len() > 2 && word.substr(0, 1) == "0x") word = word.substr(2, word.len() - 1);
          words.push_back(word);
        end
        word = "";
      end else word = {word, string'(line[i])};
    end
  endfunction

  function automatic word_t hex_word(string word);
    word_t value = '0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  // Vectors of this size and of ACL_MIX_BASE. A row line is checked against
  // the columns, and a vec line drives its material word and checks the sets
  // it lists.
  task automatic run_vectors(input string path);
    int fd;
    int bank;
    int first_bank;
    word_t word;
    string line;
    string words[$];
    string size = (ACL_MAT_BITS == 304 && SET_BITS == 12) ? "full" :
        (ACL_MAT_BITS == 58 && SET_BITS == 3) ? "reduced" : "none";
    fd = $fopen(path, "r");
    checks++;
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      split_words(line, words);
      if (words.size() < 3 || words[0][0] == "#") continue;
      if (words[1] != size || 32'(hex_word(words[2])) != ACL_MIX_BASE) continue;
      if (words[0] == "row" && words.size() == 6) begin
        bank = words[3].atoi();
        checks++;
        if (bank >= NUM_BANKS || words[4].atoi() >= SET_BITS) begin
          fail($sformatf("row line outside the array: %s", line));
          continue;
        end
        vector_rows++;
        if (dut_row(bank, words[4].atoi()) !== hex_word(words[5]))
          fail($sformatf(
               "row %s of A_%0d: %h, vector %s",
               words[4],
               bank,
               dut_row(
                   bank, words[4].atoi()
               ),
               words[5]
               ));
      end else if (words[0] == "vec" && words.size() >= 25) begin
        word = hex_word(words[22]);
        first_bank = words[23].atoi();
        check_model("vector material", word);
        for (int i = 24; i < words.size(); i++) begin
          bank = first_bank + i - 24;
          checks++;
          if (bank >= NUM_BANKS) begin
            fail($sformatf("vector set for bank %0d outside the array", bank));
            continue;
          end
          vector_sets++;
          if (hash[bank] !== set_t'(hex_word(words[i])))
            fail($sformatf(
                 "set of %s in bank %0d: %h, vector %s", words[22], bank, hash[bank], words[i]));
        end
      end else fail($sformatf("%s: line not understood: %s", path, line));
    end
    $fclose(fd);
    checks++;
    if (vector_rows == 0 || vector_sets == 0)
      fail($sformatf("no %s vectors of seed %h in %s", size, ACL_MIX_BASE, path));
  endtask

  // Random words of three kinds: uniform, sparse, and material of a random
  // class and rule as the model forms it
  task automatic run_random();
    word_t word;
    word_t one = '0;
    one[0] = 1'b1;
    check_model("zero word", '0);
    check_model("all ones", '1);
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      case (n % 3)
        0: word = random_word();
        1: begin
          word = '0;
          repeat (1 + $urandom_range(4)) word |= one << $urandom_range(ACL_MAT_BITS - 1);
        end
        default:
        word = word_t'(wtn_acl_pkg::acl_material(
            int'($urandom_range(
                (1 << ACL_ID_BITS) - 1
            )),
            wtn_tb_pkg::random_addr(
                FAMILY_V6
            ),
            int'($urandom_range(
                ADDR_BITS
            )),
            wtn_tb_pkg::random_addr(
                FAMILY_V6
            ),
            int'($urandom_range(
                ADDR_BITS
            )),
            1'($urandom),
            int'($urandom_range(
                255
            )),
            1'($urandom),
            int'($urandom_range(
                65535
            )),
            1'($urandom),
            int'($urandom_range(
                65535))
        ));
      endcase
      check_model($sformatf("random word %0d", n), word);
    end
  endtask

  string vectors = "dv/tests/cases/acl_hash_vectors.txt";

  initial begin
    void'($value$plusargs("vectors=%s", vectors));
    material = '0;

    // The model's package takes its size from WTN_REDUCED
    checks++;
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || SET_BITS != wtn_tb_pkg::SET_BITS ||
        V6_BITS != wtn_tb_pkg::V6_BITS || ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS ||
        ACL_MAT_BITS != wtn_acl_pkg::ACL_MATERIAL_BITS) begin
      fail("testbench and model sizes differ; build the reduced size with WTN_REDUCED");
    end else begin
      model = new();
      run_columns();
      run_example();
      run_vectors(vectors);
      run_random();
    end

    $display("acl_hash: %0d banks, W %0d, %0d checks, %0d against the model", NUM_BANKS,
             ACL_MAT_BITS, checks, model_checks);
    $display("acl_hash: %0d vector rows, %0d vector sets, %0d errors", vector_rows, vector_sets,
             errors);
    if (model_checks < NUM_BANKS * (ACL_MAT_BITS + RANDOM_WORDS))
      fail("fewer model checks than words driven");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
