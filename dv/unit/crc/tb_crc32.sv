// =============================================================================
// tb_crc32.sv : record CRC-32 unit testbench
// =============================================================================

module tb_crc32;
  import cbr_ecc_pkg::*;

  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned MIN_VECTORS = 200;

  typedef logic [BODY_W-1:0] body_t;
  typedef logic [CRC_W-1:0] crc_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic  in_valid;
  body_t in_body;
  logic  out_valid;
  crc_t  out_crc;

  cbr_crc32 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_body  (in_body),
      .out_valid(out_valid),
      .out_crc  (out_crc)
  );

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  body_t bodies[$];
  crc_t  crcs[$];
  int    errors = 0;
  int    checks = 0;
  logic  pending_valid = 1'b0;
  body_t pending_body;
  crc_t  pending_crc;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t: %s", $time, what);
  endtask

  // One cycle: check the result of the previous cycle, then apply the next body
  task automatic step(input logic valid, input body_t body, input crc_t crc);
    @(negedge clk);
    checks++;
    if (out_valid !== pending_valid)
      fail($sformatf("out_valid %b, expected %b", out_valid, pending_valid));
    else if (pending_valid && out_crc !== pending_crc)
      fail($sformatf("body %h: crc %h, expected %h", pending_body, out_crc, pending_crc));
    in_valid = valid;
    in_body = body;
    pending_valid = valid;
    pending_body = body;
    pending_crc = crc;
  endtask

  task automatic idle_cycle();
    step(1'b0, {$urandom, $urandom, $urandom}, '0);
  endtask

  task automatic read_vectors(input string path);
    int fd;
    string text;
    body_t body;
    crc_t crc;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open vector file ", path});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h", body, crc) != 2) begin
        fail({"unparsed line: ", text});
      end else begin
        bodies.push_back(body);
        crcs.push_back(crc);
      end
    end
    $fclose(fd);
    if (bodies.size() < MIN_VECTORS)
      fail($sformatf("%0d vectors in %s, expected at least %0d", bodies.size(), path, MIN_VECTORS));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int seed;
    int index;

    if (!$value$plusargs("CRC_VECTORS=%s", path)) path = "dv/cases/crc32_vectors.txt";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors(path);

    rst_n = 1'b0;
    in_valid = 1'b1;
    in_body = '0;
    repeat (3) @(negedge clk);

    // Body in the first cycle after reset
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    if (bodies.size() > 0) step(1'b1, bodies[0], crcs[0]);

    // Every vector, back to back
    foreach (bodies[i]) step(1'b1, bodies[i], crcs[i]);
    idle_cycle();

    // Every vector again, in random order with idle gaps
    for (int n = 0; n < bodies.size(); n++) begin
      index = $urandom_range(bodies.size() - 1);
      step(1'b1, bodies[index], crcs[index]);
      if ($urandom_range(2) == 0) idle_cycle();
    end

    // Reset with a body in flight
    if (bodies.size() > 1) begin
      step(1'b1, bodies[1], crcs[1]);
      @(negedge clk);
      checks++;
      if (out_valid !== 1'b1 || out_crc !== pending_crc) fail("result before reset");
      rst_n = 1'b0;
      in_valid = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      in_valid = 1'b0;
      checks++;
      if (out_valid !== 1'b0 || out_crc !== '0) fail("reset did not clear the output");
      pending_valid = 1'b0;
      step(1'b1, bodies[2], crcs[2]);
      idle_cycle();
      idle_cycle();
    end

    if (errors == 0) $display("PASS tb_crc32: %0d vectors, %0d checks", bodies.size(), checks);
    else $fatal(1, "FAIL tb_crc32: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
