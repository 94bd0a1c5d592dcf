// =============================================================================
// tb_secded.sv : SECDED encoder and decoder unit testbench
// =============================================================================

module tb_secded;
  import cbr_pkg::*;

  localparam int unsigned TAG_W = 8;
  localparam int unsigned HAM_W = 8;
  localparam int unsigned RANDOM_WORDS = 20;
  localparam int unsigned DOUBLE_ERRORS = 20000;
  localparam int unsigned MAX_REPORTS = 20;

  typedef logic [SYND_W-1:0] synd_t;

  typedef struct {
    logic             valid;
    codeword_t        code;
    line_t            data;
    logic             single;
    logic             double;
    synd_t            syndrome;
    codeword_t        flip;
    logic [TAG_W-1:0] tag;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  line_t                 enc_data;
  codeword_t             enc_code;

  logic                  in_valid;
  codeword_t             in_code;
  logic      [TAG_W-1:0] in_tag;
  synd_t                 s1_syndrome;
  logic                  s1_single;
  logic                  s1_double;
  logic                  out_valid;
  line_t                 out_data;
  codeword_t             out_code;
  codeword_t             out_flip;
  logic                  out_single;
  logic                  out_double;
  synd_t                 out_syndrome;
  logic      [TAG_W-1:0] out_tag;

  cbr_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  cbr_secded_dec #(
      .TAG_W(TAG_W)
  ) u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_code     (in_code),
      .in_tag      (in_tag),
      .s1_syndrome (s1_syndrome),
      .s1_single   (s1_single),
      .s1_double   (s1_double),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_code    (out_code),
      .out_flip    (out_flip),
      .out_single  (out_single),
      .out_double  (out_double),
      .out_syndrome(out_syndrome),
      .out_tag     (out_tag)
  );

  // ---------------------------------------------------------------------------
  // Bench reference code
  // ---------------------------------------------------------------------------
  // Written from the code construction, independently of the package tables.
  logic [HAM_W-1:0] position[CODE_W];
  check_t mask;

  function automatic check_t plain_check(input line_t data);
    check_t check;
    check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) check[HAM_W-1:0] ^= position[i];
    end
    check[HAM_W] = ^{data, check[HAM_W-1:0]};
    return check;
  endfunction

  function automatic codeword_t ref_encode(input line_t data);
    return {plain_check(data) ^ mask, data};
  endfunction

  function automatic expect_t ref_decode(input codeword_t code);
    expect_t result;
    codeword_t linear;
    logic [HAM_W-1:0] sum;
    int found;
    linear = code ^ {mask, DATA_W'(0)};
    sum = '0;
    for (int c = 0; c < CODE_W; c++) begin
      if (linear[c]) sum ^= position[c];
    end
    result.valid = 1'b1;
    result.code = code;
    result.syndrome = {^linear, sum};
    result.single = 1'b0;
    result.double = 1'b0;
    result.flip = '0;
    result.tag = '0;
    if (result.syndrome[HAM_W]) begin
      found = -1;
      for (int c = 0; c < CODE_W; c++) begin
        if (position[c] == sum) found = c;
      end
      if (found >= 0) begin
        result.single = 1'b1;
        result.flip[found] = 1'b1;
      end else begin
        result.double = 1'b1;
      end
    end else if (sum != '0) begin
      result.double = 1'b1;
    end
    result.data = code[DATA_W-1:0] ^ result.flip[DATA_W-1:0];
    return result;
  endfunction

  initial begin
    int next;
    next = 3;
    for (int i = 0; i < DATA_W; i++) begin
      while ((next & (next - 1)) == 0) next++;
      position[i] = HAM_W'(next);
      next++;
    end
    for (int j = 0; j < HAM_W; j++) position[DATA_W+j] = HAM_W'(1 << j);
    position[CODE_W-1] = '0;
    mask = '0;
    mask = ~plain_check('1);
  end

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  expect_t pending;
  logic [TAG_W-1:0] tag_count = '0;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic check_stage2();
    checks++;
    if (out_valid !== pending.valid) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, pending.valid));
    end else if (pending.valid) begin
      if (out_data !== pending.data)
        fail($sformatf("code %h: data %h, expected %h", pending.code, out_data, pending.data));
      if (out_single !== pending.single || out_double !== pending.double)
        fail($sformatf(
             "code %h: single/double %b%b, expected %b%b",
             pending.code,
             out_single,
             out_double,
             pending.single,
             pending.double
             ));
      if (out_syndrome !== pending.syndrome)
        fail($sformatf(
             "code %h: syndrome %h, expected %h", pending.code, out_syndrome, pending.syndrome));
      if (out_flip !== pending.flip)
        fail($sformatf("code %h: flip %h, expected %h", pending.code, out_flip, pending.flip));
      if (out_code !== (pending.code ^ pending.flip))
        fail($sformatf("code %h: corrected codeword %h", pending.code, out_code));
      if (out_tag !== pending.tag) fail($sformatf("tag %h, expected %h", out_tag, pending.tag));
    end
  endtask

  // One cycle: check the word of the previous cycle, then apply the next one
  // and check its stage-1 flags.
  task automatic step(input logic valid, input codeword_t code, input expect_t expected);
    @(negedge clk);
    check_stage2();
    in_valid = valid;
    in_code  = code;
    in_tag   = tag_count;
    #0.1;
    if (valid) begin
      checks++;
      if (s1_single !== expected.single || s1_double !== expected.double ||
          s1_syndrome !== expected.syndrome)
        fail($sformatf(
             "code %h: stage 1 %b%b %h, expected %b%b %h",
             code,
             s1_single,
             s1_double,
             s1_syndrome,
             expected.single,
             expected.double,
             expected.syndrome
             ));
    end
    pending = expected;
    pending.valid = valid;
    pending.tag = tag_count;
    tag_count++;
  endtask

  task automatic decode_word(input codeword_t code);
    step(1'b1, code, ref_decode(code));
  endtask

  task automatic idle_cycle();
    expect_t none;
    none = ref_decode('1);
    step(1'b0, CODE_W'({$urandom, $urandom, $urandom, $urandom, $urandom}), none);
  endtask

  task automatic check_encode(input line_t data, input codeword_t expected);
    enc_data = data;
    #0.1;
    checks++;
    if (enc_code !== expected)
      fail($sformatf("encode %h: %h, expected %h", data, enc_code, expected));
  endtask

  function automatic line_t random_line();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------
  // Vector file
  // ---------------------------------------------------------------------------
  task automatic run_vectors(input string path);
    int fd;
    int fields;
    int lines;
    string text;
    line_t data;
    codeword_t code;
    codeword_t flip;
    logic single;
    logic double;
    synd_t syndrome;
    expect_t expected;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open vector file ", path});
      return;
    end
    lines = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      lines++;
      if (text[0] == "E") begin
        fields = $sscanf(text, "E %h %h", data, code);
        if (fields != 2) fail({"unparsed line: ", text});
        else check_encode(data, code);
      end else if (text[0] == "D") begin
        fields = $sscanf(text, "D %h %h %d %d %h %h", code, data, single, double, syndrome, flip);
        if (fields != 6) begin
          fail({"unparsed line: ", text});
        end else begin
          expected.valid = 1'b1;
          expected.code = code;
          expected.data = data;
          expected.single = single;
          expected.double = double;
          expected.syndrome = syndrome;
          expected.flip = flip;
          expected.tag = '0;
          step(1'b1, code, expected);
        end
      end else begin
        fail({"unparsed line: ", text});
      end
    end
    $fclose(fd);
    if (lines == 0) fail({"no vectors in ", path});
    $display("tb_secded: %0d vector lines from %s", lines, path);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int seed;
    line_t data;
    codeword_t code;
    int first;
    int second;

    if (!$value$plusargs("ECC_VECTORS=%s", path)) path = "dv/cases/ecc_vectors.txt";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_code = '0;
    in_tag = '0;
    enc_data = '0;
    pending = ref_decode('1);
    pending.valid = 1'b0;
    repeat (3) @(negedge clk);

    // Word in the first cycle after reset
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    decode_word('1);

    // Reference vectors
    run_vectors(path);

    // All-ones codeword
    check_encode('1, '1);
    decode_word('1);
    if (pending.data !== '1 || pending.single || pending.double || pending.syndrome != '0)
      fail("bench reference: erased line is not all-ones data without error");

    // Every single error on random and all-ones data
    for (int w = 0; w <= RANDOM_WORDS; w++) begin
      data = (w == RANDOM_WORDS) ? '1 : random_line();
      code = ref_encode(data);
      check_encode(data, code);
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        decode_word(code ^ (CODE_W'(1) << bit_index));
        checks++;
        if (!pending.single || pending.data !== data)
          fail($sformatf("bench reference: bit %0d not corrected", bit_index));
      end
    end

    // Random double errors with idle gaps
    for (int n = 0; n < DOUBLE_ERRORS; n++) begin
      data = ($urandom_range(7) == 0) ? '1 : random_line();
      code = ref_encode(data);
      if (n % 64 == 0) check_encode(data, code);
      first  = $urandom_range(CODE_W - 1);
      second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      decode_word(code ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second));
      checks++;
      if (!pending.double || pending.flip != '0)
        fail($sformatf("bench reference: bits %0d and %0d not flagged", first, second));
      if ($urandom_range(3) == 0) idle_cycle();
    end

    // Reset with a word in each stage
    decode_word(ref_encode(random_line()));
    @(negedge clk);
    check_stage2();
    in_valid = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    in_valid = 1'b0;
    pending.valid = 1'b0;
    check_stage2();
    decode_word(ref_encode(random_line()) ^ (CODE_W'(1) << 5));
    idle_cycle();
    idle_cycle();

    if (errors == 0) $display("PASS tb_secded: %0d checks", checks);
    else $fatal(1, "FAIL tb_secded: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
