// =============================================================================
// tb_bch.sv : BCH pair encoder and decoder unit testbench
// =============================================================================

module tb_bch;
  import cbr_pkg::*;
  import cbr_bch_pkg::*;

  localparam int unsigned TAG_W        = 8;
  localparam int unsigned LENGTH       = cbr_ref_bch_pkg::REF_BCH_LENGTH;
  localparam int unsigned HEAVY_ERRORS = 4000;
  localparam int unsigned ERASED_PAIRS = LENGTH + 200;
  localparam int unsigned MAX_REPORTS  = 20;

  typedef cbr_ref_bch_pkg::ref_bch_result_t result_t;
  typedef logic [LENGTH-1:0] poly_t;

  typedef struct {
    int               due;
    pair_code_t       read;
    result_t          result;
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

  pair_data_t              enc_data;
  pair_code_t              enc_code;

  logic                    in_valid;
  logic                    in_second;
  codeword_t               in_code;
  logic       [ TAG_W-1:0] in_tag;
  logic                    out_valid;
  pair_code_t              out_code;
  pair_code_t              out_flip;
  logic       [CORR_W-1:0] out_corrected;
  logic                    out_uncorrectable;
  gf_t                     out_s1;
  gf_t                     out_s3;
  logic       [ TAG_W-1:0] out_tag;

  cbr_bch_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  cbr_bch_dec #(
      .TAG_W(TAG_W)
  ) u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_second        (in_second),
      .in_code          (in_code),
      .in_tag           (in_tag),
      .out_valid        (out_valid),
      .out_code         (out_code),
      .out_flip         (out_flip),
      .out_corrected    (out_corrected),
      .out_uncorrectable(out_uncorrectable),
      .out_s1           (out_s1),
      .out_s3           (out_s3),
      .out_tag          (out_tag)
  );

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int pairs_out = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t: %s", $time, what);
  endtask

  function automatic string describe(input result_t result);
    return $sformatf(
        "corrected %0d uncorrectable %b flip %h",
        result.corrected,
        result.uncorrectable,
        result.flip
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Pairing model and output check
  // ---------------------------------------------------------------------------
  // The bench pairs lines by the input rules and expects each pair
  // BCH_DEC_LATENCY cycles after its second line, and nothing in between.
  int        cycle = 0;
  logic      first_held = 1'b0;
  codeword_t first_code;
  expect_t   expected_q        [$];

  task automatic check_outputs();
    expect_t expected;
    if (expected_q.size() != 0 && expected_q[0].due < cycle) begin
      fail("bench: expected output passed over");
      void'(expected_q.pop_front());
    end
    checks++;
    if (expected_q.size() == 0 || expected_q[0].due != cycle) begin
      if (out_valid !== 1'b0) fail($sformatf("out_valid %b with no pair due", out_valid));
      return;
    end
    expected = expected_q.pop_front();
    pairs_out++;
    if (out_valid !== 1'b1) begin
      fail($sformatf("read %h: out_valid %b, expected a pair", expected.read, out_valid));
      return;
    end
    if (out_code !== expected.result.code || out_flip !== expected.result.flip ||
        out_corrected !== expected.result.corrected ||
        out_uncorrectable !== expected.result.uncorrectable)
      fail($sformatf(
           "read %h: corrected %0d uncorrectable %b flip %h code %h, expected %s",
           expected.read,
           out_corrected,
           out_uncorrectable,
           out_flip,
           out_code,
           describe(
               expected.result
           )
           ));
    if (out_s1 !== expected.result.s1 || out_s3 !== expected.result.s3)
      fail($sformatf(
           "read %h: S1 %h S3 %h, expected %h %h",
           expected.read,
           out_s1,
           out_s3,
           expected.result.s1,
           expected.result.s3
           ));
    if (out_tag !== expected.tag) fail($sformatf("tag %h, expected %h", out_tag, expected.tag));
  endtask

  // One cycle: check this cycle's outputs, then drive the inputs for the next
  // clock edge and model what the decoder takes from them.
  task automatic step(input logic reset, input logic valid, input logic second,
                      input codeword_t code, input logic [TAG_W-1:0] tag);
    expect_t entry;
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n     = ~reset;
    in_valid  = valid;
    in_second = second;
    in_code   = code;
    in_tag    = tag;
    if (reset) begin
      first_held = 1'b0;
      expected_q.delete();
    end else if (valid && !second) begin
      first_held = 1'b1;
      first_code = code;
    end else if (valid && second && first_held) begin
      first_held   = 1'b0;
      entry.due    = cycle + BCH_DEC_LATENCY;
      entry.read   = {code, first_code};
      entry.result = cbr_ref_bch_pkg::ref_bch_decode(entry.read);
      entry.tag    = tag;
      expected_q.push_back(entry);
    end
  endtask

  function automatic codeword_t random_line();
    return CODE_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic pair_data_t random_data();
    pair_data_t data;
    for (int w = 0; w < 8; w++) data[w*32+:32] = $urandom;
    return data;
  endfunction

  task automatic idle_cycle();
    step(1'b0, 1'b0, 1'($urandom), random_line(), TAG_W'($urandom));
  endtask

  task automatic reset_cycle();
    step(1'b1, 1'($urandom), 1'($urandom), random_line(), TAG_W'($urandom));
  endtask

  // ---------------------------------------------------------------------------
  // Pair feeding
  // ---------------------------------------------------------------------------
  task automatic send_pair(input pair_code_t read);
    step(1'b0, 1'b1, 1'b0, read[0], TAG_W'($urandom));
    step(1'b0, 1'b1, 1'b1, read[1], TAG_W'($urandom));
  endtask

  // Gaps, abandoned first lines, stray second lines and the odd reset
  task automatic send_pair_loose(input pair_code_t read, input bit with_reset);
    int choice;
    choice = $urandom_range(15);
    if (choice == 0) step(1'b0, 1'b1, 1'b1, random_line(), TAG_W'($urandom));
    repeat ($urandom_range(2)) idle_cycle();
    if (choice == 1 || choice == 2) begin
      step(1'b0, 1'b1, 1'b0, random_line(), TAG_W'($urandom));
      repeat ($urandom_range(1)) idle_cycle();
    end
    step(1'b0, 1'b1, 1'b0, read[0], TAG_W'($urandom));
    if (with_reset) begin
      reset_cycle();
      step(1'b0, 1'b1, 1'b1, read[1], TAG_W'($urandom));
      return;
    end
    repeat ((choice < 8) ? 0 : $urandom_range(3)) idle_cycle();
    step(1'b0, 1'b1, 1'b1, read[1], TAG_W'($urandom));
  endtask

  function automatic pair_code_t flip_positions(input pair_code_t code, input int first,
                                                input int second);
    poly_t poly;
    poly = cbr_ref_bch_pkg::ref_bch_to_poly(code);
    if (first >= 0) poly[first] ^= 1'b1;
    if (second >= 0) poly[second] ^= 1'b1;
    return cbr_ref_bch_pkg::ref_bch_to_pair(poly);
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  task automatic check_encode(input pair_data_t data, input pair_code_t expected);
    enc_data = data;
    #0.1;
    checks++;
    if (enc_code !== expected)
      fail($sformatf("encode %h: %h, expected %h", data, enc_code, expected));
  endtask

  // The reference must give back the codeword for every pattern of up to two
  // errors, so the sweep also checks the reference against its construction.
  task automatic sweep_pattern(input int first, input int second, input int weight,
                               input bit loose);
    pair_data_t data;
    pair_code_t code;
    pair_code_t read;
    result_t    result;
    data = random_data();
    code = cbr_ref_bch_pkg::ref_bch_encode(data);
    check_encode(data, code);
    read   = flip_positions(code, first, second);
    result = cbr_ref_bch_pkg::ref_bch_decode(read);
    if (result.uncorrectable || result.corrected != weight || result.code != code)
      fail($sformatf("bench reference: positions %0d %0d give %s", first, second, describe(result)
           ));
    if (loose) send_pair_loose(read, $urandom_range(499) == 0);
    else send_pair(read);
  endtask

  task automatic sweep(input bit loose);
    sweep_pattern(-1, -1, 0, loose);
    for (int first = 0; first < LENGTH; first++) begin
      sweep_pattern(first, -1, 1, loose);
      for (int second = first + 1; second < LENGTH; second++) begin
        sweep_pattern(first, second, 2, loose);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Vector file
  // ---------------------------------------------------------------------------
  task automatic run_vectors(input string path);
    int fd;
    int fields;
    int lines;
    int weight;
    string text;
    pair_data_t data;
    pair_code_t code;
    pair_code_t read;
    pair_code_t flip;
    int corrected;
    int uncorrectable;
    cbr_ref_bch_pkg::ref_gf_t s1;
    cbr_ref_bch_pkg::ref_gf_t s3;
    result_t model;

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
        fields = $sscanf(
            text,
            "D %h %h %h %d %d %h %h %d",
            read,
            code,
            flip,
            corrected,
            uncorrectable,
            s1,
            s3,
            weight
        );
        if (fields != 8) begin
          fail({"unparsed line: ", text});
          continue;
        end
        model = cbr_ref_bch_pkg::ref_bch_decode(read);
        checks++;
        if (model.code !== code || model.flip !== flip || model.corrected != corrected ||
            model.uncorrectable != uncorrectable || model.s1 !== s1 || model.s3 !== s3)
          fail($sformatf("bench reference: vector %h gives %s", read, describe(model)));
        send_pair(read);
      end else begin
        fail({"unparsed line: ", text});
      end
    end
    $fclose(fd);
    if (lines == 0) fail({"no vectors in ", path});
    $display("tb_bch: %0d vector lines from %s", lines, path);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string      path;
    string      problem;
    int         seed;
    int         first;
    int         second;
    int         weight;
    int         positions[$];
    poly_t      poly;
    pair_code_t code;
    pair_code_t read;
    result_t    result;

    if (!$value$plusargs("BCH_VECTORS=%s", path)) path = "dv/cases/bch_vectors.txt";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    problem = cbr_ref_bch_pkg::ref_bch_self_check();
    if (problem != "") fail({"bench reference: ", problem});

    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_second = 1'b0;
    in_code   = '0;
    in_tag    = '0;
    enc_data  = '0;
    repeat (3) reset_cycle();

    // Reference vectors
    run_vectors(path);

    // Erased pair, all-zero cells and erased pairs with errors
    check_encode('1, '1);
    result = cbr_ref_bch_pkg::ref_bch_decode('1);
    if (result.uncorrectable || result.corrected != 0 || result.code !== '1)
      fail("bench reference: erased pair is not a codeword");
    send_pair('1);
    send_pair('0);
    for (int n = 0; n < ERASED_PAIRS; n++) begin
      first  = $urandom_range(LENGTH - 1);
      second = (n < LENGTH) ? -1 : (first + 1 + $urandom_range(LENGTH - 2)) % LENGTH;
      send_pair(flip_positions('1, (n < LENGTH) ? n : first, second));
    end

    // Every pattern of up to two errors at full rate, then with loose timing
    sweep(1'b0);
    sweep(1'b1);

    // Random patterns of three to six errors
    for (int n = 0; n < HEAVY_ERRORS; n++) begin
      weight = 3 + n % 4;
      positions.delete();
      while (positions.size() < weight) begin
        first = $urandom_range(LENGTH - 1);
        if (!(first inside {positions})) positions.push_back(first);
      end
      code = cbr_ref_bch_pkg::ref_bch_encode(random_data());
      poly = cbr_ref_bch_pkg::ref_bch_to_poly(code);
      foreach (positions[p]) poly[positions[p]] ^= 1'b1;
      read = cbr_ref_bch_pkg::ref_bch_to_pair(poly);
      if (n % 2 == 0) send_pair(read);
      else send_pair_loose(read, 1'b0);
    end

    // Reset between the lines of a pair, and with the second line
    send_pair(cbr_ref_bch_pkg::ref_bch_encode(random_data()));
    step(1'b0, 1'b1, 1'b0, random_line(), TAG_W'($urandom));
    reset_cycle();
    step(1'b0, 1'b1, 1'b1, random_line(), TAG_W'($urandom));
    step(1'b0, 1'b1, 1'b0, random_line(), TAG_W'($urandom));
    reset_cycle();
    reset_cycle();
    idle_cycle();
    step(1'b0, 1'b1, 1'b1, random_line(), TAG_W'($urandom));
    step(1'b0, 1'b1, 1'b0, random_line(), TAG_W'($urandom));
    step(1'b1, 1'b1, 1'b1, random_line(), TAG_W'($urandom));
    step(1'b0, 1'b1, 1'b1, random_line(), TAG_W'($urandom));
    send_pair(flip_positions(cbr_ref_bch_pkg::ref_bch_encode(random_data()), 3, 200));
    send_pair(cbr_ref_bch_pkg::ref_bch_encode(random_data()));
    reset_cycle();
    repeat (BCH_DEC_LATENCY + 2) idle_cycle();

    if (expected_q.size() != 0) fail($sformatf("%0d pairs never came out", expected_q.size()));
    if (errors == 0)
      $display("PASS tb_bch: %0d checks, %0d pairs, %0d cycles", checks, pairs_out, cycle);
    else $fatal(1, "FAIL tb_bch: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
