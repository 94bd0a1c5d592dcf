// =============================================================================
// cbr_scan_tb.sv : one-bank margin scan bench under read noise
// =============================================================================

module cbr_scan_tb;
  import cbr_pkg::*;
  import cbr_ref_scan_pkg::*;

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  localparam realtime CLK_HIGH = 1.176ns;
  localparam realtime CLK_LOW = 1.177ns;
  localparam realtime ACCESS_TIME = 2.0ns;
  localparam int RD_WAIT = 1;
  localparam real NOISE_SIGMA = 0.5;
  localparam int EXACT_SECTORS = 2;
  localparam int NOISY_SECTORS = 200;
  localparam int PAIR_SECTORS = 50;
  localparam int TOLERANCE = 16;
  localparam real TARGET_FRACTION = 0.98;
  localparam int SCAN_TIMEOUT = 600_000;
  localparam int LIMIT = 128;

  // logical sectors at and above this one sit in spares
  localparam int REMAP_FIRST = 250;

  // first logical sector of the BCH part
  localparam int PAIR_FIRST = 200;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  cfg_t            cfg;
  longint unsigned cycle = 0;
  int              errors = 0;
  int unsigned     seed;

  initial begin
    forever begin
      #(CLK_LOW);
      clk = 1'b1;
      #(CLK_HIGH);
      clk = 1'b0;
    end
  end

  always @(posedge clk) cycle++;

  always_comb begin
    cfg         = CFG_RESET;
    cfg.rd_wait = RD_WAIT_W'(RD_WAIT);
  end

  // ---------------------------------------------------------------------------
  // Bank, engine and stubs
  // ---------------------------------------------------------------------------
  cbr_macro_if macro_0 ();
  cbr_macro_if macro_1 ();
  cbr_host_if host ();
  cbr_bank_if rec_rd ();
  cbr_bank_if repair_rd ();
  cbr_bank_if bist_pair_0 ();
  cbr_bank_if bist_rd_0 ();
  cbr_bank_if bist_rd_1 ();
  cbr_bank_if test_rd ();
  cbr_pe_if rec_pe ();
  cbr_pe_if repair_pe ();
  cbr_pe_if user_pe ();
  cbr_bist_if bist ();
  cbr_cam_if lookup ();

  ecc_mode_e bank_mode = MODE_SECDED;

  // The bank reads single lines only, so pairs are split and decoded in
  // front of its scan port.
  cbr_pair_read_stub u_pair (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (bank_mode),
      .client(bist_pair_0),
      .bank  (bist_rd_0)
  );

  cbr_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .ready          (1'b1),
      .code_pending   (1'b0),
      .swap_invalidate(1'b0),
      .rec_hold       (1'b0),
      .repair_hold    (1'b0),
      .mode           (MODE_SECDED),
      .macro          (macro_0),
      .host           (host),
      .rec_rd         (rec_rd),
      .repair_rd      (repair_rd),
      .bist_rd        (bist_rd_0),
      .test_rd        (test_rd),
      .rec_pe         (rec_pe),
      .repair_pe      (repair_pe),
      .user_pe        (user_pe),
      .erase_ok       (),
      .erase_psect    ()
  );

  cbr_margin_bist u_bist (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bank_nominal({cfg.nominal_ref, cfg.nominal_ref}),
      .bank_mode   ({MODE_SECDED, bank_mode}),
      .cmd         (bist),
      .lk          (lookup),
      .rd_0        (bist_pair_0),
      .rd_1        (bist_rd_1),
      .macro_0     (macro_0),
      .macro_1     (macro_1),
      .bank_ready  (2'b01),
      .cam_swapped (2'b00)
  );

  // CAM stub
  always_comb begin
    lookup.hit = lookup.bank == 1'b0 && int'(lookup.lsect) >= REMAP_FIRST;
    lookup.psect = lookup.hit ? PSECT_W'(PSECT_SPARE_BASE + int'(lookup.lsect) - REMAP_FIRST)
                              : PSECT_W'(lookup.lsect);
  end

  // idle clients of the bank
  always_comb begin
    host.fast_strobe          = 1'b0;
    host.fast_addr            = '0;
    host.req_valid            = 1'b0;
    host.req_addr             = '0;
    rec_rd.req_valid          = 1'b0;
    rec_rd.req_op             = OP_READ;
    rec_rd.req_addr           = '0;
    rec_rd.req_ref            = NOMINAL_REF_RESET;
    rec_rd.req_votes          = VOTE_1;
    rec_rd.req_mask           = '0;
    repair_rd.req_valid       = 1'b0;
    repair_rd.req_op          = OP_READ;
    repair_rd.req_addr        = '0;
    repair_rd.req_ref         = NOMINAL_REF_RESET;
    repair_rd.req_votes       = VOTE_1;
    repair_rd.req_mask        = '0;
    test_rd.req_valid         = 1'b0;
    test_rd.req_op            = OP_READ;
    test_rd.req_addr          = '0;
    test_rd.req_ref           = NOMINAL_REF_RESET;
    test_rd.req_votes         = VOTE_1;
    test_rd.req_mask          = '0;
    rec_pe.cmd_valid          = 1'b0;
    rec_pe.cmd_op             = PE_PROG;
    rec_pe.cmd_addr           = '0;
    rec_pe.cmd_data           = '0;
    rec_pe.cmd_lsect_valid    = 1'b0;
    rec_pe.cmd_lsect          = '0;
    repair_pe.cmd_valid       = 1'b0;
    repair_pe.cmd_op          = PE_PROG;
    repair_pe.cmd_addr        = '0;
    repair_pe.cmd_data        = '0;
    repair_pe.cmd_lsect_valid = 1'b0;
    repair_pe.cmd_lsect       = '0;
    user_pe.cmd_valid         = 1'b0;
    user_pe.cmd_op            = PE_PROG;
    user_pe.cmd_addr          = '0;
    user_pe.cmd_data          = '0;
    user_pe.cmd_lsect_valid   = 1'b0;
    user_pe.cmd_lsect         = '0;
  end

  // bank 1 absent, its client port never takes a request
  always_comb begin
    bist_rd_1.req_ready    = 1'b0;
    bist_rd_1.rsp_valid    = 1'b0;
    bist_rd_1.rsp_status   = RSP_OK;
    bist_rd_1.rsp_raw      = '0;
    bist_rd_1.rsp_voted    = '0;
    bist_rd_1.rsp_data     = '0;
    bist_rd_1.rsp_single   = 1'b0;
    bist_rd_1.rsp_double   = 1'b0;
    bist_rd_1.rsp_syndrome = '0;
    bist_rd_1.rsp_code     = '0;
    bist_rd_1.rsp_voted_hi = '0;
    bist_rd_1.rsp_data_hi  = '0;
    bist_rd_1.rsp_code_hi  = '0;
    bist_rd_1.rsp_bits     = '0;
    bist_rd_1.rsp_s3       = '0;
    macro_1.rd_strobe      = 1'b0;
    macro_1.addr           = '0;
    macro_1.rdata          = '0;
    macro_1.ref_code       = NOMINAL_REF_RESET;
    macro_1.settle_done    = 1'b1;
    macro_1.hv_req         = 1'b0;
    macro_1.hv_mode        = 1'b0;
    macro_1.hv_ready       = 1'b0;
    macro_1.prog_en        = 1'b0;
    macro_1.prog_mask      = '0;
    macro_1.erase_en       = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Macro model on the bank's pins
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0]              fm_rd_strobe;
  logic [NUM_BANKS-1:0][MADDR_W-1:0] fm_addr;
  logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_rdata;
  logic [NUM_BANKS-1:0][  REF_W-1:0] fm_ref_code;
  logic [NUM_BANKS-1:0]              fm_settle_done;
  logic [NUM_BANKS-1:0]              fm_hv_req;
  logic [NUM_BANKS-1:0]              fm_hv_mode;
  logic [NUM_BANKS-1:0]              fm_hv_ready;
  logic [NUM_BANKS-1:0]              fm_prog_en;
  logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_prog_mask;
  logic [NUM_BANKS-1:0]              fm_erase_en;

  assign fm_rd_strobe        = {1'b0, macro_0.rd_strobe};
  assign fm_addr             = {MADDR_W'(0), macro_0.addr};
  assign fm_ref_code         = {NOMINAL_REF_RESET, macro_0.ref_code};
  assign fm_hv_req           = {1'b0, macro_0.hv_req};
  assign fm_hv_mode          = {1'b0, macro_0.hv_mode};
  assign fm_prog_en          = {1'b0, macro_0.prog_en};
  assign fm_prog_mask        = {CODE_W'(0), macro_0.prog_mask};
  assign fm_erase_en         = {1'b0, macro_0.erase_en};
  assign macro_0.rdata       = fm_rdata[0];
  assign macro_0.settle_done = fm_settle_done[0];
  assign macro_0.hv_ready    = fm_hv_ready[0];

  cbr_flash_model u_flash (
      .clk           (clk),
      .rst_n         (rst_n),
      .fm_rd_strobe  (fm_rd_strobe),
      .fm_addr       (fm_addr),
      .fm_rdata      (fm_rdata),
      .fm_ref_code   (fm_ref_code),
      .fm_settle_done(fm_settle_done),
      .fm_hv_req     (fm_hv_req),
      .fm_hv_mode    (fm_hv_mode),
      .fm_hv_ready   (fm_hv_ready),
      .fm_prog_en    (fm_prog_en),
      .fm_prog_mask  (fm_prog_mask),
      .fm_erase_en   (fm_erase_en)
  );

  // ---------------------------------------------------------------------------
  // Scan issuer
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           done;
    scan_status_e status;
    bit           weak_sector;
    int           psect;
    bit           found[SCAN_EDGES];
    bit           at_nominal[SCAN_EDGES];
    int           position[SCAN_EDGES];
    int           margin[SCAN_EDGES];
    int           nominal_fp;
    int           nominal_fe;
    int           log_count;
    int           log_code[$];
    int           log_fp[$];
    int           log_fe[$];
    int           cycles;
  } scan_seen_t;

  initial begin
    bist.cmd_valid     = 1'b0;
    bist.cmd_bank      = '0;
    bist.cmd_sect      = '0;
    bist.cmd_phys      = 1'b0;
    bist.cmd_votes     = VOTE_1;
    bist.abort         = 1'b0;
    bist.log_index     = '0;
    bist.limit_program = margin_t'(LIMIT);
    bist.limit_erase   = margin_t'(LIMIT);
  end

  task automatic run_scan(input int sector, input vote_e votes, output scan_seen_t seen);
    longint unsigned start;
    int              waited;
    @(negedge clk);
    bist.cmd_bank  = '0;
    bist.cmd_sect  = PSECT_W'(sector);
    bist.cmd_phys  = 1'b0;
    bist.cmd_votes = votes;
    bist.cmd_valid = 1'b1;
    start          = cycle;
    waited         = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (bist.cmd_ready !== 1'b1 && waited < 1000);
    @(negedge clk);
    bist.cmd_valid = 1'b0;
    seen.done      = 1'b0;
    if (waited >= 1000) begin
      $display("ERROR sector %0d: command not taken", sector);
      errors++;
      return;
    end
    waited = 0;
    while (bist.done !== 1'b1 && waited < SCAN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    seen.cycles = int'(cycle - start);
    if (bist.done !== 1'b1) begin
      $display("ERROR sector %0d: scan did not end within %0d cycles", sector, SCAN_TIMEOUT);
      errors++;
      return;
    end
    @(negedge clk);
    seen.done        = 1'b1;
    seen.status      = bist.status;
    seen.weak_sector = bist.weak_sector;
    seen.psect       = int'(bist.psect);
    seen.nominal_fp  = int'(bist.nominal_fp);
    seen.nominal_fe  = int'(bist.nominal_fe);
    seen.log_count   = int'(bist.log_count);
    for (int index = 0; index < SCAN_EDGES; index++) begin
      seen.found[index]      = bist.edge_found[index];
      seen.at_nominal[index] = bist.edge_at_nominal[index];
      seen.position[index]   = int'(bist.edge_position[index]);
      seen.margin[index]     = int'(bist.edge_margin[index]);
    end
    seen.log_code.delete();
    seen.log_fp.delete();
    seen.log_fe.delete();
    for (int index = 0; index < seen.log_count && index < SCAN_LOG; index++) begin
      bist.log_index = SCAN_LOG_W'(index);
      @(posedge clk);
      @(negedge clk);
      seen.log_code.push_back(int'(bist.log_entry.code));
      seen.log_fp.push_back(int'(bist.log_entry.fail_program));
      seen.log_fe.push_back(int'(bist.log_entry.fail_erase));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR %s", message);
    end
  endfunction

  // Without noise every logged count and every result equals the model.
  function automatic void check_exact(input string tag, input scan_seen_t seen,
                                      input cbr_scan_ref expected);
    scan_log_entry_t entry;
    check(seen.status == SCAN_OK, $sformatf("%s status %0d", tag, seen.status));
    check(seen.log_count == expected.log_count(), $sformatf(
          "%s log count %0d, expected %0d", tag, seen.log_count, expected.log_count()));
    for (int index = 0; index < seen.log_code.size() && index < expected.log_count(); index++) begin
      entry = expected.log_entry(index);
      check(
          seen.log_code[index] == int'(entry.code) && seen.log_fp[index] == int'(entry.fail_program)
            && seen.log_fe[index] == int'(entry.fail_erase),
          $sformatf(
          "%s log %0d: {%0d %0d %0d}, expected {%0d %0d %0d}",
          tag,
          index,
          seen.log_code[index],
          seen.log_fp[index],
          seen.log_fe[index],
          entry.code,
          entry.fail_program,
          entry.fail_erase
          ));
    end
    check(
        seen.nominal_fp == expected.fail_program[expected.nominal] &&
          seen.nominal_fe == expected.fail_erase[expected.nominal],
        $sformatf("%s nominal counts %0d %0d", tag, seen.nominal_fp, seen.nominal_fe));
    for (int index = 0; index < SCAN_EDGES; index++) begin
      scan_edge_t edge_ref;
      edge_ref = expected.edges[index];
      check(seen.found[index] == edge_ref.found && seen.at_nominal[index] == edge_ref.at_nominal,
            $sformatf(
            "%s %s found %0d at nominal %0d",
            tag,
            edge_name(
                index
            ),
            seen.found[index],
            seen.at_nominal[index]
            ));
      if (edge_ref.found) begin
        check(seen.position[index] == edge_ref.position && seen.margin[index] == edge_ref.margin,
              $sformatf(
              "%s %s position %0d margin %0d, expected %0d %0d",
              tag,
              edge_name(
                  index
              ),
              seen.position[index],
              seen.margin[index],
              edge_ref.position,
              edge_ref.margin
              ));
      end
    end
    check(seen.weak_sector == expected.weak_sector, $sformatf("%s weak %0d", tag, seen.weak_sector
          ));
  endfunction

  // ---------------------------------------------------------------------------
  // Sector contents
  // ---------------------------------------------------------------------------
  function automatic int psect_of(input int sector);
    return sector >= REMAP_FIRST ? int'(PSECT_SPARE_BASE) + sector - REMAP_FIRST : sector;
  endfunction

  function automatic void fill_sector(input cbr_ref_pkg::cbr_ref_model model, input int psect);
    logic [DATA_W-1:0] data;
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom();
      u_flash.preload_line(0, psect, line, model.encode(data));
    end
  endfunction

  function automatic void fill_sector_pairs(input int psect);
    logic                       [2*DATA_W-1:0] data;
    cbr_ref_bch_pkg::ref_pair_t                pair;
    for (int line = 0; line < LINES; line += 2) begin
      for (int word = 0; word < 2 * DATA_W / 32; word++) data[32*word+:32] = $urandom();
      pair = cbr_ref_bch_pkg::ref_bch_encode(data);
      u_flash.preload_line(0, psect, line, pair[0]);
      u_flash.preload_line(0, psect, line + 1, pair[1]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scan sets
  // ---------------------------------------------------------------------------
  // noise off, single reads, every result exact
  task automatic scan_exact(input string mode_name, input int sectors[$], input int count,
                            input cbr_scan_ref expected);
    scan_seen_t seen;
    for (int index = 0; index < count; index++) begin
      expected.predict(0, psect_of(sectors[index]), int'(NOMINAL_REF_RESET), LIMIT, LIMIT);
      run_scan(sectors[index], VOTE_1, seen);
      if (!seen.done) continue;
      check(seen.psect == psect_of(sectors[index]), $sformatf(
            "sector %0d psect %0d", sectors[index], seen.psect));
      check_exact($sformatf("%s exact sector %0d", mode_name, sectors[index]), seen, expected);
      $display("%s exact sector %0d: %0d cycles, %s", mode_name, sectors[index], seen.cycles,
               expected.summary());
    end
  endtask

  // Noise on, majority of five. Each found edge must lie within one step of
  // the noise-free edge.
  task automatic scan_noisy(input int sectors[$], input cbr_scan_ref expected, output int scanned,
                            output int close_sectors, output int worst);
    scan_seen_t seen;
    int         distance;
    bit         sector_ok;
    close_sectors = 0;
    scanned = 0;
    worst = 0;
    foreach (sectors[index]) begin
      expected.predict(0, psect_of(sectors[index]), int'(NOMINAL_REF_RESET), LIMIT, LIMIT);
      run_scan(sectors[index], VOTE_5, seen);
      if (!seen.done) continue;
      check(seen.status == SCAN_OK, $sformatf(
            "noisy sector %0d status %0d", sectors[index], seen.status));
      scanned++;
      sector_ok = seen.status == SCAN_OK;
      for (int edge_index = 0; edge_index < SCAN_EDGES; edge_index++) begin
        if (!edge_within(
                seen.found[edge_index],
                seen.position[edge_index],
                expected.edges[edge_index],
                TOLERANCE
            )) begin
          sector_ok = 1'b0;
          $display("sector %0d %s off: found %0d position %0d, noise-free found %0d position %0d",
                   sectors[index], edge_name(edge_index), seen.found[edge_index],
                   seen.position[edge_index], expected.edges[edge_index].found,
                   expected.edges[edge_index].position);
        end else if (seen.found[edge_index]) begin
          distance = seen.position[edge_index] - expected.edges[edge_index].position;
          if (distance < 0) distance = -distance;
          if (distance > worst) worst = distance;
        end
      end
      if (sector_ok) close_sectors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_ref_pkg::cbr_ref_model model;
    cbr_scan_ref               expected;
    int                        sectors       [$];
    int                        pair_sectors  [$];
    int                        close_sectors;
    int                        scanned;
    int                        worst;
    real                       fraction;
    int                        pairs_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_flash.init(seed);
    u_flash.set_access_time(ACCESS_TIME);
    model    = new(seed);
    expected = new(model);

    for (int sector = 0; sector < NOISY_SECTORS - 2; sector++) sectors.push_back(sector);
    sectors.push_back(REMAP_FIRST);
    sectors.push_back(REMAP_FIRST + 1);
    foreach (sectors[index]) fill_sector(model, psect_of(sectors[index]));

    for (int sector = PAIR_FIRST; sector < PAIR_FIRST + PAIR_SECTORS - 2; sector++) begin
      pair_sectors.push_back(sector);
    end
    pair_sectors.push_back(REMAP_FIRST + 2);
    pair_sectors.push_back(REMAP_FIRST + 3);
    foreach (pair_sectors[index]) fill_sector_pairs(psect_of(pair_sectors[index]));

    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    // SECDED mode
    scan_exact("SECDED", sectors, EXACT_SECTORS, expected);
    u_flash.set_noise(NOISE_SIGMA);
    scan_noisy(sectors, expected, scanned, close_sectors, worst);
    fraction = scanned == 0 ? 0.0 : real'(close_sectors) / real'(NOISY_SECTORS);
    $display("MEASURE target2_sectors %0d", scanned);
    $display("MEASURE target2_fraction %0.4f", fraction);
    $display("MEASURE target2_worst_within_sixteenths %0d", worst);
    check(scanned == NOISY_SECTORS, $sformatf("%0d of %0d sectors scanned", scanned, NOISY_SECTORS
          ));
    check(fraction >= TARGET_FRACTION, $sformatf(
          "fraction within one step %0.4f below %0.2f", fraction, TARGET_FRACTION));

    // BCH mode, the golden pass by pairs, one exact sector in a spare
    u_flash.set_noise(0.0);
    bank_mode     = MODE_BCH;
    expected.mode = MODE_BCH;
    pairs_before  = u_pair.pairs_issued;
    scan_exact("BCH", {pair_sectors[0], pair_sectors[PAIR_SECTORS-1]}, 2, expected);
    check(u_pair.pairs_issued - pairs_before == 2 * LINES / 2, $sformatf(
          "BCH exact: %0d pair reads, expected %0d", u_pair.pairs_issued - pairs_before, LINES));
    u_flash.set_noise(NOISE_SIGMA);
    scan_noisy(pair_sectors, expected, scanned, close_sectors, worst);
    fraction = scanned == 0 ? 0.0 : real'(close_sectors) / real'(PAIR_SECTORS);
    $display("MEASURE target2_bch_sectors %0d", scanned);
    $display("MEASURE target2_bch_fraction %0.4f", fraction);
    $display("MEASURE target2_bch_worst_within_sixteenths %0d", worst);
    check(scanned == PAIR_SECTORS, $sformatf("%0d of %0d BCH sectors scanned", scanned, PAIR_SECTORS
          ));
    check(fraction >= TARGET_FRACTION, $sformatf(
          "BCH fraction within one step %0.4f below %0.2f", fraction, TARGET_FRACTION));

    check(u_flash.protocol_errors == 0, $sformatf(
          "%0d macro protocol errors", u_flash.protocol_errors));
    $display("cycles=%0d macro reads=%0d", cycle, u_flash.reads[0]);
    if (errors == 0) $display("PASS cbr_scan_tb");
    else $display("FAIL cbr_scan_tb errors=%0d", errors);
    $finish;
  end

endmodule
