// SECDED encoder and decoder against a textbook extended Hamming model

module secded_lane #(
    parameter int DATA_BITS  = 64,
    parameter int CHECK_BITS = 8,
    parameter int WORDS      = 300,
    parameter int DOUBLES    = 20000
) (
    output bit done,
    output int errors,
    output int checks
);

  localparam int HAMMING_BITS = CHECK_BITS - 1;
  localparam int CODE_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [1:0] ERR_NONE = 2'd0;
  localparam logic [1:0] ERR_CORR = 2'd1;
  localparam logic [1:0] ERR_UNC = 2'd2;

  logic [   DATA_BITS-1:0] data;
  logic [  CHECK_BITS-1:0] check;
  logic [   DATA_BITS-1:0] rx_data;
  logic [  CHECK_BITS-1:0] rx_check;
  logic [   DATA_BITS-1:0] data_out;
  logic [             1:0] err;
  logic [HAMMING_BITS-1:0] syndrome_out;

  wtn_secded_enc #(
      .DATA_BITS (DATA_BITS),
      .CHECK_BITS(CHECK_BITS)
  ) u_enc (
      .data (data),
      .check(check)
  );

  wtn_secded_dec #(
      .DATA_BITS (DATA_BITS),
      .CHECK_BITS(CHECK_BITS)
  ) u_dec (
      .data    (rx_data),
      .check   (rx_check),
      .data_out(data_out),
      .err     (err),
      .syndrome(syndrome_out)
  );

  // Code position of every code word bit
  int positions[CODE_BITS];

  // Data bits fill the code positions 3, 5, 6, 7, 9 and so on, skipping
  // powers of two. Hamming bit i covers every position with bit i set, and
  // the last check bit makes the whole word even.
  function automatic logic [CHECK_BITS-1:0] model_check(logic [DATA_BITS-1:0] value);
    logic [CHECK_BITS-1:0] result = '0;
    int position = 1;
    for (int index = 0; index < DATA_BITS; index++) begin
      do position++; while ((position & (position - 1)) == 0);
      if (value[index]) begin
        for (int bit_index = 0; bit_index < HAMMING_BITS; bit_index++)
        if (position[bit_index]) result[bit_index] ^= 1'b1;
      end
    end
    result[HAMMING_BITS] = ^{value, result[HAMMING_BITS-1:0]};
    return result;
  endfunction

  // Code position of a code word bit: data, then Hamming bits, then the
  // overall parity bit at position 0
  function automatic int model_position(int code_bit);
    int position = 1;
    if (code_bit >= DATA_BITS + HAMMING_BITS) return 0;
    if (code_bit >= DATA_BITS) return 1 << (code_bit - DATA_BITS);
    for (int index = 0; index <= code_bit; index++) begin
      do position++; while ((position & (position - 1)) == 0);
    end
    return position;
  endfunction

  function automatic logic [DATA_BITS-1:0] random_data();
    logic [DATA_BITS+31:0] value;
    for (int chunk = 0; chunk < DATA_BITS; chunk += 32) value[chunk+:32] = $urandom;
    return value[DATA_BITS-1:0];
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("%0d/%0d: %s (data %h, flipped word %h_%h, out %h, err %0d, syndrome %0d)", DATA_BITS,
           CHECK_BITS, what, data, rx_check, rx_data, data_out, err, syndrome_out);
  endtask

  // Apply a code word with the given bits flipped, flips[CODE_BITS-1:DATA_BITS]
  // landing on the check bits. The syndrome is the XOR of the positions of
  // every received data and Hamming bit that is set, so for a single error it
  // is the flipped bit's position, and 0 for the overall parity bit.
  task automatic apply(input logic [CODE_BITS-1:0] flips);
    logic [CODE_BITS-1:0] received;
    int expected_syndrome = 0;
    #1;
    checks++;
    if (check !== model_check(data)) fail("encoder differs from the model");
    received = {check, data} ^ flips;
    {rx_check, rx_data} = received;
    for (int code_bit = 0; code_bit < DATA_BITS + HAMMING_BITS; code_bit++)
      if (received[code_bit]) expected_syndrome ^= positions[code_bit];
    #1;
    if (syndrome_out !== HAMMING_BITS'(expected_syndrome))
      fail("syndrome differs from the received word's");
  endtask

  task automatic run_word(input logic [DATA_BITS-1:0] value, input int doubles);
    data = value;

    apply('0);
    if (err !== ERR_NONE || data_out !== data) fail("clean word not passed through");

    for (int position = 0; position < CODE_BITS; position++) begin
      apply(CODE_BITS'(1) << position);
      if (err !== ERR_CORR) fail("single error not classed as corrected");
      if (data_out !== data) fail("single error not corrected");
      if (syndrome_out !== HAMMING_BITS'(model_position(position)))
        fail("syndrome does not name the flipped bit");
    end

    for (int pair = 0; pair < doubles; pair++) begin
      int first = $urandom_range(CODE_BITS - 1);
      int second = $urandom_range(CODE_BITS - 2);
      if (second >= first) second++;
      apply((CODE_BITS'(1) << first) | (CODE_BITS'(1) << second));
      if (err !== ERR_UNC) fail("double error not classed as uncorrectable");
      if (data_out !== rx_data) fail("double error changed the data");
    end

    // Three errors give an odd parity, so they look like one error unless
    // the syndrome points past the last code position
    for (int triple = 0; triple < doubles / 4; triple++) begin
      int flipped  [3];
      int syndrome;
      flipped[0] = $urandom_range(CODE_BITS - 1);
      do flipped[1] = $urandom_range(CODE_BITS - 1); while (flipped[1] == flipped[0]);
      do
      flipped[2] = $urandom_range(CODE_BITS - 1);
      while (flipped[2] == flipped[0] || flipped[2] == flipped[1]);
      syndrome = model_position(flipped[0]) ^ model_position(flipped[1]) ^
          model_position(flipped[2]);
      apply(
          (CODE_BITS'(1) << flipped[0]) | (CODE_BITS'(1) << flipped[1]) |
            (CODE_BITS'(1) << flipped[2]));
      if (err !== ((syndrome < CODE_BITS) ? ERR_CORR : ERR_UNC))
        fail("triple error classed wrongly");
    end
  endtask

  initial begin
    for (int code_bit = 0; code_bit < CODE_BITS; code_bit++)
    positions[code_bit] = model_position(code_bit);

    done   = 1'b0;
    errors = 0;
    checks = 0;

    // Empty slot: all-zero data has all-zero check bits
    data   = '0;
    #1;
    if (check !== '0) fail("all-zero data has nonzero check bits");

    run_word('0, 100);
    run_word('1, 100);
    for (int word = 0; word < WORDS; word++) run_word(random_data(), DOUBLES / WORDS);
    done = 1'b1;
  end

endmodule

module tb_secded;

  localparam int LANES = 3;

  bit [LANES-1:0] done;
  int errors[LANES];
  int checks[LANES];

  secded_lane #(
      .DATA_BITS (64),
      .CHECK_BITS(8)
  ) u_slot (
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  secded_lane #(
      .DATA_BITS (21),
      .CHECK_BITS(6)
  ) u_default (
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // Reduced default table: more check bits than five data bits need
  secded_lane #(
      .DATA_BITS (5),
      .CHECK_BITS(6)
  ) u_reduced_default (
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  initial begin
    automatic int total_errors = 0;
    fork
      wait (&done);
      begin
        #10_000_000;
        $fatal(1, "TEST FAILED: watchdog expired");
      end
    join_any
    for (int lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d code words, %0d errors", lane, checks[lane], errors[lane]);
      total_errors += errors[lane];
      if (checks[lane] < 10000) begin
        total_errors++;
        $error("lane %0d applied too few code words", lane);
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
