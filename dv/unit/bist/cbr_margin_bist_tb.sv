// =============================================================================
// cbr_margin_bist_tb.sv : margin scan engine unit testbench
// =============================================================================

module cbr_margin_bist_tb;
  import cbr_pkg::*;
  import cbr_flash_dpi_pkg::*;
  import cbr_ref_pkg::*;
  import cbr_ref_bch_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench settings
  // ---------------------------------------------------------------------------
  localparam realtime CLK_HALF = 1.1765ns;
  localparam int SCAN_CYCLE_LIMIT = 230000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int FRAC = 16;
  localparam int CODE_ABOVE = 256;
  localparam int CODE_BELOW = -1;
  localparam int SECTOR_MAIN = 5;
  localparam int SECTOR_SHIFTED = 6;
  localparam int SECTOR_OTHER = 9;
  localparam int SECTOR_SPARE = 258;
  localparam int SECTOR_DOUBLE = 11;
  localparam int SECTOR_PAIRS = 20;
  localparam int SECTOR_PAIRS_SPARE = 260;
  localparam int SECTOR_PAIRS_ERRORS = 21;
  localparam int SECTOR_PAIRS_WRONG = 22;
  localparam int SECTOR_INFO = 264;
  localparam int ERASED_LINE = 511;
  localparam int FAST_RD_WAIT = 3;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle++;

  int errors = 0;
  int checks = 0;

  initial begin
    #(2.353ns * WATCHDOG_CYCLES * 4);
    $display("FAIL cbr_margin_bist_tb watchdog");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Design, bank and flash model
  // ---------------------------------------------------------------------------
  cbr_bist_if scan ();
  cbr_cam_if lk ();
  cbr_bank_if bist_pair_0 ();
  cbr_bank_if bist_pair_1 ();
  cbr_bank_if bist_rd_0 ();
  cbr_bank_if bist_rd_1 ();
  cbr_macro_if macro_0 ();
  cbr_macro_if macro_1 ();
  cbr_host_if host ();
  cbr_bank_if rec_rd ();
  cbr_bank_if repair_rd ();
  cbr_bank_if test_rd ();
  cbr_pe_if rec_pe ();
  cbr_pe_if repair_pe ();
  cbr_pe_if user_pe ();
  cbr_host_if host_1 ();
  cbr_bank_if rec_rd_1 ();
  cbr_bank_if repair_rd_1 ();
  cbr_bank_if test_rd_1 ();
  cbr_pe_if rec_pe_1 ();
  cbr_pe_if repair_pe_1 ();
  cbr_pe_if user_pe_1 ();

  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0] cam_swapped;

  // nominal codes of the banks as the trim unit gives them, forced in one case
  bit                   nominal_override = 1'b0;
  ref_t [NUM_BANKS-1:0] nominal_forced;
  ref_t [NUM_BANKS-1:0] bist_nominal;

  assign bist_nominal = nominal_override ? nominal_forced : {cfg.nominal_ref, cfg.nominal_ref};

  // mode of each bank, changed only between scans
  ecc_mode_e [NUM_BANKS-1:0] bank_mode;

  cbr_margin_bist u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bank_nominal(bist_nominal),
      .bank_mode   (bank_mode),
      .cmd         (scan),
      .lk          (lk),
      .rd_0        (bist_pair_0),
      .rd_1        (bist_pair_1),
      .macro_0     (macro_0),
      .macro_1     (macro_1),
      .bank_ready  (bank_ready),
      .cam_swapped (cam_swapped)
  );

  // The banks read single lines only, so pairs are split and decoded in
  // front of their scan ports.
  cbr_pair_read_stub u_pair_0 (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (bank_mode[0]),
      .client(bist_pair_0),
      .bank  (bist_rd_0)
  );

  cbr_pair_read_stub u_pair_1 (
      .clk   (clk),
      .rst_n (rst_n),
      .mode  (bank_mode[1]),
      .client(bist_pair_1),
      .bank  (bist_rd_1)
  );

  cbr_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .ready          (bank_ready[0]),
      .code_pending   (1'b0),
      .swap_invalidate(cam_swapped[0]),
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

  cbr_bank #(
      .BANK_ID(1)
  ) u_bank_1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .ready          (bank_ready[1]),
      .code_pending   (1'b0),
      .swap_invalidate(cam_swapped[1]),
      .rec_hold       (1'b0),
      .repair_hold    (1'b0),
      .mode           (MODE_SECDED),
      .macro          (macro_1),
      .host           (host_1),
      .rec_rd         (rec_rd_1),
      .repair_rd      (repair_rd_1),
      .bist_rd        (bist_rd_1),
      .test_rd        (test_rd_1),
      .rec_pe         (rec_pe_1),
      .repair_pe      (repair_pe_1),
      .user_pe        (user_pe_1),
      .erase_ok       (),
      .erase_psect    ()
  );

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

  // both banks on the model
  assign fm_rd_strobe[0]     = macro_0.rd_strobe;
  assign fm_addr[0]          = macro_0.addr;
  assign macro_0.rdata       = fm_rdata[0];
  assign fm_ref_code[0]      = macro_0.ref_code;
  assign macro_0.settle_done = fm_settle_done[0];
  assign fm_hv_req[0]        = macro_0.hv_req;
  assign fm_hv_mode[0]       = macro_0.hv_mode;
  assign macro_0.hv_ready    = fm_hv_ready[0];
  assign fm_prog_en[0]       = macro_0.prog_en;
  assign fm_prog_mask[0]     = macro_0.prog_mask;
  assign fm_erase_en[0]      = macro_0.erase_en;

  assign fm_rd_strobe[1]     = macro_1.rd_strobe;
  assign fm_addr[1]          = macro_1.addr;
  assign macro_1.rdata       = fm_rdata[1];
  assign fm_ref_code[1]      = macro_1.ref_code;
  assign macro_1.settle_done = fm_settle_done[1];
  assign fm_hv_req[1]        = macro_1.hv_req;
  assign fm_hv_mode[1]       = macro_1.hv_mode;
  assign macro_1.hv_ready    = fm_hv_ready[1];
  assign fm_prog_en[1]       = macro_1.prog_en;
  assign fm_prog_mask[1]     = macro_1.prog_mask;
  assign fm_erase_en[1]      = macro_1.erase_en;

  // ---------------------------------------------------------------------------
  // Other clients of the bank
  // ---------------------------------------------------------------------------
  assign host.fast_strobe = 1'b0;
  assign host.fast_addr = '0;
  assign host_1.fast_strobe = 1'b0;
  assign host_1.fast_addr = '0;
  assign host_1.req_valid = 1'b0;
  assign host_1.req_addr = '0;

  assign rec_rd.req_valid = 1'b0;
  assign rec_rd.req_op = OP_READ;
  assign rec_rd.req_addr = '0;
  assign rec_rd.req_ref = '0;
  assign rec_rd.req_votes = VOTE_1;
  assign rec_rd.req_mask = '0;
  assign repair_rd.req_valid = 1'b0;
  assign repair_rd.req_op = OP_READ;
  assign repair_rd.req_addr = '0;
  assign repair_rd.req_ref = '0;
  assign repair_rd.req_votes = VOTE_1;
  assign repair_rd.req_mask = '0;
  assign test_rd.req_valid = 1'b0;
  assign test_rd.req_op = OP_READ;
  assign test_rd.req_addr = '0;
  assign test_rd.req_ref = '0;
  assign test_rd.req_votes = VOTE_1;
  assign test_rd.req_mask = '0;

  assign rec_pe.cmd_valid = 1'b0;
  assign rec_pe.cmd_op = PE_PROG;
  assign rec_pe.cmd_addr = '0;
  assign rec_pe.cmd_data = '0;
  assign rec_pe.cmd_lsect_valid = 1'b0;
  assign rec_pe.cmd_lsect = '0;
  assign repair_pe.cmd_valid = 1'b0;
  assign repair_pe.cmd_op = PE_PROG;
  assign repair_pe.cmd_addr = '0;
  assign repair_pe.cmd_data = '0;
  assign repair_pe.cmd_lsect_valid = 1'b0;
  assign repair_pe.cmd_lsect = '0;

  assign user_pe.cmd_op = PE_PROG;
  assign user_pe.cmd_lsect_valid = 1'b0;
  assign user_pe.cmd_lsect = '0;

  // bank 1 serves the scan alone
  assign rec_rd_1.req_valid = 1'b0;
  assign rec_rd_1.req_op = OP_READ;
  assign rec_rd_1.req_addr = '0;
  assign rec_rd_1.req_ref = '0;
  assign rec_rd_1.req_votes = VOTE_1;
  assign rec_rd_1.req_mask = '0;
  assign repair_rd_1.req_valid = 1'b0;
  assign repair_rd_1.req_op = OP_READ;
  assign repair_rd_1.req_addr = '0;
  assign repair_rd_1.req_ref = '0;
  assign repair_rd_1.req_votes = VOTE_1;
  assign repair_rd_1.req_mask = '0;
  assign test_rd_1.req_valid = 1'b0;
  assign test_rd_1.req_op = OP_READ;
  assign test_rd_1.req_addr = '0;
  assign test_rd_1.req_ref = '0;
  assign test_rd_1.req_votes = VOTE_1;
  assign test_rd_1.req_mask = '0;

  assign rec_pe_1.cmd_valid = 1'b0;
  assign rec_pe_1.cmd_op = PE_PROG;
  assign rec_pe_1.cmd_addr = '0;
  assign rec_pe_1.cmd_data = '0;
  assign rec_pe_1.cmd_lsect_valid = 1'b0;
  assign rec_pe_1.cmd_lsect = '0;
  assign repair_pe_1.cmd_valid = 1'b0;
  assign repair_pe_1.cmd_op = PE_PROG;
  assign repair_pe_1.cmd_addr = '0;
  assign repair_pe_1.cmd_data = '0;
  assign repair_pe_1.cmd_lsect_valid = 1'b0;
  assign repair_pe_1.cmd_lsect = '0;
  assign user_pe_1.cmd_valid = 1'b0;
  assign user_pe_1.cmd_op = PE_PROG;
  assign user_pe_1.cmd_addr = '0;
  assign user_pe_1.cmd_data = '0;
  assign user_pe_1.cmd_lsect_valid = 1'b0;
  assign user_pe_1.cmd_lsect = '0;

  // ---------------------------------------------------------------------------
  // Remap lookup stand-in
  // ---------------------------------------------------------------------------
  bit               remap_on = 1'b0;
  int               remap_lsect = 0;
  int               remap_psect = 0;

  assign lk.hit   = remap_on && (lk.bank == '0) && (int'(lk.lsect) == remap_lsect);
  assign lk.psect = lk.hit ? PSECT_W'(remap_psect) : {1'b0, lk.lsect};

  // ---------------------------------------------------------------------------
  // Reference model and cell thresholds of the scanned sector
  // ---------------------------------------------------------------------------
  cbr_ref_model ref_model;
  int           nominal;

  real              threshold       [LINES][CODE_W];
  logic [CODE_W-1:0] expected_line  [LINES];
  bit               golden_double;
  int               golden_double_line;

  typedef struct {
    int code;
    int fail_program;
    int fail_erase;
  } step_t;

  typedef struct {
    bit found;
    bit at_nominal;
    int position;
    int margin;
    real exact;
  } edge_result_t;

  step_t            model_steps     [$];
  edge_result_t     model_edges     [SCAN_EDGES];
  bit               model_weak;

  // bank and votes of the last scan started
  int               scan_bank = 0;
  vote_e            scan_votes = VOTE_1;

  // Golden data is the corrected nominal read, and the expected cells its
  // encode, exactly as the scan takes them.
  task automatic load_sector(input int bank, input int psect, input int nominal);
    logic [CODE_W-1:0] cells;
    decode_t           decoded;
    golden_double      = 1'b0;
    golden_double_line = -1;
    for (int line = 0; line < LINES; line++) begin
      for (int index = 0; index < CODE_W; index++) begin
        threshold[line][index] = fm_threshold(bank, psect, line, index);
        cells[index] = threshold[line][index] < real'(nominal);
      end
      decoded = ref_model.decode(cells);
      if (decoded.double_error && !golden_double) begin
        golden_double      = 1'b1;
        golden_double_line = line;
      end
      expected_line[line] = ref_model.encode(decoded.data);
    end
  endtask

  // In BCH mode the golden pair is the noise-free nominal read of both lines,
  // decoded by the reference BCH decoder, and each line expects its half of
  // the corrected pair.
  task automatic load_sector_pairs(input int bank, input int psect, input int nominal);
    ref_pair_t       cells;
    ref_bch_result_t decoded;
    golden_double      = 1'b0;
    golden_double_line = -1;
    for (int line = 0; line < LINES; line++) begin
      for (int index = 0; index < CODE_W; index++) begin
        threshold[line][index] = fm_threshold(bank, psect, line, index);
        cells[line%2][index]   = threshold[line][index] < real'(nominal);
      end
      if (line % 2 == 1) begin
        decoded = ref_bch_decode(cells);
        if (decoded.uncorrectable && !golden_double) begin
          golden_double      = 1'b1;
          golden_double_line = line - 1;
        end
        expected_line[line-1] = decoded.code[0];
        expected_line[line]   = decoded.code[1];
      end
    end
  endtask

  // noise-free cells of one pair at a code
  function automatic ref_pair_t read_pair(input int bank, input int psect, input int line,
                                          input int code);
    return {u_flash.read_ideal(bank, psect, line + 1, code),
            u_flash.read_ideal(bank, psect, line, code)};
  endfunction

  function automatic step_t count_at(input int code);
    step_t step;
    step.code         = code;
    step.fail_program = 0;
    step.fail_erase   = 0;
    for (int line = 0; line < LINES; line++) begin
      for (int index = 0; index < CODE_W; index++) begin
        if (threshold[line][index] < real'(code)) begin
          if (!expected_line[line][index]) step.fail_program++;
        end else begin
          if (expected_line[line][index]) step.fail_erase++;
        end
      end
    end
    return step;
  endfunction

  function automatic int criterion(input int k);
    return (k == 0) ? 1 : 16;
  endfunction

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // Search rule: midpoint of the widest open bracket of the side, K = 1 on a
  // tie, at most SIDE_PASSES_MAX passes a side.
  task automatic model_scan(input int nominal, input int limit_program, input int limit_erase);
    int    pass_code [SCAN_EDGES];
    int    fail_code [SCAN_EDGES];
    int    pass_count[SCAN_EDGES];
    int    fail_count[SCAN_EDGES];
    bit    at_nominal[SCAN_EDGES];
    step_t step;
    model_steps.delete();
    step = count_at(nominal);
    model_steps.push_back(step);
    for (int e = 0; e < SCAN_EDGES; e++) begin
      pass_code[e]  = nominal;
      pass_count[e] = (e < 2) ? step.fail_program : step.fail_erase;
      fail_code[e]  = (e < 2) ? CODE_ABOVE : CODE_BELOW;
      fail_count[e] = 0;
      at_nominal[e] = pass_count[e] >= criterion(e % 2);
    end
    for (int side = 0; side < 2; side++) begin
      for (int passes = 0; passes < int'(SIDE_PASSES_MAX); passes++) begin
        bit open[2];
        int width[2];
        int pick;
        int code;
        int count;
        for (int k = 0; k < 2; k++) begin
          width[k] = magnitude(fail_code[2*side+k] - pass_code[2*side+k]);
          open[k]  = !at_nominal[2*side+k] && width[k] > 1;
        end
        if (!open[0] && !open[1]) break;
        pick = (open[0] && (!open[1] || width[0] >= width[1])) ? 0 : 1;
        code = $floor(real'(pass_code[2*side+pick] + fail_code[2*side+pick]) / 2.0);
        step = count_at(code);
        model_steps.push_back(step);
        count = side ? step.fail_erase : step.fail_program;
        for (int k = 0; k < 2; k++) begin
          int e;
          e = 2 * side + k;
          if (at_nominal[e]) continue;
          if (count >= criterion(k)) begin
            if (side == 0 ? code < fail_code[e] : code > fail_code[e]) begin
              fail_code[e]  = code;
              fail_count[e] = count;
            end
          end else begin
            if (side == 0 ? code > pass_code[e] : code < pass_code[e]) begin
              pass_code[e]  = code;
              pass_count[e] = count;
            end
          end
        end
      end
    end

    model_weak = 1'b0;
    for (int e = 0; e < SCAN_EDGES; e++) begin
      int  side;
      real quotient;
      side                     = e / 2;
      model_edges[e].found      = 1'b0;
      model_edges[e].at_nominal = 1'b0;
      model_edges[e].position   = 0;
      model_edges[e].margin     = 0;
      model_edges[e].exact      = 0.0;
      if (at_nominal[e]) begin
        model_edges[e].found      = 1'b1;
        model_edges[e].at_nominal = 1'b1;
        model_edges[e].position   = FRAC * nominal;
        model_edges[e].exact      = real'(nominal);
      end else if (magnitude(fail_code[e] - pass_code[e]) <= 1 &&
                   fail_code[e] != (side ? CODE_BELOW : CODE_ABOVE)) begin
        quotient = real'(criterion(e % 2) - pass_count[e]) / real'(fail_count[e] - pass_count[e]);
        model_edges[e].found = 1'b1;
        model_edges[e].exact = real'(pass_code[e]) + (side ? -quotient : quotient);
        model_edges[e].position = FRAC * pass_code[e] +
            (side ? -1 : 1) * int'($floor(real'(FRAC) * quotient));
        if (model_edges[e].position < 0) model_edges[e].position = 0;
        if (model_edges[e].position > 4095) model_edges[e].position = 4095;
      end
      if (model_edges[e].found) begin
        model_edges[e].margin = side ? FRAC * nominal - model_edges[e].position :
            model_edges[e].position - FRAC * nominal;
        if (model_edges[e].margin < (side ? limit_erase : limit_program)) model_weak = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("[%0t] ERROR %s", $time, message);
    end
  endtask

  function automatic int vote_reads(input vote_e votes);
    return (votes == VOTE_5) ? 5 : (votes == VOTE_3) ? 3 : 1;
  endfunction

  task automatic read_log(input int index, output scan_log_entry_t entry);
    @(negedge clk);
    scan.log_index = SCAN_LOG_W'(index);
    @(negedge clk);
    entry = scan.log_entry;
  endtask

  // Every line of every pass takes exactly one strobe per vote on the scanned
  // sector, and the other bank sees none.
  task automatic check_reads(input string name);
    int expected[int];
    int seen    [int];
    int other_bank;
    int wrong;
    int key;
    for (int i = 0; i < model_steps.size(); i++) begin
      for (int line = 0; line < LINES; line++) begin
        key = model_steps[i].code * LINES + line;
        if (!expected.exists(key)) expected[key] = 0;
        expected[key] += vote_reads(scan_votes);
      end
    end

    other_bank = 0;
    for (int i = 0; i < u_flash.trace_bank.size(); i++) begin
      if (u_flash.trace_bank[i] != scan_bank) begin
        other_bank++;
      end else if (u_flash.trace_psect[i] == int'(scan.psect)) begin
        key = u_flash.trace_code[i] * LINES + u_flash.trace_line[i];
        if (!seen.exists(key)) seen[key] = 0;
        seen[key]++;
      end
    end
    check(other_bank == 0, $sformatf("%s: %0d strobes on the bank not scanned", name, other_bank));

    wrong = 0;
    foreach (expected[k]) begin
      if (!seen.exists(k) || seen[k] != expected[k]) begin
        if (wrong == 0) begin
          $display("%s: code %0d line %0d read %0d times, expected %0d", name, k / LINES,
                   k % LINES, seen.exists(k) ? seen[k] : 0, expected[k]);
        end
        wrong++;
      end
    end
    foreach (seen[k]) begin
      if (!expected.exists(k)) begin
        if (wrong == 0) begin
          $display("%s: code %0d line %0d read outside the passes", name, k / LINES, k % LINES);
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: %0d lines with a wrong number of strobes", name, wrong));
  endtask

  // Log, nominal counts, edges, margins and weak flag against the model
  task automatic check_scan(input string name, input int nominal);
    scan_log_entry_t entry;
    int              exact_edges;
    check(scan.status == SCAN_OK, $sformatf("%s: status %s", name, scan.status.name()));
    check(int'(scan.log_count) == model_steps.size(), $sformatf(
          "%s: %0d log entries, model %0d", name, scan.log_count, model_steps.size()));
    check(int'(scan.nominal_fp) == model_steps[0].fail_program &&
          int'(scan.nominal_fe) == model_steps[0].fail_erase, $sformatf(
          "%s: nominal counts %0d %0d, model %0d %0d", name, scan.nominal_fp, scan.nominal_fe,
          model_steps[0].fail_program, model_steps[0].fail_erase));
    for (int i = 0; i < model_steps.size() && i < int'(scan.log_count); i++) begin
      read_log(i, entry);
      check(int'(entry.code) == model_steps[i].code &&
            int'(entry.fail_program) == model_steps[i].fail_program &&
            int'(entry.fail_erase) == model_steps[i].fail_erase, $sformatf(
            "%s: step %0d {%0d %0d %0d}, model {%0d %0d %0d}", name, i, entry.code,
            entry.fail_program, entry.fail_erase, model_steps[i].code,
            model_steps[i].fail_program, model_steps[i].fail_erase));
    end
    for (int i = model_steps.size(); i < int'(SCAN_LOG); i++) begin
      read_log(i, entry);
      check(entry == '0, $sformatf("%s: entry %0d past the log end reads nonzero", name, i));
    end
    check_reads(name);
    exact_edges = 0;
    for (int e = 0; e < SCAN_EDGES; e++) begin
      check(scan.edge_found[e] == model_edges[e].found &&
            scan.edge_at_nominal[e] == model_edges[e].at_nominal &&
            int'(scan.edge_position[e]) == model_edges[e].position &&
            int'(scan.edge_margin[e]) == model_edges[e].margin, $sformatf(
            "%s: edge %0d found %0b nominal %0b position %0d margin %0d, model %0b %0b %0d %0d",
            name, e, scan.edge_found[e], scan.edge_at_nominal[e], scan.edge_position[e],
            scan.edge_margin[e], model_edges[e].found, model_edges[e].at_nominal,
            model_edges[e].position, model_edges[e].margin));
      if (model_edges[e].found) begin
        real error;
        error = real'(scan.edge_position[e]) / real'(FRAC) - model_edges[e].exact;
        check(error < 1.0 / real'(FRAC) && error > -1.0 / real'(FRAC), $sformatf(
              "%s: edge %0d at %f, exact %f", name, e, real'(scan.edge_position[e]) / real'(FRAC),
              model_edges[e].exact));
        exact_edges++;
      end
    end
    check(scan.weak_sector == model_weak, $sformatf("%s: weak %0b, model %0b", name,
                                                    scan.weak_sector, model_weak));
    $display("%s: %0d passes, edges P1 %0d P16 %0d E1 %0d E16 %0d (found %b nominal %b), weak %0b",
             name, model_steps.size(), scan.edge_position[0], scan.edge_position[1],
             scan.edge_position[2], scan.edge_position[3], scan.edge_found,
             scan.edge_at_nominal, scan.weak_sector);
  endtask

  // ---------------------------------------------------------------------------
  // Scan command
  // ---------------------------------------------------------------------------
  longint unsigned scan_cycles;

  task automatic clear_trace(input int bank, input vote_e votes);
    u_flash.trace_cycle.delete();
    u_flash.trace_bank.delete();
    u_flash.trace_psect.delete();
    u_flash.trace_line.delete();
    u_flash.trace_code.delete();
    scan_bank  = bank;
    scan_votes = votes;
  endtask

  task automatic run_scan(input int bank, input int sector, input bit phys, input vote_e votes);
    longint unsigned start_cycle;
    @(negedge clk);
    while (!scan.cmd_ready) @(negedge clk);
    clear_trace(bank, votes);
    scan.cmd_valid = 1'b1;
    scan.cmd_bank  = BANK_W'(bank);
    scan.cmd_sect  = PSECT_W'(sector);
    scan.cmd_phys  = phys;
    scan.cmd_votes = votes;
    start_cycle    = cycle;
    @(negedge clk);
    scan.cmd_valid = 1'b0;
    while (!scan.done) @(negedge clk);
    scan_cycles = cycle - start_cycle;
  endtask

  // A scan checked against the model, with the number of pair reads that the
  // stub of the scanned bank split
  task automatic run_pair_scan(input string name, input int bank, input int sector, input bit phys,
                               input vote_e votes, input int pairs);
    int pairs_before;
    int pairs_seen;
    pairs_before = (bank == 1) ? u_pair_1.pairs_issued : u_pair_0.pairs_issued;
    run_scan(bank, sector, phys, votes);
    check_scan(name, nominal);
    pairs_seen = ((bank == 1) ? u_pair_1.pairs_issued : u_pair_0.pairs_issued) - pairs_before;
    check(pairs_seen == pairs, $sformatf("%s: %0d pair reads, expected %0d", name, pairs_seen,
                                         pairs));
  endtask

  // Moves three cells of the pair at line so that the reference decoder finds
  // the pair uncorrectable, or miscorrects it to another codeword.
  function automatic bit flip_three(input int bank, input int psect, input int line,
                                    input bit uncorrectable);
    ref_pair_t       cells;
    ref_pair_t       flipped;
    ref_bch_result_t decoded;
    int              where[3];
    cells = read_pair(bank, psect, line, nominal);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      flipped = cells;
      for (int i = 0; i < 3; i++) begin
        do where[i] = $urandom_range(0, 2 * CODE_W - 1);
        while ((i > 0 && where[i] == where[0]) || (i > 1 && where[i] == where[1]));
        flipped[where[i]/CODE_W][where[i]%CODE_W] = !flipped[where[i]/CODE_W][where[i]%CODE_W];
      end
      decoded = ref_bch_decode(flipped);
      if (decoded.uncorrectable == uncorrectable) begin
        for (int i = 0; i < 3; i++) begin
          flip_cell(bank, psect, line + where[i] / CODE_W, where[i] % CODE_W, nominal);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic reset_bench(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_timing(input int rd_wait, input realtime access, input realtime settle);
    cfg.rd_wait = RD_WAIT_W'(rd_wait);
    u_flash.set_access_time(access);
    u_flash.set_settle_time(settle);
  endtask

  // one program command from the user port, not waited for
  task automatic program_line(input int psect, input int line, input line_t data);
    @(negedge clk);
    user_pe.cmd_valid = 1'b1;
    user_pe.cmd_addr  = '{psect: PSECT_W'(psect), line: LINE_W'(line)};
    user_pe.cmd_data  = data;
    while (!user_pe.cmd_ready) @(negedge clk);
    @(negedge clk);
    user_pe.cmd_valid = 1'b0;
  endtask

  function automatic line_t random_line();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic fill_sector(input int bank, input int psect);
    for (int line = 0; line < LINES; line++) begin
      if (line == ERASED_LINE) begin
        u_flash.preload_line(bank, psect, line, '1);
      end else begin
        u_flash.preload_line(bank, psect, line, ref_model.encode(random_line()));
      end
    end
  endtask

  function automatic cbr_bch_pkg::pair_data_t random_pair();
    return {random_line(), random_line()};
  endfunction

  task automatic fill_sector_pairs(input int bank, input int psect);
    ref_pair_t pair;
    for (int line = 0; line < LINES; line += 2) begin
      pair = (line == ERASED_LINE - 1) ? '1 : ref_bch_encode(random_pair());
      u_flash.preload_line(bank, psect, line, pair[0]);
      u_flash.preload_line(bank, psect, line + 1, pair[1]);
    end
  endtask

  // Moves a cell of a line across the nominal code, so that it reads the
  // other state there.
  function automatic void flip_cell(input int bank, input int psect, input int line,
                                    input int index, input int nominal);
    logic [CODE_W-1:0] cells;
    cells = u_flash.read_ideal(bank, psect, line, nominal);
    u_flash.force_threshold(bank, psect, line, index, cells[index] ? real'(nominal) + 6.5 :
                                                                     real'(nominal) - 7.5);
  endfunction

  // ---------------------------------------------------------------------------
  // Host reads during a scan
  // ---------------------------------------------------------------------------
  bit host_traffic = 1'b0;
  int host_reads = 0;

  initial begin
    host.req_valid = 1'b0;
    host.req_addr  = '0;
    forever begin
      bit taken;
      @(posedge clk);
      taken = host.req_valid && host.req_ready;
      @(negedge clk);
      if (taken) begin
        host.req_valid = 1'b0;
        host_reads++;
      end else if (host_traffic && !host.req_valid && ($urandom_range(0, 999) == 0)) begin
        host.req_valid = 1'b1;
        host.req_addr  = '{psect: PSECT_W'(SECTOR_OTHER), line: LINE_W'($urandom_range(0, 511))};
      end
    end
  end

  bit bist_read_seen = 1'b0;
  always @(posedge clk) if (bist_rd_0.req_valid && bist_rd_0.req_ready) bist_read_seen <= 1'b1;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_model = new(seed);
    u_flash.init(seed);
    u_flash.trace_reads = 1'b1;

    cfg                = CFG_RESET;
    nominal            = int'(cfg.nominal_ref);
    rst_n              = 1'b0;
    bank_ready         = '1;
    bank_mode          = {MODE_SECDED, MODE_SECDED};
    cam_swapped        = '0;
    scan.cmd_valid     = 1'b0;
    scan.cmd_bank      = '0;
    scan.cmd_sect      = '0;
    scan.cmd_phys      = 1'b0;
    scan.cmd_votes     = VOTE_1;
    scan.abort         = 1'b0;
    scan.log_index     = '0;
    scan.limit_program = margin_t'(128);
    scan.limit_erase   = margin_t'(128);
    user_pe.cmd_valid  = 1'b0;
    user_pe.cmd_addr   = '0;
    user_pe.cmd_data   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    fill_sector(0, SECTOR_MAIN);
    fill_sector(0, SECTOR_SPARE);

    // full scan at the reset timing, cycle budget
    set_timing(int'(RD_WAIT_RESET), 25ns, 200ns);
    load_sector(0, SECTOR_MAIN, nominal);
    model_scan(nominal, 128, 128);
    run_scan(0, SECTOR_MAIN, 1'b0, VOTE_1);
    check_scan("full scan", nominal);
    check(scan.psect == PSECT_W'(SECTOR_MAIN) && scan.lsect_valid && scan.lsect == LSECT_W'(SECTOR_MAIN),
          "full scan: sector fields");
    $display("full scan, single reads, RD_WAIT %0d: %0d cycles (limit %0d)", cfg.rd_wait,
             scan_cycles, SCAN_CYCLE_LIMIT);
    check(scan_cycles <= SCAN_CYCLE_LIMIT, "full scan over the cycle limit");

    set_timing(FAST_RD_WAIT, 5ns, 20ns);

    // tight program limit makes the same sector weak
    scan.limit_program = margin_t'(FRAC * 64);
    model_scan(nominal, FRAC * 64, 128);
    run_scan(0, SECTOR_MAIN, 1'b1, VOTE_1);
    check_scan("weak limit", nominal);
    check(!scan.lsect_valid, "physical scan reports a logical sector");
    scan.limit_program = margin_t'(128);

    // The registered nominal codes change on the start edge and again while
    // the scan runs, and bank 1 has another code. The scan keeps the code of
    // its bank after the start edge.
    nominal_override = 1'b1;
    nominal_forced   = {ref_t'(nominal + 20), ref_t'(nominal + 11)};
    model_scan(nominal, 128, 128);
    fork
      run_scan(0, SECTOR_MAIN, 1'b1, VOTE_1);
      begin
        wait (scan.busy);
        nominal_forced = {ref_t'(nominal + 20), ref_t'(nominal)};
        repeat (2) @(negedge clk);
        nominal_forced = {ref_t'(nominal - 5), ref_t'(nominal + 9)};
        repeat (3000) @(negedge clk);
        nominal_forced = {ref_t'(nominal + 3), ref_t'(nominal - 7)};
      end
    join
    check_scan("nominal moving during the scan", nominal);
    nominal_override = 1'b0;

    // remapped logical sector, three votes, host reads and a pulse elsewhere
    remap_on     = 1'b1;
    remap_lsect  = SECTOR_MAIN;
    remap_psect  = SECTOR_SPARE;
    host_traffic = 1'b1;
    load_sector(0, SECTOR_SPARE, nominal);
    model_scan(nominal, 128, 128);
    fork
      run_scan(0, SECTOR_MAIN, 1'b0, VOTE_3);
      begin
        repeat (20000) @(negedge clk);
        program_line(SECTOR_OTHER, 3, random_line());
        cam_swapped[1] = 1'b1;
        @(negedge clk);
        cam_swapped[1] = 1'b0;
      end
    join
    check_scan("votes 3 remapped", nominal);
    check(scan.psect == PSECT_W'(SECTOR_SPARE), "remapped scan on the wrong sector");
    check(host_reads > 0, "no host read served during the scan");
    host_traffic = 1'b0;
    remap_on     = 1'b0;
    while (host.req_valid) @(negedge clk);

    // five votes
    load_sector(0, SECTOR_MAIN, nominal);
    model_scan(nominal, 128, 128);
    run_scan(0, SECTOR_MAIN, 1'b0, VOTE_5);
    check_scan("votes 5", nominal);

    // bank 1, three votes
    fill_sector(1, SECTOR_MAIN);
    load_sector(1, SECTOR_MAIN, nominal);
    model_scan(nominal, 128, 128);
    run_scan(1, SECTOR_MAIN, 1'b0, VOTE_3);
    check_scan("bank 1 votes 3", nominal);
    check(scan.psect == PSECT_W'(SECTOR_MAIN) && scan.lsect_valid, "bank 1: sector fields");

    // program side never reached, erase side at nominal
    u_flash.set_cells(88.0, 6.0, 320.0, 6.0, 0.0, 12.0);
    fill_sector(0, SECTOR_SHIFTED);
    for (int i = 0; i < 20; i++) begin
      int line;
      int index;
      logic [CODE_W-1:0] cells;
      line  = 7 + 13 * i;
      cells = u_flash.read_ideal(0, SECTOR_SHIFTED, line, nominal);
      index = 0;
      while (!cells[index]) index++;
      u_flash.force_threshold(0, SECTOR_SHIFTED, line, index, 131.5);
    end
    load_sector(0, SECTOR_SHIFTED, nominal);
    model_scan(nominal, 128, 128);
    run_scan(0, SECTOR_SHIFTED, 1'b1, VOTE_1);
    check_scan("program not found, erase at nominal", nominal);
    check(scan.edge_found[EDGE_P1] == 1'b0 && scan.edge_at_nominal[EDGE_E16], "shifted sector edges");

    // erase side never reached, program K = 1 at nominal
    u_flash.set_cells(-60.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    fill_sector(0, SECTOR_SHIFTED);
    for (int i = 0; i < 5; i++) begin
      int line;
      int index;
      logic [CODE_W-1:0] cells;
      line  = 30 + 41 * i;
      cells = u_flash.read_ideal(0, SECTOR_SHIFTED, line, nominal);
      index = 0;
      while (cells[index]) index++;
      u_flash.force_threshold(0, SECTOR_SHIFTED, line, index, 120.25);
    end
    load_sector(0, SECTOR_SHIFTED, nominal);
    model_scan(nominal, 128, 128);
    run_scan(0, SECTOR_SHIFTED, 1'b1, VOTE_1);
    check_scan("erase not found, program K=1 at nominal", nominal);
    check(scan.edge_at_nominal[EDGE_P1] && !scan.edge_at_nominal[EDGE_P16] &&
          !scan.edge_found[EDGE_E1], "shifted sector edges");
    u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.001, 12.0);

    // double error in the golden pass
    fill_sector(0, SECTOR_DOUBLE);
    begin
      logic [CODE_W-1:0] cells;
      cells = u_flash.read_ideal(0, SECTOR_DOUBLE, 77, nominal);
      for (int index = 0, flipped = 0; index < DATA_W && flipped < 2; index++) begin
        if (cells[index]) begin
          u_flash.force_threshold(0, SECTOR_DOUBLE, 77, index, 140.0);
          flipped++;
        end
      end
    end
    load_sector(0, SECTOR_DOUBLE, nominal);
    check(golden_double && golden_double_line == 77, "double error not set up");
    run_scan(0, SECTOR_DOUBLE, 1'b1, VOTE_1);
    check(scan.status == SCAN_UNCORRECTABLE, $sformatf("golden double: status %s",
                                                       scan.status.name()));
    check(scan.log_count == '0 && scan.edge_found == '0 && !scan.weak_sector,
          "golden double: results left");

    // program pulse on the scanned sector
    fork
      run_scan(0, SECTOR_MAIN, 1'b1, VOTE_1);
      begin
        repeat (9000) @(negedge clk);
        program_line(SECTOR_MAIN, ERASED_LINE, random_line());
      end
    join
    check(scan.status == SCAN_ABORTED, $sformatf("pulse abort: status %s", scan.status.name()));
    check(scan.edge_found == '0, "pulse abort: edges reported");
    while (user_pe.busy) @(negedge clk);

    // CAM swap of the scanned bank
    fork
      run_scan(0, SECTOR_MAIN, 1'b0, VOTE_1);
      begin
        repeat (12000) @(negedge clk);
        cam_swapped[0] = 1'b1;
        @(negedge clk);
        cam_swapped[0] = 1'b0;
      end
    join
    check(scan.status == SCAN_ABORTED, $sformatf("swap abort: status %s", scan.status.name()));

    // register abort
    fork
      run_scan(0, SECTOR_MAIN, 1'b0, VOTE_1);
      begin
        repeat (3000) @(negedge clk);
        scan.abort = 1'b1;
        @(negedge clk);
        scan.abort = 1'b0;
      end
    join
    check(scan.status == SCAN_ABORTED, $sformatf("register abort: status %s",
                                                 scan.status.name()));

    // bank not ready: no read at all
    bank_ready[0] = 1'b0;
    begin
      int reads_before;
      reads_before = u_flash.reads[0];
      run_scan(0, SECTOR_MAIN, 1'b0, VOTE_1);
      check(scan.status == SCAN_ABORTED && u_flash.reads[0] == reads_before,
            "scan of a bank that is not ready");
    end
    bank_ready[0] = 1'b1;

    // a search code that never settles
    u_flash.set_settle_time(5us);
    run_scan(0, SECTOR_MAIN, 1'b0, VOTE_1);
    check(scan.status == SCAN_SETTLE_TIMEOUT, $sformatf("settle: status %s", scan.status.name()));
    check(scan.log_count == 1, "settle: golden pass not logged");
    u_flash.set_settle_time(20ns);

    // The code that timed out is still settling in the macro, at the long time.
    repeat (3000) @(negedge clk);

    // reset in mid-scan, then a scan in the first cycle after it
    scan.cmd_valid = 1'b1;
    scan.cmd_phys  = 1'b0;
    scan.cmd_sect  = PSECT_W'(SECTOR_MAIN);
    scan.cmd_votes = VOTE_1;
    @(negedge clk);
    scan.cmd_valid = 1'b0;
    repeat (5000) @(negedge clk);
    check(scan.busy && bist_read_seen, "scan before the reset not running");
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    check(!scan.busy && scan.cmd_ready, "engine busy after reset");
    clear_trace(0, VOTE_1);
    scan.cmd_valid = 1'b1;
    @(negedge clk);
    scan.cmd_valid = 1'b0;
    check(scan.busy, "scan in the first cycle after reset not taken");
    while (!scan.done) @(negedge clk);
    load_sector(0, SECTOR_MAIN, nominal);
    model_scan(nominal, 128, 128);
    check_scan("scan after reset", nominal);

    // -------------------------------------------------------------------------
    // BCH mode
    // -------------------------------------------------------------------------
    check(ref_bch_self_check() == "", "reference BCH code inconsistent");
    bank_mode = {MODE_SECDED, MODE_BCH};

    // full scan by pairs at the reset timing, cycle budget
    fill_sector_pairs(0, SECTOR_PAIRS);
    set_timing(int'(RD_WAIT_RESET), 25ns, 200ns);
    load_sector_pairs(0, SECTOR_PAIRS, nominal);
    model_scan(nominal, 128, 128);
    run_pair_scan("pairs full scan", 0, SECTOR_PAIRS, 1'b0, VOTE_1, LINES / 2);
    check(scan.psect == PSECT_W'(SECTOR_PAIRS) && scan.lsect_valid,
          "pairs full scan: sector fields");
    $display("full scan, pairs, RD_WAIT %0d: %0d cycles (limit %0d)", cfg.rd_wait, scan_cycles,
             SCAN_CYCLE_LIMIT);
    check(scan_cycles <= SCAN_CYCLE_LIMIT, "full scan by pairs over the cycle limit");
    set_timing(FAST_RD_WAIT, 5ns, 20ns);

    // corrected pairs: one bit, two bits across the lines with a check cell,
    // two bits in line 2k + 1, and three bits that the code miscorrects
    fill_sector_pairs(0, SECTOR_PAIRS_ERRORS);
    flip_cell(0, SECTOR_PAIRS_ERRORS, 10, 5, nominal);
    flip_cell(0, SECTOR_PAIRS_ERRORS, 40, 130, nominal);
    flip_cell(0, SECTOR_PAIRS_ERRORS, 41, 17, nominal);
    flip_cell(0, SECTOR_PAIRS_ERRORS, 101, 133, nominal);
    flip_cell(0, SECTOR_PAIRS_ERRORS, 101, 2, nominal);
    check(flip_three(0, SECTOR_PAIRS_ERRORS, 300, 1'b0), "no miscorrected pattern found");
    load_sector_pairs(0, SECTOR_PAIRS_ERRORS, nominal);
    check(!golden_double, "corrected pairs: uncorrectable pair in the setup");
    model_scan(nominal, 128, 128);
    run_pair_scan("pairs corrected", 0, SECTOR_PAIRS_ERRORS, 1'b1, VOTE_1, LINES / 2);

    // uncorrectable pair in the golden pass
    fill_sector_pairs(0, SECTOR_PAIRS_WRONG);
    check(flip_three(0, SECTOR_PAIRS_WRONG, 200, 1'b1), "no uncorrectable pattern found");
    load_sector_pairs(0, SECTOR_PAIRS_WRONG, nominal);
    check(golden_double && golden_double_line == 200, "uncorrectable pair not set up");
    run_scan(0, SECTOR_PAIRS_WRONG, 1'b1, VOTE_1);
    check(scan.status == SCAN_UNCORRECTABLE, $sformatf("uncorrectable pair: status %s",
                                                       scan.status.name()));
    check(scan.log_count == '0 && scan.edge_found == '0 && !scan.weak_sector,
          "uncorrectable pair: results left");

    // remapped to a spare, three votes, host reads between the reads
    fill_sector_pairs(0, SECTOR_PAIRS_SPARE);
    remap_on     = 1'b1;
    remap_lsect  = SECTOR_PAIRS;
    remap_psect  = SECTOR_PAIRS_SPARE;
    host_traffic = 1'b1;
    host_reads   = 0;
    load_sector_pairs(0, SECTOR_PAIRS_SPARE, nominal);
    model_scan(nominal, 128, 128);
    run_pair_scan("pairs votes 3 remapped", 0, SECTOR_PAIRS, 1'b0, VOTE_3, LINES / 2);
    check(scan.psect == PSECT_W'(SECTOR_PAIRS_SPARE), "pairs remapped scan on the wrong sector");
    check(host_reads > 0, "no host read served during the pair scan");
    host_traffic = 1'b0;
    remap_on     = 1'b0;
    while (host.req_valid) @(negedge clk);

    // information sector of a BCH bank: single lines with SECDED
    fill_sector(0, SECTOR_INFO);
    load_sector(0, SECTOR_INFO, nominal);
    model_scan(nominal, 128, 128);
    run_pair_scan("information sector in BCH mode", 0, SECTOR_INFO, 1'b1, VOTE_1, 0);

    // SECDED bank 1 beside the BCH bank 0, then bank 1 in BCH mode, five votes
    load_sector(1, SECTOR_MAIN, nominal);
    model_scan(nominal, 128, 128);
    run_pair_scan("bank 1 SECDED beside BCH", 1, SECTOR_MAIN, 1'b0, VOTE_1, 0);
    bank_mode = {MODE_BCH, MODE_BCH};
    fill_sector_pairs(1, SECTOR_PAIRS);
    load_sector_pairs(1, SECTOR_PAIRS, nominal);
    model_scan(nominal, 128, 128);
    run_pair_scan("pairs bank 1 votes 5", 1, SECTOR_PAIRS, 1'b0, VOTE_5, LINES / 2);

    // register abort in the golden pass, with pairs in flight
    fork
      run_scan(0, SECTOR_PAIRS, 1'b1, VOTE_1);
      begin
        repeat (400) @(negedge clk);
        scan.abort = 1'b1;
        @(negedge clk);
        scan.abort = 1'b0;
      end
    join
    check(scan.status == SCAN_ABORTED && scan.log_count == '0, $sformatf(
          "pairs register abort: status %s, %0d log entries", scan.status.name(), scan.log_count));

    // a search code that never settles after a whole pair pass
    u_flash.set_settle_time(5us);
    run_scan(0, SECTOR_PAIRS, 1'b1, VOTE_1);
    check(scan.status == SCAN_SETTLE_TIMEOUT, $sformatf("pairs settle: status %s",
                                                        scan.status.name()));
    check(scan.log_count == 1, "pairs settle: golden pass not logged");
    u_flash.set_settle_time(20ns);
    repeat (3000) @(negedge clk);
    bank_mode = {MODE_SECDED, MODE_SECDED};

    check(u_flash.protocol_errors == 0, "macro protocol errors");
    if (errors == 0) begin
      $display("PASS cbr_margin_bist_tb (%0d checks, %0d cycles)", checks, cycle);
    end else begin
      $display("FAIL cbr_margin_bist_tb (%0d errors of %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
